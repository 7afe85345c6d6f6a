// IEEE 754 addition, minimumNumber and maximumNumber for one format in three stages.
// Stage 1 orders the operands by exponent, aligns the smaller one to guard, round and sticky
// bits and adds, stage 2 normalizes and stage 3 rounds. Min and max pick their operand in
// stage 1 and send it through the adder plus zero, which is exact, so the later stages need no
// path of their own.
module bv_fred_core #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned FmtW = 1 + ExpW + ManW
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                valid_i,
    input  bv_fred_pkg::bv_fred_op_e            op_i,
    input  logic                     [     2:0] rm_i,
    input  logic                     [FmtW-1:0] a_i,
    input  logic                     [FmtW-1:0] b_i,
    output logic                                valid_o,
    output logic                     [FmtW-1:0] res_o,
    output logic                     [     4:0] fflags_o
);

  import bv_fred_pkg::*;

  // Datapath widths
  localparam int unsigned Prec = ManW + 1;
  localparam int unsigned AlignW = Prec + 2;
  localparam int unsigned SumW = Prec + 4;
  localparam int unsigned DistW = $clog2(AlignW + 1);
  localparam int unsigned CountW = $clog2(SumW + 1);
  localparam int unsigned ExpMax = (1 << ExpW) - 1;

  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  // Rounding modes
  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  typedef struct packed {
    logic            sign;
    logic [ExpW-1:0] exp;
    logic [Prec-1:0] sig;
    logic infinite;
    logic            nan;
    logic            snan;
  } unpacked_t;

  // Subnormals keep exponent 1 and a zero hidden bit
  function automatic unpacked_t unpack(logic [FmtW-1:0] raw);
    unpacked_t op;
    logic [ExpW-1:0] exp_field;
    logic [ManW-1:0] man_field;
    exp_field   = raw[FmtW-2-:ExpW];
    man_field   = raw[ManW-1:0];
    op.sign     = raw[FmtW-1];
    op.exp      = (exp_field == '0) ? ExpW'(1) : exp_field;
    op.sig      = {exp_field != '0, man_field};
    op.infinite = (exp_field == '1) && (man_field == '0);
    op.nan      = (exp_field == '1) && (man_field != '0);
    op.snan     = op.nan && !man_field[ManW-1];
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: operand order, special operands, alignment and the add

  unpacked_t op_a;
  unpacked_t op_b;
  logic      min_max;

  assign op_a = unpack(a_i);
  assign op_b = unpack(b_i);
  assign min_max = (op_i == FredMin) || (op_i == FredMax);

  // Min and max order the encodings as sign and magnitude, which puts -0 below +0
  logic [FmtW-2:0] mag_a;
  logic [FmtW-2:0] mag_b;
  logic mag_lt;
  logic mag_eq;
  logic a_below;
  logic pick_a;
  unpacked_t picked;

  assign mag_a  = a_i[FmtW-2:0];
  assign mag_b  = b_i[FmtW-2:0];
  assign mag_lt = mag_a < mag_b;
  assign mag_eq = mag_a == mag_b;

  always_comb begin
    if (op_a.sign != op_b.sign) begin
      a_below = op_a.sign;
    end else if (!op_a.sign) begin
      a_below = mag_lt;
    end else begin
      a_below = !mag_lt && !mag_eq;
    end
  end

  // A single NaN operand gives the other one
  always_comb begin
    if (op_a.nan) begin
      pick_a = 1'b0;
    end else if (op_b.nan) begin
      pick_a = 1'b1;
    end else begin
      pick_a = (op_i == FredMin) ? a_below : !a_below;
    end
  end

  assign picked = pick_a ? op_a : op_b;

  // Exponent difference both ways, so the distance is a select rather than a negation
  localparam int unsigned DiffW = ExpW + 1;

  logic [DiffW-1:0] diff_ab;
  logic [DiffW-1:0] diff_ba;
  logic [DiffW-1:0] unused_diff_ab_plain;
  logic [DiffW-1:0] unused_diff_ba_plain;
  logic a_big;
  logic [ExpW-1:0] align_raw;
  logic [DistW-1:0] align_dist;
  unpacked_t op_big;
  unpacked_t op_small;

  bv_fp_add #(
      .Width(DiffW)
  ) u_diff_ab (
      .a_i      ({1'b0, op_a.exp}),
      .b_i      (~{1'b0, op_b.exp}),
      .sum_o    (unused_diff_ab_plain),
      .sum_inc_o(diff_ab)
  );

  bv_fp_add #(
      .Width(DiffW)
  ) u_diff_ba (
      .a_i      ({1'b0, op_b.exp}),
      .b_i      (~{1'b0, op_a.exp}),
      .sum_o    (unused_diff_ba_plain),
      .sum_inc_o(diff_ba)
  );

  assign a_big = !diff_ab[DiffW-1];
  assign op_big = a_big ? op_a : op_b;
  assign op_small = a_big ? op_b : op_a;
  assign align_raw = a_big ? diff_ab[ExpW-1:0] : diff_ba[ExpW-1:0];

  logic unused_fields;
  assign unused_fields = ^{
    diff_ba[DiffW-1],
    picked.nan,
    picked.snan,
    op_big.infinite,
    op_big.nan,
    op_big.snan,
    op_small.sign,
    op_small.exp,
    op_small.infinite,
    op_small.nan,
    op_small.snan
  };

  // Past AlignW places every significand bit is sticky
  assign align_dist = (align_raw > ExpW'(AlignW)) ? DistW'(AlignW) : DistW'(align_raw);

  // Smaller significand with guard and round places, and the bits shifted out below them
  logic [AlignW+Prec-1:0] small_shifted;
  logic [AlignW-1:0] small_aligned;
  logic small_sticky;

  assign small_shifted = {op_small.sig, 2'b00, {Prec{1'b0}}} >> align_dist;
  assign small_aligned = small_shifted[AlignW+Prec-1-:AlignW];
  assign small_sticky  = |small_shifted[Prec-1:0];

  // Special operands; a special result is the canonical NaN or an infinity
  logic any_nan;
  logic inf_minus_inf;
  logic special;
  logic special_nan;
  logic special_sign;
  logic invalid;
  logic eff_sub;
  logic zero_sign;

  assign any_nan = op_a.nan | op_b.nan;
  assign inf_minus_inf = op_a.infinite & op_b.infinite & (op_a.sign != op_b.sign);
  assign invalid = op_a.snan | op_b.snan | (~min_max & inf_minus_inf);
  assign eff_sub = ~min_max & (op_a.sign ^ op_b.sign);

  always_comb begin
    if (min_max) begin
      special      = (op_a.nan & op_b.nan) | picked.infinite;
      special_nan  = op_a.nan & op_b.nan;
      special_sign = picked.sign;
      zero_sign    = picked.sign;
    end else begin
      special      = any_nan | op_a.infinite | op_b.infinite;
      special_nan  = any_nan | inf_minus_inf;
      special_sign = op_a.infinite ? op_a.sign : op_b.sign;
      zero_sign    = eff_sub ? (rm_i == RmRdn) : op_a.sign;
    end
  end

  // Significand add. A difference can only go negative when the exponents are equal, and then
  // the compound adder gives its magnitude as the complement of the plain sum.
  logic [Prec-1:0] big_sig;
  logic [SumW-1:0] big_row;
  logic [SumW-1:0] small_row;
  logic [SumW-1:0] sum_plain;
  logic [SumW-1:0] sum_plus_one;
  logic negative;
  logic [SumW-1:0] magnitude;

  assign big_sig   = min_max ? picked.sig : op_big.sig;
  assign big_row   = {1'b0, big_sig, 3'b000};
  assign small_row = min_max ? '0 : {1'b0, small_aligned, small_sticky};

  bv_fp_add #(
      .Width(SumW)
  ) u_add (
      .a_i      (big_row),
      .b_i      (eff_sub ? ~small_row : small_row),
      .sum_o    (sum_plain),
      .sum_inc_o(sum_plus_one)
  );

  assign negative = eff_sub & sum_plus_one[SumW-1];

  always_comb begin
    if (!eff_sub) begin
      magnitude = sum_plain;
    end else if (negative) begin
      magnitude = ~sum_plain;
    end else begin
      magnitude = sum_plus_one;
    end
  end

  // Stage 1 registers
  logic s1_valid_q;
  logic [SumW-1:0] s1_mag_q;
  logic [ExpW-1:0] s1_exp_q;
  logic s1_sign_q;
  logic s1_zero_sign_q;
  logic [2:0] s1_rm_q;
  logic s1_special_q;
  logic s1_special_nan_q;
  logic s1_special_sign_q;
  logic s1_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_mag_q          <= magnitude;
      s1_exp_q          <= min_max ? picked.exp : op_big.exp;
      s1_sign_q         <= (min_max ? picked.sign : op_big.sign) ^ negative;
      s1_zero_sign_q    <= zero_sign;
      s1_rm_q           <= rm_i;
      s1_special_q      <= special;
      s1_special_nan_q  <= special_nan;
      s1_special_sign_q <= special_sign;
      s1_invalid_q      <= invalid;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalization

  // The leading one goes to the top of the sum, where the exponent is exp + 1 - zeros. Where
  // that would fall below 1 the shift stops at exponent 1 instead and the result is subnormal.
  // Both shifts run in parallel, and the compare only picks one.
  localparam int unsigned NormExpW = ExpW + 2;

  logic [CountW-1:0] lead_zeros;
  logic mag_zero;
  logic use_limit;
  logic [NormExpW-1:0] exp_norm;
  logic [SumW-1:0] shifted_zeros;
  logic [SumW-1:0] shifted_limit;
  logic [SumW-1:0] normalized;
  logic [ExpW-1:0] exp_field;

  bv_fp_lzc #(
      .Width (SumW),
      .CountW(CountW)
  ) u_lzc (
      .value_i(s1_mag_q),
      .count_o(lead_zeros),
      .zero_o (mag_zero)
  );

  assign use_limit = NormExpW'(lead_zeros) > NormExpW'(s1_exp_q);
  assign exp_norm = NormExpW'(s1_exp_q) + NormExpW'(1) - NormExpW'(lead_zeros);
  assign shifted_zeros = s1_mag_q << lead_zeros;

  // A limited shift is below the zero count, which is at most SumW, so its low bits suffice
  assign shifted_limit = s1_mag_q << s1_exp_q[CountW-1:0];
  assign normalized = use_limit ? shifted_limit : shifted_zeros;
  assign exp_field = use_limit ? '0 : exp_norm[ExpW-1:0];

  logic unused_normalized;
  assign unused_normalized = ^{normalized[SumW-1], exp_norm[NormExpW-1:ExpW]};

  // Stage 2 registers: the exponent field and fraction, ready for the rounding increment
  logic s2_valid_q;
  logic [FmtW-2:0] s2_bits_q;
  logic s2_guard_q;
  logic s2_sticky_q;
  logic s2_exp_max_q;
  logic s2_zero_q;
  logic s2_sign_q;
  logic s2_zero_sign_q;
  logic [2:0] s2_rm_q;
  logic s2_special_q;
  logic s2_special_nan_q;
  logic s2_special_sign_q;
  logic s2_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_bits_q         <= {exp_field, normalized[SumW-2-:ManW]};
      s2_guard_q        <= normalized[SumW-Prec-1];
      s2_sticky_q       <= |normalized[SumW-Prec-2:0];
      s2_exp_max_q      <= ~use_limit & (exp_norm[ExpW-1:0] == ExpW'(ExpMax));
      s2_zero_q         <= mag_zero;
      s2_sign_q         <= s1_sign_q;
      s2_zero_sign_q    <= s1_zero_sign_q;
      s2_rm_q           <= s1_rm_q;
      s2_special_q      <= s1_special_q;
      s2_special_nan_q  <= s1_special_nan_q;
      s2_special_sign_q <= s1_special_sign_q;
      s2_invalid_q      <= s1_invalid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding and flags

  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic round_bit,
                                    logic sticky_bit);
    case (rm)
      RmRtz:   return 1'b0;
      RmRdn:   return sign & (round_bit | sticky_bit);
      RmRup:   return ~sign & (round_bit | sticky_bit);
      RmRmm:   return round_bit;
      default: return round_bit & (sticky_bit | lsb);
    endcase
  endfunction

  logic increment;
  logic inexact;
  logic [FmtW-2:0] magnitude_plus_one;
  logic [FmtW-2:0] unused_magnitude_sum;
  logic [FmtW-2:0] rounded;
  logic overflow;
  logic overflow_to_inf;
  logic [FmtW-1:0] result;
  logic [4:0] flags;

  assign increment = round_up(s2_rm_q, s2_sign_q, s2_bits_q[0], s2_guard_q, s2_sticky_q);
  assign inexact   = s2_guard_q | s2_sticky_q;

  // The increment carries into the exponent field, which covers rounding up to the smallest
  // normal and to infinity
  bv_fp_add #(
      .Width(FmtW - 1)
  ) u_round (
      .a_i      (s2_bits_q),
      .b_i      ('0),
      .sum_o    (unused_magnitude_sum),
      .sum_inc_o(magnitude_plus_one)
  );

  assign rounded = increment ? magnitude_plus_one : s2_bits_q;
  assign overflow = s2_exp_max_q | (rounded[FmtW-2-:ExpW] == ExpW'(ExpMax));
  assign overflow_to_inf = (s2_rm_q == RmRtz) ? 1'b0 :
                           (s2_rm_q == RmRdn) ? s2_sign_q :
                           (s2_rm_q == RmRup) ? ~s2_sign_q : 1'b1;

  // A sum that lands in the subnormal range is exact, so underflow is never raised
  always_comb begin
    flags = '0;
    if (s2_special_q) begin
      result = s2_special_nan_q ? CanonNan : {s2_special_sign_q, {ExpW{1'b1}}, {ManW{1'b0}}};
    end else if (s2_zero_q) begin
      result = {s2_zero_sign_q, {(FmtW - 1) {1'b0}}};
    end else if (overflow) begin
      result   = overflow_to_inf ? {s2_sign_q, {ExpW{1'b1}}, {ManW{1'b0}}} :
                                   {s2_sign_q, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};
      flags[2] = 1'b1;
      flags[0] = 1'b1;
    end else begin
      result   = {s2_sign_q, rounded};
      flags[0] = inexact;
    end
    flags[4] = s2_invalid_q;
  end

  // Stage 3 registers
  logic s3_valid_q;
  logic [FmtW-1:0] s3_res_q;
  logic [4:0] s3_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_flags_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_flags_q <= s2_valid_q ? flags : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_res_q <= result;
    end
  end

  assign valid_o  = s3_valid_q;
  assign res_o    = s3_res_q;
  assign fflags_o = s3_flags_q;

`ifndef SYNTHESIS
  // Fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##FredLatency valid_o);

  // Flags only travel with a result
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> (fflags_o == '0));

  // Every NaN leaving the core is the canonical one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (valid_o && (res_o[FmtW-2-:ExpW] == '1) && (res_o[ManW-1:0] != '0))
                   |-> (res_o == CanonNan));

  // A subnormal result is exact
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (valid_o && (res_o[FmtW-2-:ExpW] == '0)) |-> !fflags_o[0]);

  // Overflow is never raised exact, and min and max raise nothing but invalid
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && fflags_o[2] |-> fflags_o[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && (op_i != FredAdd) |-> ##FredLatency (fflags_o[3:0] == '0));
`endif

endmodule
