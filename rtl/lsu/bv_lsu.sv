// Load-store unit. Memory uops enter the pre-translation queue in order, and a translation
// pointer checks their masks and translates their pages ahead of execution. A ready pointer
// applies the ordering rules and reports unit-stride accesses safe. Two issue pointers hand
// ready loads to the read burst generator and ready stores to the store sequencer, each in
// order, and the writeback engine takes load beats back in order and reports from the head.
module bv_lsu #(
    parameter bv_pkg::bv_cfg_t Cfg          = bv_pkg::BvDefaultCfg,
    parameter type             uop_t        = bv_pkg::bv_uop_t,
    parameter type             done_t       = bv_pkg::bv_done_t,
    parameter type             xlat_req_t   = bv_pkg::bv_xlat_req_t,
    parameter type             xlat_rsp_t   = bv_pkg::bv_xlat_rsp_t,
    parameter type             ld_err_t     = bv_pkg::bv_ld_err_t,
    parameter type             ld_err_ans_t = bv_pkg::bv_ld_err_ans_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic uop_valid_i,
    output logic uop_ready_o,
    input  uop_t uop_i,

    // Commit control
    input logic [        Cfg.Window-1:0] kill_i,
    input logic [        Cfg.Window-1:0] wr_perm_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] head_tag_i,
    input logic                          abort_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] abort_tag_i,

    // Scoreboard
    output bv_pkg::bv_sb_query_t   sb_query_o,
    input  logic                   sb_ok_i,
    output bv_pkg::bv_sb_rd_prog_t sb_rd_prog_o,
    output bv_pkg::bv_sb_fin_t     sb_fin_o,

    // Register file, of which stores use only the vd read slot
    output bv_pkg::bv_vrf_rd_req_t [bv_pkg::NumOperands-1:0] vrf_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [bv_pkg::NumOperands-1:0] vrf_rd_gnt_i,
    input logic [bv_pkg::NumOperands-1:0][bv_pkg::dlen(Cfg)-1:0] vrf_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bv_pkg::bv_vrf_wr_ann_t vrf_wr_req_o,
    input logic vrf_wr_req_gnt_i,
    output bv_pkg::bv_vrf_wr_ann_t vrf_wr_ann_o,
    output logic [bv_pkg::dlen(Cfg)-1:0] vrf_wr_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] vrf_wr_be_o,
    input logic [Cfg.Vlen-1:0] v0_i,

    // Completion
    output done_t                          done_o,
    output logic                           idle_o,
    output logic                           safe_valid_o,
    output logic  [bv_pkg::tag_w(Cfg)-1:0] safe_tag_o,
    output logic                           land_valid_o,
    output logic  [bv_pkg::tag_w(Cfg)-1:0] land_tag_o,

    // Read errors of unit-stride loads, classified by commit
    output ld_err_t     ld_err_o,
    input  ld_err_ans_t ld_err_ans_i,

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

    // Memory interface. The response code of a beat is read from the error report instead.
    output bv_mem_pkg::bv_lsu2mem_t lsu2mem_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bv_mem_pkg::bv_mem2lsu_t mem2lsu_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bv_pkg::*;
  import bv_lsu_pkg::*;

  localparam int unsigned Depth = Cfg.PtqDepth;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned DataW = dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned TagW = tag_w(Cfg);

  typedef logic [IdxW-1:0] idx_t;

  // Entries are read field by field, so many of their bits have no reader here
  /* verilator lint_off UNUSEDSIGNAL */

  // Queue and its pointers
  bv_lsu_entry_t  [                Depth-1:0] entries;
  logic           [                Depth-1:0] entry_valid;
  idx_t                                       xl_idx;
  logic                                       xl_live;
  logic                                       xl_adv;
  logic                                       rewind;
  idx_t                                       rewind_idx;
  idx_t                                       sf_idx;
  bv_lsu_entry_t                              sf_e;
  logic                                       sf_ready;
  bv_lsu_limit_t                              sf_lim;
  idx_t                                       ld_idx;
  logic                                       ld_live;
  logic                                       ld_at_xl;
  logic                                       ld_adv;
  logic                                       ld_none;
  logic                                       ld_skip_abort;
  idx_t                                       st_idx_q;
  logic                                       st_live;
  logic                                       st_at_xl;
  logic                                       st_adv;
  logic                                       st_step;
  logic                                       st_none;
  logic                                       st_skip_abort;
  idx_t                                       wb_idx;
  logic                                       wb_live;
  idx_t                                       wb_next_idx;
  logic                                       wb_next_live;
  logic                                       wb_skip;

  // Mask check and translation
  logic                                       prep_q_req;
  logic           [                 TagW-1:0] prep_q_tag;
  logic                                       prep_we;
  logic                                       prep_act_a;
  logic                                       prep_act_b;
  logic           [                ElemW-1:0] prep_first_a;
  logic           [                ElemW-1:0] prep_first_b;
  logic                                       xreq_sent;
  logic                                       xreq_page;
  logic                                       xreq_ready;
  logic                                       xrsp_valid;
  idx_t                                       xrsp_idx;
  logic                                       xrsp_page;
  logic           [                 PpnW-1:0] xrsp_ppn;
  logic                                       xrsp_pf;
  logic                                       xrsp_af;
  logic                                       xlat_idle;

  // Read bursts
  logic                                       ar_valid;
  logic           [                     63:0] ar_addr;
  logic           [bv_mem_pkg::MemBurstW-1:0] ar_len;
  logic           [                 TagW-1:0] ar_tag;
  idx_t                                       ar_idx;
  logic                                       ar_req;
  logic           [                BeatW-1:0] ar_last;
  logic                                       ar_done;
  logic                                       ar_stopped;

  // Load writeback
  logic                                       wb_r_ready;
  logic                                       wb_q_req;
  logic           [                  EgW-1:0] wb_q_eg;
  logic                                       wb_q_masked;
  logic           [                 TagW-1:0] wb_q_tag;
  logic                                       wb_busy;
  idx_t                                       wb_eng_idx;
  logic                                       wb_fin;
  logic                                       wb_wrote;
  logic           [                ByteW-1:0] wb_written_end;
  logic                                       wb_err;
  logic           [                ElemW-1:0] wb_err_elem;
  logic           [                     63:0] wb_err_tval;
  logic           [           Cfg.Window-1:0] wr_pend_tags;
  logic                                       el_wr_room;
  logic           [ bv_mem_pkg::MemBeatW-1:0] ar_beat;

  // Stores
  logic                                       st_q_req;
  logic           [                  EgW-1:0] st_q_eg;
  logic                                       st_q_masked;
  logic           [                 TagW-1:0] st_q_tag;
  logic                                       st_q_start;
  logic           [                  EgW-1:0] st_q_first_eg;
  logic                                       st_q_first_masked;
  logic           [                 TagW-1:0] st_q_first_tag;
  logic                                       st_rd_valid;
  logic                                       st_rd_ok;
  logic                                       st_rd_no_ok;
  logic           [                  EgW-1:0] st_rd_eg;
  logic                                       st_rd_gnt;
  logic                                       st_rd_take;
  logic                                       st_aw_valid;
  logic           [                     63:0] st_aw_addr;
  logic           [bv_mem_pkg::MemBurstW-1:0] st_aw_len;
  logic                                       st_w_valid;
  logic           [                DataW-1:0] st_w_data;
  logic           [            BeatBytes-1:0] st_w_strb;
  logic                                       st_w_last;
  logic           [                 TagW-1:0] st_tag;
  done_t                                      st_rep;
  logic           [                   IdxW:0] st_open;
  logic           [                   IdxW:0] st_handed;
  logic                                       bq_hit;

  // Scoreboard question
  logic                                       wb_q_gnt;
  logic                                       st_q_gnt;
  logic                                       prep_ok;
  logic                                       el_gen_gnt;
  logic                                       el_data_ok;

  // Element path
  logic                                       el_ld_start;
  logic                                       el_st_start;
  logic                                       el_abort;
  logic                                       el_ready;
  logic                                       el_wb_go;
  logic                                       el_q_req;
  bv_sb_query_t                               el_query;
  bv_sb_query_t                               el_data_want;
  bv_sb_query_t                               el_gen_query;
  logic                                       el_data_gnt;
  logic                                       el_wr_q_req;
  logic           [                 TagW-1:0] el_wr_q_tag;
  logic           [                  EgW-1:0] el_wr_q_eg;
  logic                                       el_wr_q_masked;
  logic                                       el_wr_q_gnt;
  logic                                       el_rd_idx_valid;
  logic                                       el_rd_data_valid;
  logic           [                  EgW-1:0] el_rd_eg;
  logic           [                 TagW-1:0] el_rd_tag;
  bv_sb_rd_prog_t                             el_prog;
  logic                                       el_ann_valid;
  logic           [                  EgW-1:0] el_ann_eg;
  logic           [                DataW-1:0] el_wr_data;
  logic           [            BeatBytes-1:0] el_wr_be;
  logic                                       el_xreq_valid;
  logic           [                 VpnW-1:0] el_xreq_vpn;
  idx_t                                       el_xreq_idx;
  logic           [                 TagW-1:0] el_xreq_tag;
  logic                                       el_xreq_store;
  logic                                       el_xrsp_valid;
  bv_lsu_page_t                               el_xrsp;
  logic                                       el_ar_valid;
  logic           [                     63:0] el_ar_addr;
  logic                                       el_r_ready;
  logic                                       el_aw_valid;
  logic                                       el_aw_fire;
  logic           [                     63:0] el_aw_addr;
  logic                                       el_w_valid;
  logic           [                DataW-1:0] el_w_data;
  logic           [            BeatBytes-1:0] el_w_strb;
  logic                                       el_busy;
  idx_t                                       el_idx;
  logic                                       el_wb_busy;
  idx_t                                       el_wb_idx;
  logic           [                 TagW-1:0] el_wb_tag;
  idx_t                                       el_fin_idx;
  logic           [                 TagW-1:0] el_tag;
  logic                                       el_store;
  logic                                       el_drain;
  logic                                       el_seal;
  logic                                       el_seal_normal;
  logic                                       ptq_idle;
  logic                                       el_issued;
  logic                                       el_fin;
  logic                                       el_fin_granted;
  logic                                       el_fin_ungranted;
  bv_lsu_end_e                                el_result;
  logic           [                ElemW-1:0] el_vstart;
  logic           [                      5:0] el_cause;
  logic           [                     63:0] el_tval;

  /* verilator lint_on UNUSEDSIGNAL */

  // The intake and the translation port wait for a register set on the first edge after reset,
  // not for the reset itself, so the reset net reaches only asynchronous clear pins
  logic                                       reset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Queue and its pointers
  bv_lsu_ptq #(
      .Cfg   (Cfg),
      .uop_t (uop_t),
      .done_t(done_t)
  ) u_ptq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reset_done_i       (reset_done_q),
      .uop_valid_i        (uop_valid_i),
      .uop_ready_o        (uop_ready_o),
      .uop_i              (uop_i),
      .kill_i             (kill_i),
      .wr_perm_i          (wr_perm_i & ~wr_pend_tags),
      .abort_i            (abort_i),
      .abort_tag_i        (abort_tag_i),
      .entries_o          (entries),
      .valid_o            (entry_valid),
      .xl_idx_o           (xl_idx),
      .xl_live_o          (xl_live),
      .xl_adv_i           (xl_adv),
      .rewind_i           (rewind),
      .rewind_idx_i       (rewind_idx),
      .sf_idx_o           (sf_idx),
      .sf_ready_o         (sf_ready),
      .sf_lim_o           (sf_lim),
      .st_drained_cnt_i   (st_drained_cnt_i),
      .bq_hit_i           (bq_hit),
      .safe_valid_o       (safe_valid_o),
      .safe_tag_o         (safe_tag_o),
      .ld_idx_o           (ld_idx),
      .ld_live_o          (ld_live),
      .ld_at_xl_o         (ld_at_xl),
      .ld_adv_i           (ld_adv),
      .ld_none_i          (ld_none),
      .ld_skip_abort_i    (ld_skip_abort),
      .st_idx_o           (st_idx_q),
      .st_live_o          (st_live),
      .st_at_xl_o         (st_at_xl),
      .st_adv_i           (st_adv),
      .st_step_i          (st_step),
      .st_none_i          (st_none),
      .st_skip_abort_i    (st_skip_abort),
      .wb_idx_o           (wb_idx),
      .wb_live_o          (wb_live),
      .wb_next_idx_o      (wb_next_idx),
      .wb_next_live_o     (wb_next_live),
      .wb_skip_i          (wb_skip),
      .prep_we_i          (prep_we),
      .prep_act_a_i       (prep_act_a),
      .prep_act_b_i       (prep_act_b),
      .prep_first_a_i     (prep_first_a),
      .prep_first_b_i     (prep_first_b),
      .xreq_sent_i        (xreq_sent),
      .xreq_page_i        (xreq_page),
      .xrsp_valid_i       (xrsp_valid && !el_xrsp_valid),
      .xrsp_idx_i         (xrsp_idx),
      .xrsp_page_i        (xrsp_page),
      .xrsp_ppn_i         (xrsp_ppn),
      .xrsp_page_fault_i  (xrsp_pf),
      .xrsp_access_fault_i(xrsp_af),
      .ar_req_i           (ar_req),
      .ar_done_i          (ar_done),
      .ar_idx_i           (ar_idx),
      .ar_last_i          (ar_last),
      .ar_stopped_i       (ar_stopped),
      .land_i             (mem2lsu_i.land),
      .land_tag_i         (mem2lsu_i.land_tag),
      .land_valid_o       (land_valid_o),
      .land_tag_o         (land_tag_o),
      .wb_fin_i           (wb_fin),
      .wb_eng_idx_i       (wb_eng_idx),
      .wb_wrote_i         (wb_wrote),
      .wb_written_end_i   (wb_written_end),
      .wb_err_i           (wb_err),
      .wb_err_elem_i      (wb_err_elem),
      .wb_err_tval_i      (wb_err_tval),
      .st_rep_i           (st_rep),
      .st_open_i          (st_open),
      .st_handed_o        (st_handed),
      .el_issued_i        (el_issued),
      .el_fin_i           (el_fin),
      .el_fin_granted_i   (el_fin_granted),
      .el_fin_ungranted_i (el_fin_ungranted),
      .el_gnt_i           (el_data_gnt),
      .el_idx_i           (el_idx),
      .el_fin_idx_i       (el_fin_idx),
      .el_result_i        (el_result),
      .el_vstart_i        (el_vstart),
      .el_cause_i         (el_cause),
      .el_tval_i          (el_tval),
      .done_o             (done_o),
      .sb_fin_o           (sb_fin_o),
      .vld_done_cnt_o     (vld_done_cnt_o),
      .idle_o             (ptq_idle)
  );

  // A store that reported its end may still send its last pieces, and the memory interface may
  // still hold AWs and W beats handed to it. An offered translation request must be taken
  // first, as nothing may be sent once commit reports quiesced. With ARREADY low, the AR of a
  // flushed load can wait behind the one on the port, and we stay busy until it is offered.
  assign idle_o = ptq_idle && !el_drain && mem2lsu_i.w_idle && mem2lsu_i.ar_settled && xlat_idle;

  // Translation and the read bursts of unit-stride loads
  bv_lsu_access #(
      .Cfg       (Cfg),
      .xlat_req_t(xlat_req_t),
      .xlat_rsp_t(xlat_rsp_t)
  ) u_access (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reset_done_i       (reset_done_q),
      .entries_i          (entries),
      .kill_i             (kill_i),
      .abort_i            (abort_i),
      .abort_tag_i        (abort_tag_i),
      .v0_i               (v0_i),
      .xl_idx_i           (xl_idx),
      .xl_live_i          (xl_live),
      .xl_adv_o           (xl_adv),
      .prep_q_req_o       (prep_q_req),
      .prep_q_tag_o       (prep_q_tag),
      .prep_ok_i          (prep_ok),
      .prep_we_o          (prep_we),
      .prep_act_a_o       (prep_act_a),
      .prep_act_b_o       (prep_act_b),
      .prep_first_a_o     (prep_first_a),
      .prep_first_b_o     (prep_first_b),
      .xreq_sent_o        (xreq_sent),
      .xreq_page_o        (xreq_page),
      .el_xreq_valid_i    (el_xreq_valid),
      .el_xreq_vpn_i      (el_xreq_vpn),
      .el_idx_i           (el_idx),
      .el_xreq_idx_i      (el_xreq_idx),
      .el_tag_i           (el_xreq_tag),
      .el_store_i         (el_xreq_store),
      .xreq_ready_o       (xreq_ready),
      .xrsp_valid_o       (xrsp_valid),
      .xrsp_idx_o         (xrsp_idx),
      .xrsp_page_o        (xrsp_page),
      .xrsp_ppn_o         (xrsp_ppn),
      .xrsp_page_fault_o  (xrsp_pf),
      .xrsp_access_fault_o(xrsp_af),
      .rewind_o           (rewind),
      .rewind_idx_o       (rewind_idx),
      .xlat_idle_o        (xlat_idle),
      .xlat_req_valid_o   (xlat_req_valid_o),
      .xlat_req_ready_i   (xlat_req_ready_i),
      .xlat_req_o         (xlat_req_o),
      .xlat_rsp_valid_i   (xlat_rsp_valid_i),
      .xlat_rsp_ready_o   (xlat_rsp_ready_o),
      .xlat_rsp_i         (xlat_rsp_i),
      .ld_idx_i           (ld_idx),
      .ld_live_i          (ld_live),
      .ld_at_xl_i         (ld_at_xl),
      .ld_adv_o           (ld_adv),
      .ld_none_o          (ld_none),
      .ld_skip_abort_o    (ld_skip_abort),
      .el_busy_i          (el_busy),
      .el_ready_i         (el_ready),
      .el_start_o         (el_ld_start),
      .ar_valid_o         (ar_valid),
      .ar_ready_i         (mem2lsu_i.ar_ready),
      .ar_addr_o          (ar_addr),
      .ar_len_o           (ar_len),
      .ar_tag_o           (ar_tag),
      .ar_beat_o          (ar_beat),
      .ar_idx_o           (ar_idx),
      .ar_req_o           (ar_req),
      .ar_last_o          (ar_last),
      .ar_done_o          (ar_done),
      .ar_stopped_o       (ar_stopped)
  );

  assign sf_e = entries[sf_idx];

  // Load writeback and the register file write port
  bv_lsu_wb_ctrl #(
      .Cfg         (Cfg),
      .ld_err_t    (ld_err_t),
      .ld_err_ans_t(ld_err_ans_t)
  ) u_wb_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entries_i       (entries),
      .entry_valid_i   (entry_valid),
      .wb_idx_i        (wb_idx),
      .wb_live_i       (wb_live),
      .wb_next_idx_i   (wb_next_idx),
      .wb_next_live_i  (wb_next_live),
      .wb_skip_o       (wb_skip),
      .kill_i          (kill_i),
      .v0_i            (v0_i),
      .r_valid_i       (mem2lsu_i.r_valid),
      .r_data_i        (mem2lsu_i.r_data[DataW-1:0]),
      .r_tag_i         (mem2lsu_i.r_tag),
      .r_err_i         (mem2lsu_i.r_err),
      .r_ready_o       (wb_r_ready),
      .r_next_i        (mem2lsu_i.r_next),
      .r_next_tag_i    (mem2lsu_i.r_next_tag),
      .r_next_err_i    (mem2lsu_i.r_next_err),
      .rerr_valid_i    (mem2lsu_i.rerr),
      .rerr_tag_i      (mem2lsu_i.rerr_tag),
      .rerr_beat_i     (mem2lsu_i.rerr_beat),
      .rerr_resp_i     (mem2lsu_i.rerr_resp),
      .ld_err_o        (ld_err_o),
      .ld_err_ans_i    (ld_err_ans_i),
      .q_req_o         (wb_q_req),
      .q_eg_o          (wb_q_eg),
      .q_masked_o      (wb_q_masked),
      .q_tag_o         (wb_q_tag),
      .q_gnt_i         (wb_q_gnt),
      .sb_ok_i         (sb_ok_i),
      .el_wb_busy_i    (el_wb_busy),
      .el_wb_idx_i     (el_wb_idx),
      .el_wb_tag_i     (el_wb_tag),
      .el_wb_go_o      (el_wb_go),
      .el_wr_room_o    (el_wr_room),
      .el_ann_valid_i  (el_ann_valid),
      .el_ann_eg_i     (el_ann_eg),
      .el_wr_data_i    (el_wr_data),
      .el_wr_be_i      (el_wr_be),
      .vrf_wr_req_o    (vrf_wr_req_o),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt_i),
      .vrf_wr_ann_o    (vrf_wr_ann_o),
      .vrf_wr_data_o   (vrf_wr_data_o),
      .vrf_wr_be_o     (vrf_wr_be_o),
      .wr_pend_tags_o  (wr_pend_tags),
      .busy_o          (wb_busy),
      .idx_o           (wb_eng_idx),
      .fin_o           (wb_fin),
      .wrote_o         (wb_wrote),
      .written_end_o   (wb_written_end),
      .err_cut_o       (wb_err),
      .err_elem_o      (wb_err_elem),
      .err_tval_o      (wb_err_tval)
  );

  // Element path
  bv_lsu_elem #(
      .Cfg(Cfg)
  ) u_elem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (el_ld_start || el_st_start),
      .start_idx_i    (el_ld_start ? ld_idx : st_idx_q),
      .inst_i         (el_ld_start ? make_einst(entries[ld_idx]) : make_einst(entries[st_idx_q])),
      .abort_i        (el_abort),
      .abort_all_i    (abort_i),
      .kill_i         (kill_i),
      .wb_go_i        (el_wb_go),
      .entries_i      (entries),
      .valid_i        (entry_valid),
      .head_tag_i     (head_tag_i),
      .v0_i           (v0_i),
      .q_req_o        (el_q_req),
      .query_o        (el_query),
      .data_want_o    (el_data_want),
      .gen_query_o    (el_gen_query),
      .gen_gnt_i      (el_gen_gnt),
      .data_ok_i      (el_data_ok),
      .wr_q_req_o     (el_wr_q_req),
      .wr_q_tag_o     (el_wr_q_tag),
      .wr_q_eg_o      (el_wr_q_eg),
      .wr_q_masked_o  (el_wr_q_masked),
      .wr_q_gnt_i     (el_wr_q_gnt),
      .sb_ok_i        (sb_ok_i),
      .rd_idx_valid_o (el_rd_idx_valid),
      .rd_data_valid_o(el_rd_data_valid),
      .rd_eg_o        (el_rd_eg),
      .rd_tag_o       (el_rd_tag),
      .rd_idx_gnt_i   (vrf_rd_gnt_i[OpndVs2]),
      .rd_data_gnt_i  (el_data_gnt),
      .rd_idx_i       (vrf_rd_data_i[OpndVs2]),
      .rd_data_i      (vrf_rd_data_i[OpndVd]),
      .rd_prog_o      (el_prog),
      .wr_ann_valid_o (el_ann_valid),
      .wr_ann_eg_o    (el_ann_eg),
      .wr_gnt_i       (el_wr_room),
      .wr_data_o      (el_wr_data),
      .wr_be_o        (el_wr_be),
      .xreq_valid_o   (el_xreq_valid),
      .xreq_ready_i   (xreq_ready),
      .xreq_vpn_o     (el_xreq_vpn),
      .xreq_idx_o     (el_xreq_idx),
      .xreq_tag_o     (el_xreq_tag),
      .xreq_store_o   (el_xreq_store),
      .xrsp_valid_i   (xrsp_valid),
      .xrsp_idx_i     (xrsp_idx),
      .xrsp_mine_o    (el_xrsp_valid),
      .xrsp_i         (el_xrsp),
      .ar_valid_o     (el_ar_valid),
      .ar_ready_i     (mem2lsu_i.ar_ready),
      .ar_addr_o      (el_ar_addr),
      .r_valid_i      (mem2lsu_i.r_valid),
      .r_data_i       (mem2lsu_i.r_data[DataW-1:0]),
      .r_err_i        (mem2lsu_i.r_err),
      .r_ready_o      (el_r_ready),
      .aw_valid_o     (el_aw_valid),
      .aw_ready_i     (mem2lsu_i.aw_ready),
      .aw_addr_o      (el_aw_addr),
      .w_valid_o      (el_w_valid),
      .w_room_i       (mem2lsu_i.w_ready),
      .w_data_o       (el_w_data),
      .w_strb_o       (el_w_strb),
      .ready_o        (el_ready),
      .busy_o         (el_busy),
      .idx_o          (el_idx),
      .tag_o          (el_tag),
      .store_o        (el_store),
      .drain_o        (el_drain),
      .wb_busy_o      (el_wb_busy),
      .wb_idx_o       (el_wb_idx),
      .wb_tag_o       (el_wb_tag),
      .issued_o       (el_issued),
      .fin_o          (el_fin),
      .fin_granted_o  (el_fin_granted),
      .fin_ungranted_o(el_fin_ungranted),
      .fin_idx_o      (el_fin_idx),
      .result_o       (el_result),
      .vstart_o       (el_vstart),
      .cause_o        (el_cause),
      .tval_o         (el_tval),
      .seal_o         (el_seal),
      .seal_normal_o  (el_seal_normal)
  );

  assign el_abort = entries[el_idx].aborting || (abort_i && (abort_tag_i == el_tag));
  assign el_xrsp = '{ppn: xrsp_ppn, page_fault: xrsp_pf, access_fault: xrsp_af};

  // Memory requests of the burst paths and the element path never overlap
  assign lsu2mem_o.ar_valid = ar_valid || el_ar_valid;
  assign lsu2mem_o.ar_addr = el_ar_valid ? el_ar_addr : ar_addr;
  assign lsu2mem_o.ar_len = el_ar_valid ? '0 : ar_len;
  assign lsu2mem_o.ar_tag = el_ar_valid ? el_tag : ar_tag;
  assign lsu2mem_o.ar_beat = el_ar_valid ? '0 : ar_beat;
  assign lsu2mem_o.r_ready = wb_r_ready || el_r_ready;

  // Store issue, store data and store completion
  bv_lsu_st_ctrl #(
      .Cfg   (Cfg),
      .done_t(done_t)
  ) u_st_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entries_i       (entries),
      .st_idx_i        (st_idx_q),
      .st_live_i       (st_live),
      .st_at_xl_i      (st_at_xl),
      .st_adv_o        (st_adv),
      .st_step_o       (st_step),
      .st_none_o       (st_none),
      .st_skip_abort_o (st_skip_abort),
      .sf_idx_i        (sf_idx),
      .sf_ready_i      (sf_ready),
      .sf_lim_i        (sf_lim),
      .kill_i          (kill_i),
      .wr_perm_i       (wr_perm_i),
      .abort_i         (abort_i),
      .abort_tag_i     (abort_tag_i),
      .v0_i            (v0_i),
      .el_busy_i       (el_busy),
      .el_idx_i        (el_idx),
      .el_ready_i      (el_ready),
      .el_start_o      (el_st_start),
      .el_fin_i        (el_seal),
      .el_store_i      (el_store),
      .el_normal_i     (el_seal_normal),
      .el_aw_fire_i    (el_aw_fire),
      .el_drain_i      (el_drain),
      .q_req_o         (st_q_req),
      .q_eg_o          (st_q_eg),
      .q_masked_o      (st_q_masked),
      .q_tag_o         (st_q_tag),
      .q_start_o       (st_q_start),
      .q_first_eg_o    (st_q_first_eg),
      .q_first_masked_o(st_q_first_masked),
      .q_first_tag_o   (st_q_first_tag),
      .q_gnt_i         (st_q_gnt),
      .sb_ok_i         (sb_ok_i),
      .rd_valid_o      (st_rd_valid),
      .rd_valid_ok_o   (st_rd_ok),
      .rd_valid_no_ok_o(st_rd_no_ok),
      .rd_eg_o         (st_rd_eg),
      .rd_gnt_i        (st_rd_gnt),
      .rd_take_o       (st_rd_take),
      .rd_data_i       (vrf_rd_data_i[OpndVd]),
      .aw_valid_o      (st_aw_valid),
      .aw_ready_i      (mem2lsu_i.aw_ready),
      .aw_addr_o       (st_aw_addr),
      .aw_len_o        (st_aw_len),
      .w_valid_o       (st_w_valid),
      .w_room_i        (mem2lsu_i.w_ready),
      .w_data_o        (st_w_data),
      .w_strb_o        (st_w_strb),
      .w_last_o        (st_w_last),
      .b_done_i        (mem2lsu_i.b_done),
      .rep_o           (st_rep),
      .open_o          (st_open),
      .handed_i        (st_handed),
      .tag_o           (st_tag),
      .chk_lo_i        (sf_e.lo),
      .chk_hi_i        (sf_e.hi),
      .chk_hit_o       (bq_hit),
      .done_cnt_o      (vst_done_cnt_o)
  );

  if (DataW < bv_mem_pkg::MemDataW) begin : g_pad_wdata
    assign lsu2mem_o.w_data[bv_mem_pkg::MemDataW-1:DataW] = '0;
    assign lsu2mem_o.w_strb[bv_mem_pkg::MemStrbW-1:BeatBytes] = '0;
  end

  assign lsu2mem_o.aw_valid              = st_aw_valid || el_aw_valid;
  assign lsu2mem_o.aw_addr               = el_aw_valid ? el_aw_addr : st_aw_addr;
  assign lsu2mem_o.aw_len                = el_aw_valid ? '0 : st_aw_len;
  assign lsu2mem_o.w_valid               = st_w_valid || el_w_valid;
  assign lsu2mem_o.w_data[DataW-1:0]     = el_w_valid ? el_w_data : st_w_data;
  assign lsu2mem_o.w_strb[BeatBytes-1:0] = el_w_valid ? el_w_strb : st_w_strb;
  assign lsu2mem_o.w_last                = el_w_valid || st_w_last;
  assign lsu2mem_o.kill                  = kill_i;
  assign el_aw_fire                      = el_aw_valid && mem2lsu_i.aw_ready;

  // Scoreboard question, from a register
  bv_lsu_query #(
      .Cfg(Cfg)
  ) u_query (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_tag_i        (head_tag_i),
      .kill_i            (kill_i),
      .abort_i           (abort_i),
      .retire_i          (done_o.valid || sb_fin_o.valid),
      .wb_req_i          (wb_q_req),
      .wb_tag_i          (wb_q_tag),
      .wb_eg_i           (wb_q_eg),
      .wb_masked_i       (wb_q_masked),
      .wb_gnt_o          (wb_q_gnt),
      .st_req_i          (st_q_req),
      .st_tag_i          (st_q_tag),
      .st_eg_i           (st_q_eg),
      .st_masked_i       (st_q_masked),
      .st_start_i        (st_q_start),
      .st_first_tag_i    (st_q_first_tag),
      .st_first_eg_i     (st_q_first_eg),
      .st_first_masked_i (st_q_first_masked),
      .st_gnt_o          (st_q_gnt),
      .prep_req_i        (prep_q_req),
      .prep_tag_i        (prep_q_tag),
      .prep_ok_o         (prep_ok),
      .el_wr_req_i       (el_wr_q_req),
      .el_wr_tag_i       (el_wr_q_tag),
      .el_wr_eg_i        (el_wr_q_eg),
      .el_wr_v0_i        (el_wr_q_masked),
      .el_wr_gnt_o       (el_wr_q_gnt),
      .el_req_i          (el_q_req),
      .el_query_i        (el_query),
      .el_gen_query_i    (el_gen_query),
      .el_gen_gnt_o      (el_gen_gnt),
      .el_data_ok_o      (el_data_ok),
      .el_want_i         (el_data_want),
      .st_rd_valid_i     (st_rd_valid),
      .st_rd_ok_i        (st_rd_ok),
      .st_rd_no_ok_i     (st_rd_no_ok),
      .st_rd_tag_i       (st_tag),
      .st_rd_eg_i        (st_rd_eg),
      .st_rd_take_i      (st_rd_take),
      .st_rd_gnt_o       (st_rd_gnt),
      .el_rd_idx_valid_i (el_rd_idx_valid),
      .el_rd_data_valid_i(el_rd_data_valid),
      .el_rd_eg_i        (el_rd_eg),
      .el_rd_tag_i       (el_rd_tag),
      .el_prog_i         (el_prog),
      .el_data_gnt_o     (el_data_gnt),
      .sb_query_o        (sb_query_o),
      .sb_ok_i           (sb_ok_i),
      .sb_rd_prog_o      (sb_rd_prog_o),
      .vrf_rd_req_o      (vrf_rd_req_o),
      .vrf_rd_vd_gnt_i   (vrf_rd_gnt_i[OpndVd])
  );

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_one_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(el_ar_valid && ar_valid));
  a_one_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(el_w_valid && st_w_valid));
  a_one_beat_taker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(el_r_ready && wb_r_ready));
  a_el_w_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    el_w_valid && !el_drain |-> wr_perm_i[el_tag]);
  a_uop_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid_i |-> uop_i.unit == UnitLsu);

  // Nothing is handed to the memory interface while idle, so its write and read sides, which see
  // a handover a cycle later, never look settled with a read, beat or AW on the way in
  a_idle_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !lsu2mem_o.aw_valid && !lsu2mem_o.w_valid);
  a_idle_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !lsu2mem_o.ar_valid);
  a_idle_no_xlat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !xlat_req_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
