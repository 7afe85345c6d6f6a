// Round-robin arbiter over N requesters
module bv_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic [N-1:0] req_i,
  input  logic         advance_i,
  output logic [N-1:0] gnt_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic [IdxW-1:0] next_q;

  // First requester at or after the priority index
  always_comb begin
    gnt_o = '0;
    for (int k = N - 1; k >= 0; k--) begin
      logic [IdxW:0] idx;
      idx = {1'b0, next_q} + (IdxW + 1)'(k);
      if (idx >= (IdxW + 1)'(N)) begin
        idx = idx - (IdxW + 1)'(N);
      end
      if (req_i[idx[IdxW-1:0]]) begin
        gnt_o = '0;
        gnt_o[idx[IdxW-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (advance_i && (gnt_o != '0)) begin
      for (int i = 0; i < N; i++) begin
        if (gnt_o[i]) begin
          next_q <= (i == N - 1) ? '0 : IdxW'(i + 1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_gnt_req: assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_any: assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0));
`endif

endmodule
