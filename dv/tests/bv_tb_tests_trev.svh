// Late v0 reads, previous-cycle read progress, the registered abort, and the pending slots,
// one-step slide windows and byte-aligned mask logic of the mask and permute units

class bv_test_trev extends bv_test_qrev;
  localparam longint unsigned FpBase = DataBase + 64'h1_8000;
  localparam int Units = 5;  // ALU, multiplier, FPU, mask, permute

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function longint unsigned below(int sew);
    return sew == 64 ? 64'h8000_0000_0000_0000 : 64'd1 << (sew - 1);
  endfunction

  // Producers of v0, each writing the whole register at its own vtype

  function void v0_producer(int kind, int r);
    case (kind)
      0: begin
        p.vset(vlmax(8, 3), 8, 3);
        p.vx(F6Msltu, 0, 24, 64'h80);
      end
      1: begin
        p.vset(vlmax(8, 0), 8, 0);
        p.vv(F6Xor, 0, 1, 2);
      end
      2: begin
        p.vset(vlmax(8, 0), 8, 0);
        p.mvv(F6Mul, 0, 1, 2);
      end
      3: begin
        p.vset(vlmax(32, 0), 32, 0);
        p.fvv(F6Fsgnjx, 0, 1, 2);
      end
      4: begin
        p.vset(vlmax(8, 0), 8, 0);
        p.ld(8, 0, DataBase + 64 * (r % 64));
      end
      5: begin
        p.vset(vlmax(8, 3), 8, 3);
        void'(p.v(bv_asm::vlm(5'd0), DataBase + 4096 + 64 * (r % 64)));
      end
      6: begin
        p.vset(vlmax(8, 3), 8, 3);
        p.mvv(F6Mxor, 0, 1, 2);
      end
      7: begin
        p.vset(vlmax(8, 0), 8, 0);
        p.vi(F6Slidedown, 0, 1, 1 + r % 5);
      end
      8: begin
        p.vset(vlmax(8, 3), 8, 3);
        munary(UnMsbf, 0, 1);
      end
      default: begin
        p.vset(vlmax(8, 0), 8, 0);
        p.mvv(F6Divu, 0, 1, 2);
      end
    endcase
  endfunction

  // Masked readers of v0 in every unit; kinds 10 to 14 must start at vstart 0
  function void v0_consumer(int kind, int sew, int r);
    case (kind)
      0: p.vv(F6Add, 20, 22, 24, 0);
      1: p.vv(F6Merge, 20, 22, 24, 0);
      2: p.vv(F6Adc, 20, 22, 24, 0);
      3: p.mvv(F6Macc, 20, 22, 24, 0);
      4: begin
        if (sew >= 32) p.fvv(F6Fsgnjn, 20, 22, 24, 0);
        else p.vv(F6Sub, 20, 22, 24, 0);
      end
      5: p.ld(sew, 20, DataBase + 8192 + 128 * (r % 32), 0);
      6: p.st(sew, 22, StoreBase + 128 * r, 0);
      7: p.vi(F6Slidedown, 20, 22, 3, 0);
      8: p.vi(F6Slideup, 20, 22, 2, 0);
      9: p.vx(F6Msltu, 0, 22, below(sew), 0);
      10: p.mvv(F6Redsum, 20, 22, 24, 0);
      11: cpop(3, 0);
      12: munary(UnIota, 20, 3, 0);
      13: munary(UnMsbf, 20, 3, 0);
      14: vid(20, 0);
      15: void'(p.v(bv_asm::vlse(sew, 5'd20, 0), DataBase + 8192 + 64 * (r % 32), sew / 8 + 8));
      default: void'(p.v(bv_asm::vsse(sew, 5'd22, 0), StoreBase + 4096 * 8 + 256 * r, 2 * sew / 8));
    endcase
  endfunction

  // Multiplier and ALU writes on the banks of v0, so that writes of v0 may wait in the buffer
  function void bank_traffic(int n);
    p.vset(vlmax(32, 0), 32, 0);
    for (int i = 0; i < n; i++) begin
      p.mvv(F6Mul, (i % 2) ? 15 : 10, 1, 2);
      p.vv(F6Add, (i % 2) ? 27 : 17, 3, 4);
    end
  endfunction

  // An older instruction of the reader's unit that waits for the load of v12, so the reader
  // behind it has not read v8 yet (a store instead waits for the overlapping load)
  function void blocker(int unit);
    case (unit)
      0: p.vv(F6Add, 22, 12, 1);
      1: p.mvv(F6Mul, 22, 12, 1);
      2: p.fvv(F6Fsgnj, 22, 12, 1);
      3: p.mvv(F6Mand, 22, 12, 1);
      4: p.vi(F6Slideup, 22, 12, 1);
      default: ;
    endcase
  endfunction

  function void held_reader(int unit, longint unsigned addr);
    case (unit)
      0: p.vv(F6Sub, 20, 8, 9);
      1: p.mvv(F6Mul, 20, 8, 9);
      2: p.fvv(F6Fsgnjn, 20, 8, 9);
      3: p.mvv(F6Mxor, 20, 8, 9);
      4: p.vi(F6Slidedown, 20, 8, 3);
      default: p.st(32, 8, addr);
    endcase
  endfunction

  // Reader of v8 that reads the late v12 in the same element group
  function void joint_reader(int unit, longint unsigned addr);
    case (unit)
      0: p.vv(F6Sub, 20, 8, 12);
      1: p.mvv(F6Mul, 20, 8, 12);
      2: p.fvv(F6Fsgnjn, 20, 8, 12);
      3: p.mvv(F6Mxor, 20, 8, 12);
      4: p.mvv(F6Redsum, 20, 8, 12);
      default: p.st(32, 8, addr);
    endcase
  endfunction

  // Younger writer of the register group at vreg
  function void writer(int unit, int vreg, int src1, int src2);
    case (unit)
      0: p.vv(F6Add, vreg, src1, src2);
      1: p.mvv(F6Mul, vreg, src1, src2);
      2: p.fvv(F6Fsgnjx, vreg, src1, src2);
      3: p.mvv(F6Mxor, vreg, src1, src2);
      default: p.vi(F6Slideup, vreg, src1, 1);
    endcase
  endfunction

  // LMUL 8 chain from a load through every unit, with in-place steps
  function void abort_chain(int r);
    p.vset(vlmax(32, 2), 32, 2);
    p.ld(32, 8, FpBase + 256 * (r % 8));
    p.fvf(F6Fmul, 16, 8, f32(2.0));
    p.fvf(F6Fmacc, 16, 8, f32(0.5));
    p.vv(F6Add, 20, 20, 16);
    p.mvv(F6Macc, 24, 16, 8);
    p.fvv(F6Fsgnjx, 12, 12, 8);
    p.vset(vlmax(8, 0), 8, 0);
    p.mvv(F6Mxor, 5, 5, 16);
    p.vset(vlmax(32, 2), 32, 2);
    p.vi(F6Slideup, 28, 16, 1 + r % 3);
    p.st(32, 20, StoreBase + 256 * (r % 16));
  endfunction

  // A slide whose source group v8 and v9 is written by two producers at different times
  function void window_src(int late, int r);
    // v8 and v9 at LMUL 1, the late one from a load
    p.vset(vlmax(32, 0), 32, 0);
    if (late == 0) begin
      p.ld(32, 8, DataBase + 256 * (r % 48));
      p.vx(F6Add, 9, 1, rand64());
    end else begin
      p.ld(32, 9, DataBase + 256 * (r % 48));
      p.vx(F6Add, 8, 1, rand64());
    end
  endfunction

  function void window_slide(int kind, int vl, int r);
    int start = vl > 8 ? 8 + r % (vl - 8) : (vl > 1 ? 1 + r % (vl - 1) : 0);
    p.vset(vl, 32, 1);
    case (kind)
      0: p.vi(F6Slidedown, 20, 8, 1 + r % 15);
      1: p.mvx(F6Slide1down, 20, 8, rand64());
      2: begin
        p.csrw(CsrVstart, start);
        p.vi(F6Slideup, 20, 8, 1 + r % 7);
      end
      3: p.mvx(F6Slide1up, 20, 8, rand64());
      4: p.vi(F6Slidedown, 20, 8, 1 + r % 15, 0);
      5: p.vi(F6Slidedown, 8, 8, 1 + r % 15);
      default: begin
        p.csrw(CsrVstart, start);
        p.vi(F6Slidedown, 20, 8, 8 + r % 8);
      end
    endcase
  endfunction

  virtual function void build();
    env.init_random(DataBase, 32 * 4096);
    env.use_shadow = 1;
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    env.add_reg_init(p);
    init_fp(FpBase, 2048);
    case (name)
      // A masked reader in every unit right after a v0 producer of every unit
      "trev_v0": begin
        int r = 0;
        for (int cons = 0; cons < 17; cons++) begin
          for (int prod = 0; prod < 10; prod++) begin
            int sew = 8 << ((prod + cons) % 4);
            int l2 = (prod + cons) % 3 == 0 ? 1 : 0;
            int vl = $urandom_range(1, vlmax(sew, l2));
            // new producer inputs, so that v0 before the producer differs from its result
            p.vset(vlmax(8, 0), 8, 0);
            p.vx(F6Add, 1, 1, rand64());
            p.vx(F6Xor, 2, 2, rand64());
            p.vx(F6Xor, 24, 24, rand64());
            if ((prod + cons) % 3 == 1) bank_traffic(2);
            v0_producer(prod, r);
            p.vset(vl, sew, l2, $urandom_range(1), $urandom_range(1));
            if (r % 2 == 1 && !(cons inside {[10 : 14]}) && vl > 1)
              p.csrw(CsrVstart, $urandom_range(1, vl - 1));
            v0_consumer(cons, sew, r);
            if (cons == 9) save(0, 1);
            else if (!(cons inside {6, 11, 16})) save(20, 2);
            r++;
          end
        end
        // A variable-latency write of v0 that meets multiplier and FPU writes on its banks,
        // read at once by a masked instruction
        for (int k = 0; k < 16; k++) begin
          p.vset(vlmax(32, 0), 32, 0);
          p.vx(F6Add, 1, 1, rand64());
          case (k % 4)
            0: p.ld(32, 0, DataBase + 64 * (k + 20));
            1: begin
              p.ld(32, 3, DataBase + 64 * (k + 20));
              p.mvv(F6Mxor, 0, 3, 1);
            end
            2: begin
              p.ld(32, 3, DataBase + 64 * (k + 20));
              p.vi(F6Slidedown, 0, 3, 1);
            end
            default: p.mvv(F6Divu, 0, 1, 2);
          endcase
          p.vset($urandom_range(1, 16), 32, 0);
          case ((k / 4) % 4)
            0: p.vv(F6Add, 20, 22, 24, 0);
            1: p.ld(32, 20, DataBase + 8192 + 64 * k, 0);
            2: munary(UnIota, 20, 3, 0);
            default: p.vi(F6Slideup, 20, 22, 1, 0);
          endcase
          p.vset(vlmax(32, 0), 32, 0);
          for (int i = 0; i < 20; i++) begin
            p.mvv(F6Mul, (i % 2) ? 15 : 10, 5, 6);
            p.fvv(F6Fsgnj, (i % 2) ? 27 : 17, 5, 6);
          end
          save(20, 1);
        end
      end
      // Aborts swept over masked chained readers of a fresh v0, each resumed from its vstart
      "trev_v0_abort": begin
        for (int r = 0; r < 40; r++) begin
          int sew = (r % 2) ? 64 : 32;
          p.vset(vlmax(32, 2), 32, 2);
          p.ld(32, 8, FpBase + 256 * (r % 8));
          v0_producer(r % 10, r);
          p.vset(vlmax(sew, 2), sew, 2, r[2], r[3]);
          if (r % 3 == 2) p.csrw(CsrVstart, 1 + r % 5);
          p.vv(F6Add, 16, 16, 8, 0);
          p.mvv(F6Macc, 24, 16, 8, 0);
          p.fvv(F6Fsgnjx, 12, 12, 8, 0);
          p.vi(F6Slideup, 20, 16, 1, 0);
          p.st(sew, 16, StoreBase + 512 * (r % 16), 0);
          p.abort_after(r % 20);
          save(16, 4);
          save(24, 4);
          save(12, 4);
          save(20, 4);
        end
      end
      // A younger writer in another unit against an older reader that has not read yet
      "trev_war": begin
        int r = 0;
        for (int pass = 0; pass < 2; pass++) begin
          for (int reader = 0; reader < 6; reader++) begin
            for (int w = 0; w < Units; w++) begin
              bit fault = r % 7 == 3;
              longint unsigned a = fault ? DataBase + 4096 * (8 + r % 8) + 256 * (r % 16) :
                  DataBase + 256 * (r % 96);
              if (w == reader) continue;
              p.vset(vlmax(32, 0), 32, 0);
              if (fault) p.arm(a, 0, 1);
              p.ld(32, 12, a);
              // vsetvli takes a tag, so these move the reader's tag round the window
              for (int f = 0; f < r % 5; f++) p.vset(vlmax(32, 0), 32, 0);
              if (pass == 0) blocker(reader);
              if (r % 3 == 2 && reader != 5 && !(pass == 1 && reader == 4))
                p.csrw(CsrVstart, 8 + r % 8);
              if (pass == 0) held_reader(reader, a);
              else joint_reader(reader, a);
              writer(w, 8, 1, 2);
              save(20, 1);
              save(22, 1);
              save(8, 1);
              r++;
            end
          end
        end
        // LMUL 8: a streaming reader chased by a younger writer of its source group
        for (int reader = 0; reader < 6; reader++) begin
          int w = (reader + 1 + reader / 2) % Units;
          p.vset(vlmax(32, 3), 32, 3);
          p.ld(32, 24, DataBase + 4096 * 4);
          case (reader)
            0: p.vv(F6Sub, 16, 8, 24);
            1: p.mvv(F6Mul, 16, 8, 24);
            2: p.fvv(F6Fsgnjn, 16, 8, 24);
            3: p.st(32, 8, DataBase + 4096 * 4 + 64);
            4: p.mvv(F6Redxor, 16, 8, 24);
            default: begin
              p.vi(F6Slideup, 16, 24, 1);
              p.vi(F6Slidedown, 16, 8, 5);
            end
          endcase
          if (w == 3) vid(8);
          else writer(w, 8, 0, 0);
          save(16, 8);
          save(8, 8);
        end
      end
      // One-step slide windows whose two EGs come from different producers, and younger
      // writers of the window
      "trev_window": begin
        for (int r = 0; r < 56; r++) begin
          int kind = r % 7;
          int late = (r / 7) % 2;
          int vl = (r / 14) % 2 ? 9 + r % 8 : 1 + r % 8;
          window_src(late, r);
          window_slide(kind, vl, r);
          // younger writers of the early or the late register of the window
          if (r % 4 != 0) begin
            p.vset(vlmax(32, 0), 32, 0);
            writer(r % Units, late ? 8 : 9, 1, 2);
          end
          save(20, 2);
          save(8, 2);
        end
      end
      // Mask logic with byte-aligned and cut vl and vstart, against older slow writers and
      // readers of its destination
      "trev_mlogic": begin
        int vls[6] = '{40, 64, 256, 296, 512, 37};
        for (int r = 0; r < 36; r++) begin
          int vl = vls[r % 6];
          int older = (r / 6) % 6;
          p.vset(vlmax(8, 0), 8, 0);
          p.ld(8, 12, DataBase + 128 * r);
          case (older)
            0: p.ld(8, 5, DataBase + 8192 + 64 * r);
            1: p.vv(F6Add, 5, 12, 1);
            2: p.vi(F6Slideup, 5, 12, 1);
            3: begin
              p.vset(vlmax(8, 3), 8, 3);
              munary(UnMsbf, 5, 12);
            end
            4: p.vv(F6Add, 20, 5, 12);
            default: p.st(8, 5, DataBase + 128 * r);
          endcase
          p.vset(vl, 8, 3);
          if (r % 3 == 1) p.csrw(CsrVstart, 8 * (1 + r % 4));
          if (r % 3 == 2) p.csrw(CsrVstart, 3 + r % 4);
          p.mvv(F6Mandn + 6'(r % 8), 5, 6, 7);
          // masked vmsbf, vmsif and vmsof keep inactive bits of a late old destination
          p.vset(vlmax(8, 0), 8, 0);
          p.vv(F6Add, 4, 12, 2);
          p.vset(vl, 8, 3);
          munary(r % 2 ? UnMsif : UnMsof, 4, 6, 0);
          save(5, 1);
          save(4, 1);
          save(20, 1);
        end
      end
      // The oldest uncommitted instruction of the mask or permute unit in a context, in the
      // first or second pending slot, or still in the queue, when the abort comes
      "trev_pend": begin
        for (int r = 0; r < 36; r++) begin
          int pos = r % 4;
          int n = 1 + (r / 4) % 3;
          int tgt = (r / 12) % 3;
          // older committed work that leaves room in the budget for pos one-EG instructions
          p.vset(vlmax(32, 3), 32, 3);
          p.ld(32, 8, DataBase + 512 * r);
          case (pos)
            0: p.fvv(F6Fsgnjx, 16, 8, 8);
            1: p.vv(F6Add, 16, 8, 8);
            2: begin
              p.vset(vlmax(32, 2), 32, 2);
              p.fvv(F6Fsgnjx, 16, 8, 8);
            end
            default: begin
              p.vset(vlmax(32, 2), 32, 2);
              p.vv(F6Add, 16, 8, 8);
            end
          endcase
          p.vset(vlmax(8, 0), 8, 0);
          if (tgt < 2) begin
            for (int i = 0; i < n; i++) p.mvv(F6Mand + 6'(i), 1 + i, 8 + i, 4);
            if (r % 8 >= 4 && tgt == 0) p.csrw(CsrVstart, 8 * (1 + r % 3));
            if (tgt == 0) p.mvv(F6Mxor, 5, 5, 9);
            else cpop(9, 0);
            first(10);
            p.mvv(F6Mor, 6, 9, 5);
          end else begin
            for (int i = 0; i < n; i++) p.vi(F6Slideup, 1 + i, 8 + i, 1 + i);
            if (r % 8 >= 4 && r % 2 == 0) p.csrw(CsrVstart, 8 + r % 5);
            if (r % 2 == 0) p.vi(F6Slidedown, 5, 9, 2);
            else mv_xs(9);
            p.mvx(F6Slide1down, 6, 10, rand64());
          end
          p.abort_after(r % 13);
          for (int i = 1; i < 7; i++) save(5'(i), 1);
        end
      end
      // Aborts swept over a chain that outgrows the commit budget, and against a page fault
      "trev_abort": begin
        for (int r = 0; r < 48; r++) begin
          abort_chain(r);
          p.abort_after(r);
          save(16, 4);
          save(20, 4);
          save(24, 4);
          save(12, 4);
          save(28, 4);
          save(5, 1);
        end
        for (int r = 0; r < 16; r++) begin
          p.vset(vlmax(32, 2), 32, 2);
          p.arm(DataBase + 4096 * (2 * r + 1), 0, 1);
          void'(p.v(bv_asm::vlse(32, 5'd8), DataBase + 4096 * (2 * r + 1) - 64 * (r % 6 + 2), 64));
          p.vv(F6Add, 20, 20, 8);
          p.mvv(F6Macc, 24, 20, 8);
          p.abort_after(2 * r);
          save(8, 4);
          save(20, 4);
          save(24, 4);
        end
        // masked compares chained through v0 as their mask, each hop starting a cycle late
        for (int r = 0; r < 16; r++) begin
          int l2 = r % 4 == 3 ? 3 : 0;
          p.vset(vlmax(8, l2), 8, l2);
          for (int i = 0; i < (l2 == 3 ? 4 : 16); i++)
            p.vx(F6Msltu + 6'(i % 2), 0, l2 == 3 ? 8 : 8 + i % 8, 64'h80 + 8 * i, 0);
          p.abort_after(r);
          save(0, 1);
        end
      end
      default: env.log.error({"trev: unknown case ", name});
    endcase
    env.add_final(p);
  endfunction

  virtual function void check_end();
    if (env.quiesce_lat.size() != 0)
      measured.push_back($sformatf(
                         "%s: %0d aborts, %0d interrupted responses, %0d exceptions, worst abort to quiesced_o %0d cycles (bound 96)",
                         name,
                         env.aborts,
                         env.interrupted,
                         env.exceptions,
                         env.max_quiesce
                         ));
    case (name)
      "trev_v0_abort": begin
        env.log.check(env.aborts == 40, $sformatf(
                      "trev_v0_abort: expected 40 aborts, seen %0d", env.aborts));
        env.log.check(env.interrupted > 0, "trev_v0_abort: no abort found an uncommitted reader");
      end
      "trev_pend": begin
        env.log.check(env.aborts == 36, $sformatf(
                      "trev_pend: expected 36 aborts, seen %0d", env.aborts));
        env.log.check(env.interrupted > 0, "trev_pend: no abort found an uncommitted instruction");
      end
      "trev_abort": begin
        env.log.check(env.aborts == 80, $sformatf(
                      "trev_abort: expected 80 aborts, seen %0d", env.aborts));
        env.log.check(env.exceptions > 0, "trev_abort: no page fault was taken");
        env.log.check(env.interrupted > 0, "trev_abort: no abort found an uncommitted instruction");
      end
      "trev_war": begin
        env.log.check(env.exceptions > 0, "trev_war: no page fault was taken");
      end
      default: ;
    endcase
  endfunction
endclass
