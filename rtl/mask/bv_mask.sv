// Mask unit: mask logic, vcpop, vfirst, vmsbf, vmsif, vmsof, viota and vid.
// The sequencer walks the destination EGs of one instruction in order (source EGs for vcpop and
// vfirst) and hands one step per cycle to the register-file port; the datapath computes each
// step when its operands come back, carrying the count or the found flag from EG to EG. Eight
// contexts cover the seven cycles from issue to report, so one-EG instructions issue back to
// back, and each context reports as soon as its last write is done. Mask destinations are merged with the old
// vd bits, SEW destinations use byte enables.
module bv_mask
  import bv_pkg::*;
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
  localparam int unsigned DlenLog2 = $clog2(Dlen);
  localparam int unsigned EprLog2 = $clog2(bv_pkg::egs_per_reg(Cfg));
  localparam int unsigned StepW = 5;  // up to 16 EGs of a register group
  localparam int unsigned CountW = 11;  // counts and element indices up to VLEN
  localparam int unsigned LogW = 4;
  localparam int unsigned NumCtx = 8;
  localparam int unsigned VlW = $bits(uop_i.vl);
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);

  typedef enum logic [2:0] {
    KindLogic,
    KindCpop,
    KindFirst,
    KindSet,
    KindIota,
    KindId
  } kind_e;

  // One instruction in the unit
  typedef struct packed {
    logic             valid;
    logic             issued_all;   // every step handed to the port
    logic             aborting;     // abort seen, stop at the next EG boundary
    logic             stopped;      // stopped by abort before its last step
    logic [VlW-1:0]   stop_vstart;
    kind_e            kind;
    logic [LogW-1:0]  elem_log;     // log2 of elements per EG
    logic [StepW-1:0] step_last;
    logic [63:0]      scalar;       // vcpop and vfirst result so far
    uop_t             uop;
  } ctx_t;

  // The step carries what the datapath needs, so no context select sits in front of it
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic             first;
    logic [StepW-1:0] step;
    logic [TagW-1:0]  tag;
    kind_e            kind;
    bv_mask_op_e      op;
    logic [1:0]       sew;
    logic             vm;
    logic [VlW-1:0]   vl;
    logic [VlW-1:0]   vstart;
    logic [LogW-1:0]  elem_log;
    logic [6:0]       wr_eg;
    logic             src_read;  // vs2 comes with the step, else the held mask EG is used
  } step_t;

  // verilator lint_off UNUSEDSIGNAL
  ctx_t                              ctx_q                                 [NumCtx];
  // verilator lint_on UNUSEDSIGNAL
  uop_t                              pend_uop;
  logic                              pend_valid;
  logic                              intake_empty;
  logic  [       CtxW-1:0]           issue_q;  // context that issues steps

  // Step sequencer
  logic  [      StepW-1:0]           step_q;
  logic                              first_q;
  logic                              presented_q;
  logic                              issuing;
  logic                              step_valid;
  logic                              split_byte;
  logic                              step_ready;
  logic  [NumOperands-1:0]           step_rd_use;
  logic  [NumOperands-1:0][     6:0] step_rd_eg;
  step_t                             step_info;
  ctx_t                              issue_ctx;

  // Port results
  logic                              out_valid;
  step_t                             out_info;
  logic  [NumOperands-1:0][Dlen-1:0] out_opnd;
  logic                              res_valid;
  logic  [            6:0]           res_eg;
  logic  [       Dlen-1:0]           res_data;
  logic  [  DlenBytes-1:0]           res_be;
  logic  [ Cfg.Window-1:0]           port_busy;

  // Carried state
  logic  [     CountW-1:0]           count_q;
  logic                              found_q;
  logic  [     CountW-1:0]           first_q_index;
  logic  [     CountW-1:0]           count_next;
  logic                              found_next;
  logic  [     CountW-1:0]           first_next;
  logic                              iota_src_read;
  logic  [       Dlen-1:0]           src_held_q;
  logic  [       Dlen-1:0]           src_mask;

  // Take and report
  logic                              pend_abort;
  logic                              take;
  logic  [       CtxW-1:0]           take_ctx;
  logic                              take_free;
  logic                              report;
  logic  [       CtxW-1:0]           report_ctx;
  logic  [     NumCtx-1:0]           ctx_finished;
  logic  [     NumCtx-1:0]           ctx_killed;

  // Setup values of the pending uop
  kind_e                             setup_kind;
  logic  [       LogW-1:0]           setup_elem_log;
  logic  [      StepW-1:0]           setup_first;
  logic  [      StepW-1:0]           setup_last;
  logic                              setup_empty;

  function automatic logic [6:0] reg_eg(logic [4:0] vreg, logic [StepW-1:0] index);
    return 7'((32'(vreg) << EprLog2) + 32'(index));
  endfunction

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

  always_comb begin
    setup_kind     = KindLogic;
    setup_elem_log = LogW'(DlenLog2);
    setup_first    = '0;
    case (pend_uop.op.mask)
      MskCpop:  setup_kind = KindCpop;
      MskFirst: setup_kind = KindFirst;
      MskSbf, MskSif, MskSof: setup_kind = KindSet;
      MskIota:  setup_kind = KindIota;
      MskId:    setup_kind = KindId;
      default:  setup_kind = KindLogic;
    endcase
    if ((setup_kind == KindIota) || (setup_kind == KindId)) begin
      setup_elem_log = LogW'(DlenLog2 - 3) - LogW'(pend_uop.sew);
    end
    if ((setup_kind == KindLogic) || (setup_kind == KindId)) begin
      setup_first = StepW'(32'(pend_uop.vstart) >> setup_elem_log);
    end
    setup_last  = StepW'((32'(pend_uop.vl) - 1) >> setup_elem_log);
    setup_empty = (pend_uop.vl == '0) || (pend_uop.vstart >= pend_uop.vl);
  end

  // A new instruction takes a free context once the issuing one has handed out its last step
  assign issue_ctx = ctx_q[issue_q];
  assign issuing = issue_ctx.valid && !issue_ctx.issued_all && !issue_ctx.stopped;
  assign take      = pend_valid && take_free
      && (!issuing || (step_valid && step_ready && (step_q == issue_ctx.step_last)));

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
          && !((issue_q == CtxW'(c)) && presented_q);
      if (ctx_finished[c]) begin
        report     = 1'b1;
        report_ctx = CtxW'(c);
      end
    end
  end

  // Contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        ctx_q[c] <= '0;
      end
      issue_q     <= '0;
      step_q      <= '0;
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
        if (step_q == issue_ctx.step_last) begin
          ctx_q[issue_q].issued_all <= 1'b1;
        end else begin
          step_q <= step_q + 1'b1;
        end
      end else if (issuing && issue_ctx.aborting && !presented_q) begin
        ctx_q[issue_q].stopped     <= 1'b1;
        ctx_q[issue_q].stop_vstart <= stop_vstart(issue_ctx, step_q);
      end

      // Scalar results
      if (out_valid) begin
        ctx_q[out_info.ctx].scalar <= (out_info.kind == KindCpop) ? 64'(count_next)
            : (found_next ? 64'(first_next) : '1);
      end

      if (take) begin
        ctx_q[take_ctx].valid       <= 1'b1;
        ctx_q[take_ctx].issued_all  <= setup_empty;
        ctx_q[take_ctx].aborting    <= pend_abort;
        ctx_q[take_ctx].stopped     <= 1'b0;
        ctx_q[take_ctx].stop_vstart <= '0;
        ctx_q[take_ctx].kind        <= setup_kind;
        ctx_q[take_ctx].elem_log    <= setup_elem_log;
        ctx_q[take_ctx].step_last   <= setup_last;
        ctx_q[take_ctx].scalar      <= (setup_kind == KindFirst) ? '1 : '0;
        ctx_q[take_ctx].uop         <= pend_uop;
        issue_q                     <= take_ctx;
        step_q                      <= setup_first;
        first_q                     <= 1'b1;
        presented_q                 <= 1'b0;
      end
    end
  end

  // First unwritten element when an abort stops the issue
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VlW-1:0] stop_vstart(ctx_t c, logic [StepW-1:0] step);
    // verilator lint_on UNUSEDSIGNAL
    logic [31:0] element;
    element = 32'(step) << c.elem_log;
    if (c.uop.vstart_zero) begin
      return '0;
    end
    return (element > 32'(c.uop.vstart)) ? VlW'(element) : c.uop.vstart;
  endfunction

  assign step_valid = issuing && (!issue_ctx.aborting || presented_q);

  // Old vd bits are needed only in a byte that vstart or vl cuts, since byte enables cover the
  // rest. Skipping the read keeps a one-EG mask logic step to two banks.
  always_comb begin
    logic [VlW-1:0] vstart;
    logic [VlW-1:0] vl;
    vstart = issue_ctx.uop.vstart;
    vl = issue_ctx.uop.vl;
    split_byte = ((vstart[2:0] != '0) && (32'(step_q) == (32'(vstart) >> DlenLog2)))
        || ((vl[2:0] != '0) && (32'(step_q) == (32'(vl) >> DlenLog2)));
  end

  // A viota mask EG covers 8 << sew destination EGs. We read it at the first of them and hold it
  // for the rest, because a read per step would keep the bank from a chained consumer.
  assign iota_src_read = first_q || ((32'(step_q) & ((32'd8 << issue_ctx.uop.sew) - 1)) == '0);

  always_comb begin
    step_rd_use = '0;
    step_rd_eg = '0;
    step_rd_eg[OpndVs1] = reg_eg(issue_ctx.uop.vs1, step_q);
    step_rd_eg[OpndVs2] = reg_eg(issue_ctx.uop.vs2, step_q);
    step_rd_eg[OpndVd] = reg_eg(issue_ctx.uop.vd, step_q);
    case (issue_ctx.kind)
      KindLogic: step_rd_use = {split_byte, 2'b11};
      KindCpop, KindFirst: step_rd_use = 3'b010;
      KindSet: step_rd_use = {split_byte || !issue_ctx.uop.vm, 2'b10};
      KindIota: begin
        step_rd_use = {1'b0, iota_src_read, 1'b0};
        step_rd_eg[OpndVs2] = reg_eg(issue_ctx.uop.vs2, step_q >> (32'(issue_ctx.uop.sew) + 32'd3));
      end
      default: step_rd_use = 3'b000;
    endcase
  end

  always_comb begin
    step_info          = '0;
    step_info.ctx      = issue_q;
    step_info.first    = first_q;
    step_info.step     = step_q;
    step_info.tag      = issue_ctx.uop.tag;
    step_info.kind     = issue_ctx.kind;
    step_info.op       = issue_ctx.uop.op.mask;
    step_info.sew      = issue_ctx.uop.sew;
    step_info.vm       = issue_ctx.uop.vm;
    step_info.vl       = issue_ctx.uop.vl;
    step_info.vstart   = issue_ctx.uop.vstart;
    step_info.elem_log = issue_ctx.elem_log;
    step_info.wr_eg    = reg_eg(issue_ctx.uop.vd, step_q);
    step_info.src_read = step_rd_use[OpndVs2];
  end

  bv_xlane_port #(
      .Cfg     (Cfg),
      .step_t  (step_t),
      .query_t (query_t),
      .prog_t  (prog_t),
      .rd_req_t(rd_req_t),
      .wr_ann_t(wr_ann_t)
  ) u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kill_i          (kill_i),
      .step_valid_i    (step_valid),
      .step_ready_o    (step_ready),
      .step_tag_i      (issue_ctx.uop.tag),
      .step_rd_use_i   (step_rd_use),
      .step_rd_eg_i    (step_rd_eg),
      .step_v0_i       (!issue_ctx.uop.vm),
      .step_prog_i     (3'b011),
      .step_wr_i       ((issue_ctx.kind != KindCpop) && (issue_ctx.kind != KindFirst)),
      .step_wr_eg_i    (step_info.wr_eg),
      .step_info_i     (step_info),
      .out_valid_o     (out_valid),
      .out_info_o      (out_info),
      .out_opnd_o      (out_opnd),
      .res_valid_i     (res_valid),
      .res_tag_i       (out_info.tag),
      .res_eg_i        (res_eg),
      .res_data_i      (res_data),
      .res_be_i        (res_be),
      .res_next_i      (1'b0),
      .res_next_tag_i  ('0),
      .res_next_eg_i   ('0),
      .res_pend_i      (1'b0),
      .busy_o          (port_busy),
      .sb_query_o      (sb_query_o),
      .sb_ok_i         (sb_ok_i),
      .sb_wr_query_o   (sb_wr_query_o),
      .sb_wr_ok_i      (sb_wr_ok_i),
      .sb_rd_prog_o    (sb_rd_prog_o),
      .vrf_rd_req_o    (vrf_rd_req_o),
      .vrf_rd_gnt_i    (vrf_rd_gnt_i),
      .vrf_rd_data_i   (vrf_rd_data_i),
      .vrf_wr_req_o    (vrf_wr_req_o),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt_i),
      .vrf_wr_ann_o    (vrf_wr_ann_o),
      .vrf_wr_gnt_i    (vrf_wr_gnt_i),
      .vrf_wr_data_o   (vrf_wr_data_o),
      .vrf_wr_be_o     (vrf_wr_be_o)
  );

  // Held vs2 EG. Steps return in order and the first step of an instruction always reads vs2,
  // so the register never carries another instruction's mask.
  assign src_mask = out_info.src_read ? out_opnd[OpndVs2] : src_held_q;

  always_ff @(posedge clk_i) begin
    if (out_valid && out_info.src_read) begin
      src_held_q <= out_opnd[OpndVs2];
    end
  end

  // Datapath
  bv_mask_dp #(
      .Cfg(Cfg)
  ) u_dp (
      .clk_i     (clk_i),
      .op_i      (out_info.op),
      .sew_i     (out_info.sew),
      .vm_i      (out_info.vm),
      .vl_i      (out_info.vl),
      .vstart_i  (out_info.vstart),
      .elem_log_i(out_info.elem_log),
      .step_i    (out_info.step),
      .vs1_i     (out_opnd[OpndVs1]),
      .vs2_i     (src_mask),
      .vd_i      (out_opnd[OpndVd]),
      .v0_i      (v0_i),
      .count_i   (out_info.first ? '0 : count_q),
      .found_i   (out_info.first ? 1'b0 : found_q),
      .first_i   (out_info.first ? '0 : first_q_index),
      .data_o    (res_data),
      .be_o      (res_be),
      .count_o   (count_next),
      .found_o   (found_next),
      .first_o   (first_next)
  );

  assign res_valid = out_valid && (out_info.kind != KindCpop) && (out_info.kind != KindFirst);
  assign res_eg    = out_info.wr_eg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      found_q       <= 1'b0;
      first_q_index <= '0;
    end else if (out_valid) begin
      count_q       <= count_next;
      found_q       <= found_next;
      first_q_index <= first_next;
    end
  end

  // Report and release
  // verilator lint_off UNUSEDSIGNAL
  ctx_t report_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign report_entry = ctx_q[report_ctx];

  always_comb begin
    done_o   = '0;
    sb_fin_o = '0;
    if (report) begin
      done_o.valid   = 1'b1;
      done_o.tag     = report_entry.uop.tag;
      sb_fin_o.valid = 1'b1;
      sb_fin_o.tag   = report_entry.uop.tag;
      if (report_entry.stopped) begin
        done_o.intr   = 1'b1;
        done_o.vstart = report_entry.stop_vstart;
      end else if ((report_entry.kind == KindCpop) || (report_entry.kind == KindFirst)) begin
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
  a_step_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid |-> step_q <= issue_ctx.step_last);
  a_unit_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid_i |-> uop_i.unit == UnitMask);
  a_step_context_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> ctx_q[out_info.ctx].valid);
  // Only viota steps skip the vs2 read, and never the first
  a_held_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_info.src_read && (out_info.kind != KindId) |->
      (out_info.kind == KindIota) && !out_info.first);
  // The datapath's element windows cover element sizes down to one EG of DLEN/8 elements. Checked
  // here on a valid step, because the datapath has no clock and its inputs are random in reset.
  a_elem_log_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && ((out_info.op == MskIota) || (out_info.op == MskId)) |->
      32'(out_info.elem_log) <= $clog2(
      dlen(Cfg) / 8
  ));
  for (genvar a = 0; a < NumCtx; a++) begin : g_tags
    for (genvar b = a + 1; b < NumCtx; b++) begin : g_pair
      a_distinct_tags :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_q[a].valid && ctx_q[b].valid |-> ctx_q[a].uop.tag != ctx_q[b].uop.tag);
    end
  end
`endif

endmodule
