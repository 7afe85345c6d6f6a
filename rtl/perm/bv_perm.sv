// Permute and reduction unit: scalar moves, slides, whole-register moves, gathers, compress and
// reductions. The sequencer walks the destination EGs in order and reads each source EG once
// where it can: a slide keeps the previous source EG, so one destination EG needs one new read,
// and its first step reads both EGs of its window. Eight contexts cover the seven cycles from issue to
// report, so one-EG instructions issue back to back. A reduction runs alone: it folds every
// source EG into an accumulator EG, reduces that with a log-step butterfly and writes element 0.
module bv_perm
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg      = BvDefaultCfg,
    parameter type     uop_t    = bv_uop_t,
    parameter type     done_t   = bv_done_t,
    parameter type     query_t  = bv_sb_query_t,
    parameter type     prog_t   = bv_sb_rd_prog_t,
    parameter type     fin_t    = bv_sb_fin_t,
    parameter type     rd_req_t = bv_vrf_rd_req_t,
    parameter type     wr_ann_t = bv_vrf_wr_ann_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic uop_valid_i,
    output logic uop_ready_o,
    input  uop_t uop_i,

    // Commit control
    input logic [        Cfg.Window-1:0] kill_i,
    // One tag runs at a time in program order, so the unit needs no age compare
    // verilator lint_off UNUSEDSIGNAL
    input logic [bv_pkg::tag_w(Cfg)-1:0] head_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          abort_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] abort_tag_i,

    // Scoreboard
    output query_t sb_query_o,
    input  logic   sb_ok_i,
    output query_t sb_wr_query_o,
    input  logic   sb_wr_ok_i,
    output prog_t  sb_rd_prog_o,
    output fin_t   sb_fin_o,

    // Register file
    output rd_req_t [        NumOperands-1:0]                        vrf_rd_req_o,
    input  logic    [        NumOperands-1:0]                        vrf_rd_gnt_i,
    input  logic    [        NumOperands-1:0][bv_pkg::dlen(Cfg)-1:0] vrf_rd_data_i,
    output wr_ann_t                                                  vrf_wr_req_o,
    input  logic                                                     vrf_wr_req_gnt_i,
    output wr_ann_t                                                  vrf_wr_ann_o,
    input  logic                                                     vrf_wr_gnt_i,
    output logic    [  bv_pkg::dlen(Cfg)-1:0]                        vrf_wr_data_o,
    output logic    [bv_pkg::dlen(Cfg)/8-1:0]                        vrf_wr_be_o,
    input  logic    [           Cfg.Vlen-1:0]                        v0_i,

    // Completion
    output done_t done_o,
    output logic  idle_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned EprLog2 = $clog2(bv_pkg::egs_per_reg(Cfg));
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned VlW = UopVlW;

  // One instruction in the unit
  typedef struct packed {
    logic             valid;
    logic             issued_all;   // every step handed to the port
    logic             aborting;     // abort seen, stop at the next EG boundary
    logic             stopped;      // stopped by abort before its last step
    logic [VlW-1:0]   stop_vstart;
    bv_perm_kind_e    kind;
    logic [LogW-1:0]  elem_log;     // log2 of elements per EG
    logic [ElemW-1:0] vlmax;
    logic [ElemW-1:0] offset;       // slide amount, clipped to VLMAX
    logic [StepW:0]   group_egs;
    logic [StepW-1:0] step_last;
    logic [StepW-1:0] sub_last;
    logic [1:0]       index_steps;  // gather: index EGs per destination EG
    logic [63:0]      scalar;       // vmv.x.s and vfmv.f.s result
    uop_t             uop;
  } ctx_t;

  // verilator lint_off UNUSEDSIGNAL
  ctx_t                                        ctx_q                                 [NumCtx];
  // verilator lint_on UNUSEDSIGNAL
  uop_t                                        pend_uop;
  logic                                        pend_valid;
  logic                                        intake_empty;
  logic          [       CtxW-1:0]             issue_q;  // context that issues steps

  // Setup values
  bv_perm_kind_e                               setup_kind;
  logic          [       LogW-1:0]             setup_elem_log;
  logic          [      ElemW-1:0]             setup_vlmax;
  logic          [      ElemW-1:0]             setup_offset;
  logic          [        StepW:0]             setup_group_egs;
  logic          [      StepW-1:0]             setup_first;
  logic          [      StepW-1:0]             setup_last;
  logic                                        setup_empty;
  logic          [      StepW-1:0]             setup_sub_last;
  logic          [            1:0]             setup_index_steps;

  // Step sequencer
  logic          [      StepW-1:0]             step_q;
  logic          [      StepW-1:0]             sub_q;
  logic                                        first_q;
  logic                                        presented_q;
  logic                                        issuing;
  logic                                        last_step;
  logic                                        step_valid;
  logic                                        step_ready;
  logic          [NumOperands-1:0]             step_rd_use;
  logic          [NumOperands-1:0][RegEgW-1:0] step_rd_eg;
  step_t                                       step_info;
  // verilator lint_off UNUSEDSIGNAL
  ctx_t                                        issue_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic                                        src_in_group;

  // Port results
  logic                                        out_valid;
  step_t                                       out_info;
  // The old-vd slot only carries the lower source EG of a slide's first step
  // verilator lint_off UNUSEDSIGNAL
  logic          [NumOperands-1:0][  Dlen-1:0] out_opnd;
  ctx_t                                        out_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic                                        res_valid;
  logic          [       TagW-1:0]             res_tag;
  logic          [     RegEgW-1:0]             res_eg;
  logic          [       Dlen-1:0]             res_data;
  logic          [  DlenBytes-1:0]             res_be;
  logic          [ Cfg.Window-1:0]             port_busy;

  logic          [       Dlen-1:0]             src_prev_q;
  logic          [       Dlen-1:0]             src_new;
  logic          [       Dlen-1:0]             src_prev;
  logic          [       Dlen-1:0]             slide_data;
  logic          [  DlenBytes-1:0]             slide_be;
  logic          [           63:0]             elem0;

  // Reduction
  logic                                        red_fold_q;
  logic          [       CtxW-1:0]             red_ctx_q;
  logic                                        red_fold_done;
  logic          [       Dlen-1:0]             red_data;
  logic          [  DlenBytes-1:0]             red_be;
  logic                                        red_running;
  logic                                        red_fp;
  logic                                        int_next;
  logic                                        int_done;
  logic                                        fred_next;
  logic          [       Dlen-1:0]             int_data;
  logic          [  DlenBytes-1:0]             int_be;
  logic                                        fred_step_ok;

  // Gather and compress steps
  logic                                        gather_step;
  logic                                        gather_busy;
  logic          [       TagW-1:0]             gather_tag;

  // Take and report
  logic                                        pend_abort;
  logic                                        take;
  logic          [       CtxW-1:0]             take_ctx;
  logic                                        take_free;
  logic                                        report;
  logic          [       CtxW-1:0]             report_ctx;
  logic          [     NumCtx-1:0]             ctx_finished;
  logic          [     NumCtx-1:0]             ctx_killed;
  // verilator lint_off UNUSEDSIGNAL
  ctx_t                                        report_entry;
  // verilator lint_on UNUSEDSIGNAL

  // Dispatch intake
  bv_xlane_intake #(
      .Cfg  (Cfg),
      .uop_t(uop_t)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .uop_valid_i (uop_valid_i),
      .uop_ready_o (uop_ready_o),
      .uop_i       (uop_i),
      .kill_i      (kill_i),
      .abort_i     (abort_i),
      .abort_tag_i (abort_tag_i),
      .head_valid_o(pend_valid),
      .head_uop_o  (pend_uop),
      .head_abort_o(pend_abort),
      .take_i      (take),
      .empty_o     (intake_empty)
  );

  // Setup values of the pending uop
  bv_perm_setup #(
      .Cfg  (Cfg),
      .uop_t(uop_t)
  ) u_setup (
      .uop_i        (pend_uop),
      .kind_o       (setup_kind),
      .elem_log_o   (setup_elem_log),
      .vlmax_o      (setup_vlmax),
      .offset_o     (setup_offset),
      .group_egs_o  (setup_group_egs),
      .first_o      (setup_first),
      .last_o       (setup_last),
      .sub_last_o   (setup_sub_last),
      .index_steps_o(setup_index_steps),
      .empty_o      (setup_empty)
  );

  // Nothing is taken behind a reduction, because its fold follows its steps and uses the write port
  always_comb begin
    red_running = red_fold_q;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_q[c].valid && (ctx_q[c].kind == KindReduce)) begin
        red_running = 1'b1;
      end
      if (ctx_q[c].valid && (ctx_q[c].kind == KindFred)) begin
        red_running = 1'b1;
      end
    end
  end

  // A new instruction takes a free context once the issuing one hands out its last step
  assign issue_ctx = ctx_q[issue_q];
  assign issuing = issue_ctx.valid && !issue_ctx.issued_all && !issue_ctx.stopped;
  assign last_step = (sub_q == issue_ctx.sub_last) && (step_q == issue_ctx.step_last);
  assign take      = pend_valid && take_free && !red_running
      && (!issuing || (step_valid && step_ready && last_step));

  always_comb begin
    take_free = 1'b0;
    take_ctx  = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (!ctx_q[c].valid) begin
        take_free = 1'b1;
        take_ctx  = CtxW'(c);
      end
    end
  end

  // A context reports once every write of it has happened, in any order between contexts
  always_comb begin
    report     = 1'b0;
    report_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      ctx_killed[c] = ctx_q[c].valid && kill_i[ctx_q[c].uop.tag];
      ctx_finished[c] = ctx_q[c].valid && !ctx_killed[c]
          && (ctx_q[c].issued_all || ctx_q[c].stopped) && !port_busy[ctx_q[c].uop.tag]
          && !((issue_q == CtxW'(c)) && presented_q)
          && !(red_fold_q && (red_ctx_q == CtxW'(c)))
          && !(gather_busy && (gather_tag == ctx_q[c].uop.tag));
      if (ctx_finished[c]) begin
        report     = 1'b1;
        report_ctx = CtxW'(c);
      end
    end
  end

  // First unwritten element when an abort stops the issue. A vslideup starts at the EG of its
  // offset, so until its first step has gone it still reports its own vstart.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VlW-1:0] stop_vstart(ctx_t c, logic [StepW-1:0] step, logic written);
    // verilator lint_on UNUSEDSIGNAL
    logic [31:0] element;
    element = 32'(step) << c.elem_log;
    if (c.uop.vstart_zero || (c.kind == KindReduce) || (c.kind == KindFred)
        || (c.kind == KindCompress)) begin
      return '0;
    end
    return (written && (element > 32'(c.uop.vstart))) ? VlW'(element) : c.uop.vstart;
  endfunction

  // Contexts and the step sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        ctx_q[c] <= '0;
      end
      issue_q     <= '0;
      step_q      <= '0;
      sub_q       <= '0;
      first_q     <= 1'b0;
      presented_q <= 1'b0;
    end else begin
      presented_q <= step_valid && !step_ready && !kill_i[issue_ctx.uop.tag];

      for (int c = 0; c < NumCtx; c++) begin
        if (ctx_q[c].valid && abort_i && (abort_tag_i == ctx_q[c].uop.tag)) begin
          ctx_q[c].aborting <= 1'b1;
        end
        if (ctx_killed[c] || (report && (report_ctx == CtxW'(c)))) begin
          ctx_q[c].valid <= 1'b0;
        end
      end

      // Steps
      if (step_valid && step_ready) begin
        first_q <= 1'b0;
        if (sub_q != issue_ctx.sub_last) begin
          sub_q <= sub_q + 1'b1;
        end else if (step_q == issue_ctx.step_last) begin
          sub_q                     <= '0;
          ctx_q[issue_q].issued_all <= 1'b1;
        end else begin
          sub_q  <= '0;
          step_q <= step_q + 1'b1;
        end
      end else if (issuing && issue_ctx.aborting && !presented_q) begin
        ctx_q[issue_q].stopped     <= 1'b1;
        ctx_q[issue_q].stop_vstart <= stop_vstart(issue_ctx, step_q, !first_q);
      end

      // Scalar results
      if (out_valid && (out_ctx.kind == KindToScalar)) begin
        ctx_q[out_info.ctx].scalar <= elem0;
      end

      if (take) begin
        ctx_q[take_ctx].valid       <= 1'b1;
        ctx_q[take_ctx].issued_all  <= setup_empty;
        ctx_q[take_ctx].aborting    <= pend_abort;
        ctx_q[take_ctx].stopped     <= 1'b0;
        ctx_q[take_ctx].stop_vstart <= '0;
        ctx_q[take_ctx].kind        <= setup_kind;
        ctx_q[take_ctx].elem_log    <= setup_elem_log;
        ctx_q[take_ctx].vlmax       <= setup_vlmax;
        ctx_q[take_ctx].offset      <= setup_offset;
        ctx_q[take_ctx].group_egs   <= setup_group_egs;
        ctx_q[take_ctx].step_last   <= setup_last;
        ctx_q[take_ctx].sub_last    <= setup_sub_last;
        ctx_q[take_ctx].index_steps <= setup_index_steps;
        ctx_q[take_ctx].scalar      <= '0;
        ctx_q[take_ctx].uop         <= pend_uop;
        issue_q                     <= take_ctx;
        step_q                      <= setup_first;
        sub_q                       <= '0;
        first_q                     <= 1'b1;
        presented_q                 <= 1'b0;
      end
    end
  end

  // A gather or compress result leaves a cycle after its step, so a step that brings its result
  // back with it must not return right behind a gather step. Such steps wait until every gather
  // step handed to the port has returned. A kill drops steps in the port unseen, so after one they
  // wait until the port is empty. A step already presented is never withdrawn.
  localparam int unsigned GatherCountW = 3;  // steps in the port, at most four

  // Kind of the issuing context, set when it is taken
  logic                    issue_gather_q;
  logic                    issue_result_q;
  logic                    gather_hold;
  logic                    kill_seen_q;
  logic [GatherCountW-1:0] gather_steps_q;

  assign gather_hold = issue_result_q && !presented_q && ((gather_steps_q != '0) || kill_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_gather_q <= 1'b0;
      issue_result_q <= 1'b0;
    end else if (take) begin
      issue_gather_q <= setup_kind inside {KindGather, KindGatherScalar, KindCompress};
      issue_result_q <= setup_kind inside {KindSlide, KindFromScalar, KindCopy};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_steps_q <= '0;
      kill_seen_q    <= 1'b0;
    end else if (kill_i != '0) begin
      gather_steps_q <= '0;
      kill_seen_q    <= 1'b1;
    end else begin
      gather_steps_q <= gather_steps_q + GatherCountW'(step_valid && step_ready && issue_gather_q)
          - GatherCountW'(gather_step && (gather_steps_q != '0));
      if (port_busy == '0) begin
        kill_seen_q <= 1'b0;
      end
    end
  end

  // An FP reduction asks for its next source EG once the held one has gone into the adder
  assign step_valid = issuing && (!issue_ctx.aborting || presented_q)
      && ((issue_ctx.kind != KindFred) || fred_step_ok) && !gather_hold;

  bv_perm_step #(
      .Cfg(Cfg)
  ) u_step (
      .kind_i        (issue_ctx.kind),
      .op_i          (issue_ctx.uop.op.perm),
      .sew_i         (issue_ctx.uop.sew),
      .vs1_i         (issue_ctx.uop.vs1),
      .vs2_i         (issue_ctx.uop.vs2),
      .vd_i          (issue_ctx.uop.vd),
      .scalar_i      (issue_ctx.uop.scalar),
      .vl_i          (issue_ctx.uop.vl),
      .vlmax_i       (issue_ctx.vlmax),
      .offset_i      (issue_ctx.offset),
      .elem_log_i    (issue_ctx.elem_log),
      .group_egs_i   (issue_ctx.group_egs),
      .step_last_i   (issue_ctx.step_last),
      .sub_last_i    (issue_ctx.sub_last),
      .index_steps_i (issue_ctx.index_steps),
      .ctx_i         (issue_q),
      .first_i       (first_q),
      .last_i        (last_step),
      .step_i        (step_q),
      .sub_i         (sub_q),
      .rd_use_o      (step_rd_use),
      .rd_eg_o       (step_rd_eg),
      .info_o        (step_info),
      .src_in_group_o(src_in_group)
  );

  // Steps whose result comes back with them: slides, copies and moves
  logic step_wr;

  assign step_wr = issue_result_q;

  // The reduction result and the gather result of a returning step's destination, named a cycle
  // ahead so that their write question is answered on time
  logic              red_next;
  logic              gather_next;
  logic              res_next;
  logic [  TagW-1:0] res_next_tag;
  logic [RegEgW-1:0] res_next_eg;
  logic [RegEgW-1:0] red_eg;

  assign red_next = red_fold_q && !ctx_killed[red_ctx_q] && (red_fp ? fred_next : int_next);
  assign red_eg = reg_eg(ctx_q[red_ctx_q].uop.vd, '0, EprLog2);
  assign gather_next = out_valid && ((out_ctx.kind == KindGather)
      || (out_ctx.kind == KindGatherScalar)) && !out_info.index && out_info.dest_last;
  assign res_next = red_next || gather_next;
  assign res_next_tag = red_fold_q ? ctx_q[red_ctx_q].uop.tag : out_ctx.uop.tag;
  assign res_next_eg = red_fold_q ? red_eg : reg_eg(out_ctx.uop.vd, out_info.step, EprLog2);

  bv_xlane_port #(
      .Cfg     (Cfg),
      .step_t  (step_t),
      .query_t (query_t),
      .prog_t  (prog_t),
      .rd_req_t(rd_req_t),
      .wr_ann_t(wr_ann_t)
  ) u_port (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .kill_i(kill_i),
      .step_valid_i(step_valid),
      .step_ready_o(step_ready),
      .step_tag_i(issue_ctx.uop.tag),
      .step_rd_use_i(step_rd_use),
      .step_rd_eg_i(step_rd_eg),
      .step_v0_i    (!issue_ctx.uop.vm && (issue_ctx.kind != KindCopy)
                   && (issue_ctx.kind != KindToScalar)),
      // A gather sweeps vs2 once per destination EG, so only its indices release early
      .step_prog_i((issue_ctx.kind == KindGather) ? 3'b001 : 3'b011),
      .step_wr_i(step_wr),
      .step_wr_eg_i(reg_eg(issue_ctx.uop.vd, step_q, EprLog2)),
      .step_info_i(step_info),
      .out_valid_o(out_valid),
      .out_info_o(out_info),
      .out_opnd_o(out_opnd),
      .res_valid_i(res_valid),
      .res_tag_i(res_tag),
      .res_eg_i(res_eg),
      .res_data_i(res_data),
      .res_be_i(res_be),
      .res_next_i(res_next),
      .res_next_tag_i(res_next_tag),
      .res_next_eg_i(res_next_eg),
      .res_pend_i(gather_busy),
      .busy_o(port_busy),
      .sb_query_o(sb_query_o),
      .sb_ok_i(sb_ok_i),
      .sb_wr_query_o(sb_wr_query_o),
      .sb_wr_ok_i(sb_wr_ok_i),
      .sb_rd_prog_o(sb_rd_prog_o),
      .vrf_rd_req_o(vrf_rd_req_o),
      .vrf_rd_gnt_i(vrf_rd_gnt_i),
      .vrf_rd_data_i(vrf_rd_data_i),
      .vrf_wr_req_o(vrf_wr_req_o),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt_i),
      .vrf_wr_ann_o(vrf_wr_ann_o),
      .vrf_wr_gnt_i(vrf_wr_gnt_i),
      .vrf_wr_data_o(vrf_wr_data_o),
      .vrf_wr_be_o(vrf_wr_be_o)
  );

  // Datapaths, in the context of the returning step
  assign out_ctx = ctx_q[out_info.ctx];

  // v0 bits of the returning step's EG, one per element, taken as an aligned slice of v0
  logic [MaxElems-1:0] v0_elems;

  always_comb begin
    logic [  Cfg.Vlen/MaxElems-1:0][  MaxElems-1:0] slice8;
    logic [2*Cfg.Vlen/MaxElems-1:0][MaxElems/2-1:0] slice16;
    logic [4*Cfg.Vlen/MaxElems-1:0][MaxElems/4-1:0] slice32;
    logic [8*Cfg.Vlen/MaxElems-1:0][MaxElems/8-1:0] slice64;
    slice8  = v0_i;
    slice16 = v0_i;
    slice32 = v0_i;
    slice64 = v0_i;
    case (out_ctx.uop.sew)
      2'd0: v0_elems = slice8[$clog2(Cfg.Vlen/MaxElems)'(out_info.step)];
      2'd1: v0_elems = MaxElems'(slice16[$clog2(2*Cfg.Vlen/MaxElems)'(out_info.step)]);
      2'd2: v0_elems = MaxElems'(slice32[$clog2(4*Cfg.Vlen/MaxElems)'(out_info.step)]);
      default: v0_elems = MaxElems'(slice64[$clog2(8*Cfg.Vlen/MaxElems)'(out_info.step)]);
    endcase
  end

  // Slides, scalar moves and copies
  assign src_new = out_info.src_valid ? out_opnd[OpndVs2] : '0;

  always_comb begin
    src_prev = src_prev_q;
    if (out_info.first) begin
      src_prev = out_info.prev_valid ? out_opnd[OpndVd] : '0;
    end
  end

  bv_perm_slide #(
      .Cfg(Cfg)
  ) u_slide (
      .op_i      (out_ctx.uop.op.perm),
      .sew_i     (out_ctx.uop.sew),
      .vm_i      (out_ctx.uop.vm),
      .vl_i      (out_ctx.uop.vl),
      .vstart_i  (out_ctx.uop.vstart),
      .vlmax_i   (out_ctx.vlmax),
      .offset_i  (out_ctx.offset),
      .elem_log_i(out_ctx.elem_log),
      .step_i    (out_info.step),
      .scalar_i  (out_ctx.uop.scalar),
      .src_new_i (src_new),
      .src_prev_i(src_prev),
      .v0_elems_i(v0_elems),
      .data_o    (slide_data),
      .be_o      (slide_be)
  );

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      src_prev_q <= src_new;
    end
  end

  // Element 0 to a scalar register: sign-extended for x, NaN-boxed for f
  always_comb begin
    logic [63:0] source;
    logic        boxed;
    source = 64'(out_opnd[OpndVs2]);
    boxed  = (out_ctx.uop.op.perm == PrmFmvFS);
    case (out_ctx.uop.sew)
      2'd0: elem0 = boxed ? {56'hff_ffff_ffff_ffff, source[7:0]} : {{56{source[7]}}, source[7:0]};
      2'd1: elem0 = boxed ? {48'hffff_ffff_ffff, source[15:0]} : {{48{source[15]}}, source[15:0]};
      2'd2: elem0 = boxed ? {32'hffff_ffff, source[31:0]} : {{32{source[31]}}, source[31:0]};
      default: elem0 = source;
    endcase
  end

  // Reductions
  bv_perm_red #(
      .Cfg(Cfg)
  ) u_red (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_i        (out_ctx.uop.op.perm),
      .sew_i       (out_ctx.uop.sew),
      .vm_i        (out_ctx.uop.vm),
      .vl_i        (out_ctx.uop.vl),
      .elem_log_i  (out_ctx.elem_log),
      .step_valid_i(out_valid && (out_ctx.kind == KindReduce)),
      .step_first_i(out_info.first),
      .step_i      (out_info.step),
      .vs1_i       (out_opnd[OpndVs1][63:0]),
      .vs2_i       (out_opnd[OpndVs2]),
      .v0_elems_i  (v0_elems),
      .fold_i      (red_fold_q && !red_fp),
      .next_o      (int_next),
      .done_o      (int_done),
      .data_o      (int_data),
      .be_o        (int_be)
  );

  logic                 fred_flush;
  logic                 fred_done;
  logic [     Dlen-1:0] fred_data;
  logic [DlenBytes-1:0] fred_be;
  logic [          4:0] fred_fflags;

  // The FP datapath drops its state when its context leaves the unit
  always_comb begin
    fred_flush = report && (report_entry.kind == KindFred);
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_killed[c] && (ctx_q[c].kind == KindFred)) begin
        fred_flush = 1'b1;
      end
    end
  end

  bv_perm_fred #(
      .Cfg(Cfg)
  ) u_fred (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fred_flush),
      .step_ok_o   (fred_step_ok),
      .step_go_i   (step_valid && step_ready && (issue_ctx.kind == KindFred)),
      .step_valid_i(out_valid && (out_ctx.kind == KindFred)),
      .step_first_i(out_info.first),
      .step_last_i (out_info.last),
      .step_i      (out_info.step),
      .op_i        (out_ctx.uop.op.perm),
      .sew_i       (out_ctx.uop.sew),
      .vm_i        (out_ctx.uop.vm),
      .vl_i        (out_ctx.uop.vl),
      .frm_i       (out_ctx.uop.frm),
      .vs1_i       (out_opnd[OpndVs1][63:0]),
      .vs2_i       (out_opnd[OpndVs2]),
      .v0_elems_i  (v0_elems),
      .next_o      (fred_next),
      .done_o      (fred_done),
      .data_o      (fred_data),
      .be_o        (fred_be),
      .fflags_o    (fred_fflags)
  );

  assign red_fp        = (ctx_q[red_ctx_q].kind == KindFred);
  assign red_fold_done = red_fp ? fred_done : int_done;
  assign red_data      = red_fp ? fred_data : int_data;
  assign red_be        = red_fp ? fred_be : int_be;

  // The fold starts after the last step and ends with the one write of the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_fold_q <= 1'b0;
      red_ctx_q  <= '0;
    end else if (red_fold_q && (ctx_killed[red_ctx_q] || red_fold_done)) begin
      red_fold_q <= 1'b0;
    end else if (out_valid && ((out_ctx.kind == KindReduce) || (out_ctx.kind == KindFred))
                 && out_info.last
                 && !kill_i[out_ctx.uop.tag]) begin
      red_fold_q <= 1'b1;
      red_ctx_q  <= out_info.ctx;
    end
  end

  // Gather and compress. The compress mask EG is held from the step that read it.
  logic [     Dlen-1:0] mask_held_q;
  logic [     Dlen-1:0] gather_vs1;
  logic                 gather_push;
  logic [   RegEgW-1:0] gather_eg;
  logic [     Dlen-1:0] gather_data;
  logic [DlenBytes-1:0] gather_be;

  assign gather_step = out_valid && ((out_ctx.kind == KindGather)
      || (out_ctx.kind == KindGatherScalar) || (out_ctx.kind == KindCompress));
  assign gather_vs1 = ((out_ctx.kind == KindCompress) && !out_info.mask_read) ? mask_held_q
      : out_opnd[OpndVs1];

  always_ff @(posedge clk_i) begin
    if (out_valid && out_info.mask_read) begin
      mask_held_q <= out_opnd[OpndVs1];
    end
  end

  bv_perm_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_i        (out_ctx.uop.op.perm),
      .sew_i       (out_ctx.uop.sew),
      .vm_i        (out_ctx.uop.vm),
      .vl_i        (out_ctx.uop.vl),
      .vstart_i    (out_ctx.uop.vstart),
      .vlmax_i     (out_ctx.vlmax),
      .elem_log_i  (out_ctx.elem_log),
      .scalar_i    (out_ctx.uop.scalar),
      .v0_elems_i  (v0_elems),
      .step_valid_i(gather_step),
      .step_first_i(out_info.first),
      .step_index_i(out_info.index),
      .step_flush_i(out_info.flush),
      .step_last_i (out_info.dest_last),
      .step_dest_i (out_info.step),
      .step_src_i  (out_info.sub),
      .vs1_i       (gather_vs1),
      .vs2_i       (out_opnd[OpndVs2]),
      .step_tag_i  (out_ctx.uop.tag),
      .dest_base_i (reg_eg(out_ctx.uop.vd, '0, EprLog2)),
      .push_o      (gather_push),
      .push_tag_o  (gather_tag),
      .push_eg_o   (gather_eg),
      .push_data_o (gather_data),
      .push_be_o   (gather_be),
      .busy_o      (gather_busy)
  );

  // Result to the write queue
  always_comb begin
    res_valid = 1'b0;
    res_tag   = out_ctx.uop.tag;
    res_eg    = reg_eg(out_ctx.uop.vd, out_info.step, EprLog2);
    res_data  = slide_data;
    res_be    = slide_be;
    if (red_fold_q) begin
      res_valid = red_fold_done && !ctx_killed[red_ctx_q];
      res_tag   = ctx_q[red_ctx_q].uop.tag;
      res_eg    = red_eg;
      res_data  = red_data;
      res_be    = red_be;
    end else if (gather_busy) begin
      res_valid = gather_push;
      res_tag   = gather_tag;
      res_eg    = gather_eg;
      res_data  = gather_data;
      res_be    = gather_be;
    end else if (out_valid) begin
      res_valid = out_ctx.kind inside {KindSlide, KindFromScalar, KindCopy};
    end
  end

  // Report and release
  assign report_entry = ctx_q[report_ctx];

  always_comb begin
    done_o   = '0;
    sb_fin_o = '0;
    if (report) begin
      done_o.valid   = 1'b1;
      done_o.tag     = report_entry.uop.tag;
      sb_fin_o.valid = 1'b1;
      sb_fin_o.tag   = report_entry.uop.tag;
      if (report_entry.kind == KindIllegal) begin
        done_o.exc   = 1'b1;
        done_o.cause = CauseIllegal;
      end else if (report_entry.stopped) begin
        done_o.intr   = 1'b1;
        done_o.vstart = report_entry.stop_vstart;
      end else if (report_entry.kind == KindFred) begin
        done_o.fflags = fred_fflags;
      end else if (report_entry.kind == KindToScalar) begin
        done_o.res_valid = 1'b1;
        done_o.res       = report_entry.scalar;
      end
    end
  end

  always_comb begin
    idle_o = intake_empty;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_q[c].valid) begin
        idle_o = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_report_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |-> !port_busy[done_o.tag]);
  a_unit_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid_i |-> uop_i.unit == UnitPerm);
  a_step_context_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_ctx.valid);
  a_slide_source_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid && step_rd_use[OpndVs2] && (issue_ctx.kind == KindSlide) |-> src_in_group);
  a_slide_prev_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid && step_rd_use[OpndVd] |-> (issue_ctx.kind == KindSlide) && first_q);
  // A compress reads its mask in its first step, so the held mask is never another instruction's
  a_compress_mask_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && (out_ctx.kind == KindCompress) && out_info.first && !out_info.flush |->
      out_info.mask_read);
  a_fold_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) red_fold_q |-> !out_valid);
  // A gather or compress result never meets another result
  a_gather_result_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_busy |-> !red_fold_q && !(out_valid && (out_ctx.kind inside {KindSlide, KindFromScalar,
        KindCopy})));
  a_gather_steps_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gather_steps_q <= 3'd4);
  a_issue_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_ctx.valid |->
      (issue_gather_q == (issue_ctx.kind inside {KindGather, KindGatherScalar, KindCompress})) &&
      (issue_result_q == (issue_ctx.kind inside {KindSlide, KindFromScalar, KindCopy})));
  for (genvar a = 0; a < NumCtx; a++) begin : g_tags
    for (genvar b = a + 1; b < NumCtx; b++) begin : g_pair
      a_distinct_tags :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_q[a].valid && ctx_q[b].valid |-> ctx_q[a].uop.tag != ctx_q[b].uop.tag);
    end
  end
`endif

endmodule
