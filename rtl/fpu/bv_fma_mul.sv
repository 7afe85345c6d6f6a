// Radix-4 Booth multiplier reduced to two carry-save rows.
// Every row is biased by 2^(Prec+1) so that it is never negative, which keeps the tree free of
// sign extension. The rows therefore sum to the product plus the bias constant, exactly, and
// the caller removes the constant when it adds the rows up.
module bv_fma_mul #(
    parameter int unsigned Prec   = 53,
    parameter int unsigned Digits = (Prec + 2) / 2,
    parameter int unsigned TreeW  = Prec + 2 * Digits + 1
) (
    input  logic [ Prec-1:0] multiplicand_i,
    input  logic [ Prec-1:0] multiplier_i,
    output logic [TreeW-1:0] sum_o,
    output logic [TreeW-1:0] carry_o
);

  logic [ TreeW-1:0] booth_rows [Digits];
  logic [2*Digits:0] multiplier;
  logic [Digits-1:0] booth_neg;

  assign multiplier = {(2 * Digits - Prec)'(0), multiplier_i, 1'b0};

  // The negate bit of a row is added in the two free low bits of the next row; the top digit
  // of an unsigned multiplier is never negative
  for (genvar i = 0; i < Digits; i++) begin : g_booth
    logic [2:0] triplet;
    logic one;
    logic two;
    logic [Prec:0] multiple;
    logic [Prec+1:0] signed_multiple;
    logic [TreeW-1:0] row;
    assign triplet = multiplier[2*i+2-:3];
    assign one = triplet[0] ^ triplet[1];
    assign two = (triplet == 3'b011) || (triplet == 3'b100);
    assign booth_neg[i] = triplet[2] & ~(triplet[1] & triplet[0]);
    assign multiple = one ? {1'b0, multiplicand_i} : (two ? {multiplicand_i, 1'b0} : '0);
    assign signed_multiple = booth_neg[i] ? ~{1'b0, multiple} : {1'b0, multiple};
    if (i == 0) begin : g_first
      assign row = TreeW'({~signed_multiple[Prec+1], signed_multiple[Prec:0]});
    end else begin : g_next
      assign row = (TreeW'({~signed_multiple[Prec+1], signed_multiple[Prec:0]}) << (2 * i)) |
                   (TreeW'(booth_neg[i-1]) << (2 * i - 2));
    end
    assign booth_rows[i] = row;
  end

  bv_fp_csa_tree #(
      .Width (TreeW),
      .InRows(Digits)
  ) u_tree (
      .rows_i (booth_rows),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

`ifndef SYNTHESIS
  // The top digit never subtracts, so no negate bit is lost
  always_comb begin
    assert (!booth_neg[Digits-1]);
  end
`endif

endmodule
