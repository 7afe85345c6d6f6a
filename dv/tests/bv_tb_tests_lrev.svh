// Cases of the LSU's requested writes and early read-error reports, the element path's look-ahead
// generator and the cross-lane port, worked from the specification

class bv_test_lrev extends bv_tb_test;
  localparam longint unsigned ErrBase = 64'h5400_0000;
  localparam longint unsigned DumpBase = 64'h5a00_0000;
  localparam longint unsigned PageBase = 64'h6400_0000;
  localparam longint unsigned ChainBase = 64'h6c00_0000;
  // Commit answers a read error in the cycle after the report, four cycles after the R beat,
  // and the commit response may leave a cycle after the commit. A load whose committed response
  // comes this many cycles after its failing beat was uncommitted when commit classified it.
  localparam longint UncommittedAfter = 6;

  typedef struct {
    string           label;
    longint          start;
    bv_item          load;
    bv_item          syndrome;
    longint unsigned err_pa[$];     // failing beats armed for the case
    longint unsigned seen_pa[$];    // failing beats in the order their R handshakes came
    longint          seen_r[$];
    longint          issues[$];     // issue handshakes of the case's load
    int              irq_cycles;
    int              tlb_lat;
    int              rlat;
    int              drain;         // scalar store drain delay from the mark on, 0 to keep it
    bit              repair;        // the handler repairs every failing beat of the case
    bit              stale_err;     // repaired for the copy sent again, not for the flushed one
    bit              need_order;    // the higher failing beat must come back first
    bit              need_precise;  // the load is uncommitted when its report arrives
  } bv_lrev_case_t;

  bv_lrev_case_t cases[$];
  int cur = -1;
  longint seen_mark = -1;

  // Flushes seen by top:lrev_xlat_flush and the responses discarded after each kind
  bit exc_offered;
  bit abort_q;
  bit flush_taken;
  bit last_by_abort;
  int unsigned poisoned_seen;
  int exc_flushes;
  int abort_flushes;
  int exc_discards;
  int abort_discards;

  // +CASE=<n> builds only case n of a test, to run one case alone
  int only_case = -1;
  int case_count = 0;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
    void'($value$plusargs("CASE=%d", only_case));
    watch_releases = n == "lrev_reset_err";
  endfunction

  function bit want();
    case_count++;
    return only_case < 0 || only_case == case_count - 1;
  endfunction

  function void open_case(string label, int tlb_lat = 2, int rlat = 0);
    bv_lrev_case_t c;
    c.label = label;
    c.start = -1;
    c.irq_cycles = 0;
    c.tlb_lat = tlb_lat;
    c.rlat = rlat;
    c.drain = 0;
    c.repair = 0;
    c.stale_err = 0;
    c.need_order = 0;
    c.need_precise = 0;
    cases.push_back(c);
    p.mark(label);
  endfunction

  virtual task body();
    if (name == "lrev_reset_err") begin
      reset_err();
      return;
    end
    env.load(p);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Stop the cycle loop the given number of cycles after the next R beat with an error
  task stop_after_err(int cycles);
    forever begin
      @(negedge vif.clk);
      #2;
      if (vif.rst_n && vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.resp[1]) begin
        env.stop_at_cycle = env.cycle + cycles;
        return;
      end
    end
  endtask

  // Reset of the unit, the TLB and the memory 1 to 7 cycles after a failing beat of a load that
  // is uncommitted, so the error report or its answer is on its way, and then loads, an add and
  // a store offered in the first cycle issue_ready_o may be high. A report or answer that
  // outlived the reset would fault a load or raise the bus-error interrupt.
  task reset_err();
    for (int k = 1; k <= 7; k++) begin
      bv_prog q = new();
      longint unsigned va = ErrBase + k * 1024;
      env.init_random(va, 512);
      env.axi.rd_err[env.pages.pa(va)&~64'(env.dbytes-1)] = 2'd2;
      env.axi.r_lat_min = 8;
      env.axi.r_lat_max = 8;
      q.vset(64, 64, 3);
      q.mvv(F6Divu, 16, 24, 16);
      q.vset(128, 32, 3);
      q.ld(32, 8, va);
      q.vv(F6Add, 0, 8, 8);
      env.load(q);
      env.stop_at_cycle = -1;
      fork
        env.run();
        stop_after_err(k);
      join_any
      disable fork;
      env.log.check(
          env.stop_at_cycle >= 0, $sformatf(
          "reset %0d: no failing R beat seen before the program ended at cycle %0d", k, env.cycle));
      env.log.note($sformatf("reset %0d cycles after the failing R beat, at cycle %0d", k, env.cycle
                   ));
      env.stop_at_cycle = -1;
      env.axi.rd_err.delete();
      offer_edge = ReleaseEdges + 1;
      reset_dut(6);
      env.sync_mem();
      begin
        bv_prog r = new();
        longint unsigned a = DataBase + k * 2048;
        env.init_random(a, 1024);
        r.vset(-1, 32, 3);
        r.ld(32, 8, a);
        r.ld(32, 16, a + 512);
        r.vv(F6Add, 24, 16, 8);
        r.st(32, 24, ResBase + k * 1024);
        r.csrr(CsrVbuserr);
        r.items[$].has_res = 1;
        r.items[$].res = 0;
        r.check($sformatf("after reset %0d", k));
        if (k == 7) env.add_final(r);
        env.load(r);
        env.run();
        env.log.check(
            !vif.bus_err_irq, $sformatf(
            "reset %0d cycles after a failing R beat: bus_err_irq_o high after the next program", k
            ));
        // the next round starts from a reset of the quiet unit and its models, with its first
        // instruction offered before issue_ready_o may be high
        if (k < 7) begin
          offer_edge = 2;
          reset_dut(6);
          env.sync_mem();
        end
      end
    end
  endtask

  // Translation requests owed to flushed instructions. Every request outstanding when an
  // exception response is first offered, or when abort_req_i has risen, and every request taken
  // from then until the next instruction is issued, is answered with a page that nothing maps.
  // A response taken for the wrong request therefore sends an access to that page.
  function void watch_flush();
    string where = cur >= 0 && cur < cases.size() ? cases[cur].label : "before the first case";
    if (flush_taken && vif.issue_valid && vif.issue_ready) begin
      env.tlb.poison_new = 0;
      flush_taken = 0;
    end
    if (vif.commit_valid && vif.commit_rsp.status == RspException && !exc_offered) begin
      env.tlb.poison_outstanding();
      exc_offered   = 1;
      last_by_abort = 0;
      exc_flushes++;
    end
    if (vif.commit_valid && vif.commit_ready) begin
      if (exc_offered) flush_taken = 1;
      exc_offered = 0;
    end
    if (vif.abort_req && !abort_q) begin
      env.tlb.poison_outstanding();
      last_by_abort = 1;
      abort_flushes++;
    end
    if (!vif.abort_req && abort_q) flush_taken = 1;
    abort_q = vif.abort_req;
    if (env.tlb.poisoned_taken != poisoned_seen) begin
      if (last_by_abort) abort_discards += int'(env.tlb.poisoned_taken - poisoned_seen);
      else exc_discards += int'(env.tlb.poisoned_taken - poisoned_seen);
      poisoned_seen = env.tlb.poisoned_taken;
    end
    if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready)
      env.log.check(vif.axi_req.ar.addr >> 12 != env.tlb.poison_ppn, $sformatf(
                    "%s: AR 0x%0h at cycle %0d uses a translation response owed to a flushed instruction",
                    where,
                    vif.axi_req.ar.addr,
                    env.cycle
                    ));
    if (vif.axi_req.aw_valid && vif.axi_rsp.aw_ready)
      env.log.check(vif.axi_req.aw.addr >> 12 != env.tlb.poison_ppn, $sformatf(
                    "%s: AW 0x%0h at cycle %0d uses a translation response owed to a flushed instruction",
                    where,
                    vif.axi_req.aw.addr,
                    env.cycle
                    ));
  endfunction

  // Sampled after the drive of the cycle, where the environment samples
  task watch();
    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) continue;
      if (name == "lrev_xlat_flush") watch_flush();
      if (env.mark_cycle != seen_mark && env.mark_cycle != 0) begin
        seen_mark = env.mark_cycle;
        cur++;
        if (cur < cases.size()) begin
          cases[cur].start = env.cycle;
          env.tlb.lat_min  = cases[cur].tlb_lat;
          env.tlb.lat_max  = cases[cur].tlb_lat;
          if (cases[cur].drain != 0) env.drain_delay = cases[cur].drain;
          if (cases[cur].rlat != 0) begin
            env.axi.r_lat_min = cases[cur].rlat;
            env.axi.r_lat_max = cases[cur].rlat;
          end
        end
      end
      if (cur < 0 || cur >= cases.size()) continue;
      if (vif.bus_err_irq) cases[cur].irq_cycles++;
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.resp[1] &&
          env.axi.cur_r >= 0) begin
        cases[cur].seen_pa.push_back(
            env.axi.rds[env.axi.cur_r].addr + longint'(env.axi.rds[env.axi.cur_r].beat * env.dbytes));
        cases[cur].seen_r.push_back(env.cycle);
      end
      // the trap handler repairs the failing beats before it sends the load again
      if (vif.issue_valid && vif.issue_ready && cases[cur].load != null &&
          vif.issue_req.insn == cases[cur].load.insn) begin
        cases[cur].issues.push_back(env.cycle);
        if (cases[cur].repair && cases[cur].issues.size() >= 2)
          foreach (cases[cur].err_pa[k]) env.axi.rd_err.delete(cases[cur].err_pa[k]);
        if (cases[cur].stale_err && cases[cur].issues.size() == 2)
          foreach (cases[cur].err_pa[k]) begin
            env.axi.rd_err.delete(cases[cur].err_pa[k]);
            env.axi.rd_err_before[cases[cur].err_pa[k]] = env.cycle;
          end
      end
    end
  endtask

  function void arm_err(longint unsigned va);
    longint unsigned pa = env.pages.pa(va) & ~64'(env.dbytes - 1);
    env.axi.rd_err[pa] = 2'd2;
    cases[$].err_pa.push_back(pa);
  endfunction

  // Work that keeps the load behind it uncommitted: an LMUL 8 divide, which commits only when
  // it completes, so the load has no write permission, or an LMUL 8 vfredusum.vs at SEW 32,
  // which commits at once with a charge of 70, so the load is the oldest uncommitted tag, has
  // write permission and writes its EGs as the beats come, but does not fit the 72-cycle budget
  // until the reduction completes (about 60 cycles).
  function void front(int kind);
    if (kind == 0) begin
      p.vset(64, 64, 3);
      p.mvv(F6Divu, 16, 24, 16);
    end else begin
      p.vset(-1, 32, 3);
      p.fvv(F6Fredusum, 24, 16, 24);
    end
  endfunction

  function string front_name(int kind);
    return kind == 0 ? "an uncommitted vdivu.vv at e64 m8" :
        "a committed vfredusum.vs at e32 m8 that fills the budget";
  endfunction

  function void dump_after_trap();
    bv_item it = new(ItVec);
    it.insn  = bv_asm::csrw(CsrVstart);
    it.rs1   = 0;
    it.label = "vstart 0 for the dump after the trap";
    env.after_trap.push_back(it);
    it = new(ItVec);
    it.insn = bv_asm::vsr(8, 5'd8);
    it.rs1 = DumpBase;
    it.label = "dump of v8 to v15 after the trap";
    env.after_trap.push_back(it);
  endfunction

  // A read error on a vle32ff.v that is still uncommitted when the error is classified. The
  // answer is precise, so a failing beat past element 0 trims vl to the first element with a
  // byte in it, and younger instructions run at the trimmed vl. A failing beat 0 traps.
  function void fof_err();
    int beats[6] = '{0, 1, 2, 5, 9, 15};
    env.add_reg_init(p);
    env.us_err_either   = 1;
    env.fof_err_precise = 1;
    for (int f = 0; f < 2; f++)
    for (int k = 0; k < 6; k++) begin
      longint unsigned va = ErrBase + (6 * f + k) * 1024;
      bv_item it;
      if (!want()) continue;
      open_case($sformatf(
                "SLVERR on beat %0d of vle32ff.v v8 at e32 m8 behind %s", beats[k], front_name(f)),
                2, 8);
      cases[$].need_precise = 1;
      env.init_random(va, 512);
      arm_err(va + 32 * beats[k]);
      front(f);
      p.vset(128, 32, 3);
      void'(p.v(bv_asm::vleff(32, 5'd8), va));
      cases[$].load = p.items[$];
      // the trimmed vl, and a younger add that runs at it
      p.csrr(CsrVl);
      p.vv(F6Add, 0, 8, 8);
      it = p.v(bv_asm::csrr(CsrVbuserr));
      it.has_res = 1;
      it.res = 0;
      cases[$].syndrome = it;
      p.vset(-1, 32, 3);
      save(0, 8);
      save(8, 8);
    end
    env.add_final(p);
  endfunction

  // A precise read error on a unit-stride load that holds write permission, so the writeback
  // engine writes EGs as the beats come, requests the slot of a bypassed beat from its R
  // handshake and must hold the failing beat until the answer is in
  function void wperm_err();
    env.add_reg_init(p);
    env.us_err_either = 1;
    dump_after_trap();
    for (int l = 0; l < 3; l++)
    for (int beat = l == 2 ? 1 : 0; beat < (l == 2 ? 17 : 16); beat++) begin
      // the third set starts one element into a beat, so every EG takes two beats
      longint unsigned va = ErrBase + (17 * l + beat) * 1024 + (l == 2 ? 4 : 0);
      bv_item it;
      if (!want()) continue;
      open_case($sformatf(
                "SLVERR on beat %0d of vle32.v v8 at e32 m8%s behind %s, %0d-cycle memory",
                beat,
                l == 2 ? " from a base 4 bytes into a beat" : "",
                front_name(
                    1
                ),
                l == 1 ? 16 : 8
                ), 2, l == 1 ? 16 : 8);
      cases[$].need_precise = 1;
      env.init_random(va & ~64'd31, 544);
      arm_err((va & ~64'd31) + 32 * beat);
      front(1);
      p.vset(128, 32, 3);
      p.ld(32, 8, va);
      cases[$].load = p.items[$];
      // a younger chained reader of every EG of the load
      p.vv(F6Add, 0, 8, 8);
      it = p.v(bv_asm::csrr(CsrVbuserr));
      it.has_res = 1;
      it.res = 0;
      cases[$].syndrome = it;
      save(0, 8);
      save(8, 8);
    end
    env.add_final(p);
  endfunction

  // Aborts over a unit-stride load that holds write permission but cannot commit, so it is the
  // one that the abort stops while its EGs are written as the beats come. Once its reads have
  // left it writes every EG, and then it has finished and must commit rather than report an
  // interrupt at vl.
  function void wperm_abort();
    env.add_reg_init(p);
    env.init_random(ErrBase, 32 * 1024);
    env.use_shadow = 1;
    for (int r = 0; r < 24; r++) begin
      int rlat = r < 12 ? 16 : 30;
      if (!want()) continue;
      open_case($sformatf(
                "abort %0d cycles after vle32.v v8 at e32 m8 behind %s, %0d-cycle memory",
                4 * (r % 12),
                front_name(
                    1
                ),
                rlat
                ), 2, rlat);
      front(1);
      p.vset(128, 32, 3);
      p.ld(32, 8, ErrBase + 1024 * r);
      p.vv(F6Add, 0, 8, 8);
      p.abort_after(4 * (r % 12));
      p.check($sformatf("round %0d", r));
      save(0, 8);
      save(8, 8);
    end
    env.add_final(p);
  endfunction

  // A precise read error inside an EG of a vle8.v v0 that holds write permission. The load
  // starts a few bytes into a beat, so the EG of the fault element is written only below it,
  // with byte enables. After the trap a masked store reads the mask from the v0 shadow, which
  // must hold the old bits above the fault, as the banks do.
  function void v0_err();
    bv_item it;
    env.add_reg_init(p);
    env.us_err_either = 1;
    it = new(ItVec);
    it.insn = bv_asm::vsetvli(5'd5, 5'd11, bv_asm::vtypei(8, 3));
    it.rs1 = 512;
    it.label = "e8 m8 for the masked dump after the trap";
    env.after_trap.push_back(it);
    it = new(ItVec);
    it.insn = bv_asm::vse(8, 5'd8, 0);
    it.rs1 = DumpBase;
    it.label = "masked dump of v8 to v15 under v0 after the trap";
    env.after_trap.push_back(it);
    it = new(ItVec);
    it.insn = bv_asm::vsr(1, 5'd0);
    it.rs1 = DumpBase + 1024;
    it.label = "dump of v0 after the trap";
    env.after_trap.push_back(it);
    it = new(ItVec);
    it.insn = bv_asm::vsetvli(5'd5, 5'd11, bv_asm::vtypei(8, 0));
    it.rs1 = 64;
    it.label = "e8 m1 again for the load sent again";
    env.after_trap.push_back(it);
    for (int b = 1; b <= 2; b++)
    for (int o = 0; o < 4; o++) begin
      int off = 4 + 8 * o;
      longint unsigned beat0 = ErrBase + (4 * b + o) * 1024;
      if (!want()) continue;
      open_case($sformatf(
                "SLVERR on beat %0d of vle8.v v0 from %0d bytes into a beat behind %s, fault element %0d",
                b,
                off,
                front_name(
                    1
                ),
                32 * b - off
                ), 2, 8);
      cases[$].need_precise = 1;
      env.init_random(beat0, 96);
      arm_err(beat0 + 32 * b);
      front(1);
      p.vset(64, 8, 0);
      p.ld(8, 0, beat0 + off);
      cases[$].load = p.items[$];
      it = p.v(bv_asm::csrr(CsrVbuserr));
      it.has_res = 1;
      it.res = 0;
      cases[$].syndrome = it;
      save(0, 1);
    end
    env.add_final(p);
  endfunction

  // Two failing beats of one load, the lower one later. The load crosses a page after its
  // twelfth beat, so it reads in two bursts, and memory answers the second burst as soon as it
  // is due, ahead of the rest of the first. The higher failing beat is reported first and
  // answered precise, and the lower one is reported again and must set the fault.
  function void two_err();
    int lo[3] = '{6, 9, 11};
    int hi[3] = '{12, 14, 15};
    env.add_reg_init(p);
    env.us_err_either = 1;
    env.axi.interleave = 1;
    env.axi.newest_first = 1;
    dump_after_trap();
    for (int f = 0; f < 2; f++)
    for (int a = 0; a < 3; a++)
    for (int b = 0; b < 3; b++) begin
      int n = 9 * f + 3 * a + b;
      longint unsigned va = ErrBase + n * 8192 + 4096 - 384;
      bv_item it;
      if (!want()) continue;
      open_case($sformatf(
                "SLVERR on beats %0d and %0d of a page-crossing vle32.v v8 at e32 m8 behind %s",
                lo[a],
                hi[b],
                front_name(
                    f
                )
                ), 2, 8);
      cases[$].need_precise = 1;
      cases[$].need_order = 1;
      cases[$].repair = 1;
      env.init_random(va, 512);
      arm_err(va + 32 * lo[a]);
      arm_err(va + 32 * hi[b]);
      front(f);
      p.vset(128, 32, 3);
      p.ld(32, 8, va);
      cases[$].load = p.items[$];
      it = p.v(bv_asm::csrr(CsrVbuserr));
      it.has_res = 1;
      it.res = 0;
      cases[$].syndrome = it;
      save(8, 8);
    end
    env.add_final(p);
  endfunction

  function void check_err();
    int precise = 0;
    int trimmed = 0;
    int ordered = 0;
    foreach (cases[i]) begin
      bv_lrev_case_t c = cases[i];
      int exc = c.load.rsp_count[int'(RspException)];
      int com = c.load.rsp_count[int'(RspCommitted)];
      longint first_rsp = exc != 0 ? c.load.rsp_first[int'(RspException)] :
          c.load.rsp_first[int'(RspCommitted)];
      longint first_err = -1;
      if (c.start < 0) continue;
      if (c.seen_r.size() == 0) begin
        env.log.error($sformatf("%s: no R beat with SLVERR seen", c.label));
        continue;
      end
      first_err = c.seen_r[0];
      env.log.check(com == 1 && exc <= 1 && c.load.rsp_count[int'(RspInterrupted)] == 0, $sformatf(
                    "%s: expected one committed response after at most one exception, seen %0d committed and %0d exception responses",
                    c.label,
                    com,
                    exc
                    ));
      env.log.check(c.irq_cycles == 0, $sformatf(
                    "%s: the load was uncommitted at its error, expected no bus-error interrupt, seen %0d cycles of bus_err_irq_o",
                    c.label,
                    c.irq_cycles
                    ));
      // A committed response long after the failing beat shows that commit classified the error
      // while the load was uncommitted, so the answer had to be precise. A fault-only-first load
      // then commits with a trimmed vl, and any other load must take the fault.
      if (exc == 0 && c.need_precise) begin
        bit fof = c.load.insn[24:20] == LumFof;
        if (first_rsp - first_err < UncommittedAfter)
          env.log.error($sformatf(
                        "%s: the load committed %0d cycles after its first failing beat (cycle %0d), before commit classified the error, so the case did not hold",
                        c.label,
                        first_rsp - first_err,
                        first_err
                        ));
        else if (!fof)
          env.log.error($sformatf(
                        "%s: the load was still uncommitted %0d cycles after its first failing beat (cycle %0d), expected a precise load access fault, seen a committed response",
                        c.label,
                        first_rsp - first_err,
                        first_err
                        ));
      end
      if (exc != 0) precise++;
      else if (c.load.insn[24:20] == LumFof) trimmed++;
      if (c.need_order) begin
        bit higher_first = c.seen_pa.size() >= 2 && c.seen_pa[0] == c.err_pa[1] &&
            c.seen_pa[1] == c.err_pa[0];
        env.log.check(higher_first, $sformatf(
                      "%s: the higher failing beat must return first for this case, seen %0d failing beats in another order",
                      c.label,
                      c.seen_pa.size()
                      ));
        if (higher_first) ordered++;
      end
    end
    measured.push_back($sformatf(
                       "%0d cases: %0d precise load access faults, %0d fault-only-first loads committed without a trap, %0d with the higher failing beat first",
                       cases.size(),
                       precise,
                       trimmed,
                       ordered
                       ));
  endfunction

  // Offsets of an access with one page per element, each element at its own place in its page
  function void page_offsets(output longint unsigned offs[], input int n, input int shift);
    offs = new[n];
    foreach (offs[i]) offs[i] = i * 4096 + ((i * 52 + shift) % 4000);
  endfunction

  function void younger_load(int kind, longint unsigned base);
    if (kind == 0) void'(p.v(bv_asm::vlse(32, 5'd16), base, 4096 + 52));
    else void'(p.v(bv_asm::vlx(32, 5'd16, 5'd24), base));
  endfunction

  // Two element-path accesses share the translation port with a slow TLB. The older one
  // touches two pages and faults on the second, so the younger one, which the look-ahead
  // generator walks with a page per element, is flushed with translations outstanding, and the
  // re-sent accesses ask for theirs while those are still unanswered. Then the same with an
  // abort, whose outstanding translations are answered only after quiesced_o, while the re-sent
  // accesses already ask, and with two stores, where the younger one runs its probe pass.
  function void xlat_flush();
    longint unsigned offs[];
    int r = 0;
    env.add_reg_init(p);
    env.use_shadow = 1;
    page_offsets(offs, 16, 8);
    env.init_words(IdxBase, 4, offs);
    void'(p.v(bv_asm::vlr(1, 5'd24, 32), IdxBase));
    // exceptions
    for (int lat = 0; lat < 2; lat++)
    for (int kind = 0; kind < 2; kind++)
    for (int fe = 0; fe < 2; fe++) begin
      longint unsigned older = PageBase + r * 64 * 4096;
      longint unsigned younger = older + 32 * 4096;
      int fault_elem = fe ? 6 : 2;
      if (!want()) continue;
      open_case($sformatf(
                "vlse32.v v8 page-faults at element %0d on its second page, %s v16 behind it, %0d-cycle TLB",
                fault_elem,
                kind ? "vluxei32.v" : "vlse32.v",
                lat ? 40 : 20
                ), lat ? 40 : 20, 8);
      p.vset(16, 32, 0);
      p.arm(older + 4096, 0, 1);
      void'(p.v(bv_asm::vlse(32, 5'd8), older + 4096 - 8 * fault_elem, 8));
      younger_load(kind, younger);
      save(8, 1);
      save(16, 1);
      r++;
    end
    // Aborts, with the TLB answering past quiesced_o. Early aborts meet the older load's own
    // requests, and late ones the look-ahead generator's, which it sends once the older load has
    // its pages and reads.
    for (int kind = 0; kind < 2; kind++)
    for (int at = 0; at < 5; at++) begin
      longint unsigned older = PageBase + r * 64 * 4096;
      longint unsigned younger = older + 32 * 4096;
      int when[5] = '{0, 20, 125, 135, 150};
      if (!want()) continue;
      open_case($sformatf(
                "abort %0d cycles after vlse32.v v8 and %s v16, 120-cycle TLB",
                when[at],
                kind ? "vluxei32.v" : "vlse32.v"
                ), 120, 8);
      p.vset(16, 32, 0);
      void'(p.v(bv_asm::vlse(32, 5'd8), older + 4096 - 64, 8));
      younger_load(kind, younger);
      p.abort_after(when[at]);
      save(8, 1);
      save(16, 1);
      r++;
    end
    // stores: the younger probe pass is flushed when the older store reports its fault
    for (int fe = 0; fe < 2; fe++) begin
      longint unsigned older = PageBase + r * 64 * 4096;
      longint unsigned younger = older + 32 * 4096;
      int fault_elem = fe ? 6 : 2;
      if (!want()) continue;
      open_case($sformatf(
                "vsse32.v v8 page-faults at element %0d on its second page, vsse32.v v16 behind it, 40-cycle TLB",
                fault_elem
                ), 40, 8);
      p.vset(16, 32, 0);
      p.arm(older + 4096, 1, 1);
      void'(p.v(bv_asm::vsse(32, 5'd8), older + 4096 - 8 * fault_elem, 8));
      void'(p.v(bv_asm::vsse(32, 5'd16), younger, 4096 + 52));
      p.check($sformatf("stores %0d", fe));
      r++;
    end
    env.add_final(p);
  endfunction

  // A read error on the younger of two element-path loads, which the look-ahead generator
  // started while the older one was still reading. The older one page-faults, so the younger one
  // is flushed with its reads outstanding, and its failing beat comes back before or after the
  // flush. The handler repairs the beat for the copy it sends again, so the only error left is
  // the flushed copy's, which must not fault the copy sent again or raise the bus-error
  // interrupt.
  function void lookahead_err();
    longint unsigned offs[];
    int r = 0;
    env.add_reg_init(p);
    env.use_shadow = 1;
    offs = new[16];
    foreach (offs[i]) offs[i] = 64 * ((5 * i) % 16) + 8;
    env.init_words(IdxBase, 4, offs);
    void'(p.v(bv_asm::vlr(1, 5'd24, 32), IdxBase));
    for (int kind = 0; kind < 2; kind++)
    for (int f = 0; f < 3; f++)
    for (int j = 0; j < 3; j++) begin
      longint unsigned older = PageBase + r * 4 * 4096;
      longint unsigned younger = older + 2 * 4096;
      int fault_elem = 2 + 4 * f;
      int err_elem = 5 * j;
      if (!want()) continue;
      open_case($sformatf(
                "vlse32.v v8 page-faults at element %0d, %s v16 behind it fails on element %0d",
                fault_elem,
                kind ? "vluxei32.v" : "vlse32.v",
                err_elem
                ), 2, 30);
      cases[$].stale_err = 1;
      p.vset(16, 32, 0);
      p.arm(older + 4096, 0, 1);
      void'(p.v(bv_asm::vlse(32, 5'd8), older + 4096 - 64 * fault_elem, 64));
      if (kind) begin
        arm_err(younger + offs[err_elem]);
        void'(p.v(bv_asm::vlx(32, 5'd16, 5'd24), younger));
      end else begin
        arm_err(younger + 12 + 64 * err_elem);
        void'(p.v(bv_asm::vlse(32, 5'd16), younger + 12, 64));
      end
      cases[$].load = p.items[$];
      save(8, 1);
      save(16, 1);
      r++;
    end
    env.add_final(p);
  endfunction

  function void check_lookahead_err();
    int seen = 0;
    foreach (cases[i]) begin
      bv_lrev_case_t c = cases[i];
      if (c.start < 0) continue;
      if (c.seen_r.size() != 0) seen++;
      env.log.check(
          c.issues.size() == 2 && c.load.rsp_count[int'(RspCommitted)] == 1 &&
                    c.load.rsp_count[int'(RspException)] == 0,
          $sformatf(
          "%s: expected the younger load flushed once and then committed, seen %0d issues, %0d committed and %0d exception responses",
          c.label,
          c.issues.size(),
          c.load.rsp_count[int'(RspCommitted)],
          c.load.rsp_count[int'(RspException)]
          ));
    end
    measured.push_back(
        $sformatf("%0d cases, the flushed copy's failing beat returned in %0d", cases.size(), seen
        ));
    env.log.check(seen != 0, "no case had the flushed copy's failing beat return");
  endfunction

  // A scalar store between two element-path loads, to a byte that the younger load reads. The
  // look-ahead generator walks and translates the younger load while the older one reads, but
  // the younger one must not read before the store has drained, which the core allows only once
  // the older load is done.
  function void lookahead_order();
    longint unsigned offs[];
    int r = 0;
    env.add_reg_init(p);
    env.use_shadow = 1;
    offs = new[16];
    foreach (offs[i]) offs[i] = 64 * i + 4;
    env.init_words(IdxBase, 4, offs);
    void'(p.v(bv_asm::vlr(1, 5'd24, 32), IdxBase));
    for (int d = 0; d < 3; d++)
    for (int kind = 0; kind < 2; kind++)
    for (int k = 0; k < 2; k++) begin
      longint unsigned older = PageBase + r * 2 * 4096;
      longint unsigned younger = older + 4096;
      int elem = k ? 7 : 0;
      int drain[3] = '{3, 15, 40};
      if (!want()) continue;
      open_case($sformatf(
                "sw to element %0d of %s v16 behind vlse32.v v8, store drained %0d cycles after it retires",
                elem,
                kind ? "vluxei32.v" : "vlse32.v",
                drain[d]
                ), 2, 8);
      cases[$].drain = drain[d];
      p.vset(16, 32, 0);
      void'(p.v(bv_asm::vlse(32, 5'd8), older + 8, 68));
      p.sst(kind ? younger + offs[elem] : younger + 12 + elem * 36, 4, rand64());
      if (kind) void'(p.v(bv_asm::vlx(32, 5'd16, 5'd24), younger));
      else void'(p.v(bv_asm::vlse(32, 5'd16), younger + 12, 36));
      save(16, 1);
      save(8, 1);
      r++;
    end
    env.add_final(p);
  endfunction

  // Aborts over a committed LMUL 8 load and a vcompress.vm that reads it, which together fill
  // the budget (48 and 22 of 72), with one-EG mask and slide instructions behind them
  function void compress_intr();
    env.add_reg_init(p);
    env.init_random(ChainBase, 16 * 1024);
    env.use_shadow = 1;
    for (int r = 0; r < 32; r++) begin
      int sew = r % 2 ? 8 : 32;
      if (!want()) continue;
      open_case(
          $sformatf(
          "abort %0d cycles after a load, vcompress.vm at e%0d m8 and a chain", 3 * (r / 2), sew),
          2, 30);
      p.vset(-1, sew, 3);
      p.ld(sew, 8, ChainBase + 512 * (r % 32));
      p.mvv(F6Compress, 16, 8, 1);
      p.vset(8, 32, 0);
      p.mvv(F6Mand, 2, 16, 3);
      p.vi(F6Slidedown, 4, 2, 1);
      p.mvv(F6Mor, 5, 4, 16);
      p.abort_after(3 * (r / 2));
      p.check($sformatf("round %0d", r));
      p.vset(-1, sew, 3);
      save(16, 8);
      save(2, 1);
      save(4, 2);
    end
    env.add_final(p);
  endfunction

  // Aborts right after committed FP reductions, charged 3 cycles per add and per fold level plus
  // 13: an LMUL 8 vfredusum.vs at SEW 32 alone (70 of the 72-cycle budget), and one at SEW 64
  // (67) with a one-EG mask instruction that reads its result (5). In the first two sets a
  // vadd.vv behind them does not fit the budget, so the abort stops it while the committed work
  // drains. In the last three the abort follows the committed work at once, and the masked
  // vmsbf.m reads its old destination from the bank of the reduction's result.
  function void fred_budget();
    env.add_reg_init(p);
    for (int c = 0; c < 5; c++)
    for (int at = 0; at < (c < 2 ? 8 : 6); at++) begin
      int sew = c == 0 || c == 4 ? 32 : 64;
      string tail[5] = '{
          "",
          " and a vmand.mm that reads its result",
          " and a vmand.mm that reads its result",
          " and a masked vmsbf.m that reads its result",
          ""
      };
      if (!want()) continue;
      open_case($sformatf(
                "abort %0d cycles after vfredusum.vs at e%0d m8%s%s",
                at,
                sew,
                tail[c],
                c < 2 ? " with a vadd.vv behind" : ""
                ));
      p.vset(-1, sew, 3);
      p.fvv(F6Fredusum, 24, 16, 24);
      if (c == 1) begin
        p.vset(8, 32, 0);
        p.mvv(F6Mand, 2, 24, 3);
      end
      if (c == 2) p.mvv(F6Mand, 2, 24, 3);
      if (c == 3) p.mvv(F6Munary0, 3, 24, int'(UnMsbf), 0);
      if (c < 2) begin
        p.vset(8, 32, 0);
        p.vv(F6Add, 4, 5, 6);
      end
      p.abort_after(at);
      p.check($sformatf("case %0d", case_count - 1));
      save(24, 1);
      save(2, 2);
      save(4, 1);
    end
    env.add_final(p);
  endfunction

  virtual function void build();
    case (name)
      "lrev_fof_err": fof_err();
      "lrev_wperm_err": wperm_err();
      "lrev_wperm_abort": wperm_abort();
      "lrev_two_err": two_err();
      "lrev_v0_err": v0_err();
      "lrev_xlat_flush": xlat_flush();
      "lrev_lookahead_order": lookahead_order();
      "lrev_lookahead_err": lookahead_err();
      "lrev_compress_intr": compress_intr();
      "lrev_fred_budget": fred_budget();
      "lrev_reset_err": ;
      default: env.log.error({"unknown test ", name});
    endcase
  endfunction

  virtual function void check_end();
    foreach (cases[i])
    env.log.check(cases[i].start >= 0, $sformatf("%s: the case never started", cases[i].label));
    case (name)
      "lrev_fof_err", "lrev_wperm_err", "lrev_two_err", "lrev_v0_err": check_err();
      "lrev_lookahead_err": check_lookahead_err();
      default: ;
    endcase
    if (name == "lrev_xlat_flush") begin
      measured.push_back($sformatf("translation requests outstanding at most %0d", env.tlb.max_seen
                         ));
      measured.push_back($sformatf(
                         "%0d exception responses with %0d translation responses discarded after them, %0d aborts with %0d",
                         exc_flushes,
                         exc_discards,
                         abort_flushes,
                         abort_discards
                         ));
      // the rule must have been exercised after both kinds of flush
      env.log.check(exc_discards > 0, $sformatf(
                    "xlat_flush: no translation response was owed to an instruction flushed by one of the %0d exceptions, so the rule went unchecked",
                    exc_flushes
                    ));
      env.log.check(abort_discards > 0, $sformatf(
                    "xlat_flush: no translation response was owed across one of the %0d aborts, so the rule went unchecked",
                    abort_flushes
                    ));
    end
  endfunction
endclass
