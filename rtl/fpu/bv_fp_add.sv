// Compound adder: a + b and a + b + 1 from one parallel-prefix carry tree.
// The carries are written out as a Kogge-Stone tree so that the depth stays logarithmic
// whatever the synthesis flow does with a plain + operator.
module bv_fp_add #(
    parameter int unsigned Width = 64
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] sum_inc_o
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 1;

  // Group generate and propagate of bits [i:0] after each level
  logic [Width-1:0] generate_bits [Levels+1]  /*verilator split_var*/;
  logic [Width-1:0] propagate_bits[Levels+1]  /*verilator split_var*/;
  logic [Width-1:0] half_sum;

  assign half_sum = a_i ^ b_i;
  assign generate_bits[0] = a_i & b_i;
  assign propagate_bits[0] = half_sum;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Span = 1 << l;
    for (genvar i = 0; i < Width; i++) begin : g_bit
      if (i >= Span) begin : g_combine
        assign generate_bits[l+1][i] = generate_bits[l][i] |
                                       (propagate_bits[l][i] & generate_bits[l][i-Span]);
        assign propagate_bits[l+1][i] = propagate_bits[l][i] & propagate_bits[l][i-Span];
      end else begin : g_pass
        assign generate_bits[l+1][i]  = generate_bits[l][i];
        assign propagate_bits[l+1][i] = propagate_bits[l][i];
      end
    end
  end

  // Carry into bit i is the group term of bits [i-1:0]; a carry-in of one also takes the
  // group propagate
  logic [Width-1:0] carry_plain;
  logic [Width-1:0] carry_inc;

  assign carry_plain = {generate_bits[Levels][Width-2:0], 1'b0};
  assign carry_inc = {generate_bits[Levels][Width-2:0] | propagate_bits[Levels][Width-2:0], 1'b1};
  assign sum_o = half_sum ^ carry_plain;
  assign sum_inc_o = half_sum ^ carry_inc;

endmodule
