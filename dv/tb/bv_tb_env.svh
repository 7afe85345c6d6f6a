// Core model, scoreboard and the cycle loop that runs one test

typedef struct {
  bv_item  item;
  int      idx;          // program index, -1 for an instruction the core inserted
  bv_exp_t exp;
  longint  issue_cycle;  // issue handshake of this copy
} bv_flight_t;

typedef struct {
  bv_item   item;
  bit       vxsat;
  bit [4:0] fflags;
  bit       fflags_known;
  int       idx;
  longint   issue_cycle;
  longint   commit_cycle;
} bv_compl_exp_t;

typedef struct {
  longint unsigned addr;
  int              size;
  longint unsigned data;
  int              tag_ld;
  int              tag_st;
  longint          ready;
} bv_sbuf_t;

class bv_tb_env;
  virtual bv_tb_if vif;
  bv_tb_log log;
  int unsigned vlen;
  int unsigned dbytes;
  bv_tb_mem vmem;
  bv_tb_mem phys;
  bv_tb_mem shadow_mem;
  bv_tb_pages pages;
  bv_ref_model ref_model;
  bv_ref_model shadow;
  bv_tb_tlb tlb;
  bv_tb_axi axi;
  bv_item prog[$];
  string test_name;

  // knobs
  int issue_pct = 100;
  int commit_ready_pct = 100;
  int drain_delay = 3;
  int abort_pct_x1000;  // random aborts per thousand cycles
  int abort_bound = 96;
  // cycles the core keeps abort_req_i high after it sees quiesced_o (+QUIESCE_HOLD=<n>)
  int quiesce_hold;
  longint max_cycles = 400000;
  longint stop_at_cycle = -1;
  // the core offers no instruction before this cycle
  longint issue_from = -1;
  int hang_cycles = 20000;
  bit use_shadow;
  longint unsigned dump_base = 64'h7f00_0000;
  bit expect_bus_err;
  // a read error on a unit-stride load may be answered precisely or as a bus-error interrupt
  bit us_err_either;
  // a read error on a fault-only-first load is answered precisely, so it trims vl or traps
  bit fof_err_precise;
  // instructions the core sends after each trap response, before it restores vstart
  bv_item after_trap[$];
  bit trace_on;
  // result regions: base address, size and what wrote them
  longint unsigned region_base[$];
  int region_size[$];
  string region_desc[$];

  // core state
  longint cycle;
  int send_idx;
  int retire_idx;
  int barrier_idx;
  bv_item inject_q[$];
  bv_flight_t inflight[$];
  bv_item pres;
  bit pres_valid;
  bit issue_fire;
  bit commit_fire;
  bit compl_fire;
  bit quiesced_q;
  bv_commit_rsp_t rsp_q;
  bv_compl_rpt_t rpt_q;
  int sent_ld, sent_st, committed_ld, committed_st;
  int sst_sent, sst_retired;
  bit [15:0] st_drained;
  bv_sbuf_t sbuf[$];
  bv_compl_exp_t compl_q[$];
  bit [4:0] core_fflags;
  longint last_progress;
  bit hung;

  // trap and abort state
  bit abort_wanted;
  longint abort_at;
  bit abort_active;
  longint abort_start;
  bit resend_pending;
  int resend_idx;
  longint unsigned resend_vstart;
  bit resend_vstart_valid;
  bit quiesce_drop;
  longint hold_end;
  int unsigned aborts;
  int unsigned interrupted;
  int unsigned exceptions;
  int unsigned trace_undefined;  // trace register bytes not taken because undefined
  int max_quiesce;
  int quiesce_lat[$];

  // Quiesce rule at the ports: the previous sampled cycle, and the cycles and offers checked
  bit rule_abort_q;
  bit rule_ar_wait;
  bit rule_xlat_wait;
  bv_axi_ax_t rule_ar;
  bv_xlat_req_t rule_xlat;
  bit rule_window;
  string rule_seen[string];
  int unsigned quiet_cycles;
  int unsigned quiet_offers;

  // statistics
  int unsigned responses;
  int unsigned reports;
  longint mark_cycle;

  function new(virtual bv_tb_if tif, int unsigned vlen_bits, int unsigned data_bytes);
    vif = tif;
    vlen = vlen_bits;
    dbytes = data_bytes;
    log = new();
    vmem = new();
    phys = new();
    shadow_mem = new();
    pages = new();
    ref_model = new(vlen, vmem, pages);
    shadow = new(vlen, shadow_mem, pages);
    shadow.ignore_faults = 1;
    vmem.xlate = pages;
    shadow_mem.xlate = pages;
    ref_model.dlen_bits = 8 * dbytes;
    shadow.dlen_bits = 8 * dbytes;
    tlb = new(vif, log, pages);
    axi = new(vif, log, phys, dbytes);
    vmem.log_writes = 1;
    phys.log_writes = 1;
    trace_on = $test$plusargs("TRACE");
    void'($value$plusargs("QUIESCE_HOLD=%d", quiesce_hold));
    core_reset();
    idle_drive();
  endfunction

  function void core_reset();
    send_idx = 0;
    retire_idx = 0;
    barrier_idx = -1;
    inject_q.delete();
    inflight.delete();
    pres_valid = 0;
    {issue_fire, commit_fire, compl_fire} = '0;
    sent_ld = 0;
    sent_st = 0;
    committed_ld = 0;
    committed_st = 0;
    sst_sent = 0;
    sst_retired = 0;
    st_drained = 0;
    sbuf.delete();
    compl_q.delete();
    abort_wanted = 0;
    abort_active = 0;
    resend_pending = 0;
    quiesce_drop = 0;
    hold_end = -1;
    abort_at = -1;
    rule_abort_q = 0;
    rule_ar_wait = 0;
    rule_xlat_wait = 0;
    rule_window = 0;
  endfunction

  // Initial memory: the same bytes in the reference (virtual) and AXI (physical) memories
  function void init_mem(longint unsigned va, byte unsigned bytes[]);
    foreach (bytes[i]) begin
      vmem.data[va+i] = bytes[i];
      shadow_mem.data[va+i] = bytes[i];
      phys.data[pages.pa(va+i)] = bytes[i];
    end
  endfunction

  function void init_words(longint unsigned va, int eb, longint unsigned values[]);
    byte unsigned b[];
    b = new[values.size() * eb];
    foreach (values[i]) for (int k = 0; k < eb; k++) b[i*eb+k] = 8'(values[i] >> (8 * k));
    init_mem(va, b);
  endfunction

  function void init_random(longint unsigned va, int n);
    byte unsigned b[];
    b = new[n];
    foreach (b[i]) b[i] = 8'($urandom);
    init_mem(va, b);
  endfunction

  // Register setup: every register loaded from random memory with whole-register loads
  function void add_reg_init(bv_prog p, longint unsigned base = 64'h6000_0000);
    init_random(base, 32 * vlen / 8);
    for (int g = 0; g < 4; g++) void'(p.v(bv_asm::vlr(8, 5'(8 * g)), base + g * vlen));
  endfunction

  // End of test: CSR reads, register dump, final comparison
  function void add_final(bv_prog p);
    p.csrr(CsrVstart);
    p.csrr(CsrVl);
    p.csrr(CsrVtype);
    p.csrr(CsrVxrm);
    p.csrr(CsrVxsat);
    p.csrr(CsrVcsr);
    p.csrr(CsrVlenb);
    for (int g = 0; g < 4; g++) void'(p.v(bv_asm::vsr(8, 5'(8 * g)), dump_base + g * vlen));
    p.check("final");
  endfunction

  // Memory after a reset in mid-traffic: the reference takes the AXI memory as it stands
  function void sync_mem();
    vmem.data.delete();
    vmem.unknown.delete();
    shadow_mem.data.delete();
    foreach (phys.data[a]) begin
      longint unsigned va = a;
      foreach (pages.map[v]) if (pages.map[v] == a >> 12) va = (v << 12) | (a & 64'hfff);
      vmem.data[va] = phys.data[a];
      shadow_mem.data[va] = phys.data[a];
    end
    vmem.reset_log();
    phys.reset_log();
  endfunction

  function void load(bv_prog p);
    prog = p.items;
  endfunction

  // Cycle loop

  task automatic run();
    longint end_cycle = -1;
    last_progress = 0;
    while (cycle < max_cycles) begin
      @(negedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        idle_drive();
        check_reset_outputs();
        continue;
      end
      apply();
      if (stop_at_cycle >= 0 && cycle >= stop_at_cycle) break;
      if (retire_idx >= prog.size() && inflight.size() == 0 && !abort_active && !pres_valid &&
          inject_q.size() == 0) begin
        break;
      end
      if (hung) break;
      if (cycle - last_progress > hang_cycles) begin
        hung = 1;
        log.error($sformatf(
                  "hang: no progress for %0d cycles at cycle %0d (send %0d, retire %0d of %0d, in flight %0d, abort %0d, store buffer %0d, vld_done %0d/%0d, vst_done %0d/%0d)",
                  hang_cycles,
                  cycle,
                  send_idx,
                  retire_idx,
                  prog.size(),
                  inflight.size(),
                  abort_active,
                  sbuf.size(),
                  vif.vld_done_cnt,
                  sent_ld,
                  vif.vst_done_cnt,
                  sent_st
                  ));
        stall_report();
        break;
      end
      drive();
      #1;
      sample ();
    end
    if (cycle >= max_cycles) begin
      log.error($sformatf("cycle watchdog: test not finished after %0d cycles", max_cycles));
      stall_report();
    end
  endtask

  // Oldest work the unit still owes, as seen at the ports. The ports carry no tag, so an
  // instruction is named by its program item, its bits and the cycle of its issue handshake.
  function string item_text(bv_item it, int idx);
    return $sformatf("program item %0d%s, insn 0x%08h %s", idx, it.label == "" ? "" : {" (", it.label,
                     ")"}, it.insn, bv_asm::dis(it.insn));
  endfunction

  function void stall_report();
    if (compl_q.size() != 0)
      $display("stall: oldest without a completion report: %s, issued at cycle %0d, committed at cycle %0d",
               item_text(compl_q[0].item, compl_q[0].idx), compl_q[0].issue_cycle,
               compl_q[0].commit_cycle);
    foreach (inflight[i])
      $display("stall: %s without a commit response: %s, issued at cycle %0d (rs1 0x%0h, rs2 0x%0h)",
               i == 0 ? "oldest" : "then", item_text(inflight[i].item, inflight[i].idx),
               inflight[i].issue_cycle, inflight[i].item.rs1, inflight[i].item.rs2);
    if (compl_q.size() == 0 && inflight.size() == 0) $display("stall: nothing owed by the unit");
    if (pres_valid) $display("stall: offered, not accepted: %s", item_text(pres, send_idx));
    $display("stall: ports at cycle %0d: abort_req_i %0d (since cycle %0d) quiesced_o %0d, issue_ready_o %0d, commit_valid_o %0d, compl_pending_o %0d, AXI reads out %0d writes out %0d, translations pending %0d, last R at cycle %0d, last WLAST at cycle %0d",
             cycle, vif.abort_req, abort_active ? abort_start : -1, vif.quiesced,
             vif.issue_ready, vif.commit_valid, vif.compl_pending, axi.reads_out,
             axi.writes_out, tlb.pending.size(), axi.last_r_cycle, axi.last_wlast_cycle);
  endfunction

  function void idle_drive();
    vif.issue_valid = 0;
    vif.issue_req = '0;
    vif.commit_ready = 0;
    vif.abort_req = 0;
    vif.st_drained_cnt = 0;
    vif.xlat_req_ready = 0;
    vif.xlat_rsp_valid = 0;
    vif.xlat_rsp = '0;
    vif.axi_rsp = '0;
    {issue_fire, commit_fire, compl_fire} = '0;
  endfunction

  // Every valid and ready output of the unit
  function bit outputs_low();
    return !vif.issue_ready && !vif.commit_valid && !vif.compl_valid && !vif.xlat_req_valid &&
        !vif.xlat_rsp_ready && !vif.axi_req.aw_valid && !vif.axi_req.w_valid &&
        !vif.axi_req.b_ready && !vif.axi_req.ar_valid && !vif.axi_req.r_ready;
  endfunction

  function string outputs_text();
    return $sformatf(
        "issue_ready %0d commit_valid %0d compl_valid %0d xlat_req_valid %0d xlat_rsp_ready %0d aw_valid %0d w_valid %0d b_ready %0d ar_valid %0d r_ready %0d",
        vif.issue_ready,
        vif.commit_valid,
        vif.compl_valid,
        vif.xlat_req_valid,
        vif.xlat_rsp_ready,
        vif.axi_req.aw_valid,
        vif.axi_req.w_valid,
        vif.axi_req.b_ready,
        vif.axi_req.ar_valid,
        vif.axi_req.r_ready
    );
  endfunction

  function void check_reset_outputs();
    log.check(outputs_low(), $sformatf(
              "reset: a valid or ready output is high while rst_ni is low (cycle %0d): %s",
              cycle,
              outputs_text()
              ));
  endfunction

  function void sample ();
    issue_fire = vif.issue_valid && vif.issue_ready;
    commit_fire = vif.commit_valid && vif.commit_ready;
    compl_fire = vif.compl_valid;
    rsp_q = vif.commit_rsp;
    rpt_q = vif.compl_rpt;
    if (trace_on && (vif.abort_req != rule_abort_q || vif.quiesced != quiesced_q))
      $display("%0d: abort_req_i %0d quiesced_o %0d", cycle, vif.abort_req, vif.quiesced);
    quiesced_q = vif.quiesced;
    quiesce_rule();
    tlb.sample();
    axi.sample();
  endfunction

  // While abort_req_i and quiesced_o are both high nothing is accepted and nothing is sent. A
  // translation request or AR already offered when quiesced_o rises stays offered until it is
  // taken, so only an offer left waiting in the cycle before may be high, with the same payload.
  function void rule_error(string channel, string what);
    if (rule_seen.exists(channel)) return;
    rule_seen[channel] = 1;
    log.error($sformatf(
              "quiesce rule: %s at cycle %0d while abort_req_i and quiesced_o are both high (abort at cycle %0d)",
              what,
              cycle,
              abort_start
              ));
  endfunction

  function void quiesce_rule();
    bit both = vif.abort_req && vif.quiesced;
    if (!both) rule_window = 0;
    else begin
      // one report per channel and window
      if (!rule_window) rule_seen.delete();
      rule_window = 1;
      quiet_cycles++;
      if (vif.axi_req.aw_valid)
        rule_error("AW", $sformatf(
                   "AWVALID high (addr 0x%0h len %0d)", vif.axi_req.aw.addr, vif.axi_req.aw.len));
      if (vif.axi_req.w_valid)
        rule_error("W", $sformatf(
                   "WVALID high (strb 0x%0h last %0d)", vif.axi_req.w.strb, vif.axi_req.w.last));
      if (vif.axi_req.ar_valid) begin
        if (!rule_ar_wait)
          rule_error("AR", $sformatf("ARVALID raised (addr 0x%0h)", vif.axi_req.ar.addr));
        else if (vif.axi_req.ar != rule_ar)
          rule_error("AR", $sformatf(
                     "AR payload changed from addr 0x%0h to 0x%0h while offered",
                     rule_ar.addr,
                     vif.axi_req.ar.addr
                     ));
        else quiet_offers++;
      end
      if (vif.xlat_req_valid) begin
        if (!rule_xlat_wait)
          rule_error(
              "translation", $sformatf(
              "xlat_req_valid_o raised (vpn 0x%0h store %0d)", vif.xlat_req.vpn, vif.xlat_req.store
              ));
        else if (vif.xlat_req != rule_xlat)
          rule_error("translation", $sformatf(
                     "translation request changed from vpn 0x%0h to 0x%0h while offered",
                     rule_xlat.vpn,
                     vif.xlat_req.vpn
                     ));
        else quiet_offers++;
      end
      if (vif.commit_valid) rule_error("commit", "commit_valid_o high");
      if (vif.compl_valid) rule_error("completion", "compl_valid_o high");
      if (vif.issue_ready && rule_abort_q) rule_error("issue", "issue_ready_o high");
    end
    rule_ar_wait = vif.axi_req.ar_valid && !vif.axi_rsp.ar_ready;
    rule_xlat_wait = vif.xlat_req_valid && !vif.xlat_req_ready;
    rule_ar = vif.axi_req.ar;
    rule_xlat = vif.xlat_req;
    rule_abort_q = vif.abort_req;
  endfunction

  // Handshakes of the cycle before on the memory and translation ports, with +TRACE
  function void trace_ports();
    if (axi.aw_fire)
      $display("%0d: AW addr 0x%0h len %0d", cycle - 1, axi.req_q.aw.addr, axi.req_q.aw.len);
    if (axi.w_fire)
      $display("%0d: W strb 0x%0h last %0d", cycle - 1, axi.req_q.w.strb, axi.req_q.w.last);
    if (axi.b_fire) $display("%0d: B", cycle - 1);
    if (axi.ar_fire)
      $display(
          "%0d: AR addr 0x%0h len %0d id %0d",
          cycle - 1,
          axi.req_q.ar.addr,
          axi.req_q.ar.len,
          axi.req_q.ar.id
      );
    if (tlb.req_fire)
      $display(
          "%0d: translation request vpn 0x%0h store %0d", cycle - 1, tlb.req_q.vpn, tlb.req_q.store
      );
    if (tlb.rsp_fire) $display("%0d: translation response", cycle - 1);
  endfunction

  function void apply();
    if (issue_fire) on_issue();
    if (commit_fire) on_response();
    if (compl_fire) on_report();
    if (trace_on) trace_ports();
    if (abort_active && quiesced_q && !quiesce_drop && hold_end < 0) quiesce_seen();
    if (hold_end >= 0 && cycle >= hold_end) quiesce_release();
    tlb.apply(cycle);
    axi.apply(cycle);
    drain_stores();
    retire_scalars();
    if (abort_wanted && !abort_active && !pres_valid && cycle >= abort_at) begin
      abort_active = 1;
      abort_wanted = 0;
      abort_start  = cycle;
      aborts++;
    end
    if (quiesce_drop) begin
      quiesce_drop = 0;
      log.check(!vif.quiesced || vif.abort_req, $sformatf(
                "abort: quiesced_o still high the cycle after abort_req_i fell (cycle %0d)", cycle
                ));
    end
  endfunction

  function void drive();
    // random aborts
    if (abort_pct_x1000 != 0 && !abort_active && !abort_wanted && inflight.size() != 0 &&
        $urandom_range(
            999
        ) < abort_pct_x1000) begin
      abort_wanted = 1;
      abort_at = cycle;
    end
    vif.abort_req = abort_active;
    vif.st_drained_cnt = st_drained;
    vif.commit_ready = $urandom_range(99) < commit_ready_pct;
    if (!pres_valid && !abort_active && !abort_wanted && !resend_pending && cycle >= issue_from)
      choose_issue();
    drive_issue();
    tlb.drive(cycle);
    axi.drive(cycle);
  endfunction

  function void drive_issue();
    vif.issue_valid = pres_valid;
    if (pres_valid) begin
      vif.issue_req.insn = pres.insn;
      vif.issue_req.rs1 = pres.rs1;
      vif.issue_req.rs2 = pres.rs2;
      vif.issue_req.frm = pres.frm;
      vif.issue_req.st_cnt = 16'(sst_sent);
    end
  endfunction

  // Offer the next instruction at once, outside the cycle loop. The cycle loop keeps offering
  // it until the issue handshake.
  function void offer_now();
    if (!pres_valid) choose_issue();
    drive_issue();
  endfunction

  // Next instruction for the issue port; scalar items are passed in program order
  function void choose_issue();
    if (inject_q.size() != 0) begin
      pres = inject_q[0];
      pres_valid = 1;
      return;
    end
    if (retire_idx <= barrier_idx) return;
    while (send_idx < prog.size()) begin
      bv_item it = prog[send_idx];
      case (it.kind)
        ItVec: begin
          if ($urandom_range(99) >= issue_pct) return;
          pres = it;
          pres_valid = 1;
          return;
        end
        ItSst: begin
          it.tag_ld = sent_ld;
          it.tag_st = sent_st;
          sst_sent++;
          send_idx++;
        end
        ItSld: begin
          it.tag_st   = sent_st;
          barrier_idx = send_idx;
          send_idx++;
          return;
        end
        ItSetRef: send_idx++;
        ItAbort: begin
          send_idx++;
          // an abort point fires once, not again when the program is re-sent after it
          if (it.wait_until >= 0) continue;
          it.wait_until = cycle;
          abort_wanted = 1;
          abort_at = cycle + it.cycles;
          return;
        end
        default: begin
          barrier_idx = send_idx;
          send_idx++;
          return;
        end
      endcase
    end
  endfunction

  function void on_issue();
    bv_flight_t f;
    f.item = pres;
    pres_valid = 0;
    if (inject_q.size() != 0 && pres == inject_q[0]) begin
      void'(inject_q.pop_front());
      f.idx = -1;
    end else begin
      f.idx = send_idx;
      send_idx++;
    end
    f.issue_cycle = cycle;
    if (f.item.send_cycle < 0) f.item.send_cycle = cycle;
    if (trace_on)
      $display(
          "%0d: issue insn 0x%08h rs1 0x%0h rs2 0x%0h st_cnt %0d (item %0d)",
          cycle,
          f.item.insn,
          f.item.rs1,
          f.item.rs2,
          sst_sent,
          f.idx
      );
    if (f.item.is_vload()) sent_ld++;
    if (f.item.is_vstore()) sent_st++;
    inflight.push_back(f);
    last_progress = cycle;
  endfunction

  function string hx(longint unsigned v);
    return $sformatf("0x%0h", v);
  endfunction

  function void on_response();
    bv_flight_t f;
    bv_exp_t e, x;
    bv_item it;
    string where;
    bit flags_known;
    int dut_vstart = int'(rsp_q.vstart);
    responses++;
    last_progress = cycle;
    if (inflight.size() == 0) begin
      log.error(
          $sformatf(
          "unexpected commit response (status %0d) with no instruction in flight", rsp_q.status));
      return;
    end
    if (abort_active && quiesced_q)
      log.error("commit response while abort_req_i and quiesced_o are both high");
    f  = inflight.pop_front();
    it = f.item;
    if (trace_on)
      $display(
          "%0d: response insn 0x%08h status %0d res 0x%0h cause %0d vstart %0d (item %0d)",
          cycle,
          it.insn,
          rsp_q.status,
          rsp_q.res,
          rsp_q.cause,
          rsp_q.vstart,
          f.idx
      );
    where = $sformatf("insn 0x%08h (program item %0d%s)", it.insn, f.idx,
                      it.label == "" ? "" : {", ", it.label});
    ref_model.rd_err = axi.rd_err;
    ref_model.beat_bytes = dbytes;
    ref_model.us_err_fault = us_err_either && rsp_q.status == RspException &&
        rsp_q.cause == CauseLoadAccess || fof_err_precise && it.is_vload() &&
        it.insn[27:26] == 2'd0 && it.insn[24:20] == LumFof;
    if (int'(rsp_q.status) < 3) begin
      it.rsp_count[rsp_q.status]++;
      if (it.rsp_first[rsp_q.status] < 0) it.rsp_first[rsp_q.status] = cycle;
    end
    it.rsp_res = rsp_q.res;
    e = ref_model.exec(it.insn, it.rs1, it.rs2, it.frm, -1, 1);
    if (f.idx >= 0)
      log.check(f.idx == retire_idx, $sformatf(
                "response order: %s answered while item %0d is oldest", where, retire_idx));
    case (rsp_q.status)
      RspCommitted: begin
        log.check(e.status == 0, $sformatf(
                  "%s: stimulus as listed, expected exception cause %0d tval %s vstart %0d, seen committed",
                  where,
                  e.cause,
                  hx(
                      e.tval
                  ),
                  e.exc_elem
                  ));
        flags_known = ref_model.fflags_known;
        x = ref_model.exec(it.insn, it.rs1, it.rs2, it.frm, -1, 0);
        if (it.fflags_set) begin
          if (x.fflags_known)
            log.check(x.fflags == it.fflags_exp, $sformatf(
                      "%s: reference model fflags 0x%0h differ from the independent 0x%0h",
                      where,
                      x.fflags,
                      it.fflags_exp
                      ));
          x.fflags = it.fflags_exp;
          x.fflags_known = 1;
          ref_model.fflags |= it.fflags_exp;
          ref_model.fflags_known = flags_known;
        end
        for (int k = f.idx + 1; f.idx >= 0 && k < prog.size() && prog[k].kind == ItSetRef; k++)
          check_set_ref(prog[k], 0);
        if (use_shadow && f.idx >= 0) void'(shadow.exec(it.insn, it.rs1, it.rs2, it.frm));
        check_result(where, it, x);
        // vector state certainly changed: a register element or vl/vtype was written
        if (x.is_vset || (!x.is_store && !x.is_csr && x.done_elems > x.elem_lo))
          log.check(rsp_q.vs_dirty, $sformatf("%s: vs_dirty expected 1, seen 0", where));
        if (it.is_vload()) committed_ld++;
        if (it.is_vstore()) committed_st++;
        begin
          bv_compl_exp_t c;
          c.item = it;
          c.vxsat = x.vxsat;
          c.fflags = x.fflags;
          c.fflags_known = !x.fp || x.fflags_known;
          c.idx = f.idx;
          c.issue_cycle = f.issue_cycle;
          c.commit_cycle = cycle;
          compl_q.push_back(c);
        end
        if (f.idx >= 0) begin
          retire_idx = f.idx + 1;
          apply_trace(it);
        end
      end
      RspException: begin
        bit axi_err = it.is_vload() && rsp_q.cause == CauseLoadAccess && axi.rd_err.size() != 0;
        exceptions++;
        if (exceptions > 2000) begin
          log.error("more than 2000 exception responses: stopping");
          hung = 1;
        end
        log.check(e.status == 1 && rsp_q.cause == e.cause, $sformatf(
                  "%s: expected %s, seen exception cause %0d tval %s vstart %0d",
                  where,
                  e.status ? $sformatf(
                      "exception cause %0d tval %s vstart %0d", e.cause, hx(e.tval), e.exc_elem
                  ) : "committed",
                  rsp_q.cause,
                  hx(
                      rsp_q.tval
                  ),
                  rsp_q.vstart
                  ));
        if (e.status == 1) begin
          log.check(dut_vstart == e.exc_elem, $sformatf(
                    "%s: exception vstart expected %0d, seen %0d", where, e.exc_elem, dut_vstart
                    ));
          log.check(rsp_q.tval == e.tval || rsp_q.tval == e.tval_alt, $sformatf(
                    "%s: exception tval expected %s, seen %s", where, hx(e.tval), hx(rsp_q.tval)
                    ));
        end
        x = ref_model.exec(it.insn, it.rs1, it.rs2, it.frm, e.cause == 2 ? -1 : dut_vstart, 0);
        check_trap_flags(where, dut_vstart);
        if (rsp_q.cause == 2) begin
          if (use_shadow && f.idx >= 0) void'(shadow.exec(it.insn, it.rs1, it.rs2, it.frm));
          trap(f.idx + 1, 0, 1);
        end else begin
          pages.clear(rsp_q.tval);
          pages.clear(e.tval);
          pages.clear(e.tval_alt);
          // the handler repairs the failing beat, and other injected errors stay armed
          if (axi_err) begin
            axi.rd_err.delete(pages.pa(rsp_q.tval) & ~64'(dbytes - 1));
            axi.rd_err.delete(pages.pa(e.tval) & ~64'(dbytes - 1));
          end
          trap(f.idx, dut_vstart, 1);
        end
      end
      RspInterrupted: begin
        interrupted++;
        it.interrupts++;
        log.check(abort_active, $sformatf("%s: interrupted response without abort_req_i", where));
        if (e.vstart_zero) begin
          log.check(dut_vstart == 0, $sformatf(
                    "%s: vstart-zero instruction interrupted, expected vstart 0, seen %0d",
                    where,
                    dut_vstart
                    ));
          // nothing lies below vstart 0, so a restarted instruction must not accrue twice
          log.check(
              rsp_q.fflags == 0, $sformatf(
              "%s: interrupted at vstart 0, expected fflags 0, seen 0x%0h", where, rsp_q.fflags));
        end else
          // an instruction stopped before its first EG reports its own vstart, even with no elements
          log.check(dut_vstart >= e.elem_lo &&
                    (dut_vstart < e.elem_hi || dut_vstart == e.elem_lo), $sformatf(
                    "%s: interrupted vstart %0d outside the element range %0d to %0d",
                    where,
                    dut_vstart,
                    e.elem_lo,
                    e.elem_hi - 1
                    ));
        if (e.status == 1)
          log.check(dut_vstart <= e.exc_elem, $sformatf(
                    "%s: interrupted at vstart %0d past the faulting element %0d",
                    where,
                    dut_vstart,
                    e.exc_elem
                    ));
        x = ref_model.exec(it.insn, it.rs1, it.rs2, it.frm, dut_vstart, 0);
        check_trap_flags(where, dut_vstart);
        trap(f.idx, dut_vstart, 1);
      end
      default:
      log.error($sformatf("%s: commit response with reserved status %0d", where, rsp_q.status));
    endcase
    ref_model.us_err_fault = 0;
  endfunction

  function void check_trap_flags(string where, int k);
    log.check(rsp_q.vxsat == ref_model.vxsat_below(k), $sformatf(
              "%s: trap response vxsat expected %0d, seen %0d",
              where,
              ref_model.vxsat_below(
                  k
              ),
              rsp_q.vxsat
              ));
    core_fflags |= rsp_q.fflags;
  endfunction

  function void check_result(string where, bv_item it, bv_exp_t x);
    bit [4:0] rd = it.insn[11:7];
    if (x.res_kind != 0 && (x.res_kind == 3 || rd != 0)) begin
      log.check(int'(rsp_q.res_kind) == x.res_kind, $sformatf(
                "%s: result kind expected %0d, seen %0d", where, x.res_kind, rsp_q.res_kind));
      if (x.res_known)
        log.check(rsp_q.res == x.res, $sformatf(
                  "%s: scalar result expected %s, seen %s", where, hx(x.res), hx(rsp_q.res)));
      else log.skipped++;
    end
    // a result read from undefined register bytes has no expected value
    if (it.has_res && x.res_known)
      log.check(rsp_q.res == it.res, $sformatf(
                "%s: scalar result expected %s (trace), seen %s", where, hx(it.res), hx(rsp_q.res)
                ));
    else if (it.has_res) log.skipped++;
  endfunction

  // A value from an independent implementation against the model's own, where it has one
  function void check_set_ref(bv_item it, bit need_known);
    logic [63:0] mine;
    bit known;
    ref_model.rd_elem(int'(it.addr), it.cycles, it.size, mine, known);
    if (known || need_known)
      log.check(known && mine == (it.data & bv_ref_model::msk(8 * it.size)), $sformatf(
                "reference model v%0d[%0d] = %s differs from the independent value %s",
                it.addr,
                it.cycles,
                known ? hx(
                    mine
                ) : "unknown",
                hx(
                    it.data
                )
                ));
  endfunction

  // Exception or interrupted response: flush, then resend from the trapping instruction
  function void trap(int idx, int vstart_value, bit set_vstart);
    inflight.delete();
    pres_valid = 0;
    inject_q.delete();
    sent_ld  = committed_ld;
    sent_st  = committed_st;
    sst_sent = sst_retired;
    if (idx < 0) idx = retire_idx;
    resend_idx = idx;
    resend_vstart = vstart_value;
    resend_vstart_valid = set_vstart;
    if (abort_active) resend_pending = 1;
    else do_resend();
  endfunction

  function void do_resend();
    resend_pending = 0;
    send_idx = resend_idx;
    retire_idx = resend_idx;
    barrier_idx = -1;
    if (resend_vstart_valid)
      foreach (after_trap[i]) begin
        bv_item c = new(ItVec);
        c.insn = after_trap[i].insn;
        c.rs1 = after_trap[i].rs1;
        c.rs2 = after_trap[i].rs2;
        c.injected = 1;
        c.label = after_trap[i].label;
        inject_q.push_back(c);
      end
    if (resend_vstart_valid) begin
      bv_item c = new(ItVec);
      c.insn = bv_asm::csrw(CsrVstart);
      c.rs1 = resend_vstart;
      c.injected = 1;
      c.label = "csrw vstart after trap";
      inject_q.push_back(c);
    end
    resend_vstart_valid = 0;
  endfunction

  function void quiesce_seen();
    int lat = int'(cycle - abort_start);
    quiesce_lat.push_back(lat);
    if (lat > max_quiesce) max_quiesce = lat;
    log.check(
        lat <= abort_bound, $sformatf(
        "abort at cycle %0d: quiesced_o after %0d cycles, bound %0d", abort_start, lat, abort_bound
        ));
    log.check(!vif.compl_pending, $sformatf(
              "abort at cycle %0d: compl_pending_o still high at quiesced_o", abort_start));
    hold_end = cycle + quiesce_hold;
    if (quiesce_hold == 0) quiesce_release();
  endfunction

  // The core drops abort_req_i and sends again everything without a response
  function void quiesce_release();
    hold_end = -1;
    if (!resend_pending) begin
      inflight.delete();
      sent_ld = committed_ld;
      sent_st = committed_st;
      sst_sent = sst_retired;
      resend_idx = retire_idx;
      resend_vstart_valid = 0;
    end
    abort_active = 0;
    quiesce_drop = 1;
    do_resend();
  endfunction

  function void on_report();
    bv_compl_exp_t c;
    reports++;
    if (compl_q.size() == 0) begin
      log.error($sformatf(
                "completion report at cycle %0d with no committed instruction pending", cycle));
      return;
    end
    c = compl_q.pop_front();
    c.item.compl_cycle = cycle;
    log.check(rpt_q.vxsat == c.vxsat, $sformatf(
              "completion report of insn 0x%08h: vxsat expected %0d, seen %0d",
              c.item.insn,
              c.vxsat,
              rpt_q.vxsat
              ));
    if (c.fflags_known)
      log.check(rpt_q.fflags == c.fflags, $sformatf(
                "completion report of insn 0x%08h: fflags expected 0x%0h, seen 0x%0h",
                c.item.insn,
                c.fflags,
                rpt_q.fflags
                ));
    core_fflags |= rpt_q.fflags;

    // trace fflags are accrued, so each one is checked in report order
    foreach (c.item.crecs[r])
    if (c.item.crecs[r].name == "fflags")
      log.check(core_fflags == 5'(c.item.crecs[r].value), $sformatf(
                "completion report of insn 0x%08h: accrued fflags expected 0x%0h (trace), seen 0x%0h",
                c.item.insn,
                c.item.crecs[r].value,
                core_fflags
                ));
  endfunction

  static function bit cnt_reached(bit [15:0] done, int tag);
    bit [15:0] d = done - 16'(tag);
    return !d[15];
  endfunction

  function void drain_stores();
    if (sbuf.size() == 0) return;
    if (cycle < sbuf[0].ready) return;
    if (!cnt_reached(
            vif.vld_done_cnt, sbuf[0].tag_ld
        ) || !cnt_reached(
            vif.vst_done_cnt, sbuf[0].tag_st
        ))
      return;
    begin
      bv_sbuf_t s = sbuf.pop_front();
      for (int b = 0; b < s.size; b++) phys.wr(pages.pa(s.addr + b), 8'(s.data >> (8 * b)));
      st_drained++;
      last_progress = cycle;
    end
  endfunction

  function bit quiet();
    return inflight.size() == 0 && sbuf.size() == 0 && compl_q.size() == 0 &&
           !vif.compl_pending && vif.vld_done_cnt == 16'(sent_ld) &&
           vif.vst_done_cnt == 16'(sent_st) && axi.writes_out == 0;
  endfunction

  function void retire_scalars();
    while (retire_idx < send_idx) begin
      bv_item it = prog[retire_idx];
      case (it.kind)
        ItVec:   return;
        ItSst: begin
          bv_sbuf_t s;
          s.addr   = it.addr;
          s.size   = it.size;
          s.data   = it.data;
          s.tag_ld = it.tag_ld;
          s.tag_st = it.tag_st;
          s.ready  = cycle + drain_delay;
          sbuf.push_back(s);
          ref_model.scalar_store(it.addr, it.size, it.data);
          if (use_shadow) shadow.scalar_store(it.addr, it.size, it.data);
          sst_retired++;
        end
        ItSld: begin
          longint unsigned got, want;
          if (sbuf.size() != 0 || !cnt_reached(vif.vst_done_cnt, it.tag_st)) return;
          got = 0;
          for (int b = it.size - 1; b >= 0; b--) got = (got << 8) | phys.rd(pages.pa(it.addr + b));
          want = vmem.rd_n(it.addr, it.size);
          log.check(got == want, $sformatf(
                    "scalar load 0x%0h size %0d (item %0d): expected %s, seen in memory %s",
                    it.addr,
                    it.size,
                    retire_idx,
                    hx(
                        want
                    ),
                    hx(
                        got
                    )
                    ));
        end
        ItCheck: begin
          if (!quiet()) return;
          final_compare(it.label);
        end
        ItWait: begin
          if (it.wait_until < 0) it.wait_until = cycle + it.cycles;
          if (cycle < it.wait_until) return;
          it.wait_until = -1;
        end
        ItArm: begin
          if (!quiet()) return;
          pages.set_fault(it.addr, it.data[0], it.size);
        end
        ItMark: begin
          if (!quiet()) return;
          mark_cycle = cycle;
          axi.clear_marks();
          log.note($sformatf("%s starts at cycle %0d", it.label, cycle));
        end
        ItSetRef: begin
          ref_model.wr_elem(int'(it.addr), it.cycles, it.size, it.data, 1);
          if (use_shadow) shadow.wr_elem(int'(it.addr), it.cycles, it.size, it.data, 1);
        end
        default: ;
      endcase
      retire_idx++;
      last_progress = cycle;
    end
  endfunction

  // Trace records after a retired instruction
  function void apply_trace(bv_item it);
    foreach (it.vrecs[r]) begin
      int bad = 0;
      for (int b = 0; b < vlen / 8; b++) begin
        int bi = it.vrecs[r].vreg * int'(vlen / 8) + b;
        if (ref_model.vk[bi] && ref_model.vr[bi] != it.vrecs[r].bytes[b]) bad++;
      end
      if (bad != 0) begin
        string want = "", mine = "";
        for (int b = int'(vlen / 8) - 1; b >= 0; b--) begin
          int bi = it.vrecs[r].vreg * int'(vlen / 8) + b;
          want = {want, $sformatf("%02h", it.vrecs[r].bytes[b])};
          mine = {mine, ref_model.vk[bi] ? $sformatf("%02h", ref_model.vr[bi]) : "??"};
        end
        log.note($sformatf("trace v%0d %s", it.vrecs[r].vreg, want));
        log.note($sformatf("model v%0d %s", it.vrecs[r].vreg, mine));
      end
      log.check(bad == 0, $sformatf(
                "reference model differs from the trace on v%0d after insn 0x%08h (%0d bytes)",
                it.vrecs[r].vreg,
                it.insn,
                bad
                ));

      // The trace fills only the bytes the model could not compute. An undefined byte keeps
      // no value, because Spike's zero for it need not be the unit's.
      for (int b = 0; b < vlen / 8; b++) begin
        int bi = it.vrecs[r].vreg * int'(vlen / 8) + b;
        if (ref_model.vk[bi]) continue;
        if (!ref_model.vfill[bi]) begin
          trace_undefined++;
          continue;
        end
        ref_model.vr[bi] = it.vrecs[r].bytes[b];
        ref_model.vk[bi] = 1;
        ref_model.vfill[bi] = 0;
      end
    end
    foreach (it.crecs[c]) begin
      longint unsigned mine;
      case (it.crecs[c].name)
        "vl": mine = ref_model.vl;
        "vstart": mine = ref_model.vstart;
        "vxsat": mine = ref_model.vxsat;
        "vxrm": mine = ref_model.vxrm;
        "vtype":
        mine = ref_model.vill ? 64'h8000_0000_0000_0000 :
            {56'd0, ref_model.vma, ref_model.vta, ref_model.vsew, ref_model.vlmul};
        "fflags": begin
          ref_model.fflags = 5'(it.crecs[c].value);
          ref_model.fflags_known = 1;
          continue;
        end
        default: continue;
      endcase
      log.check(mine == it.crecs[c].value, $sformatf(
                "reference model %s %s differs from the trace %s after insn 0x%08h",
                it.crecs[c].name,
                hx(
                    mine
                ),
                hx(
                    it.crecs[c].value
                ),
                it.insn
                ));
    end
  endfunction

  // Memory images, store order and flags
  function string region_of(longint unsigned a, output int key);
    key = -1;
    if (a >= dump_base && a < dump_base + 4 * vlen) begin
      key = 100000 + int'((a - dump_base) / (vlen / 8));
      return $sformatf("register v%0d", (a - dump_base) / (vlen / 8));
    end
    foreach (region_base[i])
    if (a >= region_base[i] && a < region_base[i] + region_size[i]) begin
      key = i;
      return region_desc[i];
    end
    key = 200000 + int'(a >> 12);
    return $sformatf("memory page 0x%0h", a >> 12 << 12);
  endfunction

  function void final_compare(string label);
    int bad = 0;
    int skipped = 0;
    int nonzero = 0;
    int groups = 0;
    longint unsigned addrs[longint unsigned];
    int gcount[int];
    string gtext[int];
    longint unsigned vpn_of[longint unsigned];
    // physical pages back to virtual ones, through the page map or else the identity
    foreach (pages.map[v]) vpn_of[pages.map[v]] = v;
    foreach (vmem.data[a]) addrs[a] = 1;
    foreach (phys.data[a])
    addrs[vpn_of.exists(a >> 12) ? (vpn_of[a>>12] << 12) | (a & 64'hfff) : a] = 1;
    foreach (addrs[a]) begin
      byte unsigned want = vmem.rd(a);
      byte unsigned got = phys.rd(pages.pa(a));
      int key;
      string what;
      if (!vmem.known(a)) begin
        skipped++;
        if (got != 0) nonzero++;
        continue;
      end
      if (want == got) continue;
      bad++;
      what = region_of(a, key);
      if (!gcount.exists(key)) begin
        gcount[key] = 0;
        gtext[key] = $sformatf("%s: %s: first at 0x%0h expected 0x%02h, seen 0x%02h", label, what,
                               a, want, got);
      end
      gcount[key]++;
    end
    foreach (gcount[k]) begin
      groups++;
      if (groups <= 40) log.error($sformatf("%s (%0d bytes differ)", gtext[k], gcount[k]));
    end
    if (groups > 40) log.error($sformatf("%s: %0d more regions differ", label, groups - 40));
    log.check(1, "");
    log.skipped += skipped;
    if (skipped != 0)
      log.note($sformatf(
               "%s: %0d bytes not compared (reference value unknown: FP without a trace value or a register never written), %0d of them not zero in the unit's memory",
               label,
               skipped,
               nonzero
               ));
    if (ref_model.fflags_known)
      log.check(core_fflags == ref_model.fflags, $sformatf(
                "%s: fflags expected 0x%0h, seen 0x%0h", label, ref_model.fflags, core_fflags));
    log.note($sformatf("%s: %0d bytes compared, %0d mismatches", label, addrs.size() - skipped, bad
             ));
  endfunction

  function string byte_list(byte unsigned values[$], bit unknown[$]);
    string text = "";
    foreach (values[i])
    text = {text, i == 0 ? "" : " ", (i < unknown.size() && unknown[i]) ? "??" : $sformatf("%02h", values[i])};
    return text;
  endfunction

  // Stores reached every address in program order: per address, the distinct values written
  // match. A write of a value the reference does not know (a register byte never written since
  // reset) can match anything, so such an address is checked only from its last unknown write on.
  function void store_order_check();
    int bad = 0;
    int partial = 0;
    foreach (vmem.wlog[a]) begin
      byte unsigned want[$], got[$];
      bit wunk[$], none[$];
      int last_unknown = -1;
      int first;
      longint unsigned pa = pages.pa(a);
      // a wrong final value is reported by the memory comparison already
      if (vmem.known(a) && vmem.rd(a) != phys.rd(pa)) continue;
      foreach (vmem.wlog[a][i])
      if (i == 0 || vmem.wlog_unknown[a][i] || vmem.wlog_unknown[a][i-1] ||
          vmem.wlog[a][i] != vmem.wlog[a][i-1]) begin
        want.push_back(vmem.wlog[a][i]);
        wunk.push_back(vmem.wlog_unknown[a][i]);
      end
      if (phys.wlog.exists(pa))
        foreach (phys.wlog[pa][i])
        if (i == 0 || phys.wlog[pa][i] != phys.wlog[pa][i-1]) got.push_back(phys.wlog[pa][i]);
      foreach (wunk[i]) if (wunk[i]) last_unknown = i;
      if (last_unknown >= 0) begin
        // the unit's own value of the unknown write may equal the next one and merge with it,
        // so the seen list must end with the known writes after it
        bit ok;
        partial++;
        first = got.size() - (want.size() - last_unknown - 1);
        ok = first >= 0;
        for (int i = last_unknown + 1; ok && i < want.size(); i++)
        if (got[first+i-last_unknown-1] != want[i]) ok = 0;
        if (!ok) begin
          bad++;
          if (bad <= 10)
            log.error($sformatf(
                      "store order at 0x%0h: expected the writes after the last unknown one in program order (%s), seen %0d (%s)",
                      a,
                      byte_list(want, wunk),
                      got.size(),
                      byte_list(got, none)
                      ));
        end
      end else if (want.size() != got.size()) begin
        bad++;
        if (bad <= 10)
          log.error($sformatf(
                    "store order at 0x%0h: expected %0d distinct writes in program order (%s), seen %0d (%s)",
                    a,
                    want.size(),
                    byte_list(want, wunk),
                    got.size(),
                    byte_list(got, none)
                    ));
      end else begin
        foreach (want[i])
        if (want[i] != got[i]) begin
          bad++;
          if (bad <= 10)
            log.error($sformatf(
                      "store order at 0x%0h: write %0d expected 0x%02h, seen 0x%02h",
                      a,
                      i,
                      want[i],
                      got[i]
                      ));
          break;
        end
      end
    end
    if (partial != 0)
      log.note($sformatf(
               "store order: %0d addresses had a write of unknown value and were checked from their last such write",
               partial
               ));
    log.check(bad == 0, $sformatf("store order: %0d addresses out of program order", bad));
  endfunction

  function void shadow_compare();
    int bad = 0;
    for (int i = 0; i < 32 * int'(vlen / 8); i++)
    if (ref_model.vk[i] && shadow.vk[i] && ref_model.vr[i] != shadow.vr[i]) bad++;
    foreach (shadow_mem.data[a]) if (vmem.known(a) && vmem.rd(a) != shadow_mem.data[a]) bad++;
    log.check(bad == 0, $sformatf(
              "resumed run differs from the unbroken run in %0d bytes (registers and memory)", bad
              ));
    log.check(ref_model.vl == shadow.vl && ref_model.vxsat == shadow.vxsat, $sformatf(
              "resumed run: vl %0d vxsat %0d, unbroken run: vl %0d vxsat %0d",
              ref_model.vl,
              ref_model.vxsat,
              shadow.vl,
              shadow.vxsat
              ));
  endfunction

  function void end_checks();
    if (hung || $test$plusargs("MODEL_ONLY")) return;
    axi.end_checks();
    store_order_check();
    if (use_shadow) shadow_compare();
    log.check(compl_q.size() == 0, $sformatf("completion reports missing: %0d", compl_q.size()));
    if (!expect_bus_err)
      log.check(!vif.bus_err_irq, "bus_err_irq_o high with no AXI error injected");
  endfunction

  function void report_stats();
    $display(
        "measured: cycles %0d, responses %0d, completion reports %0d, exceptions %0d, aborts %0d, interrupted %0d",
        cycle, responses, reports, exceptions, aborts, interrupted);
    $display(
        "measured: AXI AR %0d, R beats %0d, AW %0d, W beats %0d, B %0d, max reads out %0d, max writes out %0d, translations %0d (max out %0d)",
        axi.ar_count, axi.r_beats, axi.aw_count, axi.w_beats, axi.b_count, axi.max_reads_seen,
        axi.max_writes_seen, tlb.requests, tlb.max_seen);
    if (quiet_cycles != 0)
      $display(
          "measured: %0d cycles with abort_req_i and quiesced_o both high, %0d of them with a request offered before",
          quiet_cycles,
          quiet_offers
      );
    if (quiesce_lat.size() != 0)
      $display(
          "measured: abort to quiesced_o, worst %0d cycles over %0d aborts (bound %0d)",
          max_quiesce,
          quiesce_lat.size(),
          abort_bound
      );
  endfunction
endclass
