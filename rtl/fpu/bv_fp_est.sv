// vfrec7 and vfrsqrt7 for one element: normalize, look up seven bits, form the exponent
module bv_fp_est #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned FmtW = 1 + ExpW + ManW
) (
    input  logic            rsqrt_i,
    input  logic [FmtW-1:0] value_i,
    input  logic [     2:0] rm_i,
    output logic [FmtW-1:0] res_o,
    output logic [     4:0] fflags_o
);

  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;
  localparam int unsigned LzW = $clog2(ManW + 1);
  localparam int unsigned ExpIntW = ExpW + 3;
  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  typedef logic signed [ExpIntW-1:0] exp_t;

  logic            sign;
  logic [ExpW-1:0] exp_field;
  logic [ManW-1:0] man_field;
  logic            is_zero;
  logic            is_sub;
  logic            is_inf;
  logic            is_nan;
  logic            is_snan;

  assign sign      = value_i[FmtW-1];
  assign exp_field = value_i[FmtW-2-:ExpW];
  assign man_field = value_i[ManW-1:0];
  assign is_zero   = (exp_field == '0) && (man_field == '0);
  assign is_sub    = (exp_field == '0) && (man_field != '0);
  assign is_inf    = (exp_field == '1) && (man_field == '0);
  assign is_nan    = (exp_field == '1) && (man_field != '0);
  assign is_snan   = is_nan && !man_field[ManW-1];

  // Subnormal inputs are normalized with the exponent going to zero and below
  logic [ LzW-1:0] lead_zeros;
  exp_t            norm_exp;
  logic [ManW-1:0] norm_man;
  logic            unused_zero;

  bv_fp_lzc #(
      .Width (ManW),
      .CountW(LzW)
  ) u_lzc (
      .value_i(man_field),
      .count_o(lead_zeros),
      .zero_o (unused_zero)
  );

  always_comb begin
    if (is_sub) begin
      norm_exp = -exp_t'(lead_zeros);
      norm_man = (man_field << lead_zeros) << 1;
    end else begin
      norm_exp = exp_t'(exp_field);
      norm_man = man_field;
    end
  end

  // Tables
  logic [6:0] rec_index;
  logic [6:0] rsqrt_index;
  logic [6:0] rec_entry;
  logic [6:0] rsqrt_entry;

  assign rec_index   = norm_man[ManW-1-:7];
  assign rsqrt_index = {norm_exp[0], norm_man[ManW-1-:6]};

  bv_frec7_table u_rec_table (
      .index_i(rec_index),
      .entry_o(rec_entry)
  );

  bv_frsqrt7_table u_rsqrt_table (
      .index_i(rsqrt_index),
      .entry_o(rsqrt_entry)
  );

  // Reciprocal estimate
  exp_t            rec_exp;
  logic [ManW-1:0] rec_man;
  logic            rec_overflow;
  logic            rec_to_inf;
  logic [FmtW-1:0] rec_res;

  assign rec_exp = exp_t'(2 * Bias - 1) - norm_exp;
  assign rec_overflow = is_sub && (lead_zeros > LzW'(1));
  assign rec_to_inf = (rm_i == 3'd0) || (rm_i == 3'd4) || ((rm_i == 3'd3) && !sign) ||
                      ((rm_i == 3'd2) && sign);

  // Results at exponent 0 and -1 become subnormal
  always_comb begin
    rec_man = {rec_entry, {(ManW - 7) {1'b0}}};
    rec_res = {sign, rec_exp[ExpW-1:0], rec_man};
    if (rec_exp == exp_t'(0)) begin
      rec_res = {sign, {ExpW{1'b0}}, 1'b1, rec_man[ManW-1:1]};
    end else if (rec_exp == -exp_t'(1)) begin
      rec_res = {sign, {ExpW{1'b0}}, 2'b01, rec_man[ManW-1:2]};
    end
  end

  // Square-root reciprocal estimate
  exp_t            rsqrt_exp_sum;
  exp_t            rsqrt_exp;
  logic [FmtW-1:0] rsqrt_res;

  assign rsqrt_exp_sum = exp_t'(3 * Bias - 1) - norm_exp;
  assign rsqrt_exp = rsqrt_exp_sum >>> 1;
  assign rsqrt_res = {1'b0, rsqrt_exp[ExpW-1:0], rsqrt_entry, {(ManW - 7) {1'b0}}};

  // Only the top mantissa bits index the tables, and the exponent is in range by construction
  logic unused_bits;
  assign unused_bits = ^{norm_man[ManW-8:0], rsqrt_exp[ExpIntW-1:ExpW]};

  always_comb begin
    fflags_o = '0;
    if (is_nan) begin
      res_o       = CanonNan;
      fflags_o[4] = is_snan;
    end else if (is_zero) begin
      res_o       = {sign, {ExpW{1'b1}}, {ManW{1'b0}}};
      fflags_o[3] = 1'b1;
    end else if (rsqrt_i && sign) begin
      res_o       = CanonNan;
      fflags_o[4] = 1'b1;
    end else if (is_inf) begin
      res_o = {sign, {(FmtW - 1) {1'b0}}};
    end else if (rsqrt_i) begin
      res_o = rsqrt_res;
    end else if (rec_overflow) begin
      res_o       = rec_to_inf ? {sign, {ExpW{1'b1}}, {ManW{1'b0}}} :
                                 {sign, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};
      fflags_o[2] = 1'b1;
      fflags_o[0] = 1'b1;
    end else begin
      res_o = rec_res;
    end
  end

endmodule
