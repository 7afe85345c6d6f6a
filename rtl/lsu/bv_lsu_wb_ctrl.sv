// Load write-back control. The writeback pointer hands unit-stride loads to the writeback
// engine in order and lets element-path loads take their beats once every older load has taken
// its own. The engine and the element path share the write port, one at a time, and read errors
// of unit-stride loads are reported to commit as their beats arrive.
module bv_lsu_wb_ctrl #(
    parameter bv_pkg::bv_cfg_t Cfg          = bv_pkg::BvDefaultCfg,
    parameter type             ld_err_t     = bv_pkg::bv_ld_err_t,
    parameter type             ld_err_ans_t = bv_pkg::bv_ld_err_ans_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries and the writeback pointer
    input  bv_lsu_pkg::bv_lsu_entry_t [        Cfg.PtqDepth-1:0] entries_i,
    input  logic                      [        Cfg.PtqDepth-1:0] entry_valid_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] wb_idx_i,
    input  logic                                                 wb_live_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] wb_next_idx_i,
    input  logic                                                 wb_next_live_i,
    output logic                                                 wb_skip_o,

    input logic [Cfg.Window-1:0] kill_i,
    input logic [  Cfg.Vlen-1:0] v0_i,

    // Beats in allocation order
    input  logic                          r_valid_i,
    input  logic [ bv_pkg::dlen(Cfg)-1:0] r_data_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] r_tag_i,
    input  logic                          r_err_i,
    output logic                          r_ready_o,
    input  logic                          r_next_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] r_next_tag_i,
    input  logic                          r_next_err_i,

    // Read errors of unit-stride loads, classified by commit
    input  logic                                   rerr_valid_i,
    input  logic        [  bv_pkg::tag_w(Cfg)-1:0] rerr_tag_i,
    input  logic        [bv_mem_pkg::MemBeatW-1:0] rerr_beat_i,
    input  logic        [                     1:0] rerr_resp_i,
    output ld_err_t                                ld_err_o,
    input  ld_err_ans_t                            ld_err_ans_i,

    // Next cycle's scoreboard question, and the answer to the one asked in this cycle
    output logic                          q_req_o,
    output logic [   bv_lsu_pkg::EgW-1:0] q_eg_o,
    output logic                          q_masked_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] q_tag_o,
    input  logic                          q_gnt_i,
    input  logic                          sb_ok_i,

    // Element-path writes
    input  logic                            el_wb_busy_i,
    input  logic [$clog2(Cfg.PtqDepth)-1:0] el_wb_idx_i,
    input  logic [  bv_pkg::tag_w(Cfg)-1:0] el_wb_tag_i,
    output logic                            el_wb_go_o,
    output logic                            el_wr_room_o,
    input  logic                            el_ann_valid_i,
    input  logic [     bv_lsu_pkg::EgW-1:0] el_ann_eg_i,
    input  logic [   bv_pkg::dlen(Cfg)-1:0] el_wr_data_i,
    input  logic [ bv_pkg::dlen(Cfg)/8-1:0] el_wr_be_i,

    // Register file write, requested a cycle ahead of the announce
    output bv_pkg::bv_vrf_wr_ann_t                           vrf_wr_req_o,
    input  logic                                             vrf_wr_req_gnt_i,
    output bv_pkg::bv_vrf_wr_ann_t                           vrf_wr_ann_o,
    output logic                   [  bv_pkg::dlen(Cfg)-1:0] vrf_wr_data_o,
    output logic                   [bv_pkg::dlen(Cfg)/8-1:0] vrf_wr_be_o,
    output logic                   [         Cfg.Window-1:0] wr_pend_tags_o,

    // Engine progress for the queue
    output logic                            busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] idx_o,
    output logic                            fin_o,
    output logic                            wrote_o,
    output logic [   bv_lsu_pkg::ByteW-1:0] written_end_o,
    output logic                            err_cut_o,
    output logic [   bv_lsu_pkg::ElemW-1:0] err_elem_o,
    output logic [                    63:0] err_tval_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned BeatBytes = bv_pkg::dlen(Cfg) / 8;
  localparam int unsigned IdxW = $clog2(Cfg.PtqDepth);

  // Entries are read field by field
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t                                       wb_e;
  bv_lsu_entry_t                                       wb_cur_e;
  bv_lsu_entry_t                                       wb_next_e;
  bv_lsu_limit_t                                       wb_lim;
  bv_lsu_entry_t                                       wb_eng_e;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [$clog2(Cfg.PtqDepth)-1:0]            wb_idx;
  logic                                                wb_live;
  logic                                                wb_start;
  logic                                                wb_skip;
  logic                                                wb_busy;
  logic          [$clog2(Cfg.PtqDepth)-1:0]            wb_eng_idx;
  logic                                                wb_fin;
  logic                                                wb_kill;
  logic                                                wb_ann_valid;
  logic          [                 EgW-1:0]            wb_ann_eg;
  logic          [   bv_pkg::dlen(Cfg)-1:0]            wb_wr_data;
  logic          [           BeatBytes-1:0]            wb_wr_be;
  logic                                                el_wrote_q;
  logic                                                room;
  logic                                                offer_valid;
  logic          [  bv_pkg::tag_w(Cfg)-1:0]            offer_tag;
  logic          [                 EgW-1:0]            offer_eg;
  logic                                                err_busy;
  logic                                                early_valid;
  logic          [                 EgW-1:0]            early_eg;
  logic                                                early_gnt;
  logic                                                early_full;
  logic                                                early_room;
  logic                                                wb_full;
  logic                                                offer_full;
  logic                                                wb_take;
  logic          [        Cfg.PtqDepth-1:0]            cut_valid;
  logic          [        Cfg.PtqDepth-1:0][ByteW-1:0] cut_byte;
  logic          [               ByteW-1:0]            err_byte;

  // Writeback pointer over the loads, starting the next one in the cycle the last one ends.
  // The end comes late from the scoreboard answer, so the entries at the pointer and after it
  // are both read from registers and the end picks one.
  always_comb begin
    wb_cur_e  = '0;
    wb_next_e = '0;
    for (int i = 0; i < Cfg.PtqDepth; i++) begin
      if (wb_idx_i == IdxW'(i)) begin
        wb_cur_e = entries_i[i];
      end
      if (wb_next_idx_i == IdxW'(i)) begin
        wb_next_e = entries_i[i];
      end
    end
  end

  assign wb_idx  = wb_fin ? wb_next_idx_i : wb_idx_i;
  assign wb_live = wb_fin ? wb_next_live_i : wb_live_i;
  assign wb_e    = wb_fin ? wb_next_e : wb_cur_e;
  assign wb_lim  = wb_e.lim;

  always_comb begin
    wb_start = 1'b0;
    wb_skip  = 1'b0;
    if (wb_live && (!wb_busy || wb_fin)) begin
      if (wb_e.store || wb_e.finished) begin
        wb_skip = 1'b1;
      end else if (!wb_e.elem && (wb_e.any_req || wb_e.issued)) begin
        wb_start = 1'b1;
      end
    end
  end

  assign wb_skip_o = wb_skip;
  assign wb_eng_e  = entries_i[wb_eng_idx];
  assign wb_kill   = kill_i[wb_eng_e.tag];

  bv_lsu_ldwb #(
      .Cfg(Cfg)
  ) u_ldwb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (wb_start),
      .start_idx_i   (wb_idx),
      .tag_i         (wb_e.tag),
      .offset_i      (wb_e.base[$clog2(BeatBytes)-1:0]),
      .rs_i          (wb_e.rs),
      .r0_i          (wb_lim.r0),
      .rlim_i        (wb_lim.rlim),
      .eew_i         (wb_e.eew),
      .masked_i      (wb_e.masked),
      .eg0_i         (wb_e.eg0),
      .issued_i      (wb_eng_e.issued),
      .stopped_i     (wb_eng_e.stopped),
      .any_req_i     (wb_eng_e.any_req),
      .last_req_i    (wb_eng_e.last_req),
      .kill_i        (wb_kill),
      .v0_i          (v0_i),
      .r_valid_i     (r_valid_i),
      .r_data_i      (r_data_i),
      .r_tag_i       (r_tag_i),
      .r_err_i       (r_err_i),
      .r_ready_o     (wb_take),
      .next_valid_i  (r_next_i),
      .next_tag_i    (r_next_tag_i),
      .next_err_i    (r_next_err_i),
      .err_busy_i    (err_busy),
      .cut_valid_i   (cut_valid),
      .cut_byte_i    (cut_byte),
      .err_cut_o     (err_cut_o),
      .q_req_o       (q_req_o),
      .q_eg_o        (q_eg_o),
      .q_masked_o    (q_masked_o),
      .q_gnt_i       (q_gnt_i),
      .sb_ok_i       (sb_ok_i),
      .wr_ann_valid_o(wb_ann_valid),
      .wr_ann_eg_o   (wb_ann_eg),
      .wr_full_o     (wb_full),
      .wr_room_i     (room),
      .early_valid_o (early_valid),
      .early_eg_o    (early_eg),
      .early_full_o  (early_full),
      .early_gnt_i   (early_gnt),
      .early_room_i  (early_room),
      .wr_data_o     (wb_wr_data),
      .wr_be_o       (wb_wr_be),
      .busy_o        (wb_busy),
      .idx_o         (wb_eng_idx),
      .fin_o         (wb_fin),
      .wrote_o       (wrote_o),
      .written_end_o (written_end_o)
  );

  assign q_tag_o = wb_start ? wb_e.tag : wb_eng_e.tag;

  // Read error reports and commit's answers
  bv_lsu_rd_err #(
      .Cfg         (Cfg),
      .ld_err_t    (ld_err_t),
      .ld_err_ans_t(ld_err_ans_t)
  ) u_rd_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entries_i    (entries_i),
      .entry_valid_i(entry_valid_i),
      .kill_i       (kill_i),
      .v0_i         (v0_i),
      .err_valid_i  (rerr_valid_i),
      .err_tag_i    (rerr_tag_i),
      .err_beat_i   (rerr_beat_i),
      .err_resp_i   (rerr_resp_i),
      .ld_err_o     (ld_err_o),
      .ld_err_ans_i (ld_err_ans_i),
      .busy_o       (err_busy),
      .cut_valid_o  (cut_valid),
      .cut_byte_o   (cut_byte)
  );

  // Fault of a load that ended below a precise read error
  assign err_byte = cut_byte[wb_eng_idx];
  assign err_elem_o = ElemW'(err_byte >> wb_eng_e.eew);
  assign err_tval_o = wb_eng_e.base + 64'(err_byte);
  assign busy_o = wb_busy;
  assign idx_o = wb_eng_idx;
  assign fin_o = wb_fin;

  // Element loads take their beats once the writeback pointer reaches them, after every older
  // load has taken its own
  assign el_wb_go_o = el_wb_busy_i && wb_live && (wb_idx == el_wb_idx_i) && !wb_busy;

  // One writer offers to the port at a time, when the port has room, and its data follows by a
  // cycle
  always_comb begin
    offer_valid = wb_ann_valid && room && !early_gnt;
    offer_tag   = wb_eng_e.tag;
    offer_eg    = wb_ann_eg;
    offer_full  = wb_full;
    // Element loads are not known to cover whole EGs, so their writes go as partial ones
    if (el_ann_valid_i) begin
      offer_valid = room;
      offer_tag   = el_wb_tag_i;
      offer_eg    = el_ann_eg_i;
      offer_full  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      el_wrote_q <= 1'b0;
    end else begin
      el_wrote_q <= el_ann_valid_i;
    end
  end

  bv_lsu_wport #(
      .Cfg(Cfg)
  ) u_wport (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .offer_valid_i(offer_valid),
      .offer_tag_i  (offer_tag),
      .offer_eg_i   (offer_eg),
      .offer_full_i (offer_full),
      .offer_data_i (el_wrote_q ? el_wr_data_i : wb_wr_data),
      .offer_be_i   (el_wrote_q ? el_wr_be_i : wb_wr_be),
      .room_o       (room),
      .pend_tags_o  (wr_pend_tags_o),
      .early_valid_i(early_valid),
      .early_tag_i  (wb_eng_e.tag),
      .early_eg_i   (early_eg),
      .early_full_i (early_full),
      .early_gnt_o  (early_gnt),
      .early_room_o (early_room),
      .wr_req_o     (vrf_wr_req_o),
      .wr_req_gnt_i (vrf_wr_req_gnt_i),
      .wr_ann_o     (vrf_wr_ann_o),
      .wr_data_o    (vrf_wr_data_o),
      .wr_be_o      (vrf_wr_be_o)
  );

  assign el_wr_room_o = room;
  assign r_ready_o    = wb_take;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_offer_with_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid |-> el_ann_valid_i ? (el_wb_busy_i && entry_valid_i[el_wb_idx_i])
                                   : (wb_busy && entry_valid_i[wb_eng_idx]));
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(el_ann_valid_i && wb_ann_valid));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
