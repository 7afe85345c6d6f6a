// Chained reads served from the register file's write-through, and writes that meet in one bank

class bv_test_rf extends bv_tb_test;
  localparam longint unsigned RfData = 64'h7400_0000;
  localparam longint unsigned RfFpData = 64'h7600_0000;
  localparam longint unsigned RfRes = 64'h7800_0000;
  localparam longint unsigned RfMask = 64'h7a00_0000;

  // A load writes the EG of a beat three cycles after its R handshake (beat register with the
  // slot request, registered announce, write), and a store sends the W beat of an EG two cycles
  // after it read it (realignment, then the beat). Between them every hop is the consumer's own
  // read-to-write latency, from the commit charges of the architecture.
  localparam int LoadWrite = 3;
  localparam int StoreTail = 2;
  localparam int HopAlu = 2;
  localparam int HopMul = 4;
  localparam int HopFma = 6;
  localparam int HopXlane = 4;
  localparam int KernelALimit = 12;

  typedef struct {
    string  label;
    int     bound;            // cycles from the last R handshake to the last WLAST, or -1
    int     ref_case;         // the same chain without the producer under test, or -1
    int     hop;              // the producer's own hop, which the chain adds to its reference
    longint start;
    longint r_cycles[$];
    longint wlast_cycles[$];
  } bv_rf_case_t;

  bv_rf_case_t cases[$];
  int cur = -1;
  longint seen_mark = -1;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function int open_case(string label, int bound = -1, int ref_case = -1, int hop = 0);
    bv_rf_case_t c;
    c.label = label;
    c.bound = bound;
    c.ref_case = ref_case;
    c.hop = hop;
    c.start = -1;
    cases.push_back(c);
    p.mark(label);
    return cases.size() - 1;
  endfunction

  // Closes the last case, so the final register dump does not count in it
  function void end_cases();
    p.mark("end of the cases");
    env.add_final(p);
  endfunction

  function longint unsigned data_at(int slot);
    return RfData + 4096 * slot;
  endfunction

  function longint unsigned res_at();
    return RfRes + 1024 * cases.size();
  endfunction

  // Small whole numbers as binary32, so every product and sum of the FMA cases is exact
  function void init_fp(longint unsigned va, int n);
    longint unsigned w[];
    w = new[n];
    foreach (w[i]) w[i] = {32'd0, bv_ref_model::real_bits32(real'($urandom_range(1, 64)))};
    env.init_words(va, 4, w);
  endfunction

  // The whole burst of a load answers this many cycles later
  function void delay_burst(longint unsigned va, int cycles);
    if (cycles > 0) env.axi.rd_delay[env.pages.pa(va)&~64'(env.dbytes-1)] = cycles;
  endfunction

  // Hops behind an LSU load: vadd.vv or vadd.vx v8 reads the load's v0 and a store takes v8. A
  // store that follows a load in the LSU may start reading only when the load's write-back is
  // over, which the specification does not bound, so the chains here stay within two EGs, where
  // the store keeps up. Kernel A covers the longer ones.
  function void hop_lsu();
    int shapes[6][2] = '{'{8, 1}, '{8, 2}, '{16, 2}, '{32, 1}, '{32, 2}, '{64, 2}};
    env.add_reg_init(p);
    foreach (shapes[s])
    for (int vx = 0; vx < 2; vx++) begin
      int sew = shapes[s][0];
      int egs = shapes[s][1];
      longint unsigned va = data_at(cases.size());
      env.init_random(va, 1024);
      p.vset(egs * 256 / sew, sew, 0);
      void'(open_case(
          $sformatf(
              "vle%0d.v v0 of %0d EGs, %s behind it, vse%0d.v v8",
              sew,
              egs,
              vx ? "vadd.vx v8,v0,a2" : "vadd.vv v8,v0,v16",
              sew
          ),
          LoadWrite + HopAlu + StoreTail
      ));
      p.ld(sew, 0, va);
      if (vx) p.vx(F6Add, 8, 0, rand64());
      else p.vv(F6Add, 8, 0, 16);
      p.st(sew, 8, res_at());
      p.check(cases[$].label);
    end
    end_cases();
  endfunction

  // Hops behind the FMA and the multiplier. The load writes v0, the producer v20 (its other
  // source is v4), and vadd.vv v8,v20,v16 feeds the store, and no two writes of a chain meet in a
  // bank. vfmacc.vv also reads v20 EG k, from the bank that v0 EG k is written to, which costs
  // nothing only when the chained read of v0 takes the write-through and no bank port.
  function void hop_fma();
    longint unsigned two = {32'hffff_ffff, bv_ref_model::real_bits32(2.0)};
    env.add_reg_init(p);
    init_fp(RfFpData, 512);
    for (int egs = 1; egs <= 2; egs++) begin
      int vl = 8 * egs;
      int l2 = 0;
      int base;
      string shape = egs == 1 ? "e32, one EG" : "e32, two EGs";
      string tail = "vadd.vv v8,v20,v16 and vse32.v v8 behind it";
      longint unsigned va = data_at(cases.size());
      init_fp(va, 64);
      p.vset(-1, 32, 2);
      p.ld(32, 4, RfFpData + 1024);
      p.vset(vl, 32, l2);

      base = open_case(
          $sformatf(
              "vle32.v v0 (%s), vadd.vv v8,v0,v16 and vse32.v v8 behind it", shape
          ),
          LoadWrite + HopAlu + StoreTail
      );
      p.ld(32, 0, va);
      p.vv(F6Add, 8, 0, 16);
      p.st(32, 8, res_at());
      p.check(cases[$].label);

      void'(open_case(
          $sformatf(
              "vle32.v v0 (%s), vfmul.vf v20,v0,2.0, %s", shape, tail
          ),
          LoadWrite + HopFma + HopAlu + StoreTail,
          base,
          HopFma
      ));
      p.ld(32, 0, va);
      p.fvf(F6Fmul, 20, 0, two);
      p.vv(F6Add, 8, 20, 16);
      p.st(32, 8, res_at());
      p.check(cases[$].label);

      void'(open_case(
          $sformatf(
              "vle32.v v0 (%s), vfmul.vv v20,v0,v4, %s", shape, tail
          ),
          LoadWrite + HopFma + HopAlu + StoreTail,
          base,
          HopFma
      ));
      p.ld(32, 0, va);
      p.fvv(F6Fmul, 20, 0, 4);
      p.vv(F6Add, 8, 20, 16);
      p.st(32, 8, res_at());
      p.check(cases[$].label);

      // the accumulator starts from small whole numbers again
      p.vset(-1, 32, 2);
      p.ld(32, 20, RfFpData + 1536);
      p.vset(vl, 32, l2);
      void'(open_case(
          $sformatf(
              "vle32.v v0 (%s), vfmacc.vv v20,v0,v4, %s", shape, tail
          ),
          LoadWrite + HopFma + HopAlu + StoreTail,
          base,
          HopFma
      ));
      p.ld(32, 0, va);
      p.fvv(F6Fmacc, 20, 0, 4);
      p.vv(F6Add, 8, 20, 16);
      p.st(32, 8, res_at());
      p.check(cases[$].label);

      void'(open_case(
          $sformatf(
              "vle32.v v0 (%s), vmul.vv v20,v0,v4, %s", shape, tail
          ),
          LoadWrite + HopMul + HopAlu + StoreTail,
          base,
          HopMul
      ));
      p.ld(32, 0, va);
      p.mvv(F6Mul, 20, 0, 4);
      p.vv(F6Add, 8, 20, 16);
      p.st(32, 8, res_at());
      p.check(cases[$].label);
    end
    end_cases();
  endfunction

  // Hops behind the mask unit: vle8.v v1, a mask instruction writes v8 from it, and vadd.vv
  // v24,v8,v16 reads the mask EGs as SEW 8 data. 256 mask bits fill one EG.
  function void hop_mask();
    env.add_reg_init(p);
    for (int egs = 1; egs <= 2; egs++) begin
      int bytes = 32 * egs;
      int base;
      longint unsigned va = data_at(cases.size());
      string ops[3] = '{"vmand.mm v8,v1,v2", "vmxor.mm v8,v1,v2", "vmsbf.m v8,v1"};
      env.init_random(va, 1024);
      p.vset(bytes, 8, 0);
      base = open_case(
          $sformatf(
              "vle8.v v1 of %0d bytes, vadd.vv v24,v1,v16 and vse8.v v24 behind it", bytes
          ),
          LoadWrite + HopAlu + StoreTail
      );
      p.ld(8, 1, va);
      p.vv(F6Add, 24, 1, 16);
      p.st(8, 24, res_at());
      p.check(cases[$].label);
      foreach (ops[k]) begin
        p.vset(bytes, 8, 0);
        void'(open_case(
            $sformatf(
                "vle8.v v1 of %0d bytes, %s on %0d bits, vadd.vv v24,v8,v16 and vse8.v v24 behind it",
                bytes,
                ops[k],
                8 * bytes
            ),
            LoadWrite + HopXlane + HopAlu + StoreTail,
            base,
            HopXlane
        ));
        p.ld(8, 1, va);
        p.vset(8 * bytes, 8, egs + 1);
        case (k)
          0: p.mvv(F6Mand, 8, 1, 2);
          1: p.mvv(F6Mxor, 8, 1, 2);
          default: p.mvv(F6Munary0, 8, 1, UnMsbf);
        endcase
        p.vset(bytes, 8, 0);
        p.vv(F6Add, 24, 8, 16);
        p.st(8, 24, res_at());
        p.check(cases[$].label);
      end
    end
    end_cases();
  endfunction

  // Hops behind one-EG slides. A slide publishes its destination when it finishes, so only a
  // one-EG slide has every write chained at once.
  function void hop_perm();
    env.add_reg_init(p);
    for (int sew = 8; sew <= 32; sew += 24) begin
      int vl = 256 / sew;
      int base;
      longint unsigned va = data_at(cases.size());
      string ops[5] = '{
          "vslidedown.vi v8,v1,3",
          "vslidedown.vx v8,v1,a2 (5)",
          "vslide1down.vx v8,v1,a2",
          "vslide1up.vx v8,v1,a2",
          "vslideup.vx v8,v1,a2 (0)"
      };
      env.init_random(va, 1024);
      p.vset(vl, sew, 0);
      base = open_case(
          $sformatf(
              "vle%0d.v v1 of one EG, vadd.vv v24,v1,v16 and vse%0d.v v24 behind it", sew, sew
          ),
          LoadWrite + HopAlu + StoreTail
      );
      p.ld(sew, 1, va);
      p.vv(F6Add, 24, 1, 16);
      p.st(sew, 24, res_at());
      p.check(cases[$].label);
      foreach (ops[k]) begin
        void'(open_case(
            $sformatf(
                "vle%0d.v v1 of one EG, %s, vadd.vv v24,v8,v16 and vse%0d.v v24 behind it",
                sew,
                ops[k],
                sew
            ),
            LoadWrite + HopXlane + HopAlu + StoreTail,
            base,
            HopXlane
        ));
        p.ld(sew, 1, va);
        case (k)
          0: p.vi(F6Slidedown, 8, 1, 3);
          1: p.vx(F6Slidedown, 8, 1, 5);
          2: p.mvx(F6Slide1down, 8, 1, rand64());
          3: p.mvx(F6Slide1up, 8, 1, rand64());
          default: p.vx(F6Slideup, 8, 1, 0);
        endcase
        p.vv(F6Add, 24, 8, 16);
        p.st(sew, 24, res_at());
        p.check(cases[$].label);
      end
    end
    end_cases();
  endfunction

  // Kernel A with groups whose EGs meet in one bank: the load's EG j + d and the multiplier's
  // EG j share a bank for every j at d = 4 and 6, and for the load's last EGs at d = 3 and 5,
  // so the load's last writes meet the multiplier's reserved writes whatever the hop turns out
  function void ra1();
    int sets[8][4] = '{
        '{0, 8, 4, 16},
        '{4, 12, 20, 28},
        '{16, 24, 8, 0},
        '{28, 20, 0, 12},
        '{0, 12, 4, 16},
        '{8, 16, 20, 24},
        '{28, 8, 0, 16},
        '{24, 0, 8, 16}
    };
    int offset[8] = '{4, 4, 4, 4, 6, 6, 5, 3};
    env.add_reg_init(p);
    foreach (sets[s]) begin
      int vload = sets[s][0];
      int vmul = sets[s][1];
      int vsrc = sets[s][2];
      int vacc = sets[s][3];
      longint unsigned va = data_at(s);
      env.init_random(va, 2048);
      p.vset(64, 32, 2);
      p.ld(32, vsrc, va + 1024);
      p.ld(32, vacc, va + 1536);
      void'(open_case(
          $sformatf(
              "vle32.v v%0d; vmul.vv v%0d,v%0d,v%0d; vadd.vv v%0d,v%0d,v%0d; vse32.v v%0d at e32 m4 vl 64 (load EG j+%0d and product EG j in one bank)",
              vload,
              vmul,
              vload,
              vsrc,
              vacc,
              vacc,
              vmul,
              vacc,
              offset[s]
          ),
          KernelALimit
      ));
      p.ld(32, vload, va);
      p.mvv(F6Mul, vmul, vload, vsrc);
      p.vv(F6Add, vacc, vacc, vmul);
      p.st(32, vacc, res_at());
      p.check(cases[$].label);
    end
    end_cases();
  endfunction

  // Masked (mask-undisturbed) writes of two units in one bank and one cycle, read at once by a
  // chained store and by an instruction that uses v0. The ALU or multiplier result v8 is chained
  // on the load of v12, and the masked load of v22 (v22 and v8 share banks 1 and 0) is moved
  // against it from three cycles ahead to six behind, so one of the two parks in some rounds.
  // The third kind writes v0 itself: an unmasked vadd.vv v8 whose last EG is cut by vl meets
  // a vle8.v v0 cut by vl in bank 0, and masked instructions then use the new v0 bits.
  function void ra2();
    env.add_reg_init(p);
    env.init_random(RfData, 64 * 1024);
    for (int kind = 0; kind < 3; kind++)
    for (int offset = -3; offset <= 6; offset++) begin
      longint unsigned va_a = data_at(cases.size()) + 512 * kind;
      longint unsigned va_b = va_a + 2048;
      string what[3] = '{
          "masked vadd.vv v8,v12,v16 and masked vle32.v v22",
          "masked vmul.vv v8,v12,v16 and masked vle32.v v22",
          "vadd.vv v8,v12,v16 (vl 12) and vle8.v v0 (vl 20)"
      };
      delay_burst(va_a, offset < 0 ? -offset : 0);
      delay_burst(va_b, offset > 0 ? offset : 0);
      p.vset(16, 32, 0);
      void'(open_case($sformatf("%s, second burst moved by %0d cycles", what[kind], offset)));
      if (kind < 2) begin
        p.ld(32, 12, va_a);
        if (kind == 0) p.vv(F6Add, 8, 12, 16, 0);
        else p.mvv(F6Mul, 8, 12, 16, 0);
        p.ld(32, 22, va_b, 0);
        p.st(32, 8, res_at());
        p.st(32, 22, res_at() + 256);
        p.vv(F6Or, 20, 8, 24, 0);
        p.vv(F6Xor, 21, 22, 24, 0);
        save(20, 1);
        save(21, 1);
      end else begin
        p.vset(12, 32, 0);
        p.ld(32, 12, va_a);
        p.vv(F6Add, 8, 12, 16);
        p.vset(20, 8, 0);
        p.ld(8, 0, va_b);
        p.vset(12, 32, 0);
        p.st(32, 8, res_at());
        p.vv(F6Or, 20, 8, 24, 0);
        p.vset(64, 8, 0);
        p.st(8, 0, res_at() + 256);
        // every bit of v0 EG 0, the bytes written and the bytes kept, as mask
        p.vset(256, 8, 2);
        p.vv(F6Xor, 16, 24, 28, 0);
        save(20, 1);
        save(16, 4);
      end
      p.check(cases[$].label);
    end
    end_cases();
  endfunction

  // Two writers of one EG back to back behind a reserved write in its bank. vfmacc.vv v20
  // (chained on the load of v4) reserves the port of bank b in cycle W, the masked vadd.vv v8
  // writes the same bank in W and parks, and then vle32.v v8 or an unmasked vxor.vv v8 writes
  // that EG again as soon as the vadd's announce lets it. The load of v12 that the vadd chains on
  // is moved against the FMA's load, so that each EG of v20 meets the vadd's write in turn.
  function void ra3();
    env.add_reg_init(p);
    env.init_random(RfData, 64 * 1024);
    init_fp(RfFpData, 512);
    p.vset(-1, 32, 2);
    p.ld(32, 20, RfFpData);
    p.ld(32, 28, RfFpData + 256);
    env.init_random(RfMask, 64);
    p.vset(64, 8, 0);
    p.ld(8, 0, RfMask);
    for (int kind = 0; kind < 2; kind++)
    for (int offset = -4; offset <= 4; offset++) begin
      longint unsigned va_f = RfFpData + 2048 + 256 * cases.size();
      longint unsigned va_a = data_at(cases.size());
      longint unsigned va_b = va_a + 2048;
      init_fp(va_f, 64);
      delay_burst(va_f, offset < 0 ? -offset : 0);
      delay_burst(va_a, offset > 0 ? offset : 0);
      void'(open_case(
          $sformatf(
              "vfmacc.vv v20,v4,v28 at e32 m4 beside masked vadd.vv v8,v12,v16 and then %s, the vadd's load moved by %0d cycles",
              kind == 0 ? "vle32.v v8" : "vxor.vv v8,v12,v24",
              offset)
      ));
      p.vset(64, 32, 2);
      p.ld(32, 4, va_f);
      p.fvv(F6Fmacc, 20, 4, 28);
      p.vset(16, 32, 0);
      p.ld(32, 12, va_a);
      p.vv(F6Add, 8, 12, 16, 0);
      if (kind == 0) p.ld(32, 8, va_b);
      else p.vv(F6Xor, 8, 12, 24);
      p.st(32, 8, res_at());
      p.vv(F6Add, 9, 8, 16);
      save(9, 1);
      save(20, 4);
      p.check(cases[$].label);
    end
    end_cases();
  endfunction

  virtual function void build();
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    case (name)
      "rf_hop_lsu": hop_lsu();
      "rf_hop_fma": hop_fma();
      "rf_hop_mask": hop_mask();
      "rf_hop_perm": hop_perm();
      "rf_ra1": ra1();
      "rf_ra2": ra2();
      "rf_ra3": ra3();
      default: env.log.error({"unknown test ", name});
    endcase
  endfunction

  virtual task body();
    env.load(p);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Port events of the open case, sampled after the drive of the cycle
  task watch();
    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) continue;
      if (env.mark_cycle != seen_mark && env.mark_cycle != 0) begin
        seen_mark = env.mark_cycle;
        cur++;
        if (cur < cases.size()) cases[cur].start = env.cycle;
      end
      if (cur < 0 || cur >= cases.size()) continue;
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready) cases[cur].r_cycles.push_back(env.cycle);
      if (vif.axi_req.w_valid && vif.axi_rsp.w_ready && vif.axi_req.w.last)
        cases[cur].wlast_cycles.push_back(env.cycle);
    end
  endtask

  // Cycles from the case's last R handshake to the WLAST handshake of its store
  function int figure(int i);
    longint t_r = -1;
    if (cases[i].wlast_cycles.size() == 0) return -1;
    foreach (cases[i].r_cycles[k])
    if (cases[i].r_cycles[k] <= cases[i].wlast_cycles[$]) t_r = cases[i].r_cycles[k];
    if (t_r < 0) return -1;
    return int'(cases[i].wlast_cycles[$] - t_r);
  endfunction

  virtual function void check_end();
    int worst = -1;
    int worst_over = -99;
    foreach (cases[i]) begin
      int n;
      env.log.check(cases[i].start >= 0, $sformatf("%s: the case never started", cases[i].label));
      if (cases[i].bound < 0) continue;
      n = figure(i);
      if (n < 0) begin
        env.log.error($sformatf("%s: no R handshake or store WLAST seen in the case", cases[i].label
                      ));
        continue;
      end
      if (n > worst) worst = n;
      if (n - cases[i].bound > worst_over) worst_over = n - cases[i].bound;
      measured.push_back($sformatf(
                         "%s: %0d cycles from the last R handshake to WLAST (limit %0d)",
                         cases[i].label,
                         n,
                         cases[i].bound
                         ));
      env.log.check(n <= cases[i].bound, $sformatf(
                    "%s: expected at most %0d cycles from the last R handshake to WLAST, seen %0d",
                    cases[i].label,
                    cases[i].bound,
                    n
                    ));

      // the producer under test adds its own hop to the chain without it, and nothing more
      if (cases[i].ref_case >= 0) begin
        int r = figure(cases[i].ref_case);
        if (r < 0) continue;
        measured.push_back($sformatf(
                           "%s: %0d cycles added to its reference chain (limit %0d)",
                           cases[i].label,
                           n - r,
                           cases[i].hop
                           ));
        env.log.check(n - r <= cases[i].hop, $sformatf(
                      "%s: expected the producer to add at most its hop of %0d cycles to the chain without it, seen %0d (%0d against %0d)",
                      cases[i].label,
                      cases[i].hop,
                      n - r,
                      n,
                      r
                      ));
      end
    end
    if (worst >= 0)
      measured.push_back(
          $sformatf("%s: worst case %0d cycles, %0d against its limit", name, worst, worst_over));
  endfunction
endclass
