// Write-data buffer in flops, with data and strobes in separate arrays
module bv_wbuf #(
    parameter int unsigned DataW = 256,
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               push_i,
    input logic [  DataW-1:0] push_data_i,
    input logic [DataW/8-1:0] push_strb_i,
    input logic               push_last_i,

    output logic               pop_valid_o,
    input  logic               pop_i,
    output logic [  DataW-1:0] pop_data_o,
    output logic [DataW/8-1:0] pop_strb_o,
    output logic               pop_last_o,

    output logic room2_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);

  logic [Depth-1:0][  DataW-1:0] data_q;
  logic [Depth-1:0][DataW/8-1:0] strb_q;
  logic [Depth-1:0]              last_q;
  logic [ PtrW-1:0]              rd_q;
  logic [ PtrW-1:0]              wr_q;
  logic [ CntW-1:0]              cnt_q;

  assign pop_valid_o = (cnt_q != '0);
  assign pop_data_o  = data_q[rd_q];
  assign pop_strb_o  = strb_q[rd_q];
  assign pop_last_o  = last_q[rd_q];
  assign room2_o     = (cnt_q <= CntW'(Depth - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q  <= '0;
      wr_q  <= '0;
      cnt_q <= '0;
    end else begin
      if (push_i) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= rd_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        cnt_q <= cnt_q + 1'b1;
      end else if (!push_i && pop_i) begin
        cnt_q <= cnt_q - 1'b1;
      end
    end
  end

  // Data array
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[wr_q] <= push_data_i;
    end
  end

  // Strobe array
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      strb_q[wr_q] <= push_strb_i;
      last_q[wr_q] <= push_last_i;
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (DataW * Depth <= 4096);
    assert (Depth == (1 << PtrW));
  end
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (cnt_q != CntW'(Depth)) || pop_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
