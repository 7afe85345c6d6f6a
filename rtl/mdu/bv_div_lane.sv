// Early-out iterative divider of one 64-bit lane
//
// Every element of the lane word is divided at once, so SEW 8 runs eight divisions side by side
// on one partitioned subtractor. Operands are made positive, the dividends are shifted left by
// the leading zeros common to all active elements, and one radix-2 restoring step per cycle
// produces the remaining quotient bits. Signs and the divide-by-zero results are applied last.
// kill_i drops the operation at once, and a start in the same cycle is refused.
module bv_div_lane #(
    parameter type ctl_t  = bv_pkg::bv_lane_ctl_t,
    parameter type opnd_t = bv_pkg::bv_lane_opnd_t,
    parameter type res_t  = bv_pkg::bv_lane_res_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  ctl_t  ctl_i,
    input  opnd_t opnd_i,
    input  logic  kill_i,
    output logic  ready_o,
    output res_t  res_o
);

  import bv_pkg::*;
  import bv_simd_pkg::*;

  localparam int unsigned StepW = 7;

  typedef enum logic [2:0] {
    DivIdle,
    DivAbs,
    DivNormalize,
    DivStep,
    DivSign
  } div_state_e;

  div_state_e             state_q;
  div_state_e             state_next;
  logic                   start;
  logic       [StepW-1:0] steps_q;
  logic                   valid_q;

  // Operation registers
  logic       [      1:0] size_q;
  logic                   signed_q;
  logic                   want_rem_q;
  elem_bits_t             active_q;
  word_t                  dividend_q;
  word_t                  divisor_q;
  elem_bits_t             neg_quo_q;
  elem_bits_t             neg_rem_q;
  elem_bits_t             div_zero_q;

  // Working registers
  word_t                  quo_q;
  word_t                  rem_q;
  word_t                  data_q;

  elem_bits_t             neg_dividend;
  elem_bits_t             neg_divisor;
  word_t                  negate_a;
  word_t                  negate_b;
  elem_bits_t             negate_a_cin;
  elem_bits_t             negate_b_cin;
  word_t                  negated_a;
  word_t                  negated_b;
  elem_bits_t             unused_cout_a;
  elem_bits_t             unused_cout_b;

  word_t                  fold;
  logic       [      6:0] lead_zeros;
  logic       [      6:0] elem_width;
  logic       [      6:0] shift;
  word_t                  normalized;

  word_t                  rem_shifted;
  elem_bits_t             rem_top;
  word_t                  trial;
  elem_bits_t             no_borrow;
  elem_bits_t             quo_bit;
  word_t                  take_trial;
  word_t                  step_rem;
  word_t                  quotient;
  word_t                  zero_spread;
  word_t                  remainder;
  logic                   unused_ctl;

  // Remainder shifted left by one, taking each element's next dividend bit from the quotient
  function automatic word_t shift_in(word_t rem, word_t quo, logic [1:0] size);
    word_t out;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e*8+:8] = {rem[e*8+:7], quo[e*8+7]};
      2'd1: for (int e = 0; e < 4; e++) out[e*16+:16] = {rem[e*16+:15], quo[e*16+15]};
      2'd2: for (int e = 0; e < 2; e++) out[e*32+:32] = {rem[e*32+:31], quo[e*32+31]};
      default: out = {rem[62:0], quo[63]};
    endcase
    return out;
  endfunction

  // One bit per element into each element's bit 0
  function automatic word_t place_low(elem_bits_t bits, logic [1:0] size);
    word_t out;
    out = '0;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e*8] = bits[e];
      2'd1: for (int e = 0; e < 4; e++) out[e*16] = bits[e];
      2'd2: for (int e = 0; e < 2; e++) out[e*32] = bits[e];
      default: out[0] = bits[0];
    endcase
    return out;
  endfunction

  function automatic word_t shift_elems_left(word_t value, logic [6:0] amount, logic [1:0] size);
    word_t out;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e*8+:8] = value[e*8+:8] << amount;
      2'd1: for (int e = 0; e < 4; e++) out[e*16+:16] = value[e*16+:16] << amount;
      2'd2: for (int e = 0; e < 2; e++) out[e*32+:32] = value[e*32+:32] << amount;
      default: out = value << amount;
    endcase
    return out;
  endfunction

  // OR of the active elements, aligned to the top of the word
  function automatic word_t fold_active(word_t value, elem_bits_t active, logic [1:0] size);
    word_t out;
    out = '0;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[63:56] |= active[e] ? value[e*8+:8] : '0;
      2'd1: for (int e = 0; e < 4; e++) out[63:48] |= active[e] ? value[e*16+:16] : '0;
      2'd2: for (int e = 0; e < 2; e++) out[63:32] |= active[e] ? value[e*32+:32] : '0;
      default: out = active[0] ? value : '0;
    endcase
    return out;
  endfunction

  assign ready_o = (state_q == DivIdle);
  assign start = ctl_i.valid && ready_o && !kill_i;

  // Sign handling shares two negators between the first and the last step
  assign neg_dividend = signed_q ? top_bits(dividend_q, size_q) : '0;
  assign neg_divisor = signed_q ? top_bits(divisor_q, size_q) : '0;

  always_comb begin
    if (state_q == DivSign) begin
      negate_a     = quo_q ^ expand_bits(neg_quo_q, size_q);
      negate_a_cin = neg_quo_q;
      negate_b     = rem_q ^ expand_bits(neg_rem_q, size_q);
      negate_b_cin = neg_rem_q;
    end else begin
      negate_a     = dividend_q ^ expand_bits(neg_dividend, size_q);
      negate_a_cin = neg_dividend;
      negate_b     = divisor_q ^ expand_bits(neg_divisor, size_q);
      negate_b_cin = neg_divisor;
    end
  end

  bv_simd_add u_negate_a (
      .a_i   (negate_a),
      .b_i   ('0),
      .cin_i (negate_a_cin),
      .size_i(size_q),
      .sum_o (negated_a),
      .cout_o(unused_cout_a)
  );

  bv_simd_add u_negate_b (
      .a_i   (negate_b),
      .b_i   ('0),
      .cin_i (negate_b_cin),
      .size_i(size_q),
      .sum_o (negated_b),
      .cout_o(unused_cout_b)
  );

  // Early out: skip the leading zeros shared by every active dividend
  assign fold        = fold_active(quo_q, active_q, size_q);
  assign lead_zeros  = count_leading_zeros(fold);
  assign elem_width  = 7'd8 << size_q;
  assign shift       = (lead_zeros > elem_width) ? elem_width : lead_zeros;
  assign normalized  = shift_elems_left(quo_q, shift, size_q);

  // One restoring step on every element
  assign rem_shifted = shift_in(rem_q, quo_q, size_q);
  assign rem_top     = top_bits(rem_q, size_q);

  bv_simd_add u_step (
      .a_i   (rem_shifted),
      .b_i   (~divisor_q),
      .cin_i ('1),
      .size_i(size_q),
      .sum_o (trial),
      .cout_o(no_borrow)
  );

  assign quo_bit = rem_top | no_borrow;
  assign take_trial = expand_bits(quo_bit, size_q);
  assign step_rem = (take_trial & trial) | (~take_trial & rem_shifted);

  // Final results; divide by zero gives all ones and the dividend
  assign zero_spread = expand_bits(div_zero_q, size_q);
  assign quotient    = negated_a | zero_spread;
  assign remainder   = (negated_b & ~zero_spread) | (dividend_q & zero_spread);

  // Control
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      DivIdle: if (start) state_next = DivAbs;
      DivAbs: state_next = DivNormalize;
      DivNormalize: state_next = (shift == elem_width) ? DivSign : DivStep;
      DivStep: if (steps_q == StepW'(1)) state_next = DivSign;
      default: state_next = DivIdle;
    endcase
    if (kill_i) state_next = DivIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      steps_q <= '0;
      valid_q <= 1'b0;
    end else begin
      state_q <= state_next;
      valid_q <= (state_q == DivSign) && !kill_i;
      if (state_q == DivNormalize) begin
        steps_q <= elem_width - shift;
      end else if (state_q == DivStep) begin
        steps_q <= steps_q - StepW'(1);
      end
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DivIdle: begin
        if (start) begin
          size_q     <= ctl_i.sew;
          signed_q   <= ctl_i.op.mdu inside {MduDiv, MduRem};
          want_rem_q <= ctl_i.op.mdu inside {MduRemu, MduRem};
          active_q   <= opnd_i.active;
          dividend_q <= opnd_i.vs2;
          divisor_q  <= ctl_i.use_scalar ? broadcast(ctl_i.scalar, ctl_i.sew) : opnd_i.vs1;
        end
      end
      DivAbs: begin
        quo_q      <= negated_a;
        divisor_q  <= negated_b;
        neg_quo_q  <= neg_dividend ^ neg_divisor;
        neg_rem_q  <= neg_dividend;
        div_zero_q <= zero_elems(divisor_q, size_q);
      end
      DivNormalize: begin
        quo_q <= normalized;
        rem_q <= '0;
      end
      DivStep: begin
        quo_q <= shift_elems_left(quo_q, 7'd1, size_q) | place_low(quo_bit, size_q);
        rem_q <= step_rem;
      end
      DivSign: data_q <= want_rem_q ? remainder : quotient;
      default: ;
    endcase
  end

  always_comb begin
    res_o        = '0;
    res_o.valid  = valid_q && !kill_i;
    res_o.data   = data_q;
    res_o.mask   = '0;
    res_o.vxsat  = 1'b0;
    res_o.fflags = '0;
  end

  assign unused_ctl = ^{ctl_i.tag, ctl_i.dst_wide, ctl_i.vs2_wide, ctl_i.narrow_hi, ctl_i.ext,
                        ctl_i.frm, ctl_i.vxrm, opnd_i.vd, opnd_i.v0};

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> state_q == DivAbs);
  a_divide_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> ctl_i.op.mdu inside {MduDivu, MduDiv, MduRemu, MduRem});
  a_busy_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != DivIdle |-> !ready_o);
  a_kill_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_i |=> state_q == DivIdle && !valid_q);
  a_valid_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |=> !valid_q);
  a_steps_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == DivStep |-> steps_q != '0 && steps_q <= StepW'(64));
`endif

endmodule
