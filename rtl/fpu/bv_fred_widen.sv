// Exact binary32 to binary64 conversion of one element for the widening FP reductions
module bv_fred_widen (
    input  logic [31:0] single_i,
    output logic [63:0] double_o,
    output logic        invalid_o
);

  localparam int unsigned SingleExpW = 8;
  localparam int unsigned SingleManW = 23;
  localparam int unsigned DoubleExpW = 11;
  localparam int unsigned DoubleManW = 52;
  localparam int unsigned CountW = $clog2(SingleManW + 1);

  // Bias difference, 1023 - 127
  localparam logic [DoubleExpW-1:0] Rebias = DoubleExpW'(896);

  localparam logic [63:0] CanonNan = 64'h7ff8_0000_0000_0000;

  logic                  sign;
  logic [SingleExpW-1:0] exp_field;
  logic [SingleManW-1:0] man_field;

  assign sign = single_i[31];
  assign exp_field = single_i[30-:SingleExpW];
  assign man_field = single_i[SingleManW-1:0];

  // Subnormal inputs become normal binary64 values
  logic [  CountW-1:0] lead_zeros;
  logic                unused_man_zero;
  logic [SingleManW:0] man_normalized;

  bv_fp_lzc #(
      .Width (SingleManW),
      .CountW(CountW)
  ) u_lzc (
      .value_i(man_field),
      .count_o(lead_zeros),
      .zero_o (unused_man_zero)
  );

  assign man_normalized = {1'b0, man_field} << (lead_zeros + 1'b1);

  logic unused_hidden;
  assign unused_hidden = man_normalized[SingleManW];

  always_comb begin
    invalid_o = 1'b0;
    if (exp_field == '1) begin
      if (man_field != '0) begin
        double_o  = CanonNan;
        invalid_o = !man_field[SingleManW-1];
      end else begin
        double_o = {sign, {DoubleExpW{1'b1}}, {DoubleManW{1'b0}}};
      end
    end else if (exp_field == '0) begin
      if (man_field == '0) begin
        double_o = {sign, 63'd0};
      end else begin
        double_o = {
          sign,
          Rebias - DoubleExpW'(lead_zeros),
          man_normalized[SingleManW-1:0],
          {(DoubleManW - SingleManW) {1'b0}}
        };
      end
    end else begin
      double_o = {
        sign, Rebias + DoubleExpW'(exp_field), man_field, {(DoubleManW - SingleManW) {1'b0}}
      };
    end
  end

endmodule
