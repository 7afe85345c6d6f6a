// Multiply and divide unit: the sequencer of the three-stage multiplier lanes and of the
// iterative divider lanes, which share the unit's write port
module bv_mdu
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter  type         uop_t    = bv_uop_t,
    parameter  type         query_t  = bv_sb_query_t,
    parameter  type         prog_t   = bv_sb_rd_prog_t,
    parameter  type         fin_t    = bv_sb_fin_t,
    parameter  type         rd_req_t = bv_vrf_rd_req_t,
    parameter  type         wr_ann_t = bv_vrf_wr_ann_t,
    parameter  type         done_t   = bv_done_t,
    parameter  type         ctl_t    = bv_lane_ctl_t,
    parameter  type         opnd_t   = bv_lane_opnd_t,
    parameter  type         res_t    = bv_lane_res_t,
    parameter  int unsigned Latency  = 3,
    localparam int unsigned Dlen     = dlen(Cfg),
    localparam int unsigned Lanes    = Cfg.Lanes,
    localparam int unsigned TagW     = tag_w(Cfg)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                uop_valid_i,
    output logic                                uop_ready_o,
    input  uop_t                                uop_i,
    input  logic    [ Cfg.Window-1:0]           kill_i,
    input  logic                                abort_i,
    input  logic    [       TagW-1:0]           abort_tag_i,
    // Scoreboard
    output query_t                              sb_query_o,
    input  logic                                sb_ok_i,
    output prog_t                               sb_rd_prog_o,
    output fin_t                                sb_fin_o,
    // Register file
    output rd_req_t [NumOperands-1:0]           vrf_rd_req_o,
    input  logic    [NumOperands-1:0]           vrf_rd_gnt_i,
    input  logic    [NumOperands-1:0][Dlen-1:0] vrf_rd_data_i,
    output wr_ann_t                             vrf_wr_req_o,
    input  logic                                vrf_wr_req_gnt_i,
    output wr_ann_t                             vrf_wr_ann_o,
    output wr_ann_t                             vrf_wr_fix_o,
    output logic                                vrf_wr_full_o,
    output logic    [       Dlen-1:0]           vrf_wr_data_o,
    output logic    [     Dlen/8-1:0]           vrf_wr_be_o,
    output logic                                resv_valid_o,
    output logic    [     SeqEgW-1:0]           resv_eg_o,
    input  logic                                resv_gnt_i,
    input  logic    [   Cfg.Vlen-1:0]           v0_i,
    // Lane datapaths
    output ctl_t                                mul_ctl_o,
    output opnd_t   [      Lanes-1:0]           mul_opnd_o,
    input  res_t    [      Lanes-1:0]           mul_res_i,
    output ctl_t                                div_ctl_o,
    output opnd_t   [      Lanes-1:0]           div_opnd_o,
    output logic                                div_kill_o,
    input  logic    [      Lanes-1:0]           div_ready_i,
    input  res_t    [      Lanes-1:0]           div_res_i,
    // Commit
    output done_t                               done_o,
    output logic                                idle_o
);

  // Only the operation of the micro-op decides its class
  /* verilator lint_off UNUSEDSIGNAL */
  uop_t         class_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  bv_op_class_t op_class;

  // Divide and remainder run on the iterative lanes
  always_comb begin
    op_class = '0;
    unique case (class_uop.op.mdu)
      MduDivu, MduDiv, MduRemu, MduRem: op_class.iter = 1'b1;
      default: op_class.iter = 1'b0;
    endcase
  end

  // The sequencer flags full writes of a one-stage pipeline only
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Only a one-stage pipeline decodes its next step ahead
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t seq_ctl_next;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_seq #(
      .Cfg     (Cfg),
      .uop_t   (uop_t),
      .query_t (query_t),
      .prog_t  (prog_t),
      .fin_t   (fin_t),
      .rd_req_t(rd_req_t),
      .wr_ann_t(wr_ann_t),
      .done_t  (done_t),
      .ctl_t   (ctl_t),
      .opnd_t  (opnd_t),
      .res_t   (res_t),
      .Latency (Latency),
      .HasIter (1'b1)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .uop_valid_i     (uop_valid_i),
      .uop_ready_o     (uop_ready_o),
      .uop_i           (uop_i),
      .class_uop_o     (class_uop),
      .class_i         (op_class),
      .kill_i          (kill_i),
      .abort_i         (abort_i),
      .abort_tag_i     (abort_tag_i),
      .sb_query_o      (sb_query_o),
      .sb_ok_i         (sb_ok_i),
      .sb_rd_prog_o    (sb_rd_prog_o),
      .sb_fin_o        (sb_fin_o),
      .vrf_rd_req_o    (vrf_rd_req_o),
      .vrf_rd_gnt_i    (vrf_rd_gnt_i),
      .vrf_rd_data_i   (vrf_rd_data_i),
      .vrf_wr_req_o    (vrf_wr_req_o),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt_i),
      .vrf_wr_ann_o    (vrf_wr_ann_o),
      .vrf_wr_fix_o    (vrf_wr_fix_o),
      .vrf_wr_full_o   (seq_full),
      .vrf_wr_data_o   (vrf_wr_data_o),
      .vrf_wr_be_o     (vrf_wr_be_o),
      .resv_valid_o    (resv_valid_o),
      .resv_eg_o       (resv_eg_o),
      .resv_gnt_i      (resv_gnt_i),
      .v0_i            (v0_i),
      .pipe_ctl_o      (mul_ctl_o),
      .pipe_ctl_next_o (seq_ctl_next),
      .pipe_opnd_o     (mul_opnd_o),
      .pipe_res_i      (mul_res_i),
      .iter_ctl_o      (div_ctl_o),
      .iter_opnd_o     (div_opnd_o),
      .iter_kill_o     (div_kill_o),
      .iter_ready_i    (div_ready_i),
      .iter_res_i      (div_res_i),
      .done_o          (done_o),
      .idle_o          (idle_o)
  );

  bv_wr_full #(
      .Cfg    (Cfg),
      .ctl_t  (ctl_t),
      .opnd_t (opnd_t),
      .Latency(Latency)
  ) u_wr_full (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl_i (mul_ctl_o),
      .opnd_i(mul_opnd_o),
      .full_o(vrf_wr_full_o)
  );

`ifndef SYNTHESIS
  a_iter_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_ctl_o.valid |-> (div_ctl_o.op.mdu inside {MduDivu, MduDiv, MduRemu, MduRem}));
  a_uop_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid_i |-> uop_i.unit == UnitMdu);
`endif

endmodule
