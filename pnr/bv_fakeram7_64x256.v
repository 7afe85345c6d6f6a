// Simulation model of the ASAP7 fakeram7_64x256 macro for the gate-level benches
module fakeram7_64x256 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [  5:0]   addr_in,
    input  [255:0]   wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:63];

  // Read data changes only on a read, as in the behavioural branch of bv_ram_1rw
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule
