// One-read one-write RAM wrapper with byte enables and write-through.
// The read address is taken in one cycle and the data is returned in the next; a write to
// the same word in that next cycle is forwarded byte by byte, so a chained reader sees it.
module bv_ram_1r1w #(
  parameter int unsigned Words = 16,
  parameter int unsigned Width = 64
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     rd_en_i,
  input  logic [$clog2(Words)-1:0] rd_addr_i,
  output logic [Width-1:0]         rd_data_o,
  input  logic                     wr_en_i,
  input  logic [$clog2(Words)-1:0] wr_addr_i,
  input  logic [Width/8-1:0]       wr_be_i,
  input  logic [Width-1:0]         wr_data_i
);

  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned Bytes = Width / 8;

  logic [Width-1:0] mem_q[Words];
  logic [AddrW-1:0] rd_addr_q;
  logic [Width-1:0] stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_addr_q <= '0;
    end else begin
      if (rd_en_i) begin
        rd_addr_q <= rd_addr_i;
      end
    end
  end

  // Byte-enabled write
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      for (int b = 0; b < Bytes; b++) begin
        if (wr_be_i[b]) begin
          mem_q[wr_addr_i][b*8+:8] <= wr_data_i[b*8+:8];
        end
      end
    end
  end

  // Read with write-through
  assign stored = mem_q[rd_addr_q];
  always_comb begin
    rd_data_o = stored;
    for (int b = 0; b < Bytes; b++) begin
      if (wr_en_i && (wr_addr_i == rd_addr_q) && wr_be_i[b]) begin
        rd_data_o[b*8+:8] = wr_data_i[b*8+:8];
      end
    end
  end

`ifndef SYNTHESIS
  a_rd_addr_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i |-> 32'(rd_addr_i) < Words);
  a_wr_addr_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_en_i |-> 32'(wr_addr_i) < Words);
  a_read_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i |-> !$isunknown(rd_addr_i));
`endif

endmodule
