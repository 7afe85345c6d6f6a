// Fused multiply-add for one IEEE 754 format in five stages.
// The product is reduced to carry-save form in stage 1 while the addend distance is found,
// the addend is aligned and merged in stage 2, added with leading-zero anticipation in stage 3,
// normalized in stage 4 and rounded in stage 5. With Widen set, any operand may arrive as
// binary32 and is widened on entry, which is how the binary64 core runs the vfw* forms.
module bv_fma_core #(
    parameter int unsigned ExpW  = 11,
    parameter int unsigned ManW  = 52,
    parameter bit          Widen = 1'b0,
    parameter int unsigned FmtW  = 1 + ExpW + ManW
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  logic            load_i,
    input  logic [FmtW-1:0] a_i,
    input  logic [FmtW-1:0] b_i,
    input  logic [FmtW-1:0] c_i,
    input  logic            a_narrow_i,
    input  logic            b_narrow_i,
    input  logic            c_narrow_i,
    input  logic            neg_prod_i,
    input  logic            neg_addend_i,
    input  logic            mul_only_i,
    input  logic [     2:0] rm_i,
    output logic            valid_o,
    output logic [FmtW-1:0] res_o,
    output logic [     4:0] fflags_o
);

  // Datapath widths
  localparam int unsigned Prec = ManW + 1;
  localparam int unsigned Digits = (Prec + 2) / 2;
  localparam int unsigned TreeW = Prec + 2 * Digits + 1;
  localparam int unsigned MagW = 3 * Prec + 4;
  localparam int unsigned ShiftW = $clog2(MagW + 1);
  localparam int unsigned ExpIntW = ExpW + 4;

  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  // Each stage register sits where the fewest bits are live within the 2.5 ns stage, after the
  // register placement search of the packed-SIMD functional-unit study (chapter 3, section
  // 3.2.3). Each stage module notes the bit count of its registers, for binary64 and binary32.

  // Stage 1
  logic                                   s1_valid;
  logic                     [  TreeW-1:0] s1_sum;
  logic                     [  TreeW-1:0] s1_carry;
  logic                     [   Prec-1:0] s1_addend;
  logic                     [ ShiftW-1:0] s1_align;
  logic signed              [ExpIntW-1:0] s1_exp;
  logic                                   s1_eff_sub;
  bv_fma_pkg::bv_fma_side_t               s1_side;

  bv_fma_front #(
      .ExpW (ExpW),
      .ManW (ManW),
      .Widen(Widen)
  ) u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .load_i      (load_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .a_narrow_i  (a_narrow_i),
      .b_narrow_i  (b_narrow_i),
      .c_narrow_i  (c_narrow_i),
      .neg_prod_i  (neg_prod_i),
      .neg_addend_i(neg_addend_i),
      .mul_only_i  (mul_only_i),
      .rm_i        (rm_i),
      .valid_o     (s1_valid),
      .sum_o       (s1_sum),
      .carry_o     (s1_carry),
      .addend_o    (s1_addend),
      .align_o     (s1_align),
      .exp_o       (s1_exp),
      .eff_sub_o   (s1_eff_sub),
      .side_o      (s1_side)
  );

  // Stages 2 and 3
  logic                                   s3_valid;
  logic                     [   MagW-1:0] s3_mag;
  logic                     [ ShiftW-1:0] s3_lza_shift;
  logic                                   s3_sign;
  logic                                   s3_sticky;
  logic signed              [ExpIntW-1:0] s3_exp_top;
  bv_fma_pkg::bv_fma_side_t               s3_side;

  bv_fma_sum #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s1_valid),
      .sum_i      (s1_sum),
      .carry_i    (s1_carry),
      .addend_i   (s1_addend),
      .align_i    (s1_align),
      .exp_i      (s1_exp),
      .eff_sub_i  (s1_eff_sub),
      .side_i     (s1_side),
      .valid_o    (s3_valid),
      .mag_o      (s3_mag),
      .lza_shift_o(s3_lza_shift),
      .sign_o     (s3_sign),
      .sticky_o   (s3_sticky),
      .exp_top_o  (s3_exp_top),
      .side_o     (s3_side)
  );

  // Stages 4 and 5
  bv_fma_round #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_round (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s3_valid),
      .mag_i      (s3_mag),
      .lza_shift_i(s3_lza_shift),
      .sign_i     (s3_sign),
      .sticky_i   (s3_sticky),
      .exp_top_i  (s3_exp_top),
      .side_i     (s3_side),
      .valid_o    (valid_o),
      .res_o      (res_o),
      .fflags_o   (fflags_o)
  );

`ifndef SYNTHESIS
  // Fixed latency of five cycles
  property p_latency;
    @(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##5 valid_o;
  endproperty
  assert property (p_latency);

  // Every NaN leaving the core is the canonical one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (valid_o && (res_o[FmtW-2-:ExpW] == '1) && (res_o[ManW-1:0] != '0))
                   |-> (res_o == CanonNan));
`endif

endmodule
