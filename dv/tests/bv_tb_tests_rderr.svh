// Two failing beats of one unit-stride load, the lower one answered later

class bv_test_rderr extends bv_tb_test;
  localparam longint unsigned ErrBase = 64'h5000_0000;
  localparam longint unsigned DumpBase = 64'h5800_0000;
  localparam int PageBytes = 4096;
  // The error of a beat reaches commit this many cycles after its R handshake
  localparam int ClassifyCycles = 4;

  typedef struct {
    string           label;
    longint          start;
    longint unsigned base;
    longint unsigned low_va;     // first byte of the lower failing beat
    longint unsigned high_va;    // first byte of the higher failing beat
    int              want_vstart;
    longint unsigned want_tval;
    bv_item          front;      // vdivu.vv that holds the load uncommitted
    bv_item          load;
    longint          issues[$];  // issue handshakes of the load
    longint          low_r[$];   // R handshakes of the lower beat (SLVERR)
    longint          low_ar[$];  // AR handshake of the read each of them answers
    longint          high_r[$];  // R handshakes of the higher beat (DECERR)
    longint          high_ar[$];
    longint          exc_cycle[$];
    bv_commit_rsp_t  exc[$];     // exception responses inside the case
    int              irq_cycles;
  } bv_two_err_t;

  bv_two_err_t cases[$];
  int cur = -1;
  longint seen_mark = -1;
  longint ar_cycle[16];

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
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
        if (cur < cases.size()) cases[cur].start = env.cycle;
      end
      if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready) ar_cycle[vif.axi_req.ar.id] = env.cycle;
      if (cur < 0 || cur >= cases.size()) continue;
      if (vif.bus_err_irq) cases[cur].irq_cycles++;
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.resp == 2'd2) begin
        cases[cur].low_r.push_back(env.cycle);
        cases[cur].low_ar.push_back(ar_cycle[vif.axi_rsp.r.id]);
      end
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.resp == 2'd3) begin
        cases[cur].high_r.push_back(env.cycle);
        cases[cur].high_ar.push_back(ar_cycle[vif.axi_rsp.r.id]);
      end
      if (vif.commit_valid && vif.commit_ready && vif.commit_rsp.status == RspException) begin
        cases[cur].exc_cycle.push_back(env.cycle);
        cases[cur].exc.push_back(vif.commit_rsp);
      end
      // The handler repairs both beats before it re-sends the load, so the resumed copy
      // reads clean data and commits.
      if (vif.issue_valid && vif.issue_ready && cases[cur].load != null &&
          vif.issue_req.insn == cases[cur].load.insn) begin
        cases[cur].issues.push_back(env.cycle);
        if (cases[cur].exc.size() != 0) begin
          env.axi.rd_err.delete(env.pages.pa(cases[cur].low_va));
          env.axi.rd_err.delete(env.pages.pa(cases[cur].high_va));
          env.axi.rd_delay.delete(env.pages.pa(cases[cur].low_va));
        end
      end
    end
  endtask

  // First element with a byte in the lower beat, and the first byte of its part there
  function void expected(int i);
    longint unsigned b = cases[i].base;
    longint unsigned s = cases[i].low_va;
    int e = s > b ? int'((s - b) / 4) : 0;
    cases[i].want_vstart = e;
    cases[i].want_tval = b + 4 * e > s ? b + 4 * e : s;
  endfunction

  // vle32.v v8 at LMUL 8 across a page boundary, so its two pages are read by separate bursts.
  // The lower beat fails with SLVERR and its burst is held back, the higher fails with DECERR.
  // An LMUL 8 vdivu.vv of large quotients in front keeps the load uncommitted until both have
  // been classified, so both must be precise and the lower one gives the fault.
  function void two_beats();
    bv_item it;
    int n = 0;
    int delays[3] = '{24, 80, 200};
    env.add_reg_init(p);
    env.us_err_either = 1;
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
    for (int offset = 0; offset <= 2; offset += 2)
    for (int split = 4; split <= 12; split += 4)
    for (int pick = 0; pick < 3; pick++)
    foreach (delays[d]) begin
      int delay = delays[d];
      int beats = offset == 0 ? 16 : 17;
      int low_beat = pick == 0 ? 0 : pick == 1 ? split - 1 : $urandom_range(split - 1);
      int high_beat = pick == 0 ? split : pick == 1 ? beats - 1 :
          $urandom_range(beats - 1, split);
      longint unsigned page = ErrBase + 2 * PageBytes * n;
      longint unsigned first_beat = page + PageBytes - 32 * split;
      bv_two_err_t c;
      c.label = $sformatf(
          "vle32.v v8 at e32 m8 from page offset 0x%0h: SLVERR on beat %0d held %0d cycles, DECERR on beat %0d",
          (first_beat + offset) & 64'hfff,
          low_beat,
          delay,
          high_beat
      );
      c.start = -1;
      c.base = first_beat + offset;
      c.low_va = first_beat + 32 * low_beat;
      c.high_va = first_beat + 32 * high_beat;
      c.irq_cycles = 0;
      env.init_random(first_beat, 32 * beats);
      env.axi.rd_err[env.pages.pa(c.low_va)] = 2'd2;
      env.axi.rd_err[env.pages.pa(c.high_va)] = 2'd3;
      env.axi.rd_delay[env.pages.pa(c.low_va)] = delay;
      cases.push_back(c);
      expected(cases.size() - 1);
      p.mark(c.label);
      p.vset(64, 64, 3);
      p.vi(F6Merge, 16, 0, 3);
      p.mvv(F6Divu, 16, 24, 16);
      cases[$].front = p.items[$];
      p.vset(128, 32, 3);
      p.ld(32, 8, c.base);
      cases[$].load = p.items[$];
      // a read of vbuserr waits for every older instruction to complete
      it = p.v(bv_asm::csrr(CsrVbuserr));
      it.has_res = 1;
      it.res = 0;
      save(8, 8);
      n++;
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  function void check_two_beats();
    int ordered = 0;
    foreach (cases[i]) begin
      bv_two_err_t c = cases[i];
      longint own_from = -1;
      longint low_first = -1;
      longint high_first = -1;
      longint front_commit = c.front.rsp_first[int'(RspCommitted)];
      if (c.start < 0) begin
        env.log.error($sformatf("%s: the case never started", c.label));
        continue;
      end
      env.log.check(c.load.rsp_count[int'(RspException)] == 1 &&
                    c.load.rsp_count[int'(RspCommitted)] == 1 &&
                    c.load.rsp_count[int'(RspInterrupted)] == 0 && c.exc.size() == 1, $sformatf(
                    "%s: expected one exception response, then one committed response of the resumed copy, seen %0d exception (%0d in the case), %0d committed, %0d interrupted",
                    c.label,
                    c.load.rsp_count[int'(RspException)],
                    c.exc.size(),
                    c.load.rsp_count[int'(RspCommitted)],
                    c.load.rsp_count[int'(RspInterrupted)]
                    ));
      env.log.check(c.irq_cycles == 0, $sformatf(
                    "%s: bus_err_irq_o high for %0d cycles, expected both errors precise",
                    c.label,
                    c.irq_cycles
                    ));
      if (c.exc.size() == 0) continue;

      // only the reads of the copy that took the fault count
      foreach (c.issues[k]) if (c.issues[k] < c.exc_cycle[0]) own_from = c.issues[k];
      foreach (c.low_r[k])
      if (c.low_ar[k] >= own_from && c.low_r[k] < c.exc_cycle[0] && low_first < 0)
        low_first = c.low_r[k];
      foreach (c.high_r[k])
      if (c.high_ar[k] >= own_from && c.high_r[k] < c.exc_cycle[0] && high_first < 0)
        high_first = c.high_r[k];
      env.log.check(c.exc[0].cause == CauseLoadAccess && int'(c.exc[0].vstart) == c.want_vstart &&
                    c.exc[0].tval == c.want_tval, $sformatf(
                    "%s: expected a load access fault at the lower beat (cause %0d, vstart %0d, tval 0x%0h), seen cause %0d, vstart %0d, tval 0x%0h",
                    c.label,
                    CauseLoadAccess,
                    c.want_vstart,
                    c.want_tval,
                    c.exc[0].cause,
                    c.exc[0].vstart,
                    c.exc[0].tval
                    ));

      // The case decides only when the higher beat failed first and reached commit while
      // the load was still uncommitted
      env.log.check(low_first >= 0 && high_first >= 0, $sformatf(
                    "%s: SLVERR and DECERR beats expected before the exception response (cycle %0d), seen SLVERR at %0d and DECERR at %0d",
                    c.label,
                    c.exc_cycle[0],
                    low_first,
                    high_first
                    ));
      if (low_first < 0 || high_first < 0) continue;
      env.log.check(low_first > high_first, $sformatf(
                    "%s: the lower beat's SLVERR (cycle %0d) came before the higher beat's DECERR (cycle %0d), so the case does not test a lower beat arriving later",
                    c.label,
                    low_first,
                    high_first
                    ));
      env.log.check(front_commit < 0 || front_commit > high_first + ClassifyCycles, $sformatf(
                    "%s: the vdivu.vv in front committed at cycle %0d, before the DECERR of cycle %0d reached commit, so the load may have committed and either answer is allowed",
                    c.label,
                    front_commit,
                    high_first
                    ));
      if (low_first > high_first) ordered++;
    end
    measured.push_back($sformatf(
                       "two failing beats of one load: %0d cases, %0d with the lower beat's error after the higher one's",
                       cases.size(),
                       ordered
                       ));
  endfunction

  virtual function void build();
    case (name)
      "dr73_rd_err_order": two_beats();
      default: env.log.error({"unknown test ", name});
    endcase
  endfunction

  virtual function void check_end();
    case (name)
      "dr73_rd_err_order": check_two_beats();
      default: ;
    endcase
  endfunction
endclass
