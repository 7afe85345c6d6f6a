// Reduced build for proofs and the smoke test: VLEN 128, two lanes, 128-bit AXI
module bv_vpu_reduced
  import bv_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             issue_valid_i,
  output logic             issue_ready_o,
  input  bv_issue_req_t    issue_req_i,
  output logic             commit_valid_o,
  input  logic             commit_ready_i,
  output bv_commit_rsp_t   commit_rsp_o,
  output logic             compl_valid_o,
  output bv_compl_rpt_t    compl_rpt_o,
  output logic             compl_pending_o,
  input  logic             abort_req_i,
  output logic             quiesced_o,
  input  logic [BvReducedCfg.CntW-1:0] st_drained_cnt_i,
  output logic [BvReducedCfg.CntW-1:0] vld_done_cnt_o,
  output logic [BvReducedCfg.CntW-1:0] vst_done_cnt_o,
  output logic             xlat_req_valid_o,
  input  logic             xlat_req_ready_i,
  output bv_xlat_req_t     xlat_req_o,
  input  logic             xlat_rsp_valid_i,
  output logic             xlat_rsp_ready_o,
  input  bv_xlat_rsp_t     xlat_rsp_i,
  output bv_axi_r_req_t    axi_req_o,
  input  bv_axi_r_rsp_t    axi_rsp_i,
  output logic             bus_err_irq_o
);

  bv_vpu #(
    .Cfg      (BvReducedCfg),
    .axi_req_t(bv_axi_r_req_t),
    .axi_rsp_t(bv_axi_r_rsp_t)
  ) u_vpu (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .issue_valid_i   (issue_valid_i),
    .issue_ready_o   (issue_ready_o),
    .issue_req_i     (issue_req_i),
    .commit_valid_o  (commit_valid_o),
    .commit_ready_i  (commit_ready_i),
    .commit_rsp_o    (commit_rsp_o),
    .compl_valid_o   (compl_valid_o),
    .compl_rpt_o     (compl_rpt_o),
    .compl_pending_o (compl_pending_o),
    .abort_req_i     (abort_req_i),
    .quiesced_o      (quiesced_o),
    .st_drained_cnt_i(st_drained_cnt_i),
    .vld_done_cnt_o  (vld_done_cnt_o),
    .vst_done_cnt_o  (vst_done_cnt_o),
    .xlat_req_valid_o(xlat_req_valid_o),
    .xlat_req_ready_i(xlat_req_ready_i),
    .xlat_req_o      (xlat_req_o),
    .xlat_rsp_valid_i(xlat_rsp_valid_i),
    .xlat_rsp_ready_o(xlat_rsp_ready_o),
    .xlat_rsp_i      (xlat_rsp_i),
    .axi_req_o       (axi_req_o),
    .axi_rsp_i       (axi_rsp_i),
    .bus_err_irq_o   (bus_err_irq_o)
  );

endmodule
