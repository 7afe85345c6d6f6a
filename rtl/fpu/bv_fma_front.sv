// FMA stage 1: unpack, the product in carry-save form and the addend distance.
// The whole Booth tree runs here because its two output rows are 216 bits at binary64, against
// about 1,500 for the raw rows. The addend exponent path goes through carry-save steps and
// prefix adders so that it stays off the tree's path.
module bv_fma_front #(
    parameter int unsigned ExpW    = 11,
    parameter int unsigned ManW    = 52,
    parameter bit          Widen   = 1'b0,
    parameter int unsigned FmtW    = 1 + ExpW + ManW,
    parameter int unsigned Prec    = ManW + 1,
    parameter int unsigned Digits  = (Prec + 2) / 2,
    parameter int unsigned TreeW   = Prec + 2 * Digits + 1,
    parameter int unsigned MagW    = 3 * Prec + 4,
    parameter int unsigned ShiftW  = $clog2(MagW + 1),
    parameter int unsigned ExpIntW = ExpW + 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic                                   load_i,
    input  logic                     [   FmtW-1:0] a_i,
    input  logic                     [   FmtW-1:0] b_i,
    input  logic                     [   FmtW-1:0] c_i,
    input  logic                                   a_narrow_i,
    input  logic                                   b_narrow_i,
    input  logic                                   c_narrow_i,
    input  logic                                   neg_prod_i,
    input  logic                                   neg_addend_i,
    input  logic                                   mul_only_i,
    input  logic                     [        2:0] rm_i,
    output logic                                   valid_o,
    output logic                     [  TreeW-1:0] sum_o,
    output logic                     [  TreeW-1:0] carry_o,
    output logic                     [   Prec-1:0] addend_o,
    output logic                     [ ShiftW-1:0] align_o,
    output logic signed              [ExpIntW-1:0] exp_o,
    output logic                                   eff_sub_o,
    output bv_fma_pkg::bv_fma_side_t               side_o
);

  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;

  typedef logic signed [ExpIntW-1:0] exp_t;

  typedef struct packed {
    logic            sign;
    logic [ExpW-1:0] exp;
    logic [Prec-1:0] sig;
    logic            zero;
    logic infinite;
    logic            nan;
    logic            snan;
  } unpacked_t;

  // Subnormals keep exponent 1 and a zero hidden bit
  function automatic unpacked_t unpack(logic [FmtW-1:0] raw, logic narrow);
    unpacked_t op;
    logic [7:0] exp_single;
    logic [22:0] man_single;
    logic [ExpW-1:0] exp_field;
    logic [ManW-1:0] man_field;
    exp_single = raw[30:23];
    man_single = raw[22:0];
    exp_field  = raw[FmtW-2-:ExpW];
    man_field  = raw[ManW-1:0];
    if (Widen && narrow) begin
      op.sign = raw[31];
      op.exp = ExpW'((exp_single == '0) ? 8'd1 : exp_single) + ExpW'(Bias - 127);
      op.sig = Prec'({exp_single != '0, man_single}) << (ManW - 23);
      op.zero = (exp_single == '0) && (man_single == '0);
      op.infinite = (exp_single == '1) && (man_single == '0);
      op.nan = (exp_single == '1) && (man_single != '0);
      op.snan = op.nan && !man_single[22];
    end else begin
      op.sign = raw[FmtW-1];
      op.exp = (exp_field == '0) ? ExpW'(1) : exp_field;
      op.sig = {exp_field != '0, man_field};
      op.zero = (exp_field == '0) && (man_field == '0);
      op.infinite = (exp_field == '1) && (man_field == '0);
      op.nan = (exp_field == '1) && (man_field != '0);
      op.snan = op.nan && !man_field[ManW-1];
    end
    return op;
  endfunction


  unpacked_t op_a;
  unpacked_t op_b;
  unpacked_t op_c;
  unpacked_t op_c_norm;
  logic      prod_sign;
  logic      addend_sign;
  logic      prod_zero;
  logic      addend_zero;

  assign op_a = unpack(a_i, a_narrow_i);
  assign op_b = unpack(b_i, b_narrow_i);
  assign op_c = unpack(c_i, c_narrow_i);

  logic unused_addend_class;
  assign unused_addend_class = ^{op_c_norm.sign, op_c_norm.zero, op_c_norm.infinite, op_c_norm.nan,
                                 op_c_norm.snan};

  assign prod_sign = op_a.sign ^ op_b.sign ^ neg_prod_i;
  assign addend_sign = op_c.sign ^ neg_addend_i;
  assign prod_zero = op_a.zero | op_b.zero;
  assign addend_zero = op_c.zero | mul_only_i;

  // A widened binary32 subnormal addend is normalized so that a clamped addend has its
  // leading one at the top of the window
  if (Widen) begin : g_widen_norm
    localparam int unsigned LzW = $clog2(Prec + 1);
    logic [LzW-1:0] lead_zeros;
    logic unused_addend_zero;
    bv_fp_lzc #(
        .Width (Prec),
        .CountW(LzW)
    ) u_addend_lzc (
        .value_i(op_c.sig),
        .count_o(lead_zeros),
        .zero_o (unused_addend_zero)
    );
    always_comb begin
      op_c_norm = op_c;
      if (c_narrow_i && !op_c.zero && !op_c.sig[Prec-1]) begin
        op_c_norm.sig = op_c.sig << lead_zeros;
        op_c_norm.exp = op_c.exp - ExpW'(lead_zeros);
      end
    end
  end else begin : g_native
    assign op_c_norm = op_c;
  end

  // Special operands
  logic any_nan;
  logic any_snan;
  logic inf_times_zero;
  logic prod_inf;
  logic addend_inf;
  logic inf_minus_inf;
  logic special;
  logic special_invalid;
  logic special_nan;
  logic special_sign;

  assign any_nan = op_a.nan | op_b.nan | (op_c.nan & ~mul_only_i);
  assign any_snan = op_a.snan | op_b.snan | (op_c.snan & ~mul_only_i);
  assign inf_times_zero = (op_a.infinite & op_b.zero) | (op_a.zero & op_b.infinite);
  assign prod_inf = op_a.infinite | op_b.infinite;
  assign addend_inf = op_c.infinite & ~mul_only_i;
  assign inf_minus_inf = prod_inf & addend_inf & (prod_sign != addend_sign);
  assign special = any_nan | prod_inf | addend_inf;
  assign special_invalid = any_snan | inf_times_zero | (~any_nan & inf_minus_inf);

  // A special result is the canonical NaN or an infinity, so two bits carry it
  assign special_nan = any_nan | inf_times_zero | inf_minus_inf;
  assign special_sign = prod_inf ? prod_sign : addend_sign;

  // Product in carry-save form, offset by a constant that stage 2 takes back
  logic [TreeW-1:0] tree_sum;
  logic [TreeW-1:0] tree_carry;

  bv_fma_mul #(
      .Prec(Prec)
  ) u_mul (
      .multiplicand_i(op_a.sig),
      .multiplier_i  (op_b.sig),
      .sum_o         (tree_sum),
      .carry_o       (tree_carry)
  );

  // Addend placement: distance of the addend below the top of the window. The exponent sums
  // go through a carry-save step and one prefix adder each to keep them off the tree's path.
  localparam exp_t AlignConst = exp_t'(Prec + 3) - exp_t'(Bias);
  localparam exp_t ProdConst = -exp_t'(Bias + 2 * ManW + 2);
  localparam exp_t AddendConst = -exp_t'(ManW + 2 * Prec + 4);

  exp_t exp_a;
  exp_t exp_b;
  exp_t exp_c_inv;
  exp_t align_sum;
  exp_t align_carry;
  exp_t align_sum2;
  exp_t align_carry2;
  exp_t prod_sum;
  exp_t prod_carry;
  exp_t align_raw;
  exp_t align_excess;
  exp_t exp_prod;
  exp_t exp_addend;
  exp_t unused_align_plain;
  exp_t unused_excess_plain;
  exp_t unused_prod_inc;
  exp_t unused_addend_inc;
  logic [ShiftW-1:0] align_dist;
  exp_t exp_base;

  assign exp_a = exp_t'(op_a.exp);
  assign exp_b = exp_t'(op_b.exp);
  assign exp_c_inv = ~exp_t'(op_c_norm.exp);

  // ea + eb - ec + AlignConst, the -ec completed by the carry-in
  assign align_sum = exp_a ^ exp_b ^ exp_c_inv;
  assign align_carry = ((exp_a & exp_b) | (exp_a & exp_c_inv) | (exp_b & exp_c_inv)) << 1;
  assign align_sum2 = align_sum ^ align_carry ^ AlignConst;
  assign align_carry2 = ((align_sum & align_carry) | (align_sum & AlignConst) |
                         (align_carry & AlignConst)) << 1;

  bv_fp_add #(
      .Width(ExpIntW)
  ) u_align_add (
      .a_i      (align_sum2),
      .b_i      (align_carry2),
      .sum_o    (unused_align_plain),
      .sum_inc_o(align_raw)
  );

  // align_raw - MagW, whose sign says whether the addend falls wholly below the window
  bv_fp_add #(
      .Width(ExpIntW)
  ) u_excess_add (
      .a_i      (align_raw),
      .b_i      (~exp_t'(MagW)),
      .sum_o    (unused_excess_plain),
      .sum_inc_o(align_excess)
  );

  assign prod_sum   = exp_a ^ exp_b ^ ProdConst;
  assign prod_carry = ((exp_a & exp_b) | (exp_a & ProdConst) | (exp_b & ProdConst)) << 1;

  bv_fp_add #(
      .Width(ExpIntW)
  ) u_prod_add (
      .a_i      (prod_sum),
      .b_i      (prod_carry),
      .sum_o    (exp_prod),
      .sum_inc_o(unused_prod_inc)
  );

  bv_fp_add #(
      .Width(ExpIntW)
  ) u_addend_add (
      .a_i      (exp_t'(op_c_norm.exp)),
      .b_i      (AddendConst),
      .sum_o    (exp_addend),
      .sum_inc_o(unused_addend_inc)
  );

  always_comb begin
    if (addend_zero) begin
      align_dist = ShiftW'(MagW);
      exp_base   = exp_prod;
    end else if (prod_zero || align_raw[ExpIntW-1] || (align_raw == '0)) begin
      align_dist = '0;
      exp_base   = exp_addend;
    end else begin
      align_dist = !align_excess[ExpIntW-1] ? ShiftW'(MagW) : ShiftW'(align_raw);
      exp_base   = exp_prod;
    end
  end


  // Stage 1 registers: 304 bits, 157 bits
  logic s1_valid_q;
  logic [TreeW-1:0] s1_sum_q;
  logic [TreeW-1:0] s1_carry_q;
  logic [Prec-1:0] s1_addend_q;
  logic [ShiftW-1:0] s1_align_q;
  exp_t s1_exp_q;
  logic s1_eff_sub_q;
  bv_fma_pkg::bv_fma_side_t s1_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  // The data registers load on load_i, which the lane decodes from the operation alone. The
  // issue decision behind valid_i comes late in the cycle, so it drives only the valid flop.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      s1_sum_q <= tree_sum;
      s1_carry_q <= tree_carry;
      s1_addend_q <= addend_zero ? '0 : op_c_norm.sig;
      s1_align_q <= align_dist;
      s1_exp_q <= exp_base;
      s1_eff_sub_q <= (prod_sign ^ addend_sign) & ~addend_zero;
      s1_side_q <= '{
          prod_sign: prod_sign,
          addend_sign: addend_sign,
          mul_only: mul_only_i,
          rm: rm_i,
          special: special,
          invalid: special_invalid,
          special_nan: special_nan,
          special_sign: special_sign
      };
    end
  end

  assign valid_o   = s1_valid_q;
  assign sum_o     = s1_sum_q;
  assign carry_o   = s1_carry_q;
  assign addend_o  = s1_addend_q;
  assign align_o   = s1_align_q;
  assign exp_o     = s1_exp_q;
  assign eff_sub_o = s1_eff_sub_q;
  assign side_o    = s1_side_q;

`ifndef SYNTHESIS
  // Every issued operation loads the data registers
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> load_i);

  // A zero addend is placed wholly below the window
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && addend_zero |=> (align_o == ShiftW'(MagW)) && (addend_o == '0));

  // The alignment distance never passes the window
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (align_o <= ShiftW'(MagW)));
`endif

endmodule
