// Leading-zero count as a balanced tree
module bv_fp_lzc #(
    parameter int unsigned Width  = 64,
    parameter int unsigned CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] value_i,
    output logic [CountW-1:0] count_o,
    output logic              zero_o
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned PadW = 1 << Levels;

  // Node k of level l covers 2^l bits; level 0 is the padded input, most significant node first
  // Split so that each node is scheduled on its own
  logic [PadW-1:0] node_zero[Levels+1]  /*verilator split_var*/;
  logic [Levels-1:0] node_count[Levels+1][PadW]  /*verilator split_var*/;
  logic [PadW-1:0] padded;

  assign padded = {value_i, {(PadW - Width) {1'b1}}};

  for (genvar k = 0; k < PadW; k++) begin : g_leaf
    assign node_zero[0][k]  = ~padded[PadW-1-k];
    assign node_count[0][k] = '0;
  end

  for (genvar l = 1; l <= Levels; l++) begin : g_level
    for (genvar k = 0; k < (PadW >> l); k++) begin : g_node
      logic hi_zero;
      logic lo_zero;
      assign hi_zero = node_zero[l-1][2*k];
      assign lo_zero = node_zero[l-1][2*k+1];
      assign node_zero[l][k] = hi_zero & lo_zero;
      if (l == 1) begin : g_first
        assign node_count[l][k] = Levels'(hi_zero);
      end else begin : g_upper
        logic [l-2:0] hi_count;
        logic [l-2:0] lo_count;
        assign hi_count = node_count[l-1][2*k][l-2:0];
        assign lo_count = node_count[l-1][2*k+1][l-2:0];
        assign node_count[l][k] = Levels'({hi_zero, hi_zero ? lo_count : hi_count});
      end
    end
    for (genvar k = (PadW >> l); k < PadW; k++) begin : g_unused
      assign node_zero[l][k]  = 1'b0;
      assign node_count[l][k] = '0;
    end
  end

  // All-zero input counts Width
  assign zero_o  = ~|value_i;
  assign count_o = zero_o ? CountW'(Width) : CountW'(node_count[Levels][0]);

endmodule
