// Mask and permute contexts and the write-only scoreboard query

class bv_test_qrev extends bv_test_dr;
  localparam longint unsigned StoreBase = ResBase + 64'h10_0000;
  int idx_slot;
  int cur_sew = 8;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
    watch_releases = n == "qrev_reset";
  endfunction

  // Mask and permute instructions the builder has no helper for

  function void cpop(bit [4:0] vs2, bit vm = 1);
    void'(p.v(bv_asm::opv(F6Wxunary0, vm, vs2, UnCpop, F3Mvv, 5'd10)));
  endfunction

  function void first(bit [4:0] vs2, bit vm = 1);
    void'(p.v(bv_asm::opv(F6Wxunary0, vm, vs2, UnFirst, F3Mvv, 5'd10)));
  endfunction

  function void mv_xs(bit [4:0] vs2);
    void'(p.v(bv_asm::opv(F6Wxunary0, 1, vs2, UnMvXS, F3Mvv, 5'd10)));
  endfunction

  function void munary(bit [4:0] sub, bit [4:0] vd, bit [4:0] vs2, bit vm = 1);
    void'(p.v(bv_asm::opv(F6Munary0, vm, vs2, sub, F3Mvv, vd)));
  endfunction

  function void vid(bit [4:0] vd, bit vm = 1);
    void'(p.v(bv_asm::opv(F6Munary0, vm, 5'd0, UnId, F3Mvv, vd)));
  endfunction

  function void gather16(bit [4:0] vd, bit [4:0] vs2, bit [4:0] vs1, bit vm = 1);
    void'(p.v(bv_asm::opv(F6Slideup, vm, vs2, vs1, F3Ivv, vd)));
  endfunction

  // Index group with every fourth index out of range
  function void idx_load(bit [4:0] vreg, int nregs, int eew, int limit);
    longint unsigned w[];
    w = new[nregs * vlenb / (eew / 8)];
    foreach (w[i]) w[i] = $urandom_range(3) == 0 ? limit + $urandom_range(40) : $urandom_range(limit - 1);
    env.init_words(IdxBase + idx_slot * 4096, eew / 8, w);
    void'(p.v(bv_asm::vlr(nregs, vreg, eew), IdxBase + idx_slot * 4096));
    idx_slot++;
  endfunction

  // Independent one-EG mask logic on v1 to v3, to shift the instructions after it
  function void fillers(int n);
    for (int i = 0; i < n; i++) p.mvv(F6Mxor, 1 + i % 3, 24 + i % 4, 28 + i % 4);
  endfunction

  // Random mask, permute, ALU, multiplier, FPU and memory instructions on registers whose EG 0
  // sits in bank 0 at LMUL 1
  function void mixed(int n);
    int regs[7] = '{5, 10, 15, 17, 20, 27, 30};
    for (int i = 0; i < n; i++) begin
      int a = regs[$urandom_range(6)];
      int b = regs[$urandom_range(6)];
      int c = regs[$urandom_range(6)];
      int m = 1 + $urandom_range(2);
      bit vm = $urandom_range(3) != 0;
      if (i % 24 == 0) begin
        int s = 8 << $urandom_range(3);
        cur_sew = s;
        p.vset($urandom_range(1, vlmax(s, 0)), s, 0, $urandom_range(1), $urandom_range(1));
      end
      case ($urandom_range(15))
        0: p.vv(F6Add, a, b, c, vm);
        1: p.mvv(F6Mul, a, b, c, vm);
        2: begin
          if (cur_sew >= 32) p.fvv(F6Fsgnjn, a, b, c, vm);
          else p.vv(F6Sub, a, b, c, vm);
        end
        3: p.ld(8, a, DataBase + 64 * $urandom_range(60), vm);
        4: p.st(8, a, StoreBase + 64 * $urandom_range(60), vm);
        5: p.vx(F6Msltu, m, b, rand64());
        6: p.mvv(F6Mandn + 6'($urandom_range(7)), m, 1 + $urandom_range(2), 1 + $urandom_range(2));
        7: if (a != b) p.vi(F6Slideup, a, b, $urandom_range(5), vm);
        8: p.mvx(F6Slide1down, a, b, rand64(), vm);
        9: if (a != b) p.mvv(F6Compress, a, b, m);
        10: munary(UnIota, a, m, vm);
        11: p.mvv(F6Redsum + 6'($urandom_range(7)), a, b, c, vm);
        12: begin
          cpop(m, vm);
          mv_xs(a);
          first(m);
        end
        13: begin
          if ($urandom_range(1)) p.vv(F6Mseq, 0, b, c);
          else p.mvv(F6Mxor, 0, 1 + $urandom_range(2), 0);
        end
        14: if (a != b) p.vx(F6Rgather, a, b, $urandom_range(20), vm);
        default: p.vi(F6Slidedown, a, b, $urandom_range(9), vm);
      endcase
    end
  endfunction

  virtual function void build();
    env.init_random(DataBase, 32 * 4096);
    env.use_shadow = !(name inside {"qrev_reset", "qrev_empty"});
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    if (name != "qrev_reset") env.add_reg_init(p);
    case (name)
      // A consumer in one context reads the EG that the write of an older context names
      "qrev_raw": begin
        for (int k = 0; k < 8; k++) begin
          p.vset(255 - 3 * k, 8, 2);
          p.mvv(F6Mandn + 6'(k), 5, 10, 15);
          fillers(k % 4);
          p.mvv(F6Mor, 17, 5, 20);
          munary(UnMsbf, 27, 17);
          cpop(27);
          first(5);
          p.vset(8, 32, 0);
          p.vi(F6Slidedown, 30, 17, 1 + k % 3);
          p.vi(F6Slideup, 20, 30, 2);
          p.mvx(F6Slide1down, 10, 20, rand64());
          p.vv(F6Add, 15, 10, 30);
          mv_xs(10);
          save(17, 1);
          save(27, 1);
          save(20, 1);
          save(15, 1);
        end
        // LMUL 8 viota read by a slide as it is written, then reductions
        p.vset(vlmax(8, 3), 8, 3);
        munary(UnIota, 8, 5);
        p.vi(F6Slideup, 16, 8, 1);
        p.mvv(F6Redsum, 3, 16, 4);
        p.mvv(F6Redmaxu, 4, 8, 3);
        mv_xs(4);
        save(16, 8);
        save(3, 1);
        save(4, 1);
        // widening reductions behind a slide of the same group
        p.vset(vlmax(16, 2), 16, 2);
        p.vv(F6Wredsumu, 6, 16, 3);
        p.vi(F6Slidedown, 24, 16, 7);
        p.vv(F6Wredsum, 7, 24, 6);
        save(6, 1);
        save(7, 1);
        save(24, 4);
      end
      // A younger mask, permute or ALU write lands on a group that an older instruction reads
      "qrev_war": begin
        for (int k = 0; k < 4; k++) begin
          p.vset(vlmax(16, 2), 16, 2);
          idx_load(24, 4, 16, vlmax(16, 2));
          if (k % 2 == 0) p.vv(F6Rgather, 16, 8, 24);
          else gather16(16, 8, 24);
          p.mvx(F6Slide1down, 8, 12, rand64());
          p.mvv(F6Mxor, 24, 1, 2);
          p.vset(vlmax(16, 0), 16, 0);
          p.vv(F6Add, 26, 1, 2);
          save(16, 4);
          save(8, 4);
          save(24, 4);
          // reduction over v8 to v15 while a viota and a slide rewrite them
          p.vset(vlmax(32, 3), 32, 3);
          p.mvv(F6Redsum + 6'(k), 3, 8, 4);
          p.vset(vlmax(32, 2), 32, 2);
          munary(UnIota, 12, 5);
          p.vi(F6Slidedown, 8, 20, 1 + k);
          save(3, 1);
          save(8, 8);
          // vcompress still reading its source and mask
          p.vset(vlmax(32, 2) - k, 32, 2);
          p.mvv(F6Compress, 16, 8, 5);
          p.mvv(F6Mnand, 5, 6, 7);
          p.vi(F6Slideup, 8, 20, 3);
          save(16, 4);
          save(5, 1);
          save(8, 4);
          // FPU, divider and store readers ahead of permute and mask writers
          p.vset(vlmax(32, 3), 32, 3);
          p.fvv(F6Fsgnjx, 16, 8, 24);
          if (k % 2 == 1) p.mvv(F6Divu, 24, 8, 16);
          p.st(32, 8, StoreBase + 4096 * k);
          p.vi(F6Slidedown, 8, 16, 1);
          p.mvv(F6Mor, 9, 1, 2);
          save(16, 8);
          save(8, 8);
          save(24, 8);
        end
      end
      // Two contexts of one unit, or the two units, write the same EGs in program order
      "qrev_waw": begin
        for (int k = 0; k < 8; k++) begin
          p.vset(200 + k, 8, 2);
          fillers(k % 4);
          p.mvv(F6Mand, 5, 10, 15);
          p.mvv(F6Mor, 5, 17, 20);
          p.mvv(F6Mxnor, 5, 5, 10);
          munary(UnMsof, 27, 5);
          save(5, 1);
          save(27, 1);
          p.vset(vlmax(32, 0) - k % 3, 32, 0);
          fillers(k % 3);
          p.vi(F6Slideup, 16, 8, 1 + k);
          p.vi(F6Slidedown, 16, 24, 3);
          p.mvx(F6Slide1up, 16, 24, rand64());
          p.vv(F6Add, 16, 16, 8);
          p.vi(F6Slidedown, 16, 9, k);
          p.mvv(F6Mand, 16, 1, 2);
          save(16, 1);
          p.vset(vlmax(16, 1), 16, 1);
          munary(UnIota, 16, 5);
          p.vset(vlmax(16, 0), 16, 0);
          p.vi(F6Slideup, 17, 8, 2);
          munary(UnMsbf, 16, 5);
          save(16, 2);
        end
        // smaller writes inside an LMUL 8 group that two units are writing
        p.vset(vlmax(32, 3), 32, 3);
        vid(8);
        p.vi(F6Slidedown, 8, 16, 5);
        p.vset(vlmax(32, 0), 32, 0);
        p.mvv(F6Mand, 12, 1, 2);
        p.vi(F6Slideup, 14, 3, 1);
        p.vset(vlmax(32, 3), 32, 3);
        p.mvv(F6Redxor, 13, 8, 4);
        save(8, 8);
        // widening reduction into a register of a group that vid writes
        p.vset(vlmax(16, 2), 16, 2);
        vid(16);
        p.vv(F6Wredsum, 17, 16, 3);
        p.vi(F6Slidedown, 20, 16, 1);
        save(16, 8);
      end
      // Twelve mask and permute instructions queued behind a long instruction, which completes,
      // is interrupted or faults
      "qrev_full": begin
        for (int r = 0; r < 9; r++) begin
          case (r % 3)
            0: begin
              p.vset(vlmax(64, 3), 64, 3);
              p.mvv(F6Divu, 16, 8, 24);
            end
            1: begin
              p.vset(vlmax(8, 3), 8, 3);
              p.vv(F6Rgather, 16, 8, 24);
            end
            default: begin
              p.vset(vlmax(32, 2), 32, 2);
              p.arm(DataBase + 4096 * (2 * r + 1), 0, 1);
              void'(p.v(bv_asm::vlse(32, 5'd16), DataBase + 4096 * (2 * r + 1) - 64 * (r + 2), 64));
            end
          endcase
          p.vset(32, 8, 0);
          for (int i = 0; i < 12; i++) begin
            case (i % 4)
              0: p.mvv(F6Mandn + 6'(i % 8), 1 + i % 7, 8 + i % 8, 24 + i % 8);
              1: cpop(1 + (i + 3) % 7);
              2: p.vi(F6Slidedown, 1 + (i + 5) % 7, 9 + i % 6, 1 + i % 5);
              default: first(1 + i % 7);
            endcase
          end
          p.vv(F6Add, 2, 16, 1);
          if (r >= 3) p.abort_after(r < 6 ? 4 * r : 40 + 30 * r);
          for (int i = 1; i < 8; i++) save(5'(i), 1);
        end
      end
      // Eight long gathers queued, interrupted at swept points
      "qrev_intr": begin
        for (int r = 0; r < 9; r++) begin
          int at[9] = '{3, 20, 60, 120, 200, 330, 500, 700, 900};
          case (r % 3)
            0: begin
              p.vset(vlmax(8, 3), 8, 3);
              for (int i = 0; i < 8; i++) p.vv(F6Rgather, i % 2 ? 0 : 16, 8, 24);
            end
            1: begin
              p.vset(vlmax(8, 2), 8, 2);
              idx_load(24, 8, 16, vlmax(8, 2));
              for (int i = 0; i < 8; i++) gather16(i % 2 ? 12 : 16, 4, 24);
            end
            default: begin
              p.vset(vlmax(64, 3), 64, 3);
              idx_load(24, 8, 64, vlmax(64, 3));
              for (int i = 0; i < 8; i++) p.vv(F6Rgather, i % 2 ? 0 : 16, 8, 24);
            end
          endcase
          p.abort_after(at[r]);
          save(16, 8);
          save(0, 8);
          p.vset(vlmax(8, 0), 8, 0);
          p.vv(F6Xor, 0, 24, 25);
        end
      end
      // vl 0 and vstart at or past vl between dependent mask and permute instructions
      "qrev_empty": begin
        for (int k = 0; k < 4; k++) begin
          p.vset(vlmax(32, 1), 32, 1);
          p.vi(F6Slideup, 16, 8, 1 + k);
          p.mvv(F6Mand, 5, 6, 7);
          p.vset(0, 32, 1);
          p.vi(F6Slideup, 16, 8, 3);
          p.mvv(F6Compress, 20, 8, 5);
          p.mvv(F6Redsum, 3, 8, 4);
          munary(UnIota, 24, 5);
          p.vv(F6Rgather, 20, 8, 12);
          p.mvv(F6Mand, 5, 6, 7);
          cpop(5);
          first(5);
          vid(24);
          p.vv(F6Wredsum, 4, 8, 3);
          p.vset(vlmax(32, 1), 32, 1);
          p.vi(F6Slidedown, 18, 16, 2);
          cpop(5);
          // vstart at and past vl
          p.vset(10 + k, 32, 1);
          p.csrw(CsrVstart, 12 + k);
          p.vi(F6Slideup, 16, 8, 1);
          p.csrw(CsrVstart, 10 + k);
          p.vv(F6Rgather, 20, 8, 12);
          p.csrw(CsrVstart, 20);
          p.mvv(F6Mxor, 5, 6, 7);
          p.csrw(CsrVstart, 31);
          p.mvx(F6Slide1down, 18, 16, rand64());
          p.csrw(CsrVstart, 15);
          vid(24);
          p.csrw(CsrVstart, 5);
          p.vi(F6Slideup, 16, 8, 1);
          // nonzero vstart on a vstart-zero instruction is illegal
          if (k == 1) begin
            p.csrw(CsrVstart, 3);
            p.mvv(F6Compress, 20, 8, 5);
          end
          p.vv(F6Add, 28, 16, 20);
          cpop(5);
          save(16, 2);
          save(18, 2);
          save(20, 2);
          save(24, 2);
          save(28, 2);
          save(3, 1);
          save(4, 1);
          save(5, 1);
        end
      end
      // SEW, LMUL and vl change between chained mask and permute instructions
      "qrev_vset": begin
        for (int k = 0; k < 4; k++) begin
          p.vset(vlmax(8, 1) - k, 8, 1);
          p.vi(F6Slideup, 16, 8, 3 + k);
          p.vset(vlmax(32, 1), 32, 1);
          p.vi(F6Slidedown, 18, 16, 1);
          p.vset(vlmax(16, 2), 16, 2);
          vid(12);
          p.vx(F6Rsub, 12, 12, 127 - k);
          p.vv(F6Rgather, 20, 16, 12);
          p.vset(vlmax(64, 3), 64, 3);
          p.mvv(F6Redsum, 3, 16, 4);
          p.vset(37 + k, 8, 0);
          p.vx(F6Msltu, 5, 16, 64'h80);
          p.mvv(F6Mand, 6, 5, 7);
          p.vset(vlmax(64, 1), 64, 1);
          p.mvv(F6Compress, 24, 18, 6);
          p.vset(vlmax(16, 2), 16, 2);
          munary(UnIota, 8, 6);
          p.vset(vlmax(32, 0), 32, 0);
          mv_xs(9);
          p.mvv(F6Redmax, 4, 8, 3);
          p.vset(vlmax(8, 2), 8, 2);
          p.vv(F6Add, 28, 24, 8);
          cpop(6);
          save(16, 8);
          save(24, 8);
          save(8, 4);
          save(3, 1);
          save(4, 1);
          save(6, 1);
        end
      end
      // Mask and permute results read and overwritten by every other unit, under interrupts
      "qrev_units": begin
        env.abort_pct_x1000 = 5;
        for (int k = 0; k < 6; k++) begin
          mixed(48);
          save(5, 1);
          save(10, 1);
          save(15, 1);
          save(17, 1);
          save(20, 1);
          save(27, 1);
          save(30, 1);
        end
      end
      // Dependent one-EG mask and slide chains that fill the commit window, interrupted
      "qrev_budget": begin
        for (int k = 0; k < 16; k++) begin
          int r[3] = '{5, 10, 15};
          if (k % 2 == 0) begin
            p.vset(255, 8, 2);
            for (int i = 0; i < 16; i++)
            p.mvv(F6Mandn + 6'((i + k) % 8), r[i%3], r[(i+2)%3], r[(i+1)%3]);
          end else begin
            p.vset(8, 32, 0);
            for (int i = 0; i < 16; i++) begin
              if (i % 2 == 0) p.mvv(F6Mxor, r[i%3], r[(i+2)%3], r[(i+1)%3]);
              else p.vi(F6Slideup, r[i%3], r[(i+2)%3], 1);
            end
          end
          p.abort_after(k);
          save(5, 1);
          save(10, 1);
          save(15, 1);
        end
      end
      // A mask or permute write, late behind a load, meets a stream of multiplier and ALU
      // writes on its banks, and other units read it at once
      "qrev_starve": begin
        env.abort_pct_x1000 = 3;
        for (int k = 0; k < 8; k++) begin
          p.vset(vlmax(32, 0), 32, 0);
          p.ld(32, 3, DataBase + 64 * k);
          case (k % 4)
            0: p.mvv(F6Mand, 17, 3, 4);
            1: p.vi(F6Slidedown, 17, 3, 1 + k);
            2: munary(UnIota, 17, 3);
            default: p.mvx(F6Slide1up, 17, 3, rand64());
          endcase
          for (int i = 0; i < 8; i++) begin
            p.mvv(F6Mul, (i % 2) ? 15 : 10, 1, 2);
            p.vv(F6Add, (i % 2) ? 20 : 27, 8, 9);
            p.vv(F6Sub, (i % 2) ? 30 : 5, 6, 7);
          end
          p.mvv(F6Mul, 27, 17, 17);
          p.vv(F6Add, 20, 17, 10);
          p.mvv(F6Mxor, 5, 17, 6);
          p.vi(F6Slideup, 30, 17, 1);
          p.st(32, 17, StoreBase + 64 * k);
          save(17, 1);
          save(27, 1);
          save(20, 1);
          save(5, 1);
          save(30, 1);
        end
      end
      // Younger mask and permute writers of a register that an older store, permute or
      // reduction has not read yet, and of a register that an older load has not written yet
      "qrev_late": begin
        for (int k = 0; k < 8; k++) begin
          longint unsigned a = DataBase + 256 * k;
          p.vset(vlmax(8, 0), 8, 0);
          // the store waits for the overlapping older load before it reads v5
          p.ld(8, 6, a);
          p.st(8, 5, a + 8 * (k % 2));
          case (k % 4)
            0: vid(5);
            1: p.mvx(F6Wxunary0, 5, 0, rand64());
            2: p.mvv(F6Mand, 5, 1, 2);
            default: p.mvx(F6Slide1up, 5, 2, rand64());
          endcase
          p.ld(8, 7, a + 64);
          if (k % 2 == 0) vid(7);
          else p.vi(F6Slidedown, 7, 1, 3);
          p.ld(8, 9, a + 128);
          p.mvv(F6Mxor, 11, 9, 1);
          p.vi(F6Slideup, 12, 9, 2);
          cpop(9);
          // older ALU and multiplier reads hold the bank of v5 ahead of the permute read
          for (int i = 0; i < 6; i++) begin
            p.vv(F6Add, 1 + i % 3, 10, 15);
            p.mvv(F6Mul, 4, 20, 27);
          end
          case (k % 4)
            0: p.vi(F6Slidedown, 3, 5, 1);
            1: p.vv(F6Rgather, 3, 5, 6);
            2: p.mvv(F6Compress, 3, 5, 7);
            default: p.mvv(F6Redsum, 3, 5, 4);
          endcase
          if (k < 4) vid(5);
          else p.mvx(F6Wxunary0, 5, 0, rand64());
          save(3, 1);
          save(5, 1);
          save(6, 1);
          save(7, 1);
          save(11, 1);
          save(12, 1);
        end
      end
      // Gathers behind committed loads and FMAs, interrupted while both run
      "qrev_intr_mix": begin
        init_fp(DataBase + 4096 * 8, 128);
        p.vset(vlmax(32, 2), 32, 2);
        p.ld(32, 20, DataBase + 4096 * 8 + 256);
        for (int r = 0; r < 10; r++) begin
          p.vset(vlmax(32, 2), 32, 2);
          p.ld(32, 16, DataBase + 4096 * 8 + 64 * (r % 2));
          p.fvf(F6Fmacc, 20, 16, f32(2.0));
          p.fvf(F6Fmacc, 20, 16, f32(0.5));
          p.vset(vlmax(8, 2), 8, 2);
          p.vv(F6Rgather, 12, 4, 8);
          p.vv(F6Rgather, 24, 4, 8);
          p.abort_after(5 + 6 * r);
          save(12, 4);
          save(20, 4);
          save(24, 4);
        end
      end
      // An interrupt while vcpop and vfirst of an ALU mask wait in mask contexts behind an
      // uncommitted multiply, swept over the cycles after the last issue
      "qrev_abort_ctx": begin
        for (int k = 0; k < 32; k++) begin
          p.vset(24, 16, 0, 0, 1);
          p.st(16, 27, StoreBase + 64 * k);
          p.ld(16, 30, DataBase + 64 * k);
          p.mvv(F6Mul, 17, 20, 30);
          p.mvv(F6Compress, 10, 30, 3);
          p.vi(F6Slidedown, 27, 5, 3, 0);
          p.mvx(F6Slide1down, 10, 5, rand64());
          p.mvv(F6Mul, 20, 20, 20);
          p.vv(F6Sub, 15, 27, 20);
          p.vx(F6Msltu, 3, 20, rand64());
          p.vi(F6Slidedown, 10, 30, 5);
          cpop(3, 0);
          mv_xs(15);
          first(3);
          p.vv(F6Add, 5, 27, 17);
          p.vv(F6Add, 17, 10, 27);
          p.abort_after(k % 16);
          p.mvv(F6Mnand, 1, 3, 1);
          p.vx(F6Rgather, 20, 5, 7);
          cpop(2);
          save(3, 1);
          save(10, 1);
          save(17, 1);
          save(20, 1);
          if (k == 16) p.vv(F6Mseq, 0, 10, 10);
        end
      end
      // Slides and mask logic whose window or old destination is written late by an older unit
      "qrev_readpat": begin
        for (int k = 0; k < 8; k++) begin
          int vl = (k % 4 < 2) ? 8 + k % 2 : 16 + k % 2;
          // slide down in place at LMUL 2 with one or two EGs of vl
          p.vset(vl, 32, 1);
          p.vi(F6Slidedown, 16, 16, 1 + k);
          p.mvx(F6Slide1down, 18, 18, rand64());
          save(16, 2);
          save(18, 2);
          // the upper EG of the window comes late from a divide and an add
          p.vset(vlmax(32, 1), 32, 1);
          p.mvv(F6Divu, 10, 20, 22);
          p.vv(F6Add, 8, 10, 12);
          p.vset(vl, 32, 1);
          p.mvx(F6Slide1down, 14, 8, rand64());
          p.vi(F6Slidedown, 24, 8, k % 3);
          save(14, 2);
          save(24, 2);
          // mask logic that keeps bits of a late old destination
          p.vset(vlmax(8, 0), 8, 0);
          p.mvv(F6Divu, 5, 20, 22);
          p.vset(37 + 2 * k, 8, 2);
          if (k % 2 == 1) p.csrw(CsrVstart, 3 + k);
          p.mvv(F6Mand + 6'(k % 4), 5, 6, 7);
          p.vx(F6Mseq, 3, 8, 64'h5);
          p.mvv(F6Mxor, 3, 3, 5);
          save(5, 1);
          save(3, 1);
        end
      end
      // Mask and permute instructions in flight when the unit is reset, then a new stream
      "qrev_reset": ;
      default: env.log.error({"qrev: unknown case ", name});
    endcase
    if (name != "qrev_reset") env.add_final(p);
  endfunction

  // Mask and permute work behind a long division, for the resets
  function void reset_stream(bv_prog q);
    bv_prog keep = p;
    p = q;
    p.vset(vlmax(64, 3), 64, 3);
    p.mvv(F6Divu, 16, 8, 24);
    p.vset(200, 8, 2);
    for (int i = 0; i < 6; i++) begin
      p.mvv(F6Mand + 6'(i % 4), 1 + i % 6, 24 + i % 4, 28 + i % 4);
      cpop(1 + i % 6);
    end
    p.vset(32, 8, 0);
    for (int i = 0; i < 6; i++) p.vi(F6Slidedown, 1 + i % 6, 9 + i % 6, 1 + i % 5);
    p.vset(vlmax(8, 3), 8, 3);
    p.vv(F6Rgather, 16, 8, 24);
    munary(UnIota, 0, 8);
    p = keep;
  endfunction

  virtual task body();
    if (name != "qrev_reset") begin
      super.body();
      return;
    end
    // Each stream runs on whatever the previous reset left in the registers, because a second
    // run of the environment would replay the last cycle's handshakes. After the first and last
    // resets the core offers in the first cycle issue_ready_o may be high, after the second one
    // from the cycle after the first edge.
    for (int r = 0; r < 3; r++) begin
      bv_prog stream_prog = new();
      int stop = 10 + 45 * r;
      reset_stream(stream_prog);
      env.load(stream_prog);
      env.stop_at_cycle = env.cycle + stop;
      env.run();
      env.log.check(env.inflight.size() != 0, $sformatf(
                    "qrev_reset: no instruction in flight %0d cycles into the stream", stop));
      env.log.note($sformatf("reset %0d cycles into the stream, %0d instructions in flight", stop,
                             env.inflight.size()));
      env.stop_at_cycle = -1;
      offer_edge = r == 1 ? 2 : ReleaseEdges + 1;
      reset_dut(6);
      env.sync_mem();
    end
    // the same work, now run to the end
    env.add_reg_init(p);
    reset_stream(p);
    save(16, 8);
    save(0, 8);
    for (int i = 1; i < 8; i++) save(5'(i), 1);
    env.add_final(p);
    env.load(p);
    env.run();
  endtask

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
      "qrev_full": begin
        env.log.check(env.exceptions >= 3, $sformatf(
                      "qrev_full: expected at least 3 page faults taken, seen %0d", env.exceptions));
        env.log.check(env.aborts == 6, $sformatf(
                      "qrev_full: expected 6 aborts, seen %0d", env.aborts));
      end
      "qrev_intr": begin
        env.log.check(env.interrupted >= 6, $sformatf(
                      "qrev_intr: expected an interrupted gather for most of 9 aborts, seen %0d",
                      env.interrupted));
      end
      "qrev_intr_mix": begin
        env.log.check(env.aborts == 10, $sformatf(
                      "qrev_intr_mix: expected 10 aborts, seen %0d", env.aborts));
      end
      "qrev_budget": begin
        env.log.check(env.aborts == 16, $sformatf(
                      "qrev_budget: expected 16 aborts, seen %0d", env.aborts));
      end
      default: ;
    endcase
  endfunction
endclass
