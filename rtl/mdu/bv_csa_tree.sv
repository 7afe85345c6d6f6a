// Carry-save reduction of partial-product rows to a sum and a carry row
//
// Each level groups the rows in threes through full adders (Wallace), so 34 rows take 8 levels.
// Carries into the columns named by kill_i are dropped: those columns start a new product
// field of the partitioned multiplier, and a field only needs its value modulo its own width.
module bv_csa_tree #(
    parameter int unsigned Rows  = 3,
    parameter int unsigned Width = 128
) (
    input  logic [Width-1:0] rows_i [Rows],
    input  logic [Width-1:0] kill_i,
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  localparam int unsigned Groups = Rows / 3;
  localparam int unsigned Spare = Rows % 3;
  localparam int unsigned NextRows = 2 * Groups + Spare;

  if (Rows == 1) begin : g_one
    logic unused_kill;
    assign sum_o = rows_i[0];
    assign carry_o = '0;
    assign unused_kill = ^kill_i;
  end else if (Rows == 2) begin : g_two
    logic unused_kill;
    assign sum_o = rows_i[0];
    assign carry_o = rows_i[1];
    assign unused_kill = ^kill_i;
  end else begin : g_level
    logic [Width-1:0] next_rows[NextRows];

    // Full adders
    for (genvar g = 0; g < Groups; g++) begin : g_group
      logic [Width-1:0] a;
      logic [Width-1:0] b;
      logic [Width-1:0] c;
      assign a = rows_i[3*g];
      assign b = rows_i[3*g+1];
      assign c = rows_i[3*g+2];
      assign next_rows[2*g] = a ^ b ^ c;
      assign next_rows[2*g+1] = (((a & b) | (a & c) | (b & c)) << 1) & ~kill_i;
    end

    // Rows left over pass to the next level
    for (genvar k = 0; k < Spare; k++) begin : g_spare
      assign next_rows[2*Groups+k] = rows_i[3*Groups+k];
    end

    bv_csa_tree #(
        .Rows (NextRows),
        .Width(Width)
    ) u_next (
        .rows_i (next_rows),
        .kill_i (kill_i),
        .sum_o  (sum_o),
        .carry_o(carry_o)
    );
  end

`ifndef SYNTHESIS
  // With no field boundary the two rows must still add up to the sum of all rows
  always_comb begin
    logic [Width-1:0] total;
    total = '0;
    for (int r = 0; r < Rows; r++) total = total + rows_i[r];
    if (kill_i == '0) begin
      a_sum_kept : assert final (sum_o + carry_o == total);
    end
  end
`endif

endmodule
