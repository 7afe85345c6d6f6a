// Forwarded ALU and multiplier writes and the ALU on the bank write buffer

class bv_test_karev extends bv_test_dr;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  // Multiplier into ALU into ALU, the Kernel A chain without the memory ends
  function void chain(int sew, int l2, int vl);
    p.vset(vl, sew, l2);
    p.mvv(F6Mul, 8, 0, 16);
    p.vv(F6Add, 16, 16, 8);
    p.vv(F6Xor, 24, 16, 8);
  endfunction

  // A partial producer is followed by two chained readers of its destination
  function void readers(int vd, int wide);
    p.vv(F6Add, 24, vd, vd);
    p.mvv(F6Mul, 28, 24, vd);
    save(24, wide);
    save(28, wide);
  endfunction

  virtual function void build();
    env.init_random(DataBase, 32 * 4096);
    env.use_shadow = 1;
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    env.add_reg_init(p);
    case (name)
      // Aborts swept over the announce cycles of forwarded writes, each resumed from vstart
      "karev_abort": begin
        for (int k = 0; k < 24; k++) begin
          chain(32, 3, vlmax(32, 3));
          chain(32, 3, vlmax(32, 3));
          p.abort_after(k);
          chain(64, 3, vlmax(64, 3) - 3);
          p.abort_after(k + 3);
        end
        save(8, 8);
        save(16, 8);
        save(24, 8);
      end
      // A fault on an older load withdraws the younger producers and their readers
      "karev_fault": begin
        for (int k = 0; k < 6; k++) begin
          p.vset(vlmax(32, 2), 32, 2);
          p.arm(DataBase + 4096 * (2 * k + 1), 0, 1);
          void'(p.v(bv_asm::vlse(32, 5'd4), DataBase + 4096 * (2 * k + 1) - 64 * (k + 2), 64));
          p.mvv(F6Mul, 8, 0, 4);
          p.vv(F6Add, 16, 16, 8);
          p.vv(F6Sub, 20, 16, 8);
          p.st(32, 20, ResBase + 4096 * 4 + 256 * k);
          save(20, 4);
        end
      end
      // Writes that cover part of an EG and their chained readers
      "karev_partial": begin
        // masked, mask undisturbed
        p.vset(vlmax(32, 2), 32, 2, 0, 0);
        p.vv(F6Add, 8, 12, 16, 0);
        readers(8, 4);
        p.mvv(F6Mul, 8, 12, 16, 0);
        readers(8, 4);
        // tail undisturbed with vl not a multiple of the EG
        p.vset(37, 32, 2, 0, 0);
        p.vv(F6Add, 8, 12, 16);
        readers(8, 4);
        p.vset(37, 16, 2, 1, 1);
        p.mvv(F6Mul, 8, 12, 16);
        readers(8, 4);
        // prestart
        p.vset(vlmax(32, 2), 32, 2);
        p.csrw(CsrVstart, 5);
        p.vv(F6Add, 8, 12, 16);
        readers(8, 4);
        p.csrw(CsrVstart, 11);
        p.mvv(F6Mul, 8, 12, 16);
        readers(8, 4);
        // narrowing
        p.vset(vlmax(16, 1), 16, 1);
        p.vi(F6Nsrl, 8, 16, 3);
        readers(8, 2);
        void'(p.v(bv_asm::csrwi(CsrVxrm, 5'd2)));
        p.vv(F6Nclip, 8, 16, 12);
        readers(8, 2);
        p.vset(vlmax(32, 2), 32, 2);
        p.vx(F6Nclipu, 8, 16, 7);
        readers(8, 4);
        p.csrr(CsrVxsat);
        // mask-producing compares read as data and as a mask
        p.vset(vlmax(32, 0), 32, 0);
        p.vv(F6Mslt, 2, 8, 12);
        p.vv(F6Add, 3, 2, 2);
        p.mvv(F6Mand, 1, 2, 3);
        save(1, 1);
        save(3, 1);
        p.vv(F6Msltu, 0, 8, 12);
        p.vv(F6Add, 24, 4, 12, 0);
        save(24, 1);
        // widening and extensions
        p.vset(vlmax(16, 1), 16, 1);
        p.mvv(F6Wmul, 8, 4, 6);
        p.vset(vlmax(32, 2), 32, 2);
        readers(8, 4);
        p.vset(vlmax(16, 1), 16, 1);
        p.mvv(F6Wadd, 8, 4, 6);
        p.mvv(F6WaddW, 12, 8, 6);
        p.vset(vlmax(32, 2), 32, 2);
        readers(12, 4);
        p.mvv(F6Xunary0, 8, 4, 6);
        readers(8, 4);
        p.mvv(F6Xunary0, 8, 4, 5);
        readers(8, 4);
        p.vset(vlmax(64, 2), 64, 2);
        p.mvv(F6Xunary0, 8, 4, 3);
        readers(8, 4);
        p.vset(19, 32, 1);
        p.mvv(F6Wmul, 8, 4, 6);
        p.vset(19, 64, 2);
        readers(8, 4);
      end
      // ALU, multiplier, FPU and LSU writes on one bank (v5, v10, v15, v17, v20, v27 and v30
      // all start in bank 0 at LMUL 1), under random interrupts
      "karev_bank": begin
        init_fp(DataBase + 4096 * 20, 256);
        env.abort_pct_x1000 = 6;
        for (int k = 0; k < 10; k++) begin
          p.vset(vlmax(32, 0), 32, 0);
          p.ld(32, 5, DataBase + 4096 * 20 + 64 * k);
          p.ld(32, 30, DataBase + 4096 * 20 + 64 * k + 1024);
          p.fvv(F6Fmul, 10, 5, 30);
          p.mvv(F6Mul, 15, 1, 2);
          p.vv(F6Add, 20, 3, 4);
          p.mvv(F6Mul, 17, 1, 2);
          p.vv(F6Add, 17, 3, 20);
          p.vv(F6Add, 27, 17, 15);
          p.ld(32, 20, DataBase + 64 * k);
          p.vv(F6Add, 20, 20, 27);
          p.vv(F6Xor, 5, 20, 17);
          p.st(32, 5, ResBase + 4096 * 4 + 64 * k);
          p.fvf(F6Fmacc, 10, 30, f32(2.0));
          p.vv(F6Add, 30, 10, 15);
          save(27, 1);
          save(10, 1);
        end
      end
      // v0 written by the ALU through the buffer while masked readers use the mask
      "karev_v0": begin
        env.abort_pct_x1000 = 4;
        for (int k = 0; k < 12; k++) begin
          p.vset(vlmax(8 << (k % 4), 0), 8 << (k % 4), 0, k[2], k[3]);
          p.mvv(F6Mul, 10, 1, 2);
          p.mvv(F6Mul, 15, 10, 3);
          p.vv(F6Xor, 0, 15, 4);
          p.vv(F6Add, 20, 10, 15, 0);
          p.mvv(F6Mul, 27, 20, 0, 0);
          p.vv(F6Add, 0, 27, 10);
          p.vx(F6Merge, 30, 20, 64'h5a, 0);
          save(20, 1);
          save(27, 1);
          save(30, 1);
        end
      end
      // The multiplier and the ALU write one EG back to back, read by other units
      "karev_waw": begin
        for (int k = 0; k < 8; k++) begin
          p.vset(vlmax(32, 0), 32, 0);
          for (int i = 0; i < k % 4; i++) p.vv(F6Add, 20, 3, 4);
          if (k >= 4) p.mvv(F6Mul, 15, 1, 2);
          p.mvv(F6Mul, 17, 1, 2);
          p.vv(F6Add, 17, 3, 4);
          p.mvv(F6Mul, 27, 17, 6);
          p.fvv(F6Fsgnj, 10, 17, 17);
          p.st(32, 17, ResBase + 4096 * 4 + 64 * k);
          p.vv(F6Add, 17, 17, 5);
          p.mvv(F6Mul, 17, 17, 7);
          p.vv(F6Xor, 30, 17, 9);
          save(27, 1);
          save(10, 1);
          save(30, 1);
        end
      end
      // A load meets a stream of ALU and multiplier writes on its banks, then a younger ALU
      // writes the loaded EGs, under random interrupts
      "karev_starve": begin
        env.abort_pct_x1000 = 5;
        for (int k = 0; k < 4; k++) begin
          p.vset(vlmax(32, 0), 32, 0);
          p.ld(32, 17, DataBase + 64 * k);
          for (int i = 0; i < 8; i++) begin
            p.mvv(F6Mul, (i % 2) ? 15 : 10, 1, 2);
            p.vv(F6Add, (i % 2) ? 20 : 27, 3, 4);
            p.vv(F6Sub, (i % 2) ? 30 : 5, 6, 7);
          end
          p.vv(F6Add, 17, 17, 3);
          p.mvv(F6Mul, 27, 17, 17);
          p.st(32, 17, ResBase + 4096 * 4 + 64 * k);
          p.ld(32, 20, DataBase + 1024 + 64 * k);
          p.vv(F6Xor, 20, 1, 2);
          p.vv(F6Add, 30, 20, 20);
          save(17, 1);
          save(27, 1);
          save(30, 1);
        end
      end
      // A younger ALU or multiplier overwrites a loaded EG while multiplier writes hold the bank
      "karev_load_waw": begin
        for (int k = 0; k < 8; k++) begin
          p.vset(vlmax(32, 0), 32, 0);
          p.ld(32, 17, DataBase + 128 * k);
          for (int i = 0; i < 4 + 2 * k; i++) p.mvv(F6Mul, (i % 2) ? 15 : 10, 1, 2);
          if (k % 2 == 0) p.vv(F6Add, 17, 3, 4);
          else p.mvv(F6Mul, 17, 3, 4);
          p.mvv(F6Mul, 27, 17, 17);
          p.st(32, 17, ResBase + 4096 * 4 + 64 * k);
          save(17, 1);
          save(27, 1);
        end
      end
      default: env.log.error({"karev: unknown case ", name});
    endcase
    env.add_final(p);
  endfunction

  virtual function void check_end();
  endfunction
endclass
