// Divide or square root of one element by restoring digit recurrence, one bit per cycle.
// The operands are normalized when the operation starts. The divider takes Prec + 2 quotient
// bits and the square root Prec + 1 root bits, then one cycle places the result (shifting it
// into the subnormal range when needed) and one cycle rounds it and sets the flags.
module bv_fdiv_unit #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned FmtW = 1 + ExpW + ManW
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic            kill_i,
    input  logic            sqrt_i,
    input  logic [FmtW-1:0] a_i,      // dividend or radicand
    input  logic [FmtW-1:0] b_i,      // divisor
    input  logic [     2:0] rm_i,
    output logic            busy_o,
    output logic            done_o,   // one cycle, with the result
    output logic [FmtW-1:0] res_o,
    output logic [     4:0] fflags_o
);

  localparam int unsigned Prec = ManW + 1;
  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;
  localparam int unsigned ExpMax = (1 << ExpW) - 1;
  localparam int unsigned ExpIntW = ExpW + 3;
  localparam int unsigned LzW = $clog2(Prec + 1);
  localparam int unsigned RemW = Prec + 3;
  localparam int unsigned QuotW = Prec + 2;
  localparam int unsigned RadW = 2 * ((Prec + 2) / 2);
  localparam int unsigned CountW = $clog2(Prec + 3);
  localparam int unsigned ShiftW = $clog2(Prec + 3);
  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  typedef logic signed [ExpIntW-1:0] exp_t;

  typedef enum logic [2:0] {
    StIdle,
    StIterate,
    StPlace,
    StRound,
    StDone
  } state_e;

  typedef struct packed {
    logic            sign;
    exp_t            exp;
    logic [Prec-1:0] sig;
    logic            zero;
    logic infinite;
    logic            nan;
    logic            snan;
  } operand_t;

  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic guard,
                                    logic sticky);
    case (rm)
      RmRtz:   return 1'b0;
      RmRdn:   return sign & (guard | sticky);
      RmRup:   return ~sign & (guard | sticky);
      RmRmm:   return guard;
      default: return guard & (sticky | lsb);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Unpack and normalize

  operand_t op_a;
  operand_t op_b;

  for (genvar i = 0; i < 2; i++) begin : g_unpack
    logic     [FmtW-1:0] raw;
    logic     [ExpW-1:0] exp_field;
    logic     [ManW-1:0] man_field;
    logic     [Prec-1:0] sig;
    logic     [ LzW-1:0] lead_zeros;
    logic                unused_zero;
    operand_t            op;

    assign raw = (i == 0) ? a_i : b_i;
    assign exp_field = raw[FmtW-2-:ExpW];
    assign man_field = raw[ManW-1:0];
    assign sig = {exp_field != '0, man_field};

    bv_fp_lzc #(
        .Width (Prec),
        .CountW(LzW)
    ) u_lzc (
        .value_i(sig),
        .count_o(lead_zeros),
        .zero_o (unused_zero)
    );

    always_comb begin
      op.sign = raw[FmtW-1];
      op.exp  = ((exp_field == '0) ? exp_t'(1) : exp_t'(exp_field)) - exp_t'(Bias)
              - exp_t'(lead_zeros);
      op.sig = sig << lead_zeros;
      op.zero = (exp_field == '0) && (man_field == '0);
      op.infinite = (exp_field == '1) && (man_field == '0);
      op.nan = (exp_field == '1) && (man_field != '0);
      op.snan = op.nan && !man_field[ManW-1];
    end

    if (i == 0) begin : g_a
      assign op_a = op;
    end else begin : g_b
      assign op_b = op;
    end
  end

  // Special results
  logic            special;
  logic            special_nv;
  logic            special_dz;
  logic [FmtW-1:0] special_res;
  logic            res_sign;

  assign res_sign = sqrt_i ? op_a.sign : (op_a.sign ^ op_b.sign);

  always_comb begin
    special     = 1'b1;
    special_nv  = 1'b0;
    special_dz  = 1'b0;
    special_res = CanonNan;
    if (sqrt_i) begin
      if (op_a.nan) begin
        special_nv = op_a.snan;
      end else if (op_a.zero) begin
        special_res = {op_a.sign, {(FmtW - 1) {1'b0}}};
      end else if (op_a.sign) begin
        special_nv = 1'b1;
      end else if (op_a.infinite) begin
        special_res = {1'b0, {ExpW{1'b1}}, {ManW{1'b0}}};
      end else begin
        special = 1'b0;
      end
    end else begin
      if (op_a.nan || op_b.nan) begin
        special_nv = op_a.snan | op_b.snan;
      end else if ((op_a.infinite && op_b.infinite) || (op_a.zero && op_b.zero)) begin
        special_nv = 1'b1;
      end else if (op_a.infinite || op_b.zero) begin
        special_res = {res_sign, {ExpW{1'b1}}, {ManW{1'b0}}};
        special_dz  = op_b.zero & ~op_a.infinite;
      end else if (op_a.zero || op_b.infinite) begin
        special_res = {res_sign, {(FmtW - 1) {1'b0}}};
      end else begin
        special = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control

  state_e              state_q;
  logic   [CountW-1:0] count_q;
  logic                last_step;

  assign last_step = (count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
    end else if (kill_i) begin
      state_q <= StIdle;
      count_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= special ? StDone : StIterate;
            count_q <= sqrt_i ? CountW'(Prec) : CountW'(Prec + 1);
          end
        end
        StIterate: begin
          count_q <= count_q - 1'b1;
          if (last_step) begin
            state_q <= StPlace;
          end
        end
        StPlace: state_q <= StRound;
        StRound: state_q <= StDone;
        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = (state_q != StIdle);
  assign done_o = (state_q == StDone);

  // ---------------------------------------------------------------------------
  // Recurrence

  logic             sqrt_q;
  logic             sign_q;
  logic [      2:0] rm_q;
  exp_t             exp_q;
  logic [ RemW-1:0] rem_q;
  logic [QuotW-1:0] quot_q;
  logic [ RadW-1:0] work_q;  // divisor, or radicand bits still to bring down

  // Square root: an odd exponent doubles the radicand
  logic [   Prec:0] radicand;
  exp_t             sqrt_exp;

  assign radicand = op_a.exp[0] ? {op_a.sig, 1'b0} : {1'b0, op_a.sig};
  assign sqrt_exp = op_a.exp >>> 1;

  // One step: divide subtracts the divisor, square root the trial root
  logic [RemW-1:0] rem_shifted;
  logic [RemW-1:0] subtrahend;
  logic [  RemW:0] difference;
  logic            take;

  always_comb begin
    if (sqrt_q) begin
      rem_shifted = {rem_q[RemW-3:0], work_q[RadW-1-:2]};
      subtrahend  = RemW'({quot_q, 2'b01});
    end else begin
      rem_shifted = rem_q;
      subtrahend  = RemW'(work_q);
    end
  end

  logic [RemW:0] unused_difference_sum;

  bv_fp_add #(
      .Width(RemW + 1)
  ) u_step (
      .a_i      ({1'b0, rem_shifted}),
      .b_i      (~{1'b0, subtrahend}),
      .sum_o    (unused_difference_sum),
      .sum_inc_o(difference)
  );

  assign take = ~difference[RemW];

  // The operand registers load in every idle cycle and hold from the start on, so the start
  // (late in the cycle behind the sequencer's issue) drives only the control state.
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      sqrt_q <= sqrt_i;
      sign_q <= res_sign;
      rm_q   <= rm_i;
      quot_q <= '0;
      if (sqrt_i) begin
        exp_q  <= sqrt_exp;
        rem_q  <= '0;
        work_q <= RadW'(radicand) << (RadW - Prec - 1);
      end else begin
        exp_q  <= op_a.exp - op_b.exp;
        rem_q  <= RemW'(op_a.sig);
        work_q <= RadW'(op_b.sig);
      end
    end else if (state_q == StIterate) begin
      quot_q <= {quot_q[QuotW-2:0], take};
      if (sqrt_q) begin
        rem_q  <= take ? difference[RemW-1:0] : rem_shifted;
        work_q <= work_q << 2;
      end else begin
        rem_q <= {(take ? difference[RemW-2:0] : rem_shifted[RemW-2:0]), 1'b0};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placement: normalize the quotient, shift into the subnormal range

  logic [  Prec-1:0] sig_norm;
  logic              guard_norm;
  logic              sticky_norm;
  exp_t              exp_norm;
  exp_t              exp_biased;
  logic [ShiftW-1:0] sub_shift;
  logic [  Prec+1:0] sub_shifted;
  logic              sub_sticky;
  logic              tiny;

  always_comb begin
    if (sqrt_q) begin
      sig_norm    = quot_q[Prec:1];
      guard_norm  = quot_q[0];
      sticky_norm = (rem_q != '0);
      exp_norm    = exp_q;
    end else if (quot_q[QuotW-1]) begin
      sig_norm    = quot_q[QuotW-1:2];
      guard_norm  = quot_q[1];
      sticky_norm = quot_q[0] | (rem_q != '0);
      exp_norm    = exp_q;
    end else begin
      sig_norm    = quot_q[QuotW-2:1];
      guard_norm  = quot_q[0];
      sticky_norm = (rem_q != '0);
      exp_norm    = exp_q - exp_t'(1);
    end
  end

  assign exp_biased = exp_norm + exp_t'(Bias);

  always_comb begin
    if (exp_biased >= exp_t'(1)) begin
      sub_shift = '0;
    end else if (exp_biased < -exp_t'(Prec)) begin
      sub_shift = ShiftW'(Prec + 2);
    end else begin
      sub_shift = ShiftW'(exp_t'(1) - exp_biased);
    end
  end

  // Bits shifted out of the low end fold into the sticky bit
  logic [2*Prec+3:0] shift_window;
  assign shift_window = {sig_norm, guard_norm, {(Prec + 3) {1'b0}}} >> sub_shift;
  assign sub_shifted = shift_window[2*Prec+3-:Prec+2];
  assign sub_sticky = |shift_window[Prec+1:0];

  // Tininess after rounding: only an exponent one below the normal range can round out of it
  assign tiny = (exp_biased < exp_t'(0)) || ((exp_biased == exp_t'(0)) && !((&sig_norm) && round_up(
      rm_q, sign_q, sig_norm[0], guard_norm, sticky_norm
  )));

  logic [Prec-1:0] place_sig_q;
  logic            place_guard_q;
  logic            place_sticky_q;
  exp_t            place_exp_q;
  logic            place_sub_q;
  logic            place_tiny_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StPlace) begin
      place_sig_q    <= sub_shifted[Prec+1:2];
      place_guard_q  <= sub_shifted[1];
      place_sticky_q <= sub_shifted[0] | sub_sticky | sticky_norm;
      place_exp_q    <= exp_biased;
      place_sub_q    <= exp_biased < exp_t'(1);
      place_tiny_q   <= tiny;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and flags

  logic            increment;
  logic            inexact;
  logic [FmtW-2:0] packed_bits;
  logic [FmtW-2:0] rounded;
  logic            overflow;
  logic            overflow_to_inf;
  logic [FmtW-1:0] round_res;
  logic [     4:0] round_flags;

  logic            unused_hidden;
  assign unused_hidden = place_sig_q[Prec-1];

  assign increment = round_up(rm_q, sign_q, place_sig_q[0], place_guard_q, place_sticky_q);
  assign inexact = place_guard_q | place_sticky_q;
  assign packed_bits = {place_sub_q ? ExpW'(0) : place_exp_q[ExpW-1:0], place_sig_q[ManW-1:0]};
  logic [FmtW-2:0] packed_plus_one;
  logic [FmtW-2:0] unused_packed_sum;

  bv_fp_add #(
      .Width(FmtW - 1)
  ) u_round (
      .a_i      (packed_bits),
      .b_i      ('0),
      .sum_o    (unused_packed_sum),
      .sum_inc_o(packed_plus_one)
  );

  assign rounded = increment ? packed_plus_one : packed_bits;
  assign overflow = (place_exp_q >= exp_t'(ExpMax)) || (rounded[FmtW-2-:ExpW] == '1);
  assign overflow_to_inf = (rm_q == 3'd0) || (rm_q == RmRmm) || ((rm_q == RmRup) && !sign_q) ||
                           ((rm_q == RmRdn) && sign_q);

  always_comb begin
    round_flags = '0;
    if (overflow) begin
      round_res = overflow_to_inf ? {sign_q, {ExpW{1'b1}}, {ManW{1'b0}}} :
                                    {sign_q, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};
      round_flags[2] = 1'b1;
      round_flags[0] = 1'b1;
    end else begin
      round_res      = {sign_q, rounded};
      round_flags[1] = place_tiny_q & inexact;
      round_flags[0] = inexact;
    end
  end

  logic [FmtW-1:0] res_q;
  logic [     4:0] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (state_q == StIdle) begin
      flags_q <= {special_nv, special_dz, 3'd0};
    end else if (state_q == StRound) begin
      flags_q <= round_flags;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      res_q <= special_res;
    end else if (state_q == StRound) begin
      res_q <= round_res;
    end
  end

  assign res_o    = res_q;
  assign fflags_o = done_o ? flags_q : '0;

`ifndef SYNTHESIS
  // A start is only taken when idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o || kill_i);

  // Done lasts one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  // Bounded work: a started operation finishes within Prec + 5 cycles unless killed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == StIterate) |-> (count_q <= CountW'(Prec + 1)));
`endif

endmodule
