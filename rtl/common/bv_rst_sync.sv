// Reset synchronizer: asynchronous assertion, deassertion after two clock edges
module bv_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // rst_ni gates the output too, because a reset already low at time zero has no falling edge,
  // and in simulation the stages would keep their initial values until the first clock edge. In
  // silicon the gate adds no timed path, since sync_q[1] is still low whenever rst_ni rises.
  assign rst_no = sync_q[1] && rst_ni;

`ifndef SYNTHESIS
  a_release_after_two_edges :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2));
`endif

endmodule
