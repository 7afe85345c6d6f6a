// One lane of FP divide and square root: one binary64 unit, or two binary32 units side by
// side for the two elements of a SEW 32 lane word. The lane takes an operation when ready_o is
// high, starts a unit for every active element and pulses res_o.valid once all of them have
// finished. kill_i drops the operation in flight, including one presented in the same cycle. The
// kill reaches only the control state, which it clears ahead of a start, and the result register
// loads in every idle cycle, to keep the late issue valid off the data registers.
module bv_fdiv_lane #(
    parameter bv_pkg::bv_cfg_t Cfg    = bv_pkg::BvDefaultCfg,
    parameter type             ctl_t  = bv_pkg::bv_lane_ctl_t,
    parameter type             opnd_t = bv_pkg::bv_lane_opnd_t,
    parameter type             res_t  = bv_pkg::bv_lane_res_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  ctl_t  ctl_i,
    input  opnd_t opnd_i,
    output logic  ready_o,
    input  logic  kill_i,
    output res_t  res_o
);

  import bv_pkg::*;

  localparam int unsigned LaneW = bv_pkg::dlen(Cfg) / Cfg.Lanes;

  typedef enum logic [1:0] {
    LaneIdle,
    LaneBusy,
    LaneDone
  } lane_state_e;

  if (LaneW != 64) begin : g_lane_width_check
    $error("FP lanes are 64 bits wide");
  end

  // Fields that only other lane units use
  logic unused_inputs;
  assign unused_inputs = ^{ctl_i.tag, ctl_i.dst_wide, ctl_i.vs2_wide, ctl_i.narrow_hi, ctl_i.ext,
                           ctl_i.vxrm, opnd_i.vd, opnd_i.v0};

  // Operands: vfdiv vs2 / vs1, vfrdiv vs1 / vs2, vfsqrt of vs2
  logic        accept;
  logic        sew64;
  logic        is_sqrt;
  logic        reverse;
  logic [63:0] vs1_word;
  logic [63:0] dividend;
  logic [63:0] divisor;

  assign accept = ctl_i.valid && ready_o;
  assign sew64 = (ctl_i.sew == 2'd3);
  assign is_sqrt = (ctl_i.op.fpu == FpuSqrt);
  assign reverse = (ctl_i.op.fpu == FpuRdiv);
  assign vs1_word = !ctl_i.use_scalar ? opnd_i.vs1 :
                    (sew64 ? ctl_i.scalar : {2{ctl_i.scalar[31:0]}});
  assign dividend = reverse ? vs1_word : opnd_i.vs2;
  assign divisor = reverse ? opnd_i.vs2 : vs1_word;

  // Units
  logic        word_start;
  logic        word_busy;
  logic        word_done;
  logic [63:0] word_res;
  logic [ 4:0] word_flags;
  logic [ 1:0] single_start;
  logic [ 1:0] single_busy;
  logic [ 1:0] single_done;
  logic [31:0] single_res   [2];
  logic [ 4:0] single_flags [2];

  assign word_start = accept & sew64 & opnd_i.active[0];

  bv_fdiv_unit #(
      .ExpW(11),
      .ManW(52)
  ) u_word (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (word_start),
      .kill_i  (kill_i),
      .sqrt_i  (is_sqrt),
      .a_i     (dividend),
      .b_i     (divisor),
      .rm_i    (ctl_i.frm),
      .busy_o  (word_busy),
      .done_o  (word_done),
      .res_o   (word_res),
      .fflags_o(word_flags)
  );

  for (genvar e = 0; e < 2; e++) begin : g_single
    assign single_start[e] = accept & ~sew64 & opnd_i.active[e];

    bv_fdiv_unit #(
        .ExpW(8),
        .ManW(23)
    ) u_single (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .start_i (single_start[e]),
        .kill_i  (kill_i),
        .sqrt_i  (is_sqrt),
        .a_i     (dividend[32*e+:32]),
        .b_i     (divisor[32*e+:32]),
        .rm_i    (ctl_i.frm),
        .busy_o  (single_busy[e]),
        .done_o  (single_done[e]),
        .res_o   (single_res[e]),
        .fflags_o(single_flags[e])
    );
  end

  // Results are collected as units finish; both binary32 units finish in the same cycle
  lane_state_e state_q;
  logic [63:0] data_q;
  logic [4:0] flags_q;
  logic [2:0] pending_q;
  logic [2:0] finishing;
  logic [2:0] pending_next;

  assign finishing = {word_done, single_done};
  assign pending_next = pending_q & ~finishing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= LaneIdle;
      pending_q <= '0;
      flags_q   <= '0;
    end else if (kill_i) begin
      state_q   <= LaneIdle;
      pending_q <= '0;
      flags_q   <= '0;
    end else begin
      case (state_q)
        LaneIdle: begin
          if (accept) begin
            pending_q <= {word_start, single_start};
            flags_q   <= '0;
            state_q   <= ({word_start, single_start} == '0) ? LaneDone : LaneBusy;
          end
        end
        LaneBusy: begin
          pending_q <= pending_next;
          flags_q   <= flags_q | word_flags | single_flags[0] | single_flags[1];
          if (pending_next == '0) begin
            state_q <= LaneDone;
          end
        end
        default: state_q <= LaneIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LaneIdle) begin
      data_q <= '0;
    end else if (state_q == LaneBusy) begin
      if (word_done) begin
        data_q <= word_res;
      end
      for (int e = 0; e < 2; e++) begin
        if (single_done[e]) begin
          data_q[32*e+:32] <= single_res[e];
        end
      end
    end
  end

  // Ready waits for a register set on the first edge after reset, not for the reset itself, so
  // the reset net reaches only asynchronous clear pins
  logic reset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign ready_o = (state_q == LaneIdle) && reset_done_q;

  always_comb begin
    res_o        = '0;
    res_o.valid  = (state_q == LaneDone);
    res_o.data   = data_q;
    res_o.fflags = (state_q == LaneDone) ? flags_q : '0;
  end

`ifndef SYNTHESIS
  // Handshake: an operation is taken only when ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && !kill_i |=> !ready_o);

  // A result pulses for one cycle and never while idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_o.valid |=> !res_o.valid);

  // Units only run while the lane waits for them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == LaneIdle) |-> (pending_q == '0) || kill_i);

  // Only divide and square root arrive here
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_i.valid |-> (ctl_i.op.fpu inside {FpuDiv, FpuRdiv, FpuSqrt}));

  // Units only work while the lane is busy
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q != LaneBusy) |-> !word_busy && (single_busy == '0));
`endif

endmodule
