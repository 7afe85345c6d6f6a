// Proof harness of the commit unit: no architectural write happens at or past a faulting vstart
module bv_fv_commit
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_mem_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvReducedCfg
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [tag_w(Cfg)-1:0] watch_tag_i,
    input logic                        disp_valid_i,
    input bv_uop_t                     disp_uop_i,
    input bv_iss2cm_t                  iss2cm_i,
    input bv_done_t   [  NumUnits-1:0] done_i,
    input logic                        lsu_safe_valid_i,
    input logic       [tag_w(Cfg)-1:0] lsu_safe_tag_i,
    input logic                        lsu_land_valid_i,
    input logic       [tag_w(Cfg)-1:0] lsu_land_tag_i,
    input logic       [  NumUnits-1:0] unit_idle_i,
    input bv_buserr_t                  buserr_i,
    input bv_ld_err_t                  ld_err_i,
    input logic                        commit_ready_i,
    input logic                        abort_req_i,
    input logic                        elem_wr_valid_i,
    input logic       [           9:0] elem_wr_idx_i
);

  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned TagW = tag_w(Cfg);

  typedef logic [TagW-1:0] tag_t;

  bv_cm2iss_t                  cm2iss;
  logic           [Window-1:0] kill;
  logic           [Window-1:0] wr_perm;
  logic                        commit_valid;
  bv_commit_rsp_t              commit_rsp;
  logic                        abort;
  tag_t                        abort_tag;
  bv_ld_err_ans_t              ld_err_ans;

  // Per-tag view of the units: owner, flags from decode, and what was reported
  logic           [Window-1:0] live_q;
  bv_unit_e       [Window-1:0] unit_q;
  logic           [Window-1:0] fof_q;
  logic           [Window-1:0] reported_q;
  logic           [Window-1:0] safe_q;

  // Dispatch in order on a free tag, never during the abort sequence. Decode finishes vset,
  // CSR and illegal instructions itself and sends them to no unit. A memory instruction either
  // waits for the LSU to name it safe, is long, or is fault-only-first.
  logic                        disp_valid;
  bv_uop_t                     disp_uop;
  bv_iss2cm_t                  iss2cm;
  tag_t                        disp_tag;

  always_comb begin
    disp_uop = disp_uop_i;
    disp_uop.tag = cm2iss.tag_next;
    disp_tag = tag_t'(cm2iss.tag_next);
    iss2cm = iss2cm_i;
    iss2cm.dec_done.intr = 1'b0;
    iss2cm.dec_done.vl_trim = 1'b0;
    iss2cm.dec_done.valid = (disp_uop_i.unit == UnitNone);
    if (disp_uop_i.unit != UnitNone) begin
      iss2cm.dec_done = '0;
    end
    if (disp_uop_i.unit != UnitLsu) begin
      iss2cm.mem_safe = 1'b0;
      iss2cm.fof = 1'b0;
    end
    disp_valid = disp_valid_i && cm2iss.tag_free && !cm2iss.busy;
    if ((disp_uop_i.unit == UnitLsu) &&
        !(iss2cm_i.mem_safe || disp_uop_i.long_op || iss2cm_i.fof)) begin
      disp_valid = 1'b0;
    end
  end

  // Reports: one done per live tag from its own unit. Only the LSU faults or trims vl, and it
  // faults only before the cycle it names the tag safe. A unit stops for an interrupt only at
  // the tag commit aborts, and only the mask and permute units return scalars.
  bv_done_t [NumUnits-1:0] done;
  logic                    lsu_safe_valid;
  logic                    lsu_land_valid;

  // Load errors: the LSU reports an R error on a load it has not reported done, or on a tag
  // already killed, and never reports the load done in the cycle of the report. Once the watched
  // tag has reported an error, a further report on it names a lower element only.
  bv_ld_err_t              ld_err;
  tag_t                    err_tag;
  logic                    watch_err_seen_q;
  logic [             9:0] watch_err_floor_q;

  always_comb begin
    err_tag = tag_t'(ld_err_i.tag);
    ld_err = ld_err_i;
    ld_err.tag = UopTagW'(err_tag);
    ld_err.valid = ld_err_i.valid &&
        (!live_q[err_tag] || ((unit_q[err_tag] == UnitLsu) && !reported_q[err_tag]));
    if ((err_tag == watch_tag_i) && watch_err_seen_q && !(ld_err_i.elem < watch_err_floor_q)) begin
      ld_err.valid = 1'b0;
    end
  end

  always_comb begin
    lsu_safe_valid = lsu_safe_valid_i && live_q[lsu_safe_tag_i] &&
        (unit_q[lsu_safe_tag_i] == UnitLsu) && !reported_q[lsu_safe_tag_i];
    done = done_i;
    for (int u = 0; u < NumUnits; u++) begin
      tag_t tag;
      tag = tag_t'(done_i[u].tag);
      done[u].tag = UopTagW'(tag);
      if (!live_q[tag] || reported_q[tag] || (unit_q[tag] != bv_unit_e'(u)) ||
          (ld_err.valid && (err_tag == tag))) begin
        done[u].valid = 1'b0;
      end
      if ((u != int'(UnitLsu)) || safe_q[tag] || (lsu_safe_valid && (lsu_safe_tag_i == tag))) begin
        done[u].exc = 1'b0;
      end
      if ((u != int'(UnitLsu)) || !fof_q[tag]) begin
        done[u].vl_trim = 1'b0;
      end
      if (!abort || (tag != abort_tag)) begin
        done[u].intr = 1'b0;
      end
      if ((u != int'(UnitMask)) && (u != int'(UnitPerm))) begin
        done[u].res_valid = 1'b0;
      end
    end
    lsu_land_valid = lsu_land_valid_i && live_q[lsu_land_tag_i] &&
        (unit_q[lsu_land_tag_i] == UnitLsu);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      unit_q     <= '0;
      fof_q      <= '0;
      reported_q <= '0;
      safe_q     <= '0;
    end else begin
      for (int u = 0; u < NumUnits; u++) begin
        if (done[u].valid) begin
          reported_q[done[u].tag] <= 1'b1;
        end
      end
      if (lsu_safe_valid) begin
        safe_q[lsu_safe_tag_i] <= 1'b1;
      end
      live_q <= live_q & ~kill;
      if (disp_valid) begin
        live_q[disp_tag]     <= 1'b1;
        unit_q[disp_tag]     <= disp_uop.unit;
        fof_q[disp_tag]      <= iss2cm.fof;
        reported_q[disp_tag] <= (disp_uop.unit == UnitNone);
        safe_q[disp_tag]     <= 1'b0;
      end
    end
  end

  bv_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .disp_valid_i    (disp_valid),
      .disp_uop_i      (disp_uop),
      .iss2cm_i        (iss2cm),
      .cm2iss_o        (cm2iss),
      .done_i          (done),
      .lsu_safe_valid_i(lsu_safe_valid),
      .lsu_safe_tag_i  (lsu_safe_tag_i),
      .lsu_land_valid_i(lsu_land_valid),
      .lsu_land_tag_i  (lsu_land_tag_i),
      .unit_idle_i     (unit_idle_i),
      .buserr_i        (buserr_i),
      .ld_err_i        (ld_err),
      .ld_err_ans_o    (ld_err_ans),
      .kill_o          (kill),
      .wr_perm_o       (wr_perm),
      .head_tag_o      (),
      .abort_o         (abort),
      .abort_tag_o     (abort_tag),
      .commit_valid_o  (commit_valid),
      .commit_ready_i  (commit_ready_i),
      .commit_rsp_o    (commit_rsp),
      .compl_valid_o   (),
      .compl_rpt_o     (),
      .compl_pending_o (),
      .abort_req_i     (abort_req_i),
      .quiesced_o      (),
      .bus_err_irq_o   ()
  );

  // Watched tag: the stop it reported and the tags dispatched after it. A precise answer to a
  // load error report on it stops it at the reported element with a load access fault, unless
  // its done report then trims vl (fault-only-first) or stops it on its own.
  logic              watch_live_q;
  logic              watch_stop_q;
  logic              watch_exc_q;
  logic              watch_err_q;
  logic [       9:0] watch_vstart_q;
  logic [       5:0] watch_cause_q;
  logic [Window-1:0] after_q;
  logic              rsp_held_q;
  logic              report_any_q;
  tag_t              report_tag_q;
  logic              report_watch_q;
  logic [       9:0] report_elem_q;
  logic              watch_err_now;

  assign watch_err_now = report_watch_q && ld_err_ans.valid && ld_err_ans.precise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live_q      <= 1'b0;
      watch_stop_q      <= 1'b0;
      watch_exc_q       <= 1'b0;
      watch_err_q       <= 1'b0;
      watch_vstart_q    <= '0;
      watch_cause_q     <= '0;
      after_q           <= '0;
      rsp_held_q        <= 1'b0;
      report_any_q      <= 1'b0;
      report_tag_q      <= '0;
      report_watch_q    <= 1'b0;
      report_elem_q     <= '0;
      watch_err_seen_q  <= 1'b0;
      watch_err_floor_q <= '0;
    end else begin
      rsp_held_q <= commit_valid && !commit_ready_i;
      report_any_q <= ld_err.valid;
      report_tag_q <= err_tag;
      report_watch_q <= ld_err.valid && (err_tag == watch_tag_i) && watch_live_q &&
          !kill[watch_tag_i];
      report_elem_q <= ld_err.elem;
      if (ld_err.valid && (err_tag == watch_tag_i)) begin
        watch_err_seen_q  <= 1'b1;
        watch_err_floor_q <= ld_err.elem;
      end
      if (disp_valid && (disp_tag == watch_tag_i)) begin
        watch_live_q      <= 1'b1;
        watch_stop_q      <= iss2cm.dec_done.exc;
        watch_exc_q       <= iss2cm.dec_done.exc;
        watch_err_q       <= 1'b0;
        watch_vstart_q    <= iss2cm.dec_done.vstart;
        watch_cause_q     <= iss2cm.dec_done.cause;
        after_q           <= '0;
        watch_err_seen_q  <= 1'b0;
      end else if (kill[watch_tag_i]) begin
        watch_live_q <= 1'b0;
        watch_stop_q <= 1'b0;
        watch_err_q  <= 1'b0;
      end else begin
        if (disp_valid && watch_live_q) begin
          after_q[disp_tag] <= 1'b1;
        end
        if (watch_err_now) begin
          watch_stop_q   <= 1'b1;
          watch_exc_q    <= 1'b1;
          watch_err_q    <= 1'b1;
          watch_vstart_q <= report_elem_q;
          watch_cause_q  <= CauseLoadAccess;
        end
        for (int u = 0; u < NumUnits; u++) begin
          if (done[u].valid && (tag_t'(done[u].tag) == watch_tag_i)) begin
            if (done[u].exc || done[u].intr) begin
              watch_stop_q   <= 1'b1;
              watch_exc_q    <= done[u].exc;
              watch_vstart_q <= done[u].vstart;
              watch_cause_q  <= done[u].cause;
            end else if (done[u].vl_trim) begin
              watch_stop_q <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Once the watched tag has stopped, no tag after it may write
  logic younger_write;

  assign younger_write = watch_live_q && watch_stop_q && ((wr_perm & after_q) != '0);

  // The first cycle of the stop response of the watched tag: its kill comes with the response
  // and takes only the tag and tags after it
  logic watch_rsp;
  logic rsp_exact;

  assign watch_rsp = commit_valid && !rsp_held_q && (commit_rsp.status != RspCommitted) &&
      watch_live_q && watch_stop_q && kill[watch_tag_i] &&
      ((kill & ~after_q & ~(Window'(1) << watch_tag_i)) == '0);
  assign rsp_exact = (commit_rsp.vstart == watch_vstart_q) &&
      (commit_rsp.status == (watch_exc_q ? RspException : RspInterrupted)) &&
      (!watch_exc_q || (commit_rsp.cause == watch_cause_q));

  // Induction strengthening. The window holds exactly the tags from head to tail and the
  // committed ones exactly up to the commit pointer. A live tag that has not reported is valid and
  // not done. Tags after the watched one sit after it in the window, also in the cycle of their
  // kill. A stopped watched tag stays uncommitted with its stop recorded, and once it is killed
  // every tag after it is gone too.
  logic [TagW:0] used;
  logic [TagW:0] committed;
  tag_t          watch_pos;
  logic          older_stopped;
  logic          window_ok;
  logic          entry_ok;
  logic          order_ok;
  logic          stop_ok;
  logic [3:0]    stop_bad;
  logic          rsp_ok;
  logic          regs_ok;
  logic          err_ok;
  logic [5:0]    err_bad;

  always_comb begin
    used = u_commit.tail_q - u_commit.head_q;
    committed = u_commit.cm_q - u_commit.head_q;
    watch_pos = watch_tag_i - tag_t'(u_commit.head_q);
    window_ok = (used <= (TagW + 1)'(Window)) && (committed <= used);
    entry_ok = 1'b1;
    order_ok = 1'b1;
    stop_bad = '0;
    older_stopped = 1'b0;
    for (int t = 0; t < Window; t++) begin
      tag_t pos;
      pos = tag_t'(t) - tag_t'(u_commit.head_q);

      // Window
      if (u_commit.valid_q[t] != ({1'b0, pos} < used)) begin
        window_ok = 1'b0;
      end
      if (u_commit.valid_q[t] && (u_commit.committed_q[t] != ({1'b0, pos} < committed))) begin
        window_ok = 1'b0;
      end
      if (kill[t] && ({1'b0, pos} < used)) begin
        window_ok = 1'b0;
      end

      // Entries against the reports the harness let through
      if (live_q[t] && !kill[t] && !reported_q[t] &&
          !(u_commit.valid_q[t] && !u_commit.done_q[t])) begin
        entry_ok = 1'b0;
      end
      if (u_commit.valid_q[t]) begin
        if (!live_q[t] || (u_commit.done_q[t] && !reported_q[t]) ||
            (u_commit.safe_q[t] && !safe_q[t]) || (fof_q[t] != u_commit.info_q[t].fof)) begin
          entry_ok = 1'b0;
        end
        if ((unit_q[t] == UnitLsu) && !(u_commit.info_q[t].mem_safe ||
                                        u_commit.info_q[t].long_op || u_commit.info_q[t].fof)) begin
          entry_ok = 1'b0;
        end
        if (!u_commit.done_q[t] && (u_commit.u_entry.status_q[t].exc || u_commit.u_entry.status_q[t].intr ||
                                    u_commit.u_entry.status_q[t].trim)) begin
          entry_ok = 1'b0;
        end
        if (u_commit.committed_q[t] && u_commit.done_q[t] &&
            (u_commit.u_entry.status_q[t].exc || u_commit.u_entry.status_q[t].intr)) begin
          entry_ok = 1'b0;
        end
        if (u_commit.committed_q[t] && !u_commit.done_q[t] &&
            (fof_q[t] || ((unit_q[t] == UnitLsu) && !safe_q[t]))) begin
          entry_ok = 1'b0;
        end
      end

      // Tags after the watched one
      if (watch_live_q && after_q[t] && (u_commit.valid_q[t] || kill[t]) &&
          (u_commit.valid_q[watch_tag_i] || kill[watch_tag_i]) && !(pos > watch_pos)) begin
        order_ok = 1'b0;
      end

      if (u_commit.valid_q[t] && (pos < watch_pos) && u_commit.done_q[t] &&
          (u_commit.u_entry.status_q[t].exc || u_commit.u_entry.status_q[t].intr)) begin
        older_stopped = 1'b1;
      end
    end

    // A fresh stop response belongs to the tag at the tail that its kill took, and for the
    // watched tag it carries the recorded stop
    rsp_ok = 1'b1;
    if (commit_valid && !rsp_held_q && (commit_rsp.status != RspCommitted)) begin
      if (!kill[u_commit.rsp_tag_q] || (u_commit.tail_q != u_commit.cm_q) ||
          (tag_t'(u_commit.tail_q) != u_commit.rsp_tag_q)) begin
        rsp_ok = 1'b0;
      end
      if (watch_live_q && watch_stop_q && (u_commit.rsp_tag_q == watch_tag_i) && !rsp_exact) begin
        rsp_ok = 1'b0;
      end
    end

    // The registered abort and write permission match the window they were formed from, and an
    // abort is in its waiting state
    regs_ok = (u_commit.abort_tag_q == tag_t'(u_commit.cm_q)) &&
        (3'(u_commit.u_abort.state_q) <= 3'd4) &&
        (!abort || (3'(u_commit.u_abort.state_q) == 3'd1)) &&
        (!abort || ((u_commit.cm_q != u_commit.tail_q) && !u_commit.done_q[abort_tag]));
    for (int t = 0; t < Window; t++) begin
      if (wr_perm[t] != (u_commit.valid_q[t] && (u_commit.committed_q[t] ||
          ((u_commit.cm_q != u_commit.tail_q) && (tag_t'(t) == tag_t'(u_commit.cm_q)))))) begin
        regs_ok = 1'b0;
      end
    end

    // Load errors. The answer and the record follow the report of the cycle before, and a
    // record is of a valid load that is not done and not committed. Among valid entries an error
    // flag sits only on a load of the LSU that has not committed, unless its done report trimmed
    // vl, and on the watched tag only once its error was recorded or while the record is on its
    // way. Dispatch clears the flag, so a retired entry may keep it.
    err_bad = '0;
    if ((u_commit.u_ld_err.ans_q.valid != report_any_q) ||
        (u_commit.u_ld_err.report_q.valid != report_any_q) ||
        (report_any_q && ((tag_t'(u_commit.u_ld_err.ans_q.tag) != report_tag_q) ||
                          (tag_t'(u_commit.u_ld_err.report_q.tag) != report_tag_q))) ||
        (report_watch_q && ((report_tag_q != watch_tag_i) ||
                            (u_commit.u_ld_err.report_q.elem != report_elem_q))) ||
        (u_commit.u_ld_err.record_q &&
         !(u_commit.u_ld_err.ans_q.valid && u_commit.u_ld_err.ans_q.precise))) begin
      err_bad[0] = 1'b1;
    end
    if (u_commit.u_ld_err.record_q && (report_tag_q == watch_tag_i) && !report_watch_q) begin
      err_bad[5] = 1'b1;
    end
    if (u_commit.u_ld_err.record_q && u_commit.valid_q[report_tag_q] &&
        (!u_commit.err_q[report_tag_q] || u_commit.committed_q[report_tag_q] ||
         u_commit.done_q[report_tag_q])) begin
      err_bad[1] = 1'b1;
    end
    for (int t = 0; t < Window; t++) begin
      if (u_commit.err_q[t] && u_commit.valid_q[t] && ((unit_q[t] != UnitLsu) ||
          (u_commit.committed_q[t] && !(u_commit.done_q[t] && u_commit.u_entry.status_q[t].trim)))) begin
        err_bad[2] = 1'b1;
      end
    end
    if (watch_live_q && u_commit.valid_q[watch_tag_i] &&
        (u_commit.err_q[watch_tag_i] != (watch_err_q || (u_commit.u_ld_err.record_q &&
                                                           (report_tag_q == watch_tag_i))))) begin
      err_bad[3] = 1'b1;
    end
    if (report_watch_q && (!watch_live_q ||
                           (!kill[watch_tag_i] && (!u_commit.valid_q[watch_tag_i] ||
                                                   u_commit.done_q[watch_tag_i])) ||
                           !(watch_err_seen_q && (watch_err_floor_q == report_elem_q)) ||
                           (u_commit.u_ld_err.ans_q.precise && !u_commit.u_ld_err.record_q))) begin
      err_bad[4] = 1'b1;
    end

    // Stopped watched tag
    if ((live_q[watch_tag_i] != watch_live_q) || (watch_stop_q && !watch_live_q)) begin
      stop_bad[0] = 1'b1;
    end
    if (watch_live_q && watch_stop_q) begin
      if (u_commit.valid_q[watch_tag_i]) begin
        logic exc_now;
        exc_now = u_commit.u_entry.status_q[watch_tag_i].exc || (u_commit.err_q[watch_tag_i] &&
            !u_commit.u_entry.status_q[watch_tag_i].intr && !u_commit.u_entry.status_q[watch_tag_i].trim);
        if (u_commit.committed_q[watch_tag_i] ||
            (!u_commit.done_q[watch_tag_i] && !(watch_err_q && u_commit.err_q[watch_tag_i])) ||
            (u_commit.done_q[watch_tag_i] && !(exc_now || u_commit.u_entry.status_q[watch_tag_i].intr)))
        begin
          stop_bad[1] = 1'b1;
        end
        if (!older_stopped && ((u_commit.u_entry.stop_q[watch_tag_i] != watch_vstart_q) ||
            (exc_now != watch_exc_q) ||
            (watch_exc_q && (u_commit.u_entry.cause_q[watch_tag_i] != watch_cause_q)))) begin
          stop_bad[2] = 1'b1;
        end
      end else if (!kill[watch_tag_i] || ((after_q & u_commit.valid_q) != '0)) begin
        stop_bad[3] = 1'b1;
      end
    end
  end

  assign stop_ok = (stop_bad == '0);
  assign err_ok  = (err_bad == '0);

`ifdef FORMAL
  // Reset in the first cycle, and one arbitrary watched tag for the whole trace
  logic init_q = 1'b1;
  tag_t watch_tag_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    watch_tag_q <= watch_tag_i;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  a_watch_fixed :
  assume property (@(posedge clk_i) init_q || (watch_tag_i == watch_tag_q));

  a_no_write_after_stop :
  assert property (@(posedge clk_i) !rst_ni || !younger_write);
  a_stop_vstart :
  assert property (@(posedge clk_i) !rst_ni || !watch_rsp || rsp_exact);
  a_window :
  assert property (@(posedge clk_i) !rst_ni || window_ok);
  a_entry :
  assert property (@(posedge clk_i) !rst_ni || entry_ok);
  a_order :
  assert property (@(posedge clk_i) !rst_ni || order_ok);
  a_stop :
  assert property (@(posedge clk_i) !rst_ni || stop_ok);
  a_rsp :
  assert property (@(posedge clk_i) !rst_ni || rsp_ok);
  a_regs :
  assert property (@(posedge clk_i) !rst_ni || regs_ok);
  a_ld_err :
  assert property (@(posedge clk_i) !rst_ni || err_ok);
`else
  a_no_write_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !younger_write);
  a_stop_vstart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_rsp |-> rsp_exact);
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_ok);
  a_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_ok);
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  a_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_ok);
  a_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ok);
  a_regs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_ok);
  a_ld_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_ok);
`endif

  // Element writes of the stopped tag itself. An abstract writer stands for the watched tag's
  // unit and may write any element while the tag has write permission and is not being killed.
  // After its stop at vstart v, or a precise answer to a load error at element v, the unit only
  // finishes elements below v until the kill, which is the LSU's own rule and an assumption here. From the kill on, until the tag is dispatched
  // again, commit must give it no permission, so no element at or past v is ever written.
  logic       fault_q;
  logic       fault_killed_q;
  logic [9:0] fault_vstart_q;
  logic       elem_wr;
  logic       elem_exact;

  assign elem_wr = elem_wr_valid_i && wr_perm[watch_tag_i] && !kill[watch_tag_i] &&
      (!fault_q || fault_killed_q || (elem_wr_idx_i < fault_vstart_q));
  assign elem_exact = !(elem_wr && fault_q && (elem_wr_idx_i >= fault_vstart_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q        <= 1'b0;
      fault_killed_q <= 1'b0;
      fault_vstart_q <= '0;
    end else if (disp_valid && (disp_tag == watch_tag_i)) begin
      fault_q        <= 1'b0;
      fault_killed_q <= 1'b0;
    end else if (watch_err_now && !fault_killed_q) begin
      fault_q        <= 1'b1;
      fault_killed_q <= kill[watch_tag_i];
      fault_vstart_q <= report_elem_q;
    end else if (fault_q) begin
      if (kill[watch_tag_i]) begin
        fault_killed_q <= 1'b1;
      end
    end else if (watch_live_q) begin
      for (int u = 0; u < NumUnits; u++) begin
        if (done[u].valid && (tag_t'(done[u].tag) == watch_tag_i) &&
            (done[u].exc || done[u].intr)) begin
          fault_q        <= 1'b1;
          fault_killed_q <= kill[watch_tag_i];
          fault_vstart_q <= done[u].vstart;
        end
      end
    end
  end

  // Induction strengthening: a killed stopped tag has left the window
  logic fault_ok;

  assign fault_ok = !(fault_q && fault_killed_q && u_commit.valid_q[watch_tag_i]);

`ifdef FORMAL
  a_no_elem_write_past_stop :
  assert property (@(posedge clk_i) !rst_ni || elem_exact);
  a_fault :
  assert property (@(posedge clk_i) !rst_ni || fault_ok);
`else
  a_no_elem_write_past_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_exact);
  a_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_ok);
`endif

endmodule
