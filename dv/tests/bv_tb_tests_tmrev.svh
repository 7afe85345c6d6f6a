// Cases of the timing rule at the unit boundaries: read errors classified by commit, flush by
// age, interrupts over a committed mask and permute chain and over committed store streams, and
// streams of unit-stride stores

class bv_test_tmrev extends bv_tb_test;
  localparam longint unsigned ErrBase = 64'h5000_0000;
  localparam longint unsigned DumpBase = 64'h5800_0000;
  localparam longint unsigned FaultBase = 64'h5c00_0000;
  localparam longint unsigned StoreBase = 64'h6800_0000;
  // A load still waiting for its commit response this long after its failing beat was
  // reported uncommitted, whatever the LSU's report latency.
  localparam int ReportSlack = 64;

  // Port events of one case, from the mark that opens it to the next
  typedef struct {
    string           label;
    longint          start;
    bv_item          load;         // the instruction the case is about
    bv_item          syndrome;     // csrr vbuserr after the case
    longint unsigned err_pa;
    longint          err_r[$];     // R handshakes with an error response
    longint          err_ar[$];    // AR handshake of the read each of them answers
    int              irq_cycles;
    int              tlb_lat;
    int              issue_pct;
    longint          w_cycles[$];
    int              rlat;         // memory read latency from the mark on, 0 to keep it
    bit              err_once;     // the failing beat is repaired once a flushed copy saw it
    longint          issues[$];    // issue handshakes of the case's instruction
  } bv_tm_case_t;

  bv_tm_case_t cases[$];
  int cur = -1;
  longint seen_mark = -1;
  longint ar_cycle[16];

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function void open_case(string label, int tlb_lat = 2, int issue_pct = 100, int rlat = 0);
    bv_tm_case_t c;
    c.label = label;
    c.start = -1;
    c.err_pa = 0;
    c.irq_cycles = 0;
    c.tlb_lat = tlb_lat;
    c.issue_pct = issue_pct;
    c.err_once = 0;
    c.rlat = rlat;
    cases.push_back(c);
    p.mark(label);
  endfunction

  virtual task body();
    env.load(p);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Sampled after the drive of the cycle, where the environment samples
  task watch();
    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) continue;
      if (env.mark_cycle != seen_mark && env.mark_cycle != 0) begin
        seen_mark = env.mark_cycle;
        cur++;
        if (cur < cases.size()) begin
          cases[cur].start = env.cycle;
          env.tlb.lat_min = cases[cur].tlb_lat;
          env.tlb.lat_max = cases[cur].tlb_lat;
          env.issue_pct = cases[cur].issue_pct;
          if (cases[cur].rlat != 0) begin
            env.axi.r_lat_min = cases[cur].rlat;
            env.axi.r_lat_max = cases[cur].rlat;
          end
        end
      end
      if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready) ar_cycle[vif.axi_req.ar.id] = env.cycle;
      if (cur < 0 || cur >= cases.size()) continue;
      if (vif.bus_err_irq) cases[cur].irq_cycles++;
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.resp[1]) begin
        cases[cur].err_r.push_back(env.cycle);
        cases[cur].err_ar.push_back(ar_cycle[vif.axi_rsp.r.id]);
      end
      // the handler repairs the beat that failed for the flushed copy before it re-sends
      if (vif.issue_valid && vif.issue_ready && cases[cur].load != null &&
          vif.issue_req.insn == cases[cur].load.insn) begin
        cases[cur].issues.push_back(env.cycle);
        if (cases[cur].err_once && cases[cur].err_r.size() != 0)
          env.axi.rd_err.delete(cases[cur].err_pa);
      end
      if (vif.axi_req.w_valid && vif.axi_rsp.w_ready) cases[cur].w_cycles.push_back(env.cycle);
    end
  endtask

  // DR-16: SLVERR on each beat of an LMUL 8 vle32.v, with the commit moved against the error by
  // what sits in front of the load
  function void rd_err();
    bv_item it;
    env.add_reg_init(p);
    env.us_err_either = 1;
    env.expect_bus_err = 1;
    it = new(ItVec);
    it.insn = bv_asm::csrw(CsrVstart);
    it.rs1 = 0;
    it.label = "vstart 0 for the dump after the trap";
    env.after_trap.push_back(it);
    it = new(ItVec);
    it.insn = bv_asm::vsr(8, 5'd8);
    it.rs1 = DumpBase;
    it.label = "dump of v8 to v15 after the trap";
    env.after_trap.push_back(it);
    for (int front = 0; front < 9; front++)
    for (int beat = 0; beat < 16; beat++) begin
      int n = front * 16 + beat;
      int div_vl[8] = '{0, 1, 2, 4, 8, 16, 32, 64};
      longint unsigned va = ErrBase + n * 512;
      longint unsigned fva = FaultBase + n * 8192;
      env.init_random(va, 512);
      if (front == 8) begin
        env.init_random(fva - 1024, 1024);
        p.arm(fva, 0, 1);
      end
      open_case($sformatf(
                "SLVERR on beat %0d of vle32.v v8 at e32 m8 behind %s",
                beat,
                front == 0 ? "nothing" : front == 8 ?
                          "a vlse32.v that page-faults at element 13" :
                          $sformatf(
                    "vdivu.vv at e64 m8 vl %0d", div_vl[front]
                )
                ));
      cases[$].err_once = front == 8;
      cases[$].err_pa = env.pages.pa(va + 32 * beat);
      env.axi.rd_err[cases[$].err_pa] = 2'd2;
      if (front >= 1 && front <= 7) begin
        p.vset(div_vl[front], 64, 3);
        p.mvv(F6Divu, 16, 24, 16);
      end else if (front == 8) begin
        // 13 reads go out before the fault, so the trap waits for them while the younger load
        // translates and reads
        p.vset(16, 32, 0);
        void'(p.v(bv_asm::vlse(32, 5'd1), fva - 13 * 64, 64));
      end
      p.vset(128, 32, 3);
      p.ld(32, 8, va);
      cases[$].load = p.items[$];
      // a read of vbuserr waits for every older instruction to complete
      cases[$].syndrome = p.v(bv_asm::csrr(CsrVbuserr));
      p.csrw(CsrVbuserr, 0);
      save(8, 8);
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  function void check_rd_err();
    int precise = 0;
    int imprecise = 0;
    int flushed = 0;
    foreach (cases[i]) begin
      bv_tm_case_t c = cases[i];
      int exc = c.load.rsp_count[int'(RspException)];
      int com = c.load.rsp_count[int'(RspCommitted)];
      longint unsigned want = {1'b1, 1'b0, 2'd2, 4'd0, 56'(c.err_pa)};
      longint last_err = -1;
      longint own_from = -1;
      int own_errs = 0;
      longint first_rsp = exc != 0 ? c.load.rsp_first[int'(RspException)] :
          c.load.rsp_first[int'(RspCommitted)];
      if (c.start < 0) begin
        env.log.error($sformatf("%s: the case never started", c.label));
        continue;
      end
      foreach (c.issues[k]) if (c.issues[k] < first_rsp) own_from = c.issues[k];
      // Only beats read for the copy that answers count. A flushed copy's failing beat can
      // return after the re-send, and its error is dropped.
      foreach (c.err_r[k]) begin
        if (c.err_ar[k] < own_from) continue;
        own_errs++;
        if (c.err_r[k] < first_rsp) last_err = c.err_r[k];
      end
      // the error reached a copy that an older trap flushed: it must be dropped
      if (c.err_once && c.issues.size() >= 2 && c.err_r.size() != 0 && c.err_r[0] <= c.issues[1])
      begin
        flushed++;
        env.log.check(exc == 0 && com == 1 && c.syndrome.rsp_res == 0 && c.irq_cycles == 0,
                      $sformatf(
                      "%s: SLVERR at cycle %0d on the copy flushed by the older trap (re-sent at cycle %0d), expected it dropped (one committed response, vbuserr 0, bus_err_irq_o low), seen %0d exception and %0d committed responses, vbuserr 0x%0h, %0d cycles of bus_err_irq_o",
                      c.label,
                      c.err_r[0],
                      c.issues[1],
                      exc,
                      com,
                      c.syndrome.rsp_res,
                      c.irq_cycles
                      ));
        continue;
      end
      env.log.check(com == 1 && exc <= 1 && c.load.rsp_count[int'(RspInterrupted)] == 0, $sformatf(
                    "%s: expected one committed response, after at most one exception, seen %0d committed, %0d exception, %0d interrupted",
                    c.label,
                    com,
                    exc,
                    c.load.rsp_count[int'(RspInterrupted)]
                    ));
      env.log.check(own_errs != 0, $sformatf("%s: no R beat with SLVERR seen", c.label));
      if (exc != 0) begin
        precise++;
        env.log.check(c.syndrome.rsp_res == 0 && c.irq_cycles == 0, $sformatf(
                      "%s: precise load access fault taken, expected vbuserr 0 and bus_err_irq_o low, seen vbuserr 0x%0h and %0d cycles of bus_err_irq_o",
                      c.label,
                      c.syndrome.rsp_res,
                      c.irq_cycles
                      ));
      end else begin
        imprecise++;
        env.log.check(c.syndrome.rsp_res == want && c.irq_cycles != 0, $sformatf(
                      "%s: committed with the error, expected vbuserr 0x%0h and bus_err_irq_o, seen vbuserr 0x%0h and %0d cycles of bus_err_irq_o",
                      c.label,
                      want,
                      c.syndrome.rsp_res,
                      c.irq_cycles
                      ));
        env.log.check(last_err < 0 || first_rsp - last_err <= ReportSlack, $sformatf(
                      "%s: the load was still uncommitted %0d cycles after its SLVERR beat (cycle %0d, committed response at cycle %0d), so commit must answer precise, expected a load access fault, seen committed with the bus-error interrupt",
                      c.label,
                      first_rsp - last_err,
                      last_err,
                      first_rsp
                      ));
      end
    end
    measured.push_back($sformatf(
                       "read errors on unit-stride loads: %0d cases, %0d precise load access faults, %0d bus-error interrupts, %0d dropped with a flushed copy",
                       cases.size(),
                       precise,
                       imprecise,
                       flushed
                       ));
  endfunction

  // DR-18: an exception, an illegal instruction and an interrupt, each against the dispatch of
  // younger instructions that change their own destinations, so a write or a second run shows
  function void younger(int r);
    p.vv(F6Add, 2, 2, 4);
    p.mvv(F6Macc, 6, 8, 10);
    p.vv(F6Xor, 12, 12, 4);
    p.mvv(F6Mxor, 17, 17, 18);
    p.vi(F6Slidedown, 14, 14, 1);
    p.vv(F6Sub, 20, 20, 4);
    p.vi(F6Add, 22, 22, 1);
    p.st(32, 2, StoreBase + 256 * (r % 64));
  endfunction

  function void flush();
    env.add_reg_init(p);
    env.use_shadow = 1;
    // a load that faults on element 0 or 3, with the TLB answer moved over 1 to 12 cycles
    for (int r = 0; r < 24; r++) begin
      longint unsigned page = FaultBase + r * 8192;
      int elem = r < 12 ? 0 : 3;
      env.init_random(page - 64, 128);
      p.arm(page, 0, 1);
      open_case($sformatf("vle32.v v24 page-faults at element %0d, TLB %0d cycles", elem, 1 + r % 12
                ), 1 + r % 12);
      p.vset(16, 32, 0);
      p.ld(32, 24, page - 4 * elem);
      younger(r);
    end
    // an illegal instruction (odd vd at LMUL 2) behind 0 to 5 independent instructions
    for (int r = 0; r < 12; r++) begin
      open_case($sformatf("illegal vadd.vv v1 at e32 m2 behind %0d instructions", r % 6), 2,
                r < 6 ? 100 : 60);
      p.vset(32, 32, 1);
      for (int k = 0; k < r % 6; k++) p.vv(F6Add, 26, 28, 30);
      p.vv(F6Add, 1, 2, 4);
      younger(r);
    end
    // an abort over an uncommitted divide, 0 to 19 cycles after the last issue
    for (int r = 0; r < 20; r++) begin
      open_case($sformatf("abort %0d cycles after the younger instructions, vdivu.vv in front", r));
      p.vset(32, 32, 1);
      p.mvv(F6Divu, 26, 28, 30);
      younger(r);
      p.abort_after(r);
      p.check($sformatf("abort %0d", r));
    end
    env.add_final(p);
  endfunction

  // An LMUL 8 load at a 30-cycle memory with a chain of one-EG mask and permute instructions
  // behind it that all commit, aborted at every cycle of the drain
  function void mask_chain();
    env.add_reg_init(p);
    env.init_random(DataBase, 16 * 1024);
    env.use_shadow = 1;
    for (int r = 0; r < 48; r++) begin
      open_case($sformatf("abort %0d cycles after the mask and permute chain", r));
      p.vset(128, 32, 3);
      p.ld(32, 8, DataBase + 512 * (r % 32));
      p.vset(8, 32, 0);
      p.mvv(F6Mand, 1, 15, 2);
      p.vx(F6Slideup, 3, 15, 1);
      p.mvv(F6Mor, 4, 1, 3);
      p.vi(F6Slidedown, 5, 4, 1);
      p.mvv(F6Mxor, 6, 5, 1);
      p.mvx(F6Slide1down, 7, 6, rand64());
      p.mvv(F6Mnand, 2, 7, 4);
      p.vx(F6Slideup, 16, 2, 2);
      p.mvv(F6Mor, 17, 16, 6);
      p.abort_after(r);
      p.check($sformatf("round %0d", r));
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  // Streams of unit-stride stores of 1, 2 and 4 EGs with no back-pressure on AW, W or B
  function void store_rate();
    int egs[3] = '{1, 2, 4};
    env.add_reg_init(p);
    for (int s = 0; s < 3; s++) begin
      open_case($sformatf("16 vse32.v of %0d EG%s each", egs[s], egs[s] == 1 ? "" : "s"));
      p.vset(8 * egs[s], 32, egs[s] == 4 ? 1 : 0);
      for (int k = 0; k < 16; k++)
      p.st(32, egs[s] == 4 ? 8 + 2 * (k % 8) : 8 + k, StoreBase + 4096 * s + 32 * egs[s] * k);
      p.check($sformatf("stream %0d", s));
    end
    env.add_final(p);
    env.axi.b_lat = 2;
  endfunction

  // Committed store streams held up by the eight write slots: B answers 30 cycles after WLAST,
  // so the slots are full when the abort comes 0 to 78 cycles after the last store is sent. Odd
  // rounds put an LMUL 8 store that crosses a page in front, rounds 2, 6, 10 and so on put one
  // behind, and every fourth round misaligns the one-EG stores.
  function void store_run();
    env.add_reg_init(p);
    env.use_shadow = 1;
    for (int r = 0; r < 40; r++) begin
      longint unsigned base = StoreBase + 64'h1_0000 + 8192 * (r % 8);
      open_case($sformatf("abort %0d cycles after a store stream, B after 30 cycles", 2 * r));
      if (r % 2 == 1) begin
        p.vset(128, 32, 3);
        p.st(32, 16, base + 4096 - 100);
      end
      p.vset(8, 32, 0);
      for (int k = 0; k < 16; k++) p.st(32, 1 + k % 7, base + 32 * k + (r % 4 == 3 ? 4 : 0));
      if (r % 4 == 2) begin
        p.vset(128, 32, 3);
        p.st(32, 24, base + 8192 - 100);
      end
      p.abort_after(2 * r);
      p.check($sformatf("round %0d", r));
    end
    env.add_final(p);
    env.axi.b_lat = 30;
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  function void check_store_rate();
    foreach (cases[i]) begin
      bv_tm_case_t c = cases[i];
      int beats = 16 * (1 << i);
      longint span;
      if (c.w_cycles.size() < beats) begin
        env.log.error($sformatf(
                      "%s: expected %0d W beats, seen %0d", c.label, beats, c.w_cycles.size()));
        continue;
      end
      span = c.w_cycles[beats-1] - c.w_cycles[0] + 1;
      measured.push_back($sformatf(
                         "%s: %0d W beats over %0d cycles (%0.2f EG per cycle)",
                         c.label,
                         beats,
                         span,
                         real'(beats) / real'(span)
                         ));
      env.log.check(span == beats, $sformatf(
                    "%s, AW, W and B never stalled: expected one W beat per cycle (%0d beats in %0d cycles), seen %0d cycles",
                    c.label,
                    beats,
                    beats,
                    span
                    ));
    end
  endfunction

  // A load write that meets a multiplier write and an ALU write on one bank in one cycle. The
  // multiplier reserves the port three cycles ahead, and the LSU and the ALU both claim the bank
  // two cycles ahead, so neither sees the other's claim in the cycle it is made. v5, v10 and
  // v17 put EG 0 in bank 0 and EG 1 in bank 1. The load lands at 24 to 39 cycles while both
  // streams write every cycle, in phase or a cycle apart.
  function void bank_triple();
    env.add_reg_init(p);
    env.init_random(DataBase, 8192);
    for (int r = 0; r < 32; r++) begin
      open_case($sformatf(
                "load of v17 at %0d-cycle memory into multiplier and ALU streams, phase %0d",
                24 + r % 16,
                r / 16
                ), 2, 100, 24 + r % 16);
      p.vset(16, 32, 0);
      p.ld(32, 17, DataBase + 128 * r);
      if (r >= 16) p.vv(F6Add, 30, 3, 4);
      for (int k = 0; k < 24; k++) begin
        p.mvv(F6Mul, 5, 1, 2 + k % 2);
        p.vv(F6Add, 10, 3 + k % 2, 4);
      end
      p.vv(F6Add, 20, 17, 3);
      p.mvv(F6Mul, 27, 17, 5);
      p.st(32, 17, StoreBase + 128 * r);
      p.check($sformatf("round %0d", r));
      save(20, 1);
      save(27, 1);
    end
    env.add_final(p);
  endfunction

  // An abort while every tag in the window is committed: a committed load at the head waits for
  // its data, and 11 to 16 vsetvli behind it have committed in decode, so with 15 the window is
  // full and the next free tag is the head again
  function void full_abort();
    env.add_reg_init(p);
    env.init_random(DataBase, 8192);
    env.use_shadow = 1;
    for (int r = 0; r < 30; r++) begin
      int nv = 11 + r % 6;
      open_case($sformatf("abort %0d cycles after a committed load and %0d vsetvli", 6 * (r / 6), nv
                ), 2, 100, 30);
      p.vset(16, 32, 0);
      p.ld(32, 24, DataBase + 128 * r);
      for (int k = 0; k < nv; k++) p.vset(16, 32, 0);
      p.vv(F6Add, 26, 24, 24);
      p.abort_after(6 * (r / 6));
      p.check($sformatf("round %0d", r));
      save(24, 1);
      save(26, 1);
    end
    env.add_final(p);
  endfunction

  virtual function void build();
    case (name)
      "dr16_rd_err": rd_err();
      "dr18_flush": flush();
      "intr_mask_chain": mask_chain();
      "store_rate": store_rate();
      "intr_store_run": store_run();
      "tmrev_bank": bank_triple();
      "tmrev_full_abort": full_abort();
      default: env.log.error({"unknown test ", name});
    endcase
  endfunction

  virtual function void check_end();
    foreach (cases[i])
    env.log.check(cases[i].start >= 0, $sformatf("%s: the case never started", cases[i].label));
    case (name)
      "dr16_rd_err": check_rd_err();
      "store_rate": check_store_rate();
      default: ;
    endcase
  endfunction
endclass
