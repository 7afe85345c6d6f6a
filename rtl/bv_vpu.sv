// Brayton-VPU top level.
// Instructions enter bv_issue, are decoded and dispatched in order with a tag from bv_commit,
// and execute in six units that chain on element groups under bv_scoreboard. bv_commit answers
// the core in order and owns traps, flush and abort; bv_lsu and bv_mem_if reach memory.
module bv_vpu
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_mem_pkg::*;
#(
    parameter bv_cfg_t Cfg          = BvDefaultCfg,
    parameter type     issue_req_t  = bv_issue_req_t,
    parameter type     commit_rsp_t = bv_commit_rsp_t,
    parameter type     compl_rpt_t  = bv_compl_rpt_t,
    parameter type     xlat_req_t   = bv_xlat_req_t,
    parameter type     xlat_rsp_t   = bv_xlat_rsp_t,
    parameter type     axi_req_t    = bv_axi_req_t,
    parameter type     axi_rsp_t    = bv_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input  logic       issue_valid_i,
    output logic       issue_ready_o,
    input  issue_req_t issue_req_i,

    // Commit response
    output logic        commit_valid_o,
    input  logic        commit_ready_i,
    output commit_rsp_t commit_rsp_o,

    // Completion report
    output logic       compl_valid_o,
    output compl_rpt_t compl_rpt_o,
    output logic       compl_pending_o,

    // Abort
    input  logic abort_req_i,
    output logic quiesced_o,

    // Ordering sideband
    input  logic [Cfg.CntW-1:0] st_drained_cnt_i,
    output logic [Cfg.CntW-1:0] vld_done_cnt_o,
    output logic [Cfg.CntW-1:0] vst_done_cnt_o,

    // Translation
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    output logic      xlat_rsp_ready_o,
    input  xlat_rsp_t xlat_rsp_i,

    // AXI4 manager
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Bus error
    output logic bus_err_irq_o
);

  localparam int unsigned Dlen = dlen(Cfg);
  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned BankAddrW = $clog2(num_egs(Cfg) / NumBanks);
  localparam int unsigned TagW = tag_w(Cfg);

  // The shared structs carry tags and counters at the default widths
  if (TagW > UopTagW) begin : g_bad_tag_w
    $error("bv_vpu: tag_w(Cfg) exceeds UopTagW");
  end
  if (Cfg.CntW > UopCntW) begin : g_bad_cnt_w
    $error("bv_vpu: Cfg.CntW exceeds UopCntW");
  end

  logic                                                     rst_n;

  // Dispatch
  logic                                                     disp_valid;
  bv_uop_t                                                  disp_uop;
  logic           [NumUnits-1:0]                            unit_ready;
  logic           [NumUnits-1:0]                            unit_uop_valid;
  bv_iss2cm_t                                               iss2cm;
  bv_cm2iss_t                                               cm2iss;

  // Commit control
  logic           [  Window-1:0]                            kill;
  logic           [  Window-1:0]                            wr_perm;
  logic           [    TagW-1:0]                            head_tag;
  logic                                                     abort;
  logic           [    TagW-1:0]                            abort_tag;
  logic           [NumUnits-1:0]                            unit_idle;
  bv_done_t       [NumUnits-1:0]                            done;
  logic                                                     lsu_safe_valid;
  logic           [    TagW-1:0]                            lsu_safe_tag;
  logic                                                     lsu_land_valid;
  logic           [    TagW-1:0]                            lsu_land_tag;
  bv_buserr_t                                               buserr;
  bv_ld_err_t                                               ld_err;
  // The LSU does not take the answer yet
  // verilator lint_off UNUSEDSIGNAL
  bv_ld_err_ans_t                                           ld_err_ans;
  // verilator lint_on UNUSEDSIGNAL

  // Scoreboard
  bv_sb_query_t   [NumUnits-1:0]                            sb_query;
  logic           [NumUnits-1:0]                            sb_ok;
  bv_sb_query_t   [NumUnits-1:0]                            sb_wr_query;
  // Only the cross-lane units read their write answers
  // verilator lint_off UNUSEDSIGNAL
  logic           [NumUnits-1:0]                            sb_wr_ok;
  // verilator lint_on UNUSEDSIGNAL
  // Registered answers, taken by each unit once it reads under them
  // verilator lint_off UNUSEDSIGNAL
  bv_sb_ans_t     [NumUnits-1:0]                            sb_ans;
  logic           [NumUnits-1:0]                            sb_wr_ans;
  // verilator lint_on UNUSEDSIGNAL
  bv_sb_rd_prog_t [NumUnits-1:0]                            sb_rd_prog;
  bv_sb_fin_t     [NumUnits-1:0]                            sb_fin;

  // Register file ports of every unit
  bv_vrf_rd_req_t [NumUnits-1:0][NumOperands-1:0]           vrf_rd_req;
  logic           [NumUnits-1:0][NumOperands-1:0]           vrf_rd_gnt;
  logic           [NumUnits-1:0][NumOperands-1:0][Dlen-1:0] vrf_rd_data;
  // Registered read protocol, taken by no unit yet
  // verilator lint_off UNUSEDSIGNAL
  logic           [NumUnits-1:0][NumOperands-1:0]           vrf_rd_room;
  logic           [NumUnits-1:0][NumOperands-1:0]           vrf_rd_gnt_q;
  logic           [NumUnits-1:0][NumOperands-1:0]           vrf_rd_wt_vld;
  logic           [NumUnits-1:0][NumOperands-1:0][Dlen-1:0] vrf_rd_wt_data;
  // verilator lint_on UNUSEDSIGNAL
  bv_vrf_wr_ann_t [NumUnits-1:0]                            vrf_wr_req;
  // Only the units that request their write slots ahead read these grants
  // verilator lint_off UNUSEDSIGNAL
  logic           [NumUnits-1:0]                            vrf_wr_req_gnt;
  // verilator lint_on UNUSEDSIGNAL
  bv_vrf_wr_ann_t [NumUnits-1:0]                            vrf_wr_ann;
  logic           [NumUnits-1:0]                            vrf_wr_gnt;
  bv_vrf_wr_ann_t [NumUnits-1:0]                            vrf_wr_early;
  logic           [NumUnits-1:0][       Dlen-1:0]           vrf_wr_data;
  logic           [NumUnits-1:0][     Dlen/8-1:0]           vrf_wr_be;
  bv_vrf_wr_ann_t [NumUnits-1:0]                            vrf_wr_fix;
  logic           [NumUnits-1:0]                            vrf_wr_fix_full;
  logic           [NumUnits-1:0]                            vrf_resv_valid;
  logic           [NumUnits-1:0][            6:0]           vrf_resv_eg;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [NumUnits-1:0]                            vrf_resv_gnt;  // ALU, MDU and FPU only
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [Cfg.Vlen-1:0]                            v0;

  // Register file banks, one address for all lanes
  logic           [NumBanks-1:0]                            bank_rd_en;
  logic           [NumBanks-1:0][  BankAddrW-1:0]           bank_rd_addr;
  logic           [   Lanes-1:0][   NumBanks-1:0][    63:0] bank_rd_data;
  logic           [NumBanks-1:0]                            bank_wr_en;
  logic           [NumBanks-1:0][  BankAddrW-1:0]           bank_wr_addr;
  logic           [   Lanes-1:0][   NumBanks-1:0][     7:0] bank_wr_be;
  logic           [   Lanes-1:0][   NumBanks-1:0][    63:0] bank_wr_data;

  // Lane datapath control, the same for every lane
  bv_lane_ctl_t                                             alu_ctl;
  bv_lane_ctl_t                                             alu_ctl_next;
  bv_lane_opnd_t  [   Lanes-1:0]                            alu_opnd;
  bv_lane_res_t   [   Lanes-1:0]                            alu_res;
  bv_lane_ctl_t                                             mul_ctl;
  bv_lane_opnd_t  [   Lanes-1:0]                            mul_opnd;
  bv_lane_res_t   [   Lanes-1:0]                            mul_res;
  bv_lane_ctl_t                                             div_ctl;
  bv_lane_opnd_t  [   Lanes-1:0]                            div_opnd;
  logic                                                     div_kill;
  logic           [   Lanes-1:0]                            div_ready;
  bv_lane_res_t   [   Lanes-1:0]                            div_res;
  bv_lane_ctl_t                                             fma_ctl;
  bv_lane_opnd_t  [   Lanes-1:0]                            fma_opnd;
  bv_lane_res_t   [   Lanes-1:0]                            fma_res;
  bv_lane_ctl_t                                             fdiv_ctl;
  bv_lane_opnd_t  [   Lanes-1:0]                            fdiv_opnd;
  logic                                                     fdiv_kill;
  logic           [   Lanes-1:0]                            fdiv_ready;
  bv_lane_res_t   [   Lanes-1:0]                            fdiv_res;

  bv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit_valid
    assign unit_uop_valid[u] = disp_valid && (disp_uop.unit == bv_unit_e'(u));
  end

  // Issue and decode
  bv_issue #(
      .Cfg        (Cfg),
      .issue_req_t(issue_req_t)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .issue_valid_i(issue_valid_i),
      .issue_ready_o(issue_ready_o),
      .issue_req_i  (issue_req_i),
      .abort_i      (abort_req_i),
      .disp_valid_o (disp_valid),
      .disp_uop_o   (disp_uop),
      .unit_ready_i (unit_ready),
      .iss2cm_o     (iss2cm),
      .cm2iss_i     (cm2iss)
  );

  // Commit and trap
  bv_commit #(
      .Cfg         (Cfg),
      .commit_rsp_t(commit_rsp_t),
      .compl_rpt_t (compl_rpt_t)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .disp_valid_i    (disp_valid),
      .disp_uop_i      (disp_uop),
      .iss2cm_i        (iss2cm),
      .cm2iss_o        (cm2iss),
      .done_i          (done),
      .lsu_safe_valid_i(lsu_safe_valid),
      .lsu_safe_tag_i  (lsu_safe_tag),
      .lsu_land_valid_i(lsu_land_valid),
      .lsu_land_tag_i  (lsu_land_tag),
      .unit_idle_i     (unit_idle),
      .buserr_i        (buserr),
      .ld_err_i        (ld_err),
      .ld_err_ans_o    (ld_err_ans),
      .kill_o          (kill),
      .wr_perm_o       (wr_perm),
      .head_tag_o      (head_tag),
      .abort_o         (abort),
      .abort_tag_o     (abort_tag),
      .commit_valid_o  (commit_valid_o),
      .commit_ready_i  (commit_ready_i),
      .commit_rsp_o    (commit_rsp_o),
      .compl_valid_o   (compl_valid_o),
      .compl_rpt_o     (compl_rpt_o),
      .compl_pending_o (compl_pending_o),
      .abort_req_i     (abort_req_i),
      .quiesced_o      (quiesced_o),
      .bus_err_irq_o   (bus_err_irq_o)
  );


  // Scoreboard and chaining; only the cross-lane units write under a query of their own
  assign sb_wr_query[UnitAlu] = '0;
  assign sb_wr_query[UnitMdu] = '0;
  assign sb_wr_query[UnitFpu] = '0;
  assign sb_wr_query[UnitLsu] = '0;

  bv_scoreboard #(
      .Cfg(Cfg)
  ) u_scoreboard (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_uop_i  (disp_uop),
      .kill_i      (kill),
      .wr_perm_i   (wr_perm),
      .head_tag_i  (head_tag),
      .query_i     (sb_query),
      .ok_o        (sb_ok),
      .ans_o       (sb_ans),
      .wr_query_i  (sb_wr_query),
      .wr_ok_o     (sb_wr_ok),
      .wr_ans_o    (sb_wr_ans),
      .rd_prog_i   (sb_rd_prog),
      .wr_early_i  (vrf_wr_early),
      .fix_ann_i   (vrf_wr_fix),
      .fix_full_i  (vrf_wr_fix_full),
      .fin_i       (sb_fin)
  );

  // Units whose reads follow the registered answer and the registered read grant
  localparam logic [NumUnits-1:0] RegRead = '0;

  // Register file, lanes and the pipelined units are wired in bv_vrf and the unit tops below
  bv_vrf #(
      .Cfg    (Cfg),
      .RegRead(RegRead)
  ) u_vrf (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .head_tag_i    (head_tag),
      .kill_i        (kill),
      .rd_req_i      (vrf_rd_req),
      .rd_gnt_o      (vrf_rd_gnt),
      .rd_room_o     (vrf_rd_room),
      .rd_gnt_q_o    (vrf_rd_gnt_q),
      .rd_data_o     (vrf_rd_data),
      .rd_wt_vld_o   (vrf_rd_wt_vld),
      .rd_wt_data_o  (vrf_rd_wt_data),
      .wr_req_i      (vrf_wr_req),
      .wr_req_gnt_o  (vrf_wr_req_gnt),
      .wr_ann_i      (vrf_wr_ann),
      .wr_gnt_o      (vrf_wr_gnt),
      .wr_early_o    (vrf_wr_early),
      .wr_fix_i      (vrf_wr_fix),
      .wr_fix_full_i (vrf_wr_fix_full),
      .wr_data_i     (vrf_wr_data),
      .wr_be_i       (vrf_wr_be),
      .resv_valid_i  (vrf_resv_valid),
      .resv_eg_i     (vrf_resv_eg),
      .resv_gnt_o    (vrf_resv_gnt),
      .v0_o          (v0),
      .bank_rd_en_o  (bank_rd_en),
      .bank_rd_addr_o(bank_rd_addr),
      .bank_rd_data_i(bank_rd_data),
      .bank_wr_en_o  (bank_wr_en),
      .bank_wr_addr_o(bank_wr_addr),
      .bank_wr_be_o  (bank_wr_be),
      .bank_wr_data_o(bank_wr_data)
  );

  // Mask unit
  bv_mask #(
      .Cfg(Cfg)
  ) u_mask (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .uop_valid_i     (unit_uop_valid[UnitMask]),
      .uop_ready_o     (unit_ready[UnitMask]),
      .uop_i           (disp_uop),
      .kill_i          (kill),
      .head_tag_i      (head_tag),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query[UnitMask]),
      .sb_ok_i         (sb_ok[UnitMask]),
      .sb_wr_query_o   (sb_wr_query[UnitMask]),
      .sb_wr_ok_i      (sb_wr_ok[UnitMask]),
      .sb_rd_prog_o    (sb_rd_prog[UnitMask]),
      .sb_fin_o        (sb_fin[UnitMask]),
      .vrf_rd_req_o    (vrf_rd_req[UnitMask]),
      .vrf_rd_gnt_i    (vrf_rd_gnt[UnitMask]),
      .vrf_rd_data_i   (vrf_rd_data[UnitMask]),
      .vrf_wr_req_o    (vrf_wr_req[UnitMask]),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt[UnitMask]),
      .vrf_wr_ann_o    (vrf_wr_ann[UnitMask]),
      .vrf_wr_gnt_i    (vrf_wr_gnt[UnitMask]),
      .vrf_wr_data_o   (vrf_wr_data[UnitMask]),
      .vrf_wr_be_o     (vrf_wr_be[UnitMask]),
      .v0_i            (v0),
      .done_o          (done[UnitMask]),
      .idle_o          (unit_idle[UnitMask])
  );

  // Permute and reduction unit
  bv_perm #(
      .Cfg(Cfg)
  ) u_perm (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .uop_valid_i     (unit_uop_valid[UnitPerm]),
      .uop_ready_o     (unit_ready[UnitPerm]),
      .uop_i           (disp_uop),
      .kill_i          (kill),
      .head_tag_i      (head_tag),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query[UnitPerm]),
      .sb_ok_i         (sb_ok[UnitPerm]),
      .sb_wr_query_o   (sb_wr_query[UnitPerm]),
      .sb_wr_ok_i      (sb_wr_ok[UnitPerm]),
      .sb_rd_prog_o    (sb_rd_prog[UnitPerm]),
      .sb_fin_o        (sb_fin[UnitPerm]),
      .vrf_rd_req_o    (vrf_rd_req[UnitPerm]),
      .vrf_rd_gnt_i    (vrf_rd_gnt[UnitPerm]),
      .vrf_rd_data_i   (vrf_rd_data[UnitPerm]),
      .vrf_wr_req_o    (vrf_wr_req[UnitPerm]),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt[UnitPerm]),
      .vrf_wr_ann_o    (vrf_wr_ann[UnitPerm]),
      .vrf_wr_gnt_i    (vrf_wr_gnt[UnitPerm]),
      .vrf_wr_data_o   (vrf_wr_data[UnitPerm]),
      .vrf_wr_be_o     (vrf_wr_be[UnitPerm]),
      .v0_i            (v0),
      .done_o          (done[UnitPerm]),
      .idle_o          (unit_idle[UnitPerm])
  );

  // Load-store unit and memory interface
  bv_lsu2mem_t lsu2mem;
  bv_mem2lsu_t mem2lsu;

  bv_lsu #(
      .Cfg       (Cfg),
      .xlat_req_t(xlat_req_t),
      .xlat_rsp_t(xlat_rsp_t)
  ) u_lsu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .uop_valid_i     (unit_uop_valid[UnitLsu]),
      .uop_ready_o     (unit_ready[UnitLsu]),
      .uop_i           (disp_uop),
      .kill_i          (kill),
      .wr_perm_i       (wr_perm),
      .head_tag_i      (head_tag),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query[UnitLsu]),
      .sb_ok_i         (sb_ok[UnitLsu]),
      .sb_rd_prog_o    (sb_rd_prog[UnitLsu]),
      .sb_fin_o        (sb_fin[UnitLsu]),
      .vrf_rd_req_o    (vrf_rd_req[UnitLsu]),
      .vrf_rd_gnt_i    (vrf_rd_gnt[UnitLsu]),
      .vrf_rd_data_i   (vrf_rd_data[UnitLsu]),
      .vrf_wr_req_o    (vrf_wr_req[UnitLsu]),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt[UnitLsu]),
      .vrf_wr_ann_o    (vrf_wr_ann[UnitLsu]),
      .vrf_wr_data_o   (vrf_wr_data[UnitLsu]),
      .vrf_wr_be_o     (vrf_wr_be[UnitLsu]),
      .v0_i            (v0),
      .done_o          (done[UnitLsu]),
      .idle_o          (unit_idle[UnitLsu]),
      .safe_valid_o    (lsu_safe_valid),
      .safe_tag_o      (lsu_safe_tag),
      .land_valid_o    (lsu_land_valid),
      .land_tag_o      (lsu_land_tag),
      .ld_err_o        (ld_err),
      .ld_err_ans_i    (ld_err_ans),
      .st_drained_cnt_i(st_drained_cnt_i),
      .vld_done_cnt_o  (vld_done_cnt_o),
      .vst_done_cnt_o  (vst_done_cnt_o),
      .xlat_req_valid_o(xlat_req_valid_o),
      .xlat_req_ready_i(xlat_req_ready_i),
      .xlat_req_o      (xlat_req_o),
      .xlat_rsp_valid_i(xlat_rsp_valid_i),
      .xlat_rsp_ready_o(xlat_rsp_ready_o),
      .xlat_rsp_i      (xlat_rsp_i),
      .lsu2mem_o       (lsu2mem),
      .mem2lsu_i       (mem2lsu)
  );

  bv_mem_if #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mem_if (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .lsu2mem_i(lsu2mem),
      .mem2lsu_o(mem2lsu),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .buserr_o (buserr)
  );

  // Integer ALU, multiply/divide and FP sequencers; their lane datapaths sit in bv_lane
  // The mask, permute and load-store units neither reserve write slots nor announce fixed writes
  for (genvar u = int'(UnitMask); u < NumUnits; u++) begin : g_no_fix
    assign vrf_wr_fix[u]      = '0;
    assign vrf_wr_fix_full[u] = 1'b0;
    assign vrf_resv_valid[u]  = 1'b0;
    assign vrf_resv_eg[u]     = '0;
  end

  // FPU writes are not forwarded to chained reads
  assign vrf_wr_fix_full[UnitFpu] = 1'b0;

  bv_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .uop_valid_i     (unit_uop_valid[UnitAlu]),
      .uop_ready_o     (unit_ready[UnitAlu]),
      .uop_i           (disp_uop),
      .kill_i          (kill),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query[UnitAlu]),
      .sb_ok_i         (sb_ok[UnitAlu]),
      .sb_rd_prog_o    (sb_rd_prog[UnitAlu]),
      .sb_fin_o        (sb_fin[UnitAlu]),
      .vrf_rd_req_o    (vrf_rd_req[UnitAlu]),
      .vrf_rd_gnt_i    (vrf_rd_gnt[UnitAlu]),
      .vrf_rd_data_i   (vrf_rd_data[UnitAlu]),
      .vrf_wr_req_o    (vrf_wr_req[UnitAlu]),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt[UnitAlu]),
      .vrf_wr_ann_o    (vrf_wr_ann[UnitAlu]),
      .vrf_wr_fix_o    (vrf_wr_fix[UnitAlu]),
      .vrf_wr_full_o   (vrf_wr_fix_full[UnitAlu]),
      .vrf_wr_data_o   (vrf_wr_data[UnitAlu]),
      .vrf_wr_be_o     (vrf_wr_be[UnitAlu]),
      .resv_valid_o    (vrf_resv_valid[UnitAlu]),
      .resv_eg_o       (vrf_resv_eg[UnitAlu]),
      .resv_gnt_i      (vrf_resv_gnt[UnitAlu]),
      .v0_i            (v0),
      .lane_ctl_o      (alu_ctl),
      .lane_ctl_next_o (alu_ctl_next),
      .lane_opnd_o     (alu_opnd),
      .lane_res_i      (alu_res),
      .done_o          (done[UnitAlu]),
      .idle_o          (unit_idle[UnitAlu])
  );

  bv_mdu #(
      .Cfg(Cfg)
  ) u_mdu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .uop_valid_i     (unit_uop_valid[UnitMdu]),
      .uop_ready_o     (unit_ready[UnitMdu]),
      .uop_i           (disp_uop),
      .kill_i          (kill),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query[UnitMdu]),
      .sb_ok_i         (sb_ok[UnitMdu]),
      .sb_rd_prog_o    (sb_rd_prog[UnitMdu]),
      .sb_fin_o        (sb_fin[UnitMdu]),
      .vrf_rd_req_o    (vrf_rd_req[UnitMdu]),
      .vrf_rd_gnt_i    (vrf_rd_gnt[UnitMdu]),
      .vrf_rd_data_i   (vrf_rd_data[UnitMdu]),
      .vrf_wr_req_o    (vrf_wr_req[UnitMdu]),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt[UnitMdu]),
      .vrf_wr_ann_o    (vrf_wr_ann[UnitMdu]),
      .vrf_wr_fix_o    (vrf_wr_fix[UnitMdu]),
      .vrf_wr_full_o   (vrf_wr_fix_full[UnitMdu]),
      .vrf_wr_data_o   (vrf_wr_data[UnitMdu]),
      .vrf_wr_be_o     (vrf_wr_be[UnitMdu]),
      .resv_valid_o    (vrf_resv_valid[UnitMdu]),
      .resv_eg_o       (vrf_resv_eg[UnitMdu]),
      .resv_gnt_i      (vrf_resv_gnt[UnitMdu]),
      .v0_i            (v0),
      .mul_ctl_o       (mul_ctl),
      .mul_opnd_o      (mul_opnd),
      .mul_res_i       (mul_res),
      .div_ctl_o       (div_ctl),
      .div_opnd_o      (div_opnd),
      .div_kill_o      (div_kill),
      .div_ready_i     (div_ready),
      .div_res_i       (div_res),
      .done_o          (done[UnitMdu]),
      .idle_o          (unit_idle[UnitMdu])
  );

  bv_fpu #(
      .Cfg(Cfg)
  ) u_fpu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .uop_valid_i     (unit_uop_valid[UnitFpu]),
      .uop_ready_o     (unit_ready[UnitFpu]),
      .uop_i           (disp_uop),
      .kill_i          (kill),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query[UnitFpu]),
      .sb_ok_i         (sb_ok[UnitFpu]),
      .sb_rd_prog_o    (sb_rd_prog[UnitFpu]),
      .sb_fin_o        (sb_fin[UnitFpu]),
      .vrf_rd_req_o    (vrf_rd_req[UnitFpu]),
      .vrf_rd_gnt_i    (vrf_rd_gnt[UnitFpu]),
      .vrf_rd_data_i   (vrf_rd_data[UnitFpu]),
      .vrf_wr_req_o    (vrf_wr_req[UnitFpu]),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt[UnitFpu]),
      .vrf_wr_ann_o    (vrf_wr_ann[UnitFpu]),
      .vrf_wr_fix_o    (vrf_wr_fix[UnitFpu]),
      .vrf_wr_data_o   (vrf_wr_data[UnitFpu]),
      .vrf_wr_be_o     (vrf_wr_be[UnitFpu]),
      .resv_valid_o    (vrf_resv_valid[UnitFpu]),
      .resv_eg_o       (vrf_resv_eg[UnitFpu]),
      .resv_gnt_i      (vrf_resv_gnt[UnitFpu]),
      .v0_i            (v0),
      .fma_ctl_o       (fma_ctl),
      .fma_opnd_o      (fma_opnd),
      .fma_res_i       (fma_res),
      .fdiv_ctl_o      (fdiv_ctl),
      .fdiv_opnd_o     (fdiv_opnd),
      .fdiv_kill_o     (fdiv_kill),
      .fdiv_ready_i    (fdiv_ready),
      .fdiv_res_i      (fdiv_res),
      .done_o          (done[UnitFpu]),
      .idle_o          (unit_idle[UnitFpu])
  );

  // Lanes: register file slice and datapaths
  for (genvar j = 0; j < Lanes; j++) begin : g_lane
    bv_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .bank_rd_en_i  (bank_rd_en),
        .bank_rd_addr_i(bank_rd_addr),
        .bank_rd_data_o(bank_rd_data[j]),
        .bank_wr_en_i  (bank_wr_en),
        .bank_wr_addr_i(bank_wr_addr),
        .bank_wr_be_i  (bank_wr_be[j]),
        .bank_wr_data_i(bank_wr_data[j]),
        .alu_ctl_i     (alu_ctl),
        .alu_ctl_next_i(alu_ctl_next),
        .alu_opnd_i    (alu_opnd[j]),
        .alu_res_o     (alu_res[j]),
        .mul_ctl_i     (mul_ctl),
        .mul_opnd_i    (mul_opnd[j]),
        .mul_res_o     (mul_res[j]),
        .div_ctl_i     (div_ctl),
        .div_opnd_i    (div_opnd[j]),
        .div_kill_i    (div_kill),
        .div_ready_o   (div_ready[j]),
        .div_res_o     (div_res[j]),
        .fma_ctl_i     (fma_ctl),
        .fma_opnd_i    (fma_opnd[j]),
        .fma_res_o     (fma_res[j]),
        .fdiv_ctl_i    (fdiv_ctl),
        .fdiv_opnd_i   (fdiv_opnd[j]),
        .fdiv_kill_i   (fdiv_kill),
        .fdiv_ready_o  (fdiv_ready[j]),
        .fdiv_res_o    (fdiv_res[j])
    );
  end

  // Chaining invariant: no EG is read before its producer writes it
  bv_sb_check #(
      .Cfg    (Cfg),
      .RegRead(RegRead)
  ) u_sb_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_uop_i  (disp_uop),
      .kill_i      (kill),
      .head_tag_i  (head_tag),
      .rd_req_i    (vrf_rd_req),
      .rd_gnt_i    (vrf_rd_gnt),
      .rd_gnt_q_i  (vrf_rd_gnt_q),
      .wr_ann_i    (vrf_wr_ann),
      .wr_gnt_i    (vrf_wr_gnt),
      .wr_early_i  (vrf_wr_early),
      .fix_ann_i   (vrf_wr_fix),
      .fin_i       (sb_fin)
  );

`ifndef SYNTHESIS
  // Port handshakes that no unit checks. The input checks hold the core, the TLB and the AXI
  // subordinate to the port rules of the specification.
  logic issue_waits;
  logic issue_may_drop;

  // The core may drop an instruction only when it takes a trap or requests an abort
  assign issue_may_drop = abort_req_i ||
      (commit_valid_o && commit_ready_i && (commit_rsp_o.status != RspCommitted));
  assign issue_waits = issue_valid_i && !issue_ready_o && !issue_may_drop;

  a_issue_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    issue_waits |=> issue_may_drop || issue_valid_i && $stable(
      issue_req_i
  ));
  a_abort_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    abort_req_i && !quiesced_o |=> abort_req_i);
  a_xlat_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    xlat_rsp_valid_i && !xlat_rsp_ready_o |=> xlat_rsp_valid_i && $stable(
      xlat_rsp_i
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_rsp_i.r_valid && !axi_req_o.r_ready |=> axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  ));
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_rsp_i.b_valid && !axi_req_o.b_ready |=> axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  ));

  // Nothing is sent on AW, W or the translation port while quiesced_o is high
  a_quiet_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    quiesced_o |-> !axi_req_o.aw_valid && !axi_req_o.w_valid);
  a_quiet_no_xlat :
  assert property (@(posedge clk_i) disable iff (!rst_n) quiesced_o |-> !xlat_req_valid_o);

  // An AR offered before quiesced_o rises stays offered until taken, and no other AR follows it
  a_quiet_no_new_read :
  assert property (@(posedge clk_i) disable iff (!rst_n) quiesced_o && axi_req_o.ar_valid |-> $past(
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready
  ));

  // No valid or ready output while the unit is in reset, nor in its first cycle out of reset,
  // because the units gate their ports on a register set at the end of reset. The check in reset
  // starts at the second edge, because a reset low from time zero reaches the flops at the first.
  logic port_active;

  assign port_active = issue_ready_o || commit_valid_o || compl_valid_o || xlat_req_valid_o ||
      xlat_rsp_ready_o || axi_req_o.ar_valid || axi_req_o.aw_valid || axi_req_o.w_valid ||
      axi_req_o.r_ready || axi_req_o.b_ready;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n ##1 !rst_n |-> !port_active);
  a_quiet_after_reset :
  assert property (@(posedge clk_i) !$past(rst_n) && rst_n |-> !port_active);
`endif

endmodule
