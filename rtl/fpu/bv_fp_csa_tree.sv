// Carry-save reduction of equal-width rows to two rows with 3:2 counters
module bv_fp_csa_tree #(
    parameter int unsigned Width  = 64,
    parameter int unsigned InRows = 8
) (
    input  logic [Width-1:0] rows_i [InRows],
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  function automatic int unsigned rows_after(int unsigned rows);
    return 2 * (rows / 3) + (rows % 3);
  endfunction

  function automatic int unsigned level_count(int unsigned rows);
    int unsigned levels;
    int unsigned left;
    levels = 0;
    left   = rows;
    while (left > 2) begin
      left   = rows_after(left);
      levels = levels + 1;
    end
    return levels;
  endfunction

  function automatic int unsigned rows_at(int unsigned rows, int unsigned level);
    int unsigned left;
    left = rows;
    for (int unsigned l = 0; l < level; l++) begin
      left = rows_after(left);
    end
    return left;
  endfunction

  localparam int unsigned Levels = level_count(InRows);

  // Split so that each row is scheduled on its own
  logic [Width-1:0] level_rows[Levels+1][InRows]  /*verilator split_var*/;

  for (genvar r = 0; r < InRows; r++) begin : g_in
    assign level_rows[0][r] = rows_i[r];
  end

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Rows = rows_at(InRows, l);
    localparam int unsigned Groups = Rows / 3;
    localparam int unsigned Next = rows_after(Rows);

    // 3:2 counters
    for (genvar g = 0; g < Groups; g++) begin : g_csa
      logic [Width-1:0] x;
      logic [Width-1:0] y;
      logic [Width-1:0] z;
      assign x = level_rows[l][3*g];
      assign y = level_rows[l][3*g+1];
      assign z = level_rows[l][3*g+2];
      assign level_rows[l+1][2*g] = x ^ y ^ z;
      assign level_rows[l+1][2*g+1] = {
        ((x[Width-2:0] & y[Width-2:0]) |
                                        (x[Width-2:0] & z[Width-2:0]) |
                                        (y[Width-2:0] & z[Width-2:0])),
        1'b0
      };
    end

    // Rows left over pass to the next level
    for (genvar r = 0; r < Rows % 3; r++) begin : g_pass
      assign level_rows[l+1][2*Groups+r] = level_rows[l][3*Groups+r];
    end

    for (genvar r = Next; r < InRows; r++) begin : g_unused
      assign level_rows[l+1][r] = '0;
    end
  end

  if (InRows == 1) begin : g_single
    assign sum_o   = level_rows[Levels][0];
    assign carry_o = '0;
  end else begin : g_pair
    assign sum_o   = level_rows[Levels][0];
    assign carry_o = level_rows[Levels][1];
  end

endmodule
