// Commit and trap: in-order window of tags, commit responses and completion reports.
// The oldest uncommitted tag commits once it is known not to fault and the charge of all
// committed, incomplete work plus its own fits the commit budget. A fault or an interrupt stop
// on it is answered instead, and everything younger is killed and decode flushed. Committed
// tags leave the window in order with their completion report. The committed copies of vtype,
// vl, vstart, vxrm and vxsat that decode reloads on a flush sit in bv_commit_csr.
module bv_commit
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_mem_pkg::*;
#(
    parameter bv_cfg_t Cfg          = BvDefaultCfg,
    parameter type     commit_rsp_t = bv_commit_rsp_t,
    parameter type     compl_rpt_t  = bv_compl_rpt_t,
    parameter type     uop_t        = bv_uop_t,
    parameter type     done_t       = bv_done_t,
    parameter type     iss2cm_t     = bv_iss2cm_t,
    parameter type     cm2iss_t     = bv_cm2iss_t,
    parameter type     buserr_t     = bv_buserr_t,
    parameter type     ld_err_t     = bv_ld_err_t,
    parameter type     ld_err_ans_t = bv_ld_err_ans_t,
    parameter type     info_t       = bv_cm_info_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         disp_valid_i,
    // Commit reads a few fields of the micro-op
    // verilator lint_off UNUSEDSIGNAL
    input  uop_t                         disp_uop_i,
    // verilator lint_on UNUSEDSIGNAL
    input  iss2cm_t                      iss2cm_i,
    output cm2iss_t                      cm2iss_o,
    input  done_t       [  NumUnits-1:0] done_i,
    input  logic                         lsu_safe_valid_i,
    input  logic        [tag_w(Cfg)-1:0] lsu_safe_tag_i,
    input  logic                         lsu_land_valid_i,
    input  logic        [tag_w(Cfg)-1:0] lsu_land_tag_i,
    input  logic        [  NumUnits-1:0] unit_idle_i,
    input  buserr_t                      buserr_i,
    input  ld_err_t                      ld_err_i,
    output ld_err_ans_t                  ld_err_ans_o,
    output logic        [Cfg.Window-1:0] kill_o,
    output logic        [Cfg.Window-1:0] wr_perm_o,
    output logic        [tag_w(Cfg)-1:0] head_tag_o,
    output logic                         abort_o,
    output logic        [tag_w(Cfg)-1:0] abort_tag_o,
    output logic                         commit_valid_o,
    input  logic                         commit_ready_i,
    output commit_rsp_t                  commit_rsp_o,
    output logic                         compl_valid_o,
    output compl_rpt_t                   compl_rpt_o,
    output logic                         compl_pending_o,
    input  logic                         abort_req_i,
    output logic                         quiesced_o,
    output logic                         bus_err_irq_o
);

  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned PtrW = TagW + 1;
  localparam int unsigned SumW = ChargeW + TagW;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [PtrW-1:0] ptr_t;

  // Window
  logic          [Window-1:0] valid_q;
  logic          [Window-1:0] committed_q;
  logic          [Window-1:0] done_q;
  logic          [Window-1:0] safe_q;
  logic          [Window-1:0] landed_q;
  logic          [Window-1:0] err_q;
  info_t                      info_q        [Window];
  logic          [       4:0] head_fflags;
  logic                       head_vxsat;
  ptr_t                       head_q;
  ptr_t                       cm_q;
  ptr_t                       tail_q;

  // Committed state
  bv_vtype_t                  arch_vtype;
  logic          [       9:0] arch_vl;
  logic          [       9:0] arch_vstart;
  logic          [       1:0] arch_vxrm;
  logic                       arch_vxsat;
  logic          [      63:0] syndrome;

  // Control
  logic          [Window-1:0] kill_q;
  logic                       flush_q;
  logic                       ff_done_q;
  logic          [       9:0] ff_vl_q;
  logic                       rsp_valid_q;
  tag_t                       rsp_tag_q;
  commit_rsp_t                rsp_q;
  logic                       compl_valid_q;
  compl_rpt_t                 compl_q;

  // Oldest uncommitted tag
  tag_t                       cand;
  logic                       cand_valid;
  // verilator lint_off UNUSEDSIGNAL
  info_t                      cand_info;
  // verilator lint_on UNUSEDSIGNAL
  bv_cm_result_t              cand_result;
  tag_t                       head;
  logic                       window_empty;

  assign cand = cm_q[TagW-1:0];
  assign cand_valid = (cm_q != tail_q);
  assign cand_info = info_q[cand];
  assign head = head_q[TagW-1:0];
  assign window_empty = (head_q == tail_q);

  // Charge of committed, incomplete work
  function automatic logic [ChargeW-1:0] live_charge(logic [ChargeW-1:0] charge, logic landed);
    if (landed && (charge >= ChargeW'(MemCharge))) begin
      return charge - ChargeW'(MemCharge - MemLandedCharge);
    end
    return charge;
  endfunction

  logic [SumW-1:0] charge_sum;
  logic [ChargeW-1:0] cand_charge;
  logic [Window-1:0] store_live;
  logic store_run;
  logic [SumW-1:0] budget_left;

  // Summed as a balanced tree, because a chain of Window adds does not fit the cycle
  logic [SumW-1:0] charge_tree[2*Window-1];

  always_comb begin
    for (int t = 0; t < Window; t++) begin
      charge_tree[Window-1+t] = (valid_q[t] && committed_q[t] && !done_q[t]) ?
          SumW'(live_charge(info_q[t].charge, landed_q[t])) : '0;
    end
    for (int n = Window - 2; n >= 0; n--) begin
      charge_tree[n] = charge_tree[2*n+1] + charge_tree[2*n+2];
    end
  end

  assign charge_sum  = charge_tree[0];

  assign cand_charge = live_charge(cand_info.charge, landed_q[cand]);

  // Write round trip, charged once while any committed store is incomplete
  always_comb begin
    for (int t = 0; t < Window; t++) begin
      store_live[t] = valid_q[t] && committed_q[t] && !done_q[t] && info_q[t].store_run;
    end
  end

  assign store_run = (store_live != '0) || cand_info.store_run;
  assign budget_left = store_run ? SumW'(Cfg.CommitBudget - StoreRunCharge) :
      SumW'(Cfg.CommitBudget);

  // Commit decision
  logic abort_active;
  logic abort_start;
  logic abort_waiting_d;
  logic abort_flush;
  logic abort_busy;
  logic rsp_free;
  logic cand_fault;
  logic cand_safe;
  logic err_now;
  logic safe_now;
  logic budget_ok;
  logic do_commit;
  logic do_fault;

  assign rsp_free   = !rsp_valid_q || commit_ready_i;
  assign cand_fault = done_q[cand] && (cand_result.exc || cand_result.intr);

  // The LSU names a store safe in the cycle it can start, so the report is taken in its own
  // cycle. Waiting for the registered flag would give the next store write permission a cycle
  // late and leave a gap after the first store of a stream.
  assign safe_now   = lsu_safe_valid_i && (lsu_safe_tag_i == cand);

  always_comb begin
    if (done_q[cand]) begin
      cand_safe = 1'b1;
    end else if (err_q[cand] || err_now) begin
      cand_safe = 1'b0;
    end else if (cand_info.long_op || cand_info.returns_scalar || cand_info.fof) begin
      cand_safe = 1'b0;
    end else begin
      cand_safe = !cand_info.mem_safe || safe_q[cand] || safe_now;
    end
  end

  // The charges and the budget are derived next to their definitions in bv_ctrl_pkg
  assign budget_ok = done_q[cand] || ((charge_sum + SumW'(cand_charge)) <= budget_left);
  assign do_fault = cand_valid && cand_fault && rsp_free;
  // From the first cycle of abort_req_i only a tag whose done report has arrived may commit,
  // and a fault already recorded on the candidate is answered as an exception, not aborted.
  // A response presented before the abort stays valid until the core takes it.
  assign do_commit = cand_valid && !cand_fault && cand_safe && budget_ok && rsp_free &&
      (!abort_active || done_q[cand]);

  // Load read errors
  logic                 err_record;
  tag_t                 err_record_tag;
  logic    [       9:0] err_record_elem;
  logic    [      63:0] err_record_tval;
  logic    [Window-1:0] err_set;
  buserr_t              syn_err;

  bv_commit_ld_err #(
      .Cfg         (Cfg),
      .ld_err_t    (ld_err_t),
      .ld_err_ans_t(ld_err_ans_t),
      .buserr_t    (buserr_t)
  ) u_ld_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld_err_i     (ld_err_i),
      .valid_i      (valid_q),
      .committed_i  (committed_q),
      .cand_i       (cand),
      .cand_hit_o   (err_now),
      .set_o        (err_set),
      .record_o     (err_record),
      .record_tag_o (err_record_tag),
      .record_elem_o(err_record_elem),
      .record_tval_o(err_record_tval),
      .ans_o        (ld_err_ans_o),
      .buserr_i     (buserr_i),
      .syn_err_o    (syn_err)
  );

  // Kill set. A flush names the oldest tag it kills, the candidate on a fault and the tag behind
  // it on an abort, and the kill vector holds every position from that tag to the youngest tag
  // dispatched, the one dispatched in this cycle included. Positions past the tail hold no
  // uncommitted tag and are left alone.
  logic [Window-1:0] kill_fault;
  logic [Window-1:0] kill_abort;
  logic [Window-1:0] kill_next;
  ptr_t              used_ahead;
  ptr_t              cand_age;
  tag_t              disp_tag;

  assign disp_tag   = disp_uop_i.tag;
  assign used_ahead = (tail_q - head_q) + PtrW'(disp_valid_i);
  assign cand_age   = cm_q - head_q;

  always_comb begin
    for (int t = 0; t < Window; t++) begin
      ptr_t age;
      age = PtrW'(tag_t'(tag_t'(t) - head));
      kill_fault[t] = (age >= cand_age) && (age < used_ahead);
      kill_abort[t] = (age > cand_age) && (age < used_ahead);
    end
    if (do_fault) begin
      kill_next = kill_fault;
    end else if (abort_start) begin
      kill_next = cand_valid ? kill_abort : kill_fault;
    end else begin
      kill_next = '0;
    end
  end

  // Retirement with the completion report
  logic retire;

  assign retire = (head_q != cm_q) && done_q[head] && !(rsp_valid_q && (rsp_tag_q == head));

  // Abort sequence
  logic quiet_ready;

  assign quiet_ready = window_empty && !rsp_valid_q && (&unit_idle_i) && (kill_q == '0);

  bv_commit_abort u_abort (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_req_i   (abort_req_i),
      .cand_valid_i  (cand_valid),
      .quiet_ready_i (quiet_ready),
      .active_o      (abort_active),
      .start_o       (abort_start),
      .waiting_next_o(abort_waiting_d),
      .flush_o       (abort_flush),
      .busy_o        (abort_busy),
      .quiesced_o    (quiesced_o)
  );

  // Next state of the window. Write permission and the abort leave registers, so they are formed
  // here from the next state, and the units see them in the same cycle as before.
  ptr_t              head_d;
  ptr_t              cm_d;
  ptr_t              tail_d;
  logic [Window-1:0] valid_d;
  logic [Window-1:0] committed_d;
  logic [Window-1:0] done_d;
  logic [Window-1:0] safe_d;
  logic [Window-1:0] landed_d;
  logic [Window-1:0] err_d;

  always_comb begin
    head_d = head_q + PtrW'(retire);
    cm_d   = cm_q + PtrW'(do_commit);
    if (do_fault) begin
      tail_d = cm_q;
    end else if (abort_start) begin
      tail_d = cand_valid ? cm_q + 1'b1 : cm_q;
    end else begin
      tail_d = tail_q + PtrW'(disp_valid_i);
    end
  end

  always_comb begin
    valid_d = valid_q;
    committed_d = committed_q;
    done_d = done_q;
    safe_d = safe_q;
    landed_d = landed_q;
    err_d = err_q;
    if (disp_valid_i) begin
      valid_d[disp_tag] = 1'b1;
      committed_d[disp_tag] = 1'b0;
      done_d[disp_tag] = iss2cm_i.dec_done.valid;
      safe_d[disp_tag] = 1'b0;
      landed_d[disp_tag] = 1'b0;
      err_d[disp_tag] = 1'b0;
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (done_i[u].valid && valid_q[done_i[u].tag]) begin
        done_d[done_i[u].tag] = 1'b1;
      end
    end
    if (lsu_safe_valid_i && valid_q[lsu_safe_tag_i]) begin
      safe_d[lsu_safe_tag_i] = 1'b1;
    end
    if (lsu_land_valid_i && valid_q[lsu_land_tag_i]) begin
      landed_d[lsu_land_tag_i] = 1'b1;
    end
    err_d = err_d | err_set;
    if (do_commit) begin
      committed_d[cand] = 1'b1;
    end
    if (retire) begin
      valid_d[head] = 1'b0;
      committed_d[head] = 1'b0;
    end
    for (int t = 0; t < Window; t++) begin
      if (kill_next[t]) begin
        valid_d[t] = 1'b0;
        done_d[t]  = 1'b0;
        err_d[t]   = 1'b0;
      end
    end
  end

  // Write permission: committed tags and the oldest uncommitted tag
  logic [Window-1:0] wr_perm_d;
  logic              abort_d;
  tag_t              cand_d;
  logic              cand_valid_d;

  assign cand_d = cm_d[TagW-1:0];
  assign cand_valid_d = (cm_d != tail_d);

  always_comb begin
    for (int t = 0; t < Window; t++) begin
      wr_perm_d[t] = valid_d[t] && (committed_d[t] || (cand_valid_d && (tag_t'(t) == cand_d)));
    end
  end

  // The abort names the oldest uncommitted tag until it reports
  assign abort_d = abort_waiting_d && cand_valid_d && !done_d[cand_d];

  // Pointers, window entries and the registered outputs
  logic [Window-1:0] wr_perm_q;
  logic              abort_q;
  tag_t              abort_tag_q;

  // The abort tag holds the same value as the low bits of cm_q. Synthesis merges registers with
  // one input, and the merged register's fan-out inside commit put the units' copy at the end of
  // a long buffer chain, so this one loads only on a change and stays apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_tag_q <= '0;
    end else if (abort_tag_q != cand_d) begin
      abort_tag_q <= cand_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      cm_q <= '0;
      tail_q <= '0;
      kill_q <= '0;
      flush_q <= 1'b0;
      valid_q <= '0;
      committed_q <= '0;
      done_q <= '0;
      safe_q <= '0;
      landed_q <= '0;
      err_q <= '0;
      wr_perm_q <= '0;
      abort_q <= 1'b0;
    end else begin
      kill_q <= kill_next;
      flush_q <= do_fault || abort_start || abort_flush;
      head_q <= head_d;
      cm_q <= cm_d;
      tail_q <= tail_d;
      valid_q <= valid_d;
      committed_q <= committed_d;
      done_q <= done_d;
      safe_q <= safe_d;
      landed_q <= landed_d;
      err_q <= err_d;
      wr_perm_q <= wr_perm_d;
      abort_q <= abort_d;
    end
  end

  // Window entries
  logic stop_valid;
  logic stop_lost;
  logic stop_exc;
  tag_t stop_tag;

  bv_commit_entry #(
      .Cfg     (Cfg),
      .uop_t   (uop_t),
      .done_t  (done_t),
      .iss2cm_t(iss2cm_t),
      .info_t  (info_t)
  ) u_entry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .disp_valid_i     (disp_valid_i),
      .disp_uop_i       (disp_uop_i),
      .iss2cm_i         (iss2cm_i),
      .done_i           (done_i),
      .valid_i          (valid_q),
      .head_i           (head),
      .err_record_i     (err_record),
      .err_record_tag_i (err_record_tag),
      .err_record_elem_i(err_record_elem),
      .err_record_tval_i(err_record_tval),
      .info_o           (info_q),
      .cand_i           (cand),
      .cand_err_i       (err_q[cand]),
      .cand_result_o    (cand_result),
      .head_fflags_o    (head_fflags),
      .head_vxsat_o     (head_vxsat),
      .stop_valid_o     (stop_valid),
      .stop_lost_o      (stop_lost),
      .stop_exc_o       (stop_exc),
      .stop_tag_o       (stop_tag)
  );

  // Committed copies and the bus-error syndrome
  bv_commit_csr #(
      .Cfg     (Cfg),
      .info_t  (info_t),
      .buserr_t(buserr_t)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_i      (do_commit),
      .fault_i       (do_fault),
      .cand_info_i   (cand_info),
      .cand_trim_i   (cand_result.trim),
      .cand_stop_i   (cand_result.vstart),
      .cand_vxsat_i  (cand_result.vxsat),
      .retire_vxsat_i(retire && head_vxsat),
      .buserr_i      (syn_err),
      .vtype_o       (arch_vtype),
      .vl_o          (arch_vl),
      .vstart_o      (arch_vstart),
      .vxrm_o        (arch_vxrm),
      .vxsat_o       (arch_vxsat),
      .syndrome_o    (syndrome)
  );

  // Fault-only-first resolution for decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ff_done_q <= 1'b0;
      ff_vl_q   <= '0;
    end else begin
      ff_done_q <= 1'b0;
      for (int u = 0; u < NumUnits; u++) begin
        if (done_i[u].valid && valid_q[done_i[u].tag] && !kill_next[done_i[u].tag] &&
            info_q[done_i[u].tag].fof && !done_i[u].exc && !done_i[u].intr) begin
          ff_done_q <= 1'b1;
          ff_vl_q   <= done_i[u].vl_trim ? done_i[u].vstart : info_q[done_i[u].tag].vl;
        end
      end
    end
  end

  // Commit response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_tag_q <= '0;
      rsp_q <= '0;
    end else if (do_commit || do_fault) begin
      rsp_valid_q <= 1'b1;
      rsp_tag_q <= cand;
      rsp_q <= '0;
      if (do_fault) begin
        rsp_q.status <= cand_result.exc ? RspException : RspInterrupted;
        rsp_q.cause <= cand_result.exc ? cand_result.cause : '0;
        rsp_q.tval <= cand_result.exc ? cand_result.value : '0;
        rsp_q.vstart <= cand_result.vstart;
        rsp_q.vs_dirty <= cand_result.intr || (cand_result.vstart != cand_info.vstart);
        rsp_q.fflags <= cand_result.fflags;
        rsp_q.vxsat <= cand_result.vxsat;
      end else begin
        rsp_q.status <= RspCommitted;
        rsp_q.res_kind <= cand_info.res_kind;
        rsp_q.res <= (cand_info.res_kind == ResNone) ? '0 : cand_result.value;
        rsp_q.vs_dirty <= cand_info.vs_dirty;
        if (cand_info.set_vstart) begin
          rsp_q.vstart <= cand_info.new_vstart;
        end else if (cand_info.keep_vstart) begin
          rsp_q.vstart <= arch_vstart;
        end
      end
    end else if (commit_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  // Completion report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compl_valid_q <= 1'b0;
      compl_q <= '0;
    end else begin
      compl_valid_q <= retire;
      if (retire) begin
        compl_q.fflags <= head_fflags;
        compl_q.vxsat  <= head_vxsat;
      end
    end
  end

  // Outputs
  assign kill_o = kill_q;
  assign wr_perm_o = wr_perm_q;
  assign head_tag_o = head;
  assign abort_o = abort_q;
  assign abort_tag_o = abort_tag_q;
  assign commit_valid_o = rsp_valid_q;
  assign commit_rsp_o = rsp_q;
  assign compl_valid_o = compl_valid_q;
  assign compl_rpt_o = compl_q;
  assign compl_pending_o = (head_q != cm_q);
  assign bus_err_irq_o = syndrome[SynValidBit];

  always_comb begin
    cm2iss_o = '0;
    cm2iss_o.tag_free = ((tail_q - head_q) != PtrW'(Window)) && (kill_q == '0) && !flush_q;
    cm2iss_o.tag_next = UopTagW'(tail_q[TagW-1:0]);
    cm2iss_o.flush = flush_q;
    cm2iss_o.busy = abort_busy;
    cm2iss_o.trap_pending = rsp_valid_q && (rsp_q.status != RspCommitted);
    cm2iss_o.vtype = arch_vtype;
    cm2iss_o.vl = arch_vl;
    cm2iss_o.vxrm = arch_vxrm;
    cm2iss_o.vstart = arch_vstart;
    cm2iss_o.older_done = window_empty;
    cm2iss_o.vxsat = arch_vxsat;
    cm2iss_o.buserr_syn = syndrome;
    cm2iss_o.ff_done = ff_done_q;
    cm2iss_o.ff_vl = ff_vl_q;
  end

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_rsp_o
  ));
  a_disp_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_i |-> (disp_tag == tail_q[TagW-1:0]) && cm2iss_o.tag_free);
  a_kill_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kill_o & committed_q) == '0);
  a_perm_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_perm_o & ~(committed_q | valid_q)) == '0);
  a_quiesced_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiesced_o |-> abort_req_i && window_empty && (&unit_idle_i));
  a_no_dispatch_in_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kill_o != '0) |-> !disp_valid_i);
  a_no_dispatch_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_busy |-> !disp_valid_i);
  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail_q - head_q) <= PtrW'(Window));
  a_commit_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cm_q - head_q) <= (tail_q - head_q));
  a_abort_names_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_o |-> valid_q[abort_tag_o] && !committed_q[abort_tag_o] && wr_perm_o[abort_tag_o]);
  a_scalar_units :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(done_i[UnitAlu].res_valid || done_i[UnitMdu].res_valid || done_i[UnitFpu].res_valid ||
      done_i[UnitLsu].res_valid));
  a_lost_stop_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_valid && stop_lost |-> stop_exc || kill_next[stop_tag]);
  // A precise read error stops the load, except a fault-only-first load that trimmed vl below
  // the failing element and completed
  a_err_no_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_commit && !(done_q[cand] && cand_info.fof && cand_result.trim) |-> !err_q[cand] && !err_now);
  a_err_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_err_i.valid && valid_q[tag_t'(ld_err_i.tag)] |-> !done_q[tag_t'(ld_err_i.tag)]);
  a_committed_no_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_commit |-> !cand_fault);
  a_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_commit && !done_q[cand] |-> (charge_sum + SumW'(cand_charge)) <=
      SumW'(Cfg.CommitBudget));
  a_budget_store_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_commit && !done_q[cand] && store_run |-> (charge_sum + SumW'(cand_charge) +
      SumW'(StoreRunCharge)) <= SumW'(Cfg.CommitBudget));
  a_land_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_land_valid_i |-> valid_q[lsu_land_tag_i]);

  // The registered write permission and abort equal their forms on the current window
  logic [Window-1:0] wr_perm_now;

  always_comb begin
    for (int t = 0; t < Window; t++) begin
      wr_perm_now[t] = valid_q[t] && (committed_q[t] || (cand_valid && (tag_t'(t) == cand)));
    end
  end

  a_perm_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_perm_o == wr_perm_now);
  a_abort_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_o |-> cand_valid && (abort_tag_o == cand) && !done_q[cand]);
  a_abort_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_busy && cand_valid && !done_q[cand] |-> abort_o);
`endif

endmodule
