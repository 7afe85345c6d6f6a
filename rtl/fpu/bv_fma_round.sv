// FMA stages 4 and 5: normalization, then rounding and flags.
// Stage 4 shifts the anticipated leading one to the top of the window, or stops at exponent 1
// for a subnormal result, and keeps only the result window and a sticky bit. Stage 5 corrects
// the one-place anticipation error while it picks the round position, rounds, and decides
// overflow, tininess after rounding and the special results.
module bv_fma_round #(
    parameter int unsigned ExpW    = 11,
    parameter int unsigned ManW    = 52,
    parameter int unsigned FmtW    = 1 + ExpW + ManW,
    parameter int unsigned Prec    = ManW + 1,
    parameter int unsigned MagW    = 3 * Prec + 4,
    parameter int unsigned ShiftW  = $clog2(MagW + 1),
    parameter int unsigned ExpIntW = ExpW + 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic                     [   MagW-1:0] mag_i,
    input  logic                     [ ShiftW-1:0] lza_shift_i,
    input  logic                                   sign_i,
    input  logic                                   sticky_i,
    input  logic signed              [ExpIntW-1:0] exp_top_i,
    input  bv_fma_pkg::bv_fma_side_t               side_i,
    output logic                                   valid_o,
    output logic                     [   FmtW-1:0] res_o,
    output logic                     [        4:0] fflags_o
);

  import bv_fma_pkg::*;

  localparam int unsigned ExpMax = (1 << ExpW) - 1;
  localparam int unsigned KeepW = Prec + 3;

  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  typedef logic signed [ExpIntW-1:0] exp_t;

  // ---------------------------------------------------------------------------
  // Stage 4: normalization

  // The anticipated leading bit goes to position MagW, and the exponent there is the top
  // exponent less the shift. Where that would fall below 1 the shift stops at exponent 1
  // instead (subnormal result). Both shifts start from registered amounts and the exponent
  // only picks one, which keeps the compare off the shifter select lines.
  localparam int unsigned ExtW = MagW + 2;

  logic all_below;
  logic use_limit;
  exp_t exp_lza;
  exp_t unused_exp_lza_plain;
  logic [ExtW-1:0] shifted_lza;
  logic [ExtW:0] shifted_limit;
  logic [ExtW-1:0] normalized;
  logic [KeepW-1:0] keep_bits;
  logic low_sticky;
  exp_t exp_at_target;
  logic mag_zero;

  bv_fp_add #(
      .Width(ExpIntW)
  ) u_exp_lza (
      .a_i      (exp_top_i),
      .b_i      (~exp_t'(lza_shift_i)),
      .sum_o    (unused_exp_lza_plain),
      .sum_inc_o(exp_lza)
  );

  assign all_below = exp_top_i[ExpIntW-1] || (exp_top_i == '0);
  assign use_limit = exp_lza[ExpIntW-1] || (exp_lza == '0);
  assign shifted_lza = {2'b00, mag_i} << lza_shift_i;

  // Shift by exp_top - 1 as a shift by exp_top one place wider, dropping the bottom bit
  assign shifted_limit = {3'b000, mag_i} << exp_top_i[ShiftW-1:0];
  assign normalized = use_limit ? shifted_limit[ExtW:1] : shifted_lza;

  logic unused_limit_bit;
  assign unused_limit_bit = shifted_limit[0];
  assign mag_zero = (mag_i == '0) & ~sticky_i;

  always_comb begin
    if (all_below) begin
      keep_bits     = '0;
      low_sticky    = (mag_i != '0) | sticky_i;
      exp_at_target = exp_t'(1);
    end else begin
      keep_bits     = normalized[MagW+1-:KeepW];
      low_sticky    = (|normalized[MagW-Prec-2:0]) | sticky_i;
      exp_at_target = use_limit ? exp_t'(1) : exp_lza;
    end
  end


  // Stage 4 registers: the result window and sticky only, 85 bits, 53 bits
  logic s4_valid_q;
  logic [KeepW-1:0] s4_keep_q;
  logic s4_sticky_q;
  logic [ExpW-1:0] s4_exp_q;
  logic s4_exp_low_q;
  logic [2:0] s4_exp_over_q;
  logic s4_zero_q;
  logic s4_sign_q;
  bv_fma_side_t s4_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s4_keep_q <= keep_bits;
      s4_sticky_q <= low_sticky;
      s4_exp_q <= exp_at_target[ExpW-1:0];
      s4_exp_low_q <= exp_at_target <= exp_t'(1);
      s4_exp_over_q <= {
        exp_at_target >= exp_t'(ExpMax - 1),
        exp_at_target >= exp_t'(ExpMax),
        exp_at_target >= exp_t'(ExpMax + 1)
      };
      s4_zero_q <= mag_zero;
      s4_sign_q <= sign_i;
      s4_side_q <= side_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: rounding and flags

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

  logic [Prec-1:0] sig_sel;
  logic guard_sel;
  logic sticky_sel;
  logic [ExpW-1:0] exp_sel;
  logic exp_over;
  logic subnormal;
  logic [Prec-1:0] sig_wide;
  logic guard_wide;
  logic sticky_wide;
  logic increment;
  logic [FmtW-2:0] magnitude_bits;
  logic [FmtW-2:0] magnitude_plus_one;
  logic [FmtW-2:0] unused_magnitude_sum;
  logic [FmtW-1:0] rounded;
  logic inexact;
  logic overflow;
  logic tiny;
  logic overflow_to_inf;
  logic zero_sign;
  logic [FmtW-1:0] result;
  logic [4:0] flags;

  always_comb begin
    sig_wide    = s4_keep_q[Prec:1];
    guard_wide  = s4_keep_q[0];
    sticky_wide = s4_sticky_q;
    subnormal   = 1'b0;
    if (s4_keep_q[KeepW-1]) begin
      sig_sel    = s4_keep_q[KeepW-1-:Prec];
      guard_sel  = s4_keep_q[2];
      sticky_sel = s4_keep_q[1] | s4_keep_q[0] | s4_sticky_q;
      exp_sel    = s4_exp_q + 1'b1;
      exp_over   = s4_exp_over_q[2];
    end else if (s4_keep_q[KeepW-2] || s4_exp_low_q) begin
      sig_sel    = s4_keep_q[KeepW-2-:Prec];
      guard_sel  = s4_keep_q[1];
      sticky_sel = s4_keep_q[0] | s4_sticky_q;
      exp_sel    = s4_exp_q;
      exp_over   = s4_exp_over_q[1];
      subnormal  = ~s4_keep_q[KeepW-2];
    end else begin
      sig_sel    = s4_keep_q[KeepW-3-:Prec];
      guard_sel  = s4_keep_q[0];
      sticky_sel = s4_sticky_q;
      exp_sel    = s4_exp_q - 1'b1;
      exp_over   = s4_exp_over_q[0];
    end
  end

  logic unused_hidden;
  assign unused_hidden = sig_sel[Prec-1];

  assign increment = round_up(s4_side_q.rm, s4_sign_q, sig_sel[0], guard_sel, sticky_sel);
  assign magnitude_bits = {subnormal ? ExpW'(0) : exp_sel, sig_sel[ManW-1:0]};

  // The increment carries into the exponent field, which also covers rounding up to the
  // smallest normal and to infinity
  bv_fp_add #(
      .Width(FmtW - 1)
  ) u_round (
      .a_i      (magnitude_bits),
      .b_i      ('0),
      .sum_o    (unused_magnitude_sum),
      .sum_inc_o(magnitude_plus_one)
  );

  assign rounded = {s4_sign_q, increment ? magnitude_plus_one : magnitude_bits};
  assign inexact = guard_sel | sticky_sel;

  // Tininess after rounding: a subnormal is not tiny when rounding at full precision with an
  // unbounded exponent would reach the smallest normal
  assign tiny = subnormal & ~(s4_keep_q[KeepW-3] & (&sig_wide) & round_up(
      s4_side_q.rm, s4_sign_q, sig_wide[0], guard_wide, sticky_wide
  ));
  assign overflow = exp_over | (rounded[FmtW-2-:ExpW] == ExpW'(ExpMax));
  assign overflow_to_inf = (s4_side_q.rm == RmRne) | (s4_side_q.rm == RmRmm) |
                           ((s4_side_q.rm == RmRup) & ~s4_sign_q) |
                           ((s4_side_q.rm == RmRdn) & s4_sign_q);
  assign zero_sign = s4_side_q.mul_only ? s4_side_q.prod_sign :
                     ((s4_side_q.prod_sign == s4_side_q.addend_sign) ? s4_side_q.prod_sign : (s4_side_q.rm == RmRdn));

  always_comb begin
    flags = '0;
    if (s4_side_q.special) begin
      result   = s4_side_q.special_nan ? CanonNan : {s4_side_q.special_sign, {ExpW{1'b1}}, {ManW{1'b0}}};
      flags[4] = s4_side_q.invalid;
    end else if (s4_zero_q) begin
      result = {zero_sign, {(FmtW - 1) {1'b0}}};
    end else if (overflow) begin
      result   = overflow_to_inf ? {s4_sign_q, {ExpW{1'b1}}, {ManW{1'b0}}} :
                                   {s4_sign_q, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};
      flags[2] = 1'b1;
      flags[0] = 1'b1;
    end else begin
      result   = rounded;
      flags[1] = tiny & inexact;
      flags[0] = inexact;
    end
  end


  // Stage 5 registers: 70 bits, 38 bits
  logic s5_valid_q;
  logic [FmtW-1:0] s5_res_q;
  logic [4:0] s5_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_flags_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_flags_q <= s4_valid_q ? flags : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_res_q <= result;
    end
  end

  assign valid_o  = s5_valid_q;
  assign res_o    = s5_res_q;
  assign fflags_o = s5_flags_q;

`ifndef SYNTHESIS
  // Flags only travel with a result
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> (fflags_o == '0));

  // Overflow and underflow are never raised exact
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && (fflags_o[2] || fflags_o[1]) |-> fflags_o[0]);
`endif

endmodule
