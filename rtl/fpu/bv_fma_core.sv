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
  localparam int unsigned SumW = MagW + 2;
  localparam int unsigned AlignW = MagW + Prec;
  localparam int unsigned ShiftW = $clog2(MagW + 1);
  localparam int unsigned PosW = $clog2(SumW + 1);
  localparam int unsigned ExpIntW = ExpW + 4;
  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;
  localparam int unsigned ExpMax = (1 << ExpW) - 1;
  localparam int unsigned KeepW = Prec + 3;

  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  // Rounding modes
  localparam logic [2:0] RmRne = 3'd0;
  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  // Each Booth row is offset by 2^(Prec+1) to keep it positive; this row takes the sum back
  function automatic logic [SumW-1:0] booth_offset_row();
    logic [SumW-1:0] offset;
    offset = '0;
    for (int unsigned i = 0; i < Digits; i++) begin
      offset[Prec+1+2*i] = 1'b1;
    end
    return ~offset + 1'b1;
  endfunction

  localparam logic [SumW-1:0] OffsetRow = booth_offset_row();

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

  // Each stage register sits where the fewest bits are live within the 2.5 ns stage, after the
  // register placement search of the packed-SIMD functional-unit study (chapter 3, section
  // 3.2.3). That is why the whole Booth tree runs in stage 1: its two output rows are 216 bits
  // at binary64, against about 1,500 for the raw rows. The bit count of each stage register
  // is noted at its declarations, for binary64 and binary32.

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, Booth rows and tree, exponent difference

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
  logic s1_prod_sign_q;
  logic s1_addend_sign_q;
  logic s1_mul_only_q;
  logic [2:0] s1_rm_q;
  logic s1_special_q;
  logic s1_invalid_q;
  logic s1_special_nan_q;
  logic s1_special_sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_sum_q          <= tree_sum;
      s1_carry_q        <= tree_carry;
      s1_addend_q       <= addend_zero ? '0 : op_c_norm.sig;
      s1_align_q        <= align_dist;
      s1_exp_q          <= exp_base;
      s1_eff_sub_q      <= (prod_sign ^ addend_sign) & ~addend_zero;
      s1_prod_sign_q    <= prod_sign;
      s1_addend_sign_q  <= addend_sign;
      s1_mul_only_q     <= mul_only_i;
      s1_rm_q           <= rm_i;
      s1_special_q      <= special;
      s1_invalid_q      <= special_invalid;
      s1_special_nan_q  <= special_nan;
      s1_special_sign_q <= special_sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: addend alignment and the last compression

  logic [AlignW-1:0] addend_shifted;
  logic [MagW-1:0] addend_window;
  logic addend_sticky;
  logic [SumW-1:0] addend_row;
  logic [SumW-1:0] merge_rows[4];
  logic [SumW-1:0] merge_sum;
  logic [SumW-1:0] merge_carry;

  assign addend_shifted = {s1_addend_q, {MagW{1'b0}}} >> s1_align_q;
  assign addend_window = addend_shifted[AlignW-1-:MagW];
  assign addend_sticky = |addend_shifted[Prec-1:0];
  assign addend_row = s1_eff_sub_q ? ~SumW'(addend_window) : SumW'(addend_window);

  // The product sits two places up, so an addend below it never reaches its round bit
  assign merge_rows[0] = SumW'(s1_sum_q) << 2;
  assign merge_rows[1] = SumW'(s1_carry_q) << 2;
  assign merge_rows[2] = OffsetRow << 2;
  assign merge_rows[3] = addend_row;

  bv_fp_csa_tree #(
      .Width (SumW),
      .InRows(4)
  ) u_merge (
      .rows_i (merge_rows),
      .sum_o  (merge_sum),
      .carry_o(merge_carry)
  );

  // Stage 2 registers: 358 bits, 181 bits
  logic s2_valid_q;
  logic [SumW-1:0] s2_sum_q;
  logic [SumW-1:0] s2_carry_q;
  logic s2_carry_in_q;
  logic s2_sticky_q;
  exp_t s2_exp_q;
  logic s2_prod_sign_q;
  logic s2_addend_sign_q;
  logic s2_mul_only_q;
  logic [2:0] s2_rm_q;
  logic s2_special_q;
  logic s2_invalid_q;
  logic s2_special_nan_q;
  logic s2_special_sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_sum_q          <= merge_sum;
      s2_carry_q        <= merge_carry;
      s2_carry_in_q     <= s1_eff_sub_q & ~addend_sticky;
      s2_sticky_q       <= addend_sticky;
      s2_exp_q          <= s1_exp_q;
      s2_prod_sign_q    <= s1_prod_sign_q;
      s2_addend_sign_q  <= s1_addend_sign_q;
      s2_mul_only_q     <= s1_mul_only_q;
      s2_rm_q           <= s1_rm_q;
      s2_special_q      <= s1_special_q;
      s2_invalid_q      <= s1_invalid_q;
      s2_special_nan_q  <= s1_special_nan_q;
      s2_special_sign_q <= s1_special_sign_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: compound add and leading-zero anticipation

  // The carry row has a free bit 0, which takes the carry-in of an effective subtraction
  logic [SumW-1:0] carry_row;
  logic [SumW-1:0] sum_plain;
  logic [SumW-1:0] sum_plus_one;
  logic [SumW-1:0] sum_inc;
  logic sum_negative;
  logic [MagW-1:0] magnitude;
  logic [SumW-1:0] lza_t;
  logic [SumW-2:0] lza_g;
  logic [SumW-2:0] lza_z;
  logic [SumW-2:0] lza_f;
  logic [PosW-1:0] lza_zeros;
  logic unused_lza_zero;

  assign carry_row = {s2_carry_q[SumW-1:1], s2_carry_in_q};

  bv_fp_add #(
      .Width(SumW)
  ) u_add (
      .a_i      (s2_sum_q),
      .b_i      (s2_carry_q),
      .sum_o    (sum_plain),
      .sum_inc_o(sum_plus_one)
  );

  assign sum_inc = s2_carry_in_q ? sum_plus_one : sum_plain;
  assign sum_negative = sum_inc[SumW-1];
  assign magnitude = sum_negative ? ~sum_plain[MagW-1:0] : sum_inc[MagW-1:0];

  assign lza_t = s2_sum_q ^ carry_row;
  assign lza_g = s2_sum_q[SumW-2:0] & carry_row[SumW-2:0];
  assign lza_z = ~s2_sum_q[SumW-2:0] & ~carry_row[SumW-2:0];

  // Leading-digit indicator; the leading magnitude bit is within one place of its top one
  assign lza_f[0] = 1'b1;
  for (genvar i = 1; i < SumW - 1; i++) begin : g_lza
    assign lza_f[i] = (lza_t[i+1] & ((lza_g[i] & ~lza_z[i-1]) | (lza_z[i] & ~lza_g[i-1]))) |
                      (~lza_t[i+1] & ((lza_z[i] & ~lza_z[i-1]) | (lza_g[i] & ~lza_g[i-1])));
  end

  bv_fp_lzc #(
      .Width (SumW - 1),
      .CountW(PosW)
  ) u_lza_lzc (
      .value_i(lza_f),
      .count_o(lza_zeros),
      .zero_o (unused_lza_zero)
  );

  // The magnitude never reaches the top two bits of the plain sum
  logic unused_sum_bits;
  assign unused_sum_bits = ^{sum_plain[SumW-1:MagW], sum_inc[SumW-2:MagW], lza_t[1:0]};

  // Stage 3 registers: 199 bits, 108 bits
  logic s3_valid_q;
  logic [MagW-1:0] s3_mag_q;
  logic [ShiftW-1:0] s3_lza_shift_q;  // top indicator bit is MagW, so its zero count is the shift
  logic s3_sign_q;
  logic s3_sticky_q;
  exp_t s3_exp_top_q;  // exponent of bit MagW before the shift, formed here for stage 4
  logic s3_prod_sign_q;
  logic s3_addend_sign_q;
  logic s3_mul_only_q;
  logic [2:0] s3_rm_q;
  logic s3_special_q;
  logic s3_invalid_q;
  logic s3_special_nan_q;
  logic s3_special_sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_mag_q          <= magnitude;
      s3_lza_shift_q    <= ShiftW'(lza_zeros);
      s3_sign_q         <= sum_negative ? s2_addend_sign_q : s2_prod_sign_q;
      s3_sticky_q       <= s2_sticky_q;
      s3_exp_top_q      <= s2_exp_q + exp_t'(MagW);
      s3_prod_sign_q    <= s2_prod_sign_q;
      s3_addend_sign_q  <= s2_addend_sign_q;
      s3_mul_only_q     <= s2_mul_only_q;
      s3_rm_q           <= s2_rm_q;
      s3_special_q      <= s2_special_q;
      s3_invalid_q      <= s2_invalid_q;
      s3_special_nan_q  <= s2_special_nan_q;
      s3_special_sign_q <= s2_special_sign_q;
    end
  end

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
      .a_i      (s3_exp_top_q),
      .b_i      (~exp_t'(s3_lza_shift_q)),
      .sum_o    (unused_exp_lza_plain),
      .sum_inc_o(exp_lza)
  );

  assign all_below = s3_exp_top_q[ExpIntW-1] || (s3_exp_top_q == '0);
  assign use_limit = exp_lza[ExpIntW-1] || (exp_lza == '0);
  assign shifted_lza = {2'b00, s3_mag_q} << s3_lza_shift_q;

  // Shift by exp_top - 1 as a shift by exp_top one place wider, dropping the bottom bit
  assign shifted_limit = {3'b000, s3_mag_q} << s3_exp_top_q[ShiftW-1:0];
  assign normalized = use_limit ? shifted_limit[ExtW:1] : shifted_lza;

  logic unused_limit_bit;
  assign unused_limit_bit = shifted_limit[0];
  assign mag_zero = (s3_mag_q == '0) & ~s3_sticky_q;

  always_comb begin
    if (all_below) begin
      keep_bits     = '0;
      low_sticky    = (s3_mag_q != '0) | s3_sticky_q;
      exp_at_target = exp_t'(1);
    end else begin
      keep_bits     = normalized[MagW+1-:KeepW];
      low_sticky    = (|normalized[MagW-Prec-2:0]) | s3_sticky_q;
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
  logic s4_prod_sign_q;
  logic s4_addend_sign_q;
  logic s4_mul_only_q;
  logic [2:0] s4_rm_q;
  logic s4_special_q;
  logic s4_invalid_q;
  logic s4_special_nan_q;
  logic s4_special_sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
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
      s4_sign_q <= s3_sign_q;
      s4_prod_sign_q <= s3_prod_sign_q;
      s4_addend_sign_q <= s3_addend_sign_q;
      s4_mul_only_q <= s3_mul_only_q;
      s4_rm_q <= s3_rm_q;
      s4_special_q <= s3_special_q;
      s4_invalid_q <= s3_invalid_q;
      s4_special_nan_q <= s3_special_nan_q;
      s4_special_sign_q <= s3_special_sign_q;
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

  assign increment = round_up(s4_rm_q, s4_sign_q, sig_sel[0], guard_sel, sticky_sel);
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
      s4_rm_q, s4_sign_q, sig_wide[0], guard_wide, sticky_wide
  ));
  assign overflow = exp_over | (rounded[FmtW-2-:ExpW] == ExpW'(ExpMax));
  assign overflow_to_inf = (s4_rm_q == RmRne) | (s4_rm_q == RmRmm) |
                           ((s4_rm_q == RmRup) & ~s4_sign_q) |
                           ((s4_rm_q == RmRdn) & s4_sign_q);
  assign zero_sign = s4_mul_only_q ? s4_prod_sign_q :
                     ((s4_prod_sign_q == s4_addend_sign_q) ? s4_prod_sign_q : (s4_rm_q == RmRdn));

  always_comb begin
    flags = '0;
    if (s4_special_q) begin
      result   = s4_special_nan_q ? CanonNan : {s4_special_sign_q, {ExpW{1'b1}}, {ManW{1'b0}}};
      flags[4] = s4_invalid_q;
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
  // Fixed latency of five cycles
  property p_latency;
    @(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##5 valid_o;
  endproperty
  assert property (p_latency);

  // Flags only travel with a result
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> (fflags_o == '0));

  // Every NaN leaving the core is the canonical one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (valid_o && (res_o[FmtW-2-:ExpW] == '1) && (res_o[ManW-1:0] != '0))
                   |-> (res_o == CanonNan));

  // Overflow and underflow are never raised exact
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && (fflags_o[2] || fflags_o[1]) |-> fflags_o[0]);
`endif

endmodule
