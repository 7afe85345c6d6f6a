// Full-write flag of a fixed-latency pipeline, aligned with its write announce.
// A step whose elements are all active and that is not a narrowing half writes every byte of its
// destination EG, so the register file may forward that write to a chained read without a bank
// read. Mask and narrowing results are left out, which only costs the forward.
module bv_wr_full
  import bv_pkg::*;
#(
    parameter  bv_cfg_t     Cfg     = BvDefaultCfg,
    parameter  type         ctl_t   = bv_lane_ctl_t,
    parameter  type         opnd_t  = bv_lane_opnd_t,
    parameter  int unsigned Latency = 1,
    localparam int unsigned Lanes   = Cfg.Lanes
) (
    // Clock and reset are unused at a latency of one
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              clk_i,
    input  logic              rst_ni,
    // Issue into the lanes
    input  ctl_t              ctl_i,   // width and shape fields only
    input  opnd_t [Lanes-1:0] opnd_i,  // active bits only
    /* verilator lint_on UNUSEDSIGNAL */
    // Flag of the step announced this cycle
    output logic              full_o
);

  localparam int unsigned LaneElemsMax = 8;
  localparam int unsigned WidthLogW = 4;

  typedef logic [WidthLogW-1:0] width_log_t;

  width_log_t                    work_log;
  width_log_t                    lane_log;
  logic       [LaneElemsMax-1:0] in_lane;
  logic       [       Lanes-1:0] lane_full;
  logic                          narrow;
  logic                          full_issue;

  assign work_log = width_log_t'(ctl_i.sew) + width_log_t'(3) +
      width_log_t'({ctl_i.dst_wide | ctl_i.vs2_wide});
  assign lane_log = width_log_t'(6) - work_log;
  assign narrow = ctl_i.vs2_wide && !ctl_i.dst_wide;

  always_comb begin
    for (int i = 0; i < LaneElemsMax; i++) begin
      in_lane[i] = (i < (1 << lane_log));
    end
  end

  for (genvar j = 0; j < Lanes; j++) begin : g_lane
    assign lane_full[j] = ((opnd_i[j].active | ~in_lane) == '1);
  end

  assign full_issue = ctl_i.valid && !narrow && (lane_full == '1);

  // Delay to the announce, which comes one cycle before the result leaves the pipeline
  if (Latency <= 1) begin : g_at_issue
    assign full_o = full_issue;
  end else begin : g_delay
    logic [Latency-2:0] full_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q <= '0;
      end else begin
        full_q[0] <= full_issue;
        for (int i = 1; i < Latency - 1; i++) begin
          full_q[i] <= full_q[i-1];
        end
      end
    end

    assign full_o = full_q[Latency-2];
  end

endmodule
