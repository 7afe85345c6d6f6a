// FMA stages 2 and 3: addend alignment and merge, then the compound add with leading-zero
// anticipation. The addend is shifted into a window three significands wide and merged with
// the product rows by one 4:2 step, so stage 3 sees two rows. Stage 3 adds them, takes the
// magnitude of a negative sum and anticipates the leading one to within one place.
module bv_fma_sum #(
    parameter int unsigned ExpW    = 11,
    parameter int unsigned ManW    = 52,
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
    input  logic                     [  TreeW-1:0] sum_i,
    input  logic                     [  TreeW-1:0] carry_i,
    input  logic                     [   Prec-1:0] addend_i,
    input  logic                     [ ShiftW-1:0] align_i,
    input  logic signed              [ExpIntW-1:0] exp_i,
    input  logic                                   eff_sub_i,
    input  bv_fma_pkg::bv_fma_side_t               side_i,
    output logic                                   valid_o,
    output logic                     [   MagW-1:0] mag_o,
    output logic                     [ ShiftW-1:0] lza_shift_o,
    output logic                                   sign_o,
    output logic                                   sticky_o,
    output logic signed              [ExpIntW-1:0] exp_top_o,
    output bv_fma_pkg::bv_fma_side_t               side_o
);

  localparam int unsigned SumW = MagW + 2;
  localparam int unsigned AlignW = MagW + Prec;
  localparam int unsigned PosW = $clog2(SumW + 1);

  typedef logic signed [ExpIntW-1:0] exp_t;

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

  // ---------------------------------------------------------------------------
  // Stage 2: addend alignment and the last compression

  logic [AlignW-1:0] addend_shifted;
  logic [MagW-1:0] addend_window;
  logic addend_sticky;
  logic [SumW-1:0] addend_row;
  logic [SumW-1:0] merge_rows[4];
  logic [SumW-1:0] merge_sum;
  logic [SumW-1:0] merge_carry;

  assign addend_shifted = {addend_i, {MagW{1'b0}}} >> align_i;
  assign addend_window = addend_shifted[AlignW-1-:MagW];
  assign addend_sticky = |addend_shifted[Prec-1:0];
  assign addend_row = eff_sub_i ? ~SumW'(addend_window) : SumW'(addend_window);

  // The product sits two places up, so an addend below it never reaches its round bit
  assign merge_rows[0] = SumW'(sum_i) << 2;
  assign merge_rows[1] = SumW'(carry_i) << 2;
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
  bv_fma_pkg::bv_fma_side_t s2_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s2_sum_q      <= merge_sum;
      s2_carry_q    <= merge_carry;
      s2_carry_in_q <= eff_sub_i & ~addend_sticky;
      s2_sticky_q   <= addend_sticky;
      s2_exp_q      <= exp_i;
      s2_side_q     <= side_i;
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
  logic [ShiftW-1:0] s3_lza_shift_q;
  logic s3_sign_q;
  logic s3_sticky_q;
  exp_t s3_exp_top_q;
  bv_fma_pkg::bv_fma_side_t s3_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  // The top indicator bit is MagW, so its zero count is the shift. The exponent of bit MagW
  // before the shift is formed here for stage 4.
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_mag_q       <= magnitude;
      s3_lza_shift_q <= ShiftW'(lza_zeros);
      s3_sign_q      <= sum_negative ? s2_side_q.addend_sign : s2_side_q.prod_sign;
      s3_sticky_q    <= s2_sticky_q;
      s3_exp_top_q   <= s2_exp_q + exp_t'(MagW);
      s3_side_q      <= s2_side_q;
    end
  end

  assign valid_o     = s3_valid_q;
  assign mag_o       = s3_mag_q;
  assign lza_shift_o = s3_lza_shift_q;
  assign sign_o      = s3_sign_q;
  assign sticky_o    = s3_sticky_q;
  assign exp_top_o   = s3_exp_top_q;
  assign side_o      = s3_side_q;

`ifndef SYNTHESIS
  // The anticipated shift stays inside the magnitude window
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (lza_shift_o <= ShiftW'(MagW)));

  // Stage valids follow one another
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> s2_valid_q ##1 valid_o);
`endif

endmodule
