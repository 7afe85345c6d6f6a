// SEW-partitioned 64-bit adder with per-element carry in and carry out
//
// One 73-bit adder serves every element size. A spare bit sits below each byte: at an element
// boundary both operands carry that element's carry in there, so the spare sum bit returns the
// carry out of the element below and the element above sees exactly its own carry in. Inside an
// element the spare bit is 1 + 0, which passes the carry through unchanged.
module bv_simd_add (
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    input  logic [ 7:0] cin_i,   // per element at size_i
    input  logic [ 1:0] size_i,  // log2 of element bytes
    output logic [63:0] sum_o,
    output logic [ 7:0] cout_o   // per element at size_i
);

  localparam int unsigned Bytes = 8;
  localparam int unsigned SlotW = 9;
  localparam int unsigned SpreadW = Bytes * SlotW + 1;

  logic [SpreadW-1:0] spread_a;
  logic [SpreadW-1:0] spread_b;
  logic [SpreadW-1:0] spread_sum;
  logic [  Bytes-1:0] byte_cout;

  // Operand spread
  always_comb begin
    spread_a = '0;
    spread_b = '0;
    for (int k = 0; k < Bytes; k++) begin
      logic first;
      logic carry;
      first = ((k & ((1 << size_i) - 1)) == 0);
      carry = cin_i[k>>size_i];
      spread_a[k*SlotW] = first ? carry : 1'b1;
      spread_b[k*SlotW] = first ? carry : 1'b0;
      spread_a[k*SlotW+1+:8] = a_i[k*8+:8];
      spread_b[k*SlotW+1+:8] = b_i[k*8+:8];
    end
  end

  assign spread_sum = spread_a + spread_b;

  // Sum and carries
  always_comb begin
    for (int k = 0; k < Bytes; k++) begin
      sum_o[k*8+:8] = spread_sum[k*SlotW+1+:8];
      byte_cout[k]  = spread_sum[(k+1)*SlotW];
    end
  end

  always_comb begin
    cout_o = '0;
    unique case (size_i)
      2'd0: cout_o = byte_cout;
      2'd1: for (int e = 0; e < 4; e++) cout_o[e] = byte_cout[2*e+1];
      2'd2: for (int e = 0; e < 2; e++) cout_o[e] = byte_cout[4*e+3];
      default: cout_o[0] = byte_cout[7];
    endcase
  end

`ifndef SYNTHESIS
  // At full width the spread adder must match a plain 65-bit add
  always_comb begin
    if (size_i == 2'd3) begin
      a_full_width : assert final ({cout_o[0], sum_o} == 65'(a_i) + 65'(b_i) + 65'(cin_i[0]));
    end
  end
`endif

endmodule
