// One 64-bit slice of the reduction adder: one binary64 or two binary32 additions, minima or
// maxima per cycle, each in its own three-stage core. The permute unit places one slice per
// 64-bit word of an element group.
module bv_fred_add (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  bv_fred_pkg::bv_fred_op_e        op_i,
    input  logic                            dbl_i,
    input  logic                     [ 2:0] frm_i,
    input  logic                     [63:0] a_i,
    input  logic                     [63:0] b_i,
    output logic                            valid_o,
    output logic                     [63:0] res_o,
    output logic                     [ 4:0] fflags_o
);

  import bv_fred_pkg::*;

  localparam int unsigned Singles = 2;
  localparam int unsigned SingleW = 32;

  logic               word_done;
  logic [       63:0] word_res;
  logic [        4:0] word_flags;
  logic [Singles-1:0] single_done;
  logic [SingleW-1:0] single_res  [Singles];
  logic [        4:0] single_flags[Singles];

  bv_fred_core #(
      .ExpW(11),
      .ManW(52)
  ) u_word (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i & dbl_i),
      .op_i    (op_i),
      .rm_i    (frm_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .valid_o (word_done),
      .res_o   (word_res),
      .fflags_o(word_flags)
  );

  for (genvar e = 0; e < Singles; e++) begin : g_single
    bv_fred_core #(
        .ExpW(8),
        .ManW(23)
    ) u_core (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_i & ~dbl_i),
        .op_i    (op_i),
        .rm_i    (frm_i),
        .a_i     (a_i[SingleW*e+:SingleW]),
        .b_i     (b_i[SingleW*e+:SingleW]),
        .valid_o (single_done[e]),
        .res_o   (single_res[e]),
        .fflags_o(single_flags[e])
    );
  end

  // The cores clear their flags when idle, so an OR merges them
  assign valid_o  = word_done | single_done[0];
  assign res_o    = word_done ? word_res : {single_res[1], single_res[0]};
  assign fflags_o = word_flags | single_flags[0] | single_flags[1];

`ifndef SYNTHESIS
  // One pair in every cycle, each result exactly FredLatency cycles later
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##FredLatency valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> ##FredLatency !valid_o);

  // The two binary32 cores run in step, never alongside the binary64 core
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_done[0] == single_done[1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(word_done && single_done[0]));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> (fflags_o == '0));
`endif

endmodule
