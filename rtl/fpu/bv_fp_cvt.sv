// Conversion of one element between binary32, binary64 and 16-, 32- or 64-bit integers.
// Stage 1 turns any source into a sign, an unbiased exponent and a significand with its
// leading one at bit 63. Stage 2 shifts that into the destination position and collects the
// guard and sticky bits, and stage 3 rounds, checks the range and raises the flags.
module bv_fp_cvt (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        load_i,
    input  logic [63:0] src_i,
    input  logic        src_float_i,   // 1: IEEE source, 0: integer source
    input  logic        src_wide_i,    // 1: 64-bit source, 0: 32-bit source in [31:0]
    input  logic        src_half_i,    // 16-bit integer source in [15:0]
    input  logic        src_signed_i,  // integer source is signed
    input  logic        dst_float_i,
    input  logic        dst_wide_i,
    input  logic        dst_half_i,    // 16-bit integer destination
    input  logic        dst_signed_i,  // integer destination is signed
    input  logic [ 2:0] rm_i,
    input  logic        round_odd_i,
    output logic        valid_o,
    output logic [63:0] res_o,
    output logic [ 4:0] fflags_o
);

  localparam int unsigned ExpIntW = 13;

  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  localparam logic [63:0] CanonNan64 = 64'h7ff8_0000_0000_0000;
  localparam logic [63:0] CanonNan32 = 64'h0000_0000_7fc0_0000;

  typedef logic signed [ExpIntW-1:0] exp_t;

  typedef struct packed {
    logic dst_float;
    logic dst_wide;
    logic dst_half;
    logic dst_signed;
    logic [2:0] rm;
    logic round_odd;
  } cfg_t;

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
  // Stage 1: unpack and normalize

  logic [63:0] int_value;
  logic        int_negative;
  logic [63:0] int_magnitude;
  logic [51:0] man_field;
  logic        float_sign;
  logic        float_exp_zero;
  logic        float_exp_ones;
  logic [63:0] float_sig;
  exp_t        float_exp;
  logic [63:0] raw_sig;
  logic [ 6:0] lead_zeros;
  logic        sig_zero;

  always_comb begin
    if (src_wide_i) begin
      int_value      = src_i;
      float_sign     = src_i[63];
      man_field      = src_i[51:0];
      float_exp_zero = (src_i[62:52] == '0);
      float_exp_ones = (src_i[62:52] == '1);
      float_exp      = (float_exp_zero ? exp_t'(1) : exp_t'(src_i[62:52])) - exp_t'(1023);
      float_sig      = {~float_exp_zero, src_i[51:0], 11'd0};
    end else begin
      if (src_half_i) begin
        int_value = src_signed_i ? {{48{src_i[15]}}, src_i[15:0]} : {48'd0, src_i[15:0]};
      end else begin
        int_value = src_signed_i ? {{32{src_i[31]}}, src_i[31:0]} : {32'd0, src_i[31:0]};
      end
      float_sign     = src_i[31];
      man_field      = {src_i[22:0], 29'd0};
      float_exp_zero = (src_i[30:23] == '0);
      float_exp_ones = (src_i[30:23] == '1);
      float_exp      = (float_exp_zero ? exp_t'(1) : exp_t'(src_i[30:23])) - exp_t'(127);
      float_sig      = {~float_exp_zero, src_i[22:0], 40'd0};
    end
  end

  assign int_negative = src_signed_i & int_value[63];
  logic [63:0] int_negated;
  logic [63:0] unused_int_inverse;

  bv_fp_add #(
      .Width(64)
  ) u_negate (
      .a_i      (~int_value),
      .b_i      ('0),
      .sum_o    (unused_int_inverse),
      .sum_inc_o(int_negated)
  );

  assign int_magnitude = int_negative ? int_negated : int_value;
  assign raw_sig       = src_float_i ? float_sig : int_magnitude;

  bv_fp_lzc #(
      .Width (64),
      .CountW(7)
  ) u_norm_lzc (
      .value_i(raw_sig),
      .count_o(lead_zeros),
      .zero_o (sig_zero)
  );

  logic        s1_valid_q;
  cfg_t        s1_cfg_q;
  logic        s1_sign_q;
  exp_t        s1_exp_q;
  logic [63:0] s1_sig_q;
  logic        s1_zero_q;
  logic        s1_inf_q;
  logic        s1_nan_q;
  logic        s1_snan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  // Data registers load on the early load_i, and the late valid_i drives only the valid flop
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      s1_cfg_q <= '{
          dst_float: dst_float_i,
          dst_wide: dst_wide_i,
          dst_half: dst_half_i,
          dst_signed: dst_signed_i,
          rm: round_odd_i ? RmRtz : rm_i,
          round_odd: round_odd_i
      };
      s1_sig_q <= raw_sig << lead_zeros[5:0];
      s1_zero_q <= sig_zero;
      if (src_float_i) begin
        s1_sign_q <= float_sign;
        s1_exp_q  <= float_exp - exp_t'(lead_zeros);
        s1_inf_q  <= float_exp_ones && (man_field == '0);
        s1_nan_q  <= float_exp_ones && (man_field != '0);
        s1_snan_q <= float_exp_ones && (man_field != '0) && !man_field[51];
      end else begin
        s1_sign_q <= int_negative;
        s1_exp_q  <= exp_t'(63) - exp_t'(lead_zeros);
        s1_inf_q  <= 1'b0;
        s1_nan_q  <= 1'b0;
        s1_snan_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: shift to the destination position

  // Float destination: biased exponent and the subnormal shift
  exp_t         exp_single;
  exp_t         exp_double;
  exp_t         exp_biased;
  logic [  6:0] sub_shift;
  logic [127:0] sub_shifted;
  logic [ 63:0] float_aligned;
  logic         float_sticky;

  assign exp_single = s1_exp_q + exp_t'(127);
  assign exp_double = s1_exp_q + exp_t'(1023);
  assign exp_biased = s1_cfg_q.dst_wide ? exp_double : exp_single;

  always_comb begin
    if (exp_biased >= exp_t'(1)) begin
      sub_shift = '0;
    end else if (exp_biased < -exp_t'(64)) begin
      sub_shift = 7'd65;
    end else begin
      sub_shift = 7'(exp_t'(1) - exp_biased);
    end
  end

  assign sub_shifted   = {s1_sig_q, 64'd0} >> sub_shift;
  assign float_aligned = sub_shifted[127:64];
  assign float_sticky  = |sub_shifted[63:0];

  // Integer destination: integer part and fraction
  logic [  6:0] int_shift;
  logic [127:0] int_shifted;
  logic         int_too_big;

  assign int_too_big = s1_exp_q >= exp_t'(64);
  always_comb begin
    if (s1_exp_q >= exp_t'(63)) begin
      int_shift = '0;
    end else if (s1_exp_q < -exp_t'(2)) begin
      int_shift = 7'd65;
    end else begin
      int_shift = 7'(exp_t'(63) - s1_exp_q);
    end
  end
  assign int_shifted = {s1_sig_q, 64'd0} >> int_shift;

  // Destination window, guard and sticky
  logic [63:0] window;
  logic        guard;
  logic        sticky;
  logic [52:0] wide_unbounded;
  logic        wide_unbounded_carry;
  logic        single_unbounded_carry;

  always_comb begin
    window = '0;
    guard  = 1'b0;
    sticky = 1'b0;
    if (s1_cfg_q.dst_float && s1_cfg_q.dst_wide) begin
      window = {11'd0, float_aligned[63:11]};
      guard  = float_aligned[10];
      sticky = (|float_aligned[9:0]) | float_sticky;
    end else if (s1_cfg_q.dst_float) begin
      window = {40'd0, float_aligned[63:40]};
      guard  = float_aligned[39];
      sticky = (|float_aligned[38:0]) | float_sticky;
    end else begin
      window = int_shifted[127:64];
      guard  = int_shifted[63];
      sticky = |int_shifted[62:0];
    end
  end

  // Full-precision rounding with an unbounded exponent, for tininess after rounding
  assign wide_unbounded = s1_sig_q[63:11];
  assign wide_unbounded_carry = (&wide_unbounded) & round_up(
      s1_cfg_q.rm, s1_sign_q, s1_sig_q[11], s1_sig_q[10], |s1_sig_q[9:0]
  );
  assign single_unbounded_carry = (&s1_sig_q[63:40]) & round_up(
      s1_cfg_q.rm, s1_sign_q, s1_sig_q[40], s1_sig_q[39], |s1_sig_q[38:0]
  );

  logic        s2_valid_q;
  cfg_t        s2_cfg_q;
  logic        s2_sign_q;
  logic [63:0] s2_window_q;
  logic        s2_guard_q;
  logic        s2_sticky_q;
  exp_t        s2_exp_q;
  logic        s2_subnormal_q;
  logic        s2_tiny_q;
  logic        s2_too_big_q;
  logic        s2_zero_q;
  logic        s2_inf_q;
  logic        s2_nan_q;
  logic        s2_snan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_cfg_q <= s1_cfg_q;
      s2_sign_q <= s1_sign_q;
      s2_window_q <= window;
      s2_guard_q <= guard;
      s2_sticky_q <= sticky;
      s2_exp_q <= exp_biased;
      s2_subnormal_q <= exp_biased < exp_t'(1);
      s2_tiny_q      <= (exp_biased < exp_t'(0)) ||
                        ((exp_biased == exp_t'(0)) &&
                         !(s1_cfg_q.dst_wide ? wide_unbounded_carry : single_unbounded_carry));
      s2_too_big_q <= int_too_big;
      s2_zero_q <= s1_zero_q;
      s2_inf_q <= s1_inf_q;
      s2_nan_q <= s1_nan_q;
      s2_snan_q <= s1_snan_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: round, range check and flags

  // Round to odd is carried as truncation with the inexact bit jammed into the LSB
  logic increment;
  logic inexact;

  assign increment = round_up(s2_cfg_q.rm, s2_sign_q, s2_window_q[0], s2_guard_q, s2_sticky_q);
  assign inexact   = s2_guard_q | s2_sticky_q;

  // Float packing; the increment carries into the exponent field
  logic [62:0] wide_bits;
  logic [30:0] single_bits;
  logic [62:0] wide_rounded;
  logic [30:0] single_rounded;
  logic        wide_overflow;
  logic        single_overflow;
  logic        overflow_to_inf;

  assign wide_bits   = {s2_subnormal_q ? 11'd0 : s2_exp_q[10:0], s2_window_q[51:0]};
  assign single_bits = {s2_subnormal_q ? 8'd0 : s2_exp_q[7:0], s2_window_q[22:0]};
  logic [62:0] wide_plus_one;
  logic [30:0] single_plus_one;
  logic [62:0] unused_wide_sum;
  logic [30:0] unused_single_sum;

  bv_fp_add #(
      .Width(63)
  ) u_wide_round (
      .a_i      (wide_bits),
      .b_i      ('0),
      .sum_o    (unused_wide_sum),
      .sum_inc_o(wide_plus_one)
  );

  bv_fp_add #(
      .Width(31)
  ) u_single_round (
      .a_i      (single_bits),
      .b_i      ('0),
      .sum_o    (unused_single_sum),
      .sum_inc_o(single_plus_one)
  );

  assign wide_rounded = (increment ? wide_plus_one : wide_bits) | 63'(s2_cfg_q.round_odd & inexact);
  assign single_rounded = (increment ? single_plus_one : single_bits) |
                          31'(s2_cfg_q.round_odd & inexact);
  assign wide_overflow = (s2_exp_q >= exp_t'(2047)) || (wide_rounded[62:52] == '1);
  assign single_overflow = (s2_exp_q >= exp_t'(255)) || (single_rounded[30:23] == '1);
  assign overflow_to_inf = ((s2_cfg_q.rm == 3'd0) || (s2_cfg_q.rm == RmRmm) ||
       ((s2_cfg_q.rm == RmRup) && !s2_sign_q) || ((s2_cfg_q.rm == RmRdn) && s2_sign_q));

  logic [63:0] float_res;
  logic [ 4:0] float_flags;

  always_comb begin
    float_flags = '0;
    if (s2_nan_q) begin
      float_res = s2_cfg_q.dst_wide ? CanonNan64 : CanonNan32;
      float_flags[4] = s2_snan_q;
    end else if (s2_inf_q) begin
      float_res = s2_cfg_q.dst_wide ? {s2_sign_q, 11'h7ff, 52'd0} : {32'd0, s2_sign_q, 8'hff, 23'd0};
    end else if (s2_zero_q) begin
      float_res = s2_cfg_q.dst_wide ? {s2_sign_q, 63'd0} : {32'd0, s2_sign_q, 31'd0};
    end else if (s2_cfg_q.dst_wide ? wide_overflow : single_overflow) begin
      if (s2_cfg_q.dst_wide) begin
        float_res = overflow_to_inf ? {s2_sign_q, 11'h7ff, 52'd0} : {s2_sign_q, 11'h7fe, {52{1'b1}}};
      end else begin
        float_res = overflow_to_inf ? {32'd0, s2_sign_q, 8'hff, 23'd0} :
                                      {32'd0, s2_sign_q, 8'hfe, {23{1'b1}}};
      end
      float_flags[2] = 1'b1;
      float_flags[0] = 1'b1;
    end else begin
      float_res = s2_cfg_q.dst_wide ? {s2_sign_q, wide_rounded} : {32'd0, s2_sign_q, single_rounded};
      float_flags[1] = s2_tiny_q & inexact;
      float_flags[0] = inexact;
    end
  end

  // Integer range check on the rounded magnitude, as bit tests
  logic [64:0] int_rounded;
  logic [64:0] window_plus_one;
  logic [63:0] window_negated;
  logic [64:0] unused_window_sum;
  logic [63:0] unused_window_inverse;
  logic        int_overflow;
  logic [63:0] int_max;
  logic [63:0] int_min;
  logic [63:0] int_signed_res;
  logic [63:0] int_res;
  logic [ 4:0] int_flags;

  bv_fp_add #(
      .Width(65)
  ) u_int_round (
      .a_i      ({1'b0, s2_window_q}),
      .b_i      ('0),
      .sum_o    (unused_window_sum),
      .sum_inc_o(window_plus_one)
  );

  // -(window + increment) is ~window when rounding up and ~window + 1 otherwise
  bv_fp_add #(
      .Width(64)
  ) u_int_negate (
      .a_i      (~s2_window_q),
      .b_i      ('0),
      .sum_o    (unused_window_inverse),
      .sum_inc_o(window_negated)
  );

  assign int_rounded = increment ? window_plus_one : {1'b0, s2_window_q};

  always_comb begin
    if (s2_cfg_q.dst_signed) begin
      if (s2_cfg_q.dst_wide) begin
        int_overflow = s2_too_big_q || int_rounded[64] ||
                       (int_rounded[63] && (!s2_sign_q || (int_rounded[62:0] != '0)));
        int_max = 64'h7fff_ffff_ffff_ffff;
        int_min = 64'h8000_0000_0000_0000;
      end else if (s2_cfg_q.dst_half) begin
        int_overflow = s2_too_big_q || (int_rounded[64:16] != '0) ||
                       (int_rounded[15] && (!s2_sign_q || (int_rounded[14:0] != '0)));
        int_max = 64'h0000_0000_0000_7fff;
        int_min = 64'h0000_0000_0000_8000;
      end else begin
        int_overflow = s2_too_big_q || (int_rounded[64:32] != '0) ||
                       (int_rounded[31] && (!s2_sign_q || (int_rounded[30:0] != '0)));
        int_max = 64'h0000_0000_7fff_ffff;
        int_min = 64'h0000_0000_8000_0000;
      end
    end else begin
      if (s2_cfg_q.dst_wide) begin
        int_overflow = s2_too_big_q || int_rounded[64] || (s2_sign_q && (int_rounded != '0));
        int_max = 64'hffff_ffff_ffff_ffff;
      end else if (s2_cfg_q.dst_half) begin
        int_overflow = s2_too_big_q || (int_rounded[64:16] != '0) ||
                       (s2_sign_q && (int_rounded != '0));
        int_max = 64'h0000_0000_0000_ffff;
      end else begin
        int_overflow = s2_too_big_q || (int_rounded[64:32] != '0) ||
                       (s2_sign_q && (int_rounded != '0));
        int_max = 64'h0000_0000_ffff_ffff;
      end
      int_min = '0;
    end
  end

  assign int_signed_res = !s2_sign_q ? int_rounded[63:0] :
                          (increment ? ~s2_window_q : window_negated);

  always_comb begin
    int_flags = '0;
    if (s2_nan_q || (s2_inf_q && !s2_sign_q)) begin
      int_res      = int_max;
      int_flags[4] = 1'b1;
    end else if (s2_inf_q) begin
      int_res      = int_min;
      int_flags[4] = 1'b1;
    end else if (s2_zero_q) begin
      int_res = '0;
    end else if (int_overflow) begin
      int_res      = s2_sign_q ? int_min : int_max;
      int_flags[4] = 1'b1;
    end else begin
      if (s2_cfg_q.dst_wide) begin
        int_res = int_signed_res;
      end else if (s2_cfg_q.dst_half) begin
        int_res = {48'd0, int_signed_res[15:0]};
      end else begin
        int_res = {32'd0, int_signed_res[31:0]};
      end
      int_flags[0] = inexact;
    end
  end

  logic        s3_valid_q;
  logic [63:0] s3_res_q;
  logic [ 4:0] s3_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_flags_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_flags_q <= !s2_valid_q ? '0 : (s2_cfg_q.dst_float ? float_flags : int_flags);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_res_q <= s2_cfg_q.dst_float ? float_res : int_res;
    end
  end

  assign valid_o  = s3_valid_q;
  assign res_o    = s3_res_q;
  assign fflags_o = s3_flags_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> load_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && src_half_i |-> !src_float_i && !src_wide_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && dst_half_i |-> !dst_float_i && !dst_wide_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##3 valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> (fflags_o == '0));
`endif

endmodule
