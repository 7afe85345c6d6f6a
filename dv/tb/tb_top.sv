// Top-level testbench of Brayton-VPU: the unit, its clock and the class-based environment
module tb_top;
  import bv_pkg::*;
  import bv_tb_pkg::*;

`ifdef BV_REDUCED
  localparam bv_cfg_t Cfg = BvReducedCfg;
`else
  localparam bv_cfg_t Cfg = BvDefaultCfg;
`endif
  localparam int unsigned DataBytes = Cfg.AxiDataW / 8;

  bv_tb_if tif ();

  // rst_ni falls just after time 0 so the asynchronous reset acts before the first clock edge
  initial begin
    tif.clk   = 1'b0;
    tif.rst_n = 1'b1;
    #1 tif.rst_n = 1'b0;
  end
  always #5 tif.clk = ~tif.clk;

  // Unit under test
`ifdef BV_REDUCED
  bv_axi_r_req_t axi_req;
  bv_axi_r_rsp_t axi_rsp;

  // Narrow AXI bundle onto the testbench's default-width signals
  always_comb begin
    tif.axi_req = '0;
    tif.axi_req.aw = '{
        id: axi_req.aw.id,
        addr: axi_req.aw.addr,
        len: axi_req.aw.len,
        size: axi_req.aw.size,
        burst: axi_req.aw.burst,
        cache: axi_req.aw.cache,
        prot: axi_req.aw.prot
    };
    tif.axi_req.ar = '{
        id: axi_req.ar.id,
        addr: axi_req.ar.addr,
        len: axi_req.ar.len,
        size: axi_req.ar.size,
        burst: axi_req.ar.burst,
        cache: axi_req.ar.cache,
        prot: axi_req.ar.prot
    };
    tif.axi_req.aw_valid = axi_req.aw_valid;
    tif.axi_req.w.data = 256'(axi_req.w.data);
    tif.axi_req.w.strb = 32'(axi_req.w.strb);
    tif.axi_req.w.last = axi_req.w.last;
    tif.axi_req.w_valid = axi_req.w_valid;
    tif.axi_req.b_ready = axi_req.b_ready;
    tif.axi_req.ar_valid = axi_req.ar_valid;
    tif.axi_req.r_ready = axi_req.r_ready;
    axi_rsp.aw_ready = tif.axi_rsp.aw_ready;
    axi_rsp.w_ready = tif.axi_rsp.w_ready;
    axi_rsp.b = tif.axi_rsp.b;
    axi_rsp.b_valid = tif.axi_rsp.b_valid;
    axi_rsp.ar_ready = tif.axi_rsp.ar_ready;
    axi_rsp.r.id = tif.axi_rsp.r.id;
    axi_rsp.r.data = tif.axi_rsp.r.data[127:0];
    axi_rsp.r.resp = tif.axi_rsp.r.resp;
    axi_rsp.r.last = tif.axi_rsp.r.last;
    axi_rsp.r_valid = tif.axi_rsp.r_valid;
  end

  bv_vpu #(
      .Cfg(Cfg),
      .axi_req_t(bv_axi_r_req_t),
      .axi_rsp_t(bv_axi_r_rsp_t)
  ) dut (
      .clk_i(tif.clk),
      .rst_ni(tif.rst_n),
      .issue_valid_i(tif.issue_valid),
      .issue_ready_o(tif.issue_ready),
      .issue_req_i(tif.issue_req),
      .commit_valid_o(tif.commit_valid),
      .commit_ready_i(tif.commit_ready),
      .commit_rsp_o(tif.commit_rsp),
      .compl_valid_o(tif.compl_valid),
      .compl_rpt_o(tif.compl_rpt),
      .compl_pending_o(tif.compl_pending),
      .abort_req_i(tif.abort_req),
      .quiesced_o(tif.quiesced),
      .st_drained_cnt_i(tif.st_drained_cnt),
      .vld_done_cnt_o(tif.vld_done_cnt),
      .vst_done_cnt_o(tif.vst_done_cnt),
      .xlat_req_valid_o(tif.xlat_req_valid),
      .xlat_req_ready_i(tif.xlat_req_ready),
      .xlat_req_o(tif.xlat_req),
      .xlat_rsp_valid_i(tif.xlat_rsp_valid),
      .xlat_rsp_ready_o(tif.xlat_rsp_ready),
      .xlat_rsp_i(tif.xlat_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .bus_err_irq_o(tif.bus_err_irq)
  );
`else
  bv_vpu #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(tif.clk),
      .rst_ni(tif.rst_n),
      .issue_valid_i(tif.issue_valid),
      .issue_ready_o(tif.issue_ready),
      .issue_req_i(tif.issue_req),
      .commit_valid_o(tif.commit_valid),
      .commit_ready_i(tif.commit_ready),
      .commit_rsp_o(tif.commit_rsp),
      .compl_valid_o(tif.compl_valid),
      .compl_rpt_o(tif.compl_rpt),
      .compl_pending_o(tif.compl_pending),
      .abort_req_i(tif.abort_req),
      .quiesced_o(tif.quiesced),
      .st_drained_cnt_i(tif.st_drained_cnt),
      .vld_done_cnt_o(tif.vld_done_cnt),
      .vst_done_cnt_o(tif.vst_done_cnt),
      .xlat_req_valid_o(tif.xlat_req_valid),
      .xlat_req_ready_i(tif.xlat_req_ready),
      .xlat_req_o(tif.xlat_req),
      .xlat_rsp_valid_i(tif.xlat_rsp_valid),
      .xlat_rsp_ready_o(tif.xlat_rsp_ready),
      .xlat_rsp_i(tif.xlat_rsp),
      .axi_req_o(tif.axi_req),
      .axi_rsp_i(tif.axi_rsp),
      .bus_err_irq_o(tif.bus_err_irq)
  );
`endif

  // Cover points of the test plan
  bv_cov_points #(
      .Cfg(Cfg)
  ) u_cov_points (
      .tif(tif)
  );

  // Test selection and run
  initial begin
    bv_tb_test test;
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    test = bv_tb_tests::create(name, tif, Cfg.Vlen, DataBytes);
    test.run();
    test.finish();
  end

  // Issue requests from the core hold until taken
  property p_issue_stable;
    @(posedge tif.clk) disable iff (!tif.rst_n)
      tif.issue_valid && !tif.issue_ready && !tif.commit_valid |=> tif.issue_valid;
  endproperty
  a_issue_stable :
  assert property (p_issue_stable);

endmodule
