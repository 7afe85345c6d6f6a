// One-port RAM wrapper, read data one cycle after the request.
// With BV_ASAP7_MACROS defined, a 64 x 256 instance maps to fakeram7_64x256; a smaller depth
// uses the lower words of the macro.
module bv_ram_1rw #(
  parameter int unsigned Words = 32,
  parameter int unsigned Width = 256
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(Words)-1:0] addr_i,
  input  logic [Width-1:0]         wdata_i,
  output logic [Width-1:0]         rdata_o
);

`ifdef BV_ASAP7_MACROS
  logic [5:0] macro_addr;

  assign macro_addr = 6'(addr_i);

  if (Width == 256 && Words <= 64) begin : g_macro
    fakeram7_64x256 u_macro (
      .clk     (clk_i),
      .ce_in   (req_i),
      .we_in   (we_i),
      .addr_in (macro_addr),
      .wd_in   (wdata_i),
      .rd_out  (rdata_o)
    );
  end else begin : g_bad_size
    $error("bv_ram_1rw: no ASAP7 macro for this size");
  end
`else
  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

`ifndef SYNTHESIS
  a_addr_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i |-> 32'(addr_i) < Words);
`endif

endmodule
