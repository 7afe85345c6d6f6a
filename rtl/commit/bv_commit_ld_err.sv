// Classification of AXI read errors on loads, for the commit unit.
// The LSU reports the errored element and holds its EG. A report on a tag that has not committed
// in that cycle is precise: the tag is held back from commit and later traps with the load access
// fault recorded here. A report on a committed tag is imprecise and goes to the syndrome, and the
// LSU writes the data as returned. The answer leaves a register in the cycle after the report.
module bv_commit_ld_err
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg          = BvDefaultCfg,
    parameter type     ld_err_t     = bv_ld_err_t,
    parameter type     ld_err_ans_t = bv_ld_err_ans_t,
    parameter type     buserr_t     = bv_mem_pkg::bv_buserr_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ld_err_t                      ld_err_i,
    input  logic        [Cfg.Window-1:0] valid_i,
    input  logic        [Cfg.Window-1:0] committed_i,
    input  logic        [tag_w(Cfg)-1:0] cand_i,
    output logic                         cand_hit_o,
    output logic        [Cfg.Window-1:0] set_o,
    output logic                         record_o,
    output logic        [tag_w(Cfg)-1:0] record_tag_o,
    output logic        [           9:0] record_elem_o,
    output logic        [          63:0] record_tval_o,
    output ld_err_ans_t                  ans_o,
    input  buserr_t                      buserr_i,
    output buserr_t                      syn_err_o
);

  localparam int unsigned TagW = tag_w(Cfg);

  typedef logic [TagW-1:0] tag_t;

  tag_t        tag;
  logic        precise;
  logic        record_q;
  ld_err_t     report_q;
  ld_err_ans_t ans_q;

  assign tag = tag_t'(ld_err_i.tag);
  assign precise = !committed_i[tag];
  assign cand_hit_o = ld_err_i.valid && (tag == cand_i);

  always_comb begin
    set_o = '0;
    set_o[tag] = ld_err_i.valid && precise && valid_i[tag];
  end

  // Answer and the report behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ans_q <= '0;
      record_q <= 1'b0;
      report_q <= '0;
    end else begin
      ans_q.valid <= ld_err_i.valid;
      ans_q.tag <= ld_err_i.tag;
      ans_q.precise <= precise;
      record_q <= ld_err_i.valid && precise && valid_i[tag];
      report_q <= ld_err_i;
    end
  end

  assign ans_o = ans_q;
  assign record_o = record_q;
  assign record_tag_o = tag_t'(report_q.tag);
  assign record_elem_o = report_q.elem;
  assign record_tval_o = report_q.tval;

  // A write error wins a tie with an imprecise load error, as only the first error is kept
  always_comb begin
    syn_err_o = buserr_i;
    if (!buserr_i.valid) begin
      syn_err_o.valid = report_q.valid && !ans_q.precise;
      syn_err_o.write = 1'b0;
      syn_err_o.resp  = report_q.resp;
      syn_err_o.addr  = report_q.addr;
    end
  end

`ifndef SYNTHESIS
  a_answer_each_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_o.valid == $past(
      ld_err_i.valid
  ) && (!ans_o.valid || ans_o.tag == $past(
      ld_err_i.tag
  )));
  a_record_precise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_o |-> ans_o.valid && ans_o.precise);
`endif

endmodule
