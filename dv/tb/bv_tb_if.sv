// Top-level signals of the unit as the testbench sees them, at the default AXI width
interface bv_tb_if
  import bv_pkg::*;
();
  logic                  clk;
  logic                  rst_n;
  logic                  issue_valid;
  logic                  issue_ready;
  bv_issue_req_t         issue_req;
  logic                  commit_valid;
  logic                  commit_ready;
  bv_commit_rsp_t        commit_rsp;
  logic                  compl_valid;
  bv_compl_rpt_t         compl_rpt;
  logic                  compl_pending;
  logic                  abort_req;
  logic                  quiesced;
  logic           [15:0] st_drained_cnt;
  logic           [15:0] vld_done_cnt;
  logic           [15:0] vst_done_cnt;
  logic                  xlat_req_valid;
  logic                  xlat_req_ready;
  bv_xlat_req_t          xlat_req;
  logic                  xlat_rsp_valid;
  logic                  xlat_rsp_ready;
  bv_xlat_rsp_t          xlat_rsp;
  bv_axi_req_t           axi_req;
  bv_axi_rsp_t           axi_rsp;
  logic                  bus_err_irq;
endinterface
