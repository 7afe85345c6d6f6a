// Store data control. The store issue pointer starts each store once it may write, hands
// element-path stores to the element engine and unit-stride ones to the store sequencer, and the
// completion queue counts their write bursts and B responses in program order.
module bv_lsu_st_ctrl #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries and the store issue pointer
    input  bv_lsu_pkg::bv_lsu_entry_t [        Cfg.PtqDepth-1:0] entries_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] st_idx_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] st_held_idx_i,
    input  logic                                                 st_live_i,
    input  logic                                                 st_at_xl_i,
    output logic                                                 st_adv_o,
    output logic                                                 st_step_o,
    output logic                                                 st_none_o,
    output logic                                                 st_skip_abort_o,

    // Commit control
    input logic [        Cfg.Window-1:0] kill_i,
    input logic [        Cfg.Window-1:0] wr_perm_i,
    input logic                          abort_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] abort_tag_i,
    input logic [          Cfg.Vlen-1:0] v0_i,

    // Element engine
    input  logic                            el_busy_i,
    input  logic [$clog2(Cfg.PtqDepth)-1:0] el_idx_i,
    input  logic                            el_ready_i,
    output logic                            el_start_o,
    input  logic                            el_fin_i,
    input  logic                            el_store_i,
    input  logic                            el_normal_i,  // the element path ended normally
    input  logic                            el_aw_fire_i,

    // Next cycle's scoreboard question, and the answer to the one asked in this cycle
    output logic                          q_req_o,
    output logic [   bv_lsu_pkg::EgW-1:0] q_eg_o,
    output logic                          q_masked_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] q_tag_o,
    input  logic                          q_gnt_i,
    input  logic                          sb_ok_i,

    // Operand read of the store data
    output logic                         rd_valid_o,
    output logic [  bv_lsu_pkg::EgW-1:0] rd_eg_o,
    input  logic                         rd_gnt_i,
    input  logic [bv_pkg::dlen(Cfg)-1:0] rd_data_i,

    // Memory interface
    output logic                             aw_valid_o,
    input  logic                             aw_ready_i,
    output logic [                     63:0] aw_addr_o,
    output logic [bv_mem_pkg::MemBurstW-1:0] aw_len_o,
    output logic                             w_valid_o,
    input  logic                             w_room_i,
    output logic [    bv_pkg::dlen(Cfg)-1:0] w_data_o,
    output logic [  bv_pkg::dlen(Cfg)/8-1:0] w_strb_o,
    output logic                             w_last_o,
    input  logic                             b_done_i,

    // Sequencer progress for the queue
    output logic                            busy_o,
    output logic [  bv_pkg::tag_w(Cfg)-1:0] tag_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] idx_o,
    output logic                            fin_o,
    output logic                            stopped_o,
    output logic [   bv_lsu_pkg::ByteW-1:0] stop_byte_o,

    // Range check of the load at the ready pointer
    input  logic [63:0] chk_lo_i,
    input  logic [63:0] chk_hi_i,
    output logic        chk_hit_o,

    output logic [Cfg.CntW-1:0] done_cnt_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned BqDepth = 16;

  // Entries are read field by field
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t                            st_e;
  bv_lsu_limit_t                            st_lim;
  bv_lsu_entry_t                            st_eng_e;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                     st_abort_now;
  logic                                     st_adv;
  logic                                     st_step;
  logic                                     st_none;
  logic                                     st_skip_abort;
  logic                                     st_start;
  logic                                     el_st_start;
  logic                                     st_busy;
  logic          [$clog2(Cfg.PtqDepth)-1:0] st_idx;
  logic                                     st_fin;
  logic                                     st_stopped;
  logic                                     st_abort;
  logic                                     st_kill;
  logic                                     st_aw_valid;
  logic                                     st_aw_fire;
  logic                                     bq_full;

  // The store pointer steps past a store in the cycle the sequencer finishes it, so the next
  // store can start in that cycle
  always_comb begin
    st_adv = 1'b0;
    if (st_fin && (st_idx == st_held_idx_i)) begin
      st_adv = 1'b1;
    end
  end

  // Store issue pointer, starting each store once it may write
  assign st_e         = entries_i[st_idx_i];
  assign st_lim       = st_e.lim;
  assign st_abort_now = st_e.aborting || (abort_i && (abort_tag_i == st_e.tag));

  always_comb begin
    st_step       = 1'b0;
    st_start      = 1'b0;
    st_skip_abort = 1'b0;
    st_none       = 1'b0;
    el_st_start   = 1'b0;
    if (st_live_i && !(st_busy && (st_idx == st_idx_i))) begin
      if (!st_e.store || st_e.issued) begin
        st_step = 1'b1;
      end else if (el_busy_i && (el_idx_i == st_idx_i)) begin
        st_step = 1'b0;
      end else if (st_abort_now && st_e.elem && st_e.empty) begin
        // An element-path store with no element left completes and is counted
        st_none = !bq_full;
        st_step = !bq_full;
      end else if (st_abort_now) begin
        st_skip_abort = 1'b1;
        st_step       = 1'b1;
      end else if (st_e.ready && wr_perm_i[st_e.tag] && !bq_full) begin
        if (st_e.elem && !st_e.empty) begin
          el_st_start = el_ready_i && st_at_xl_i;
        end else if (st_lim.none) begin
          st_none = 1'b1;
          st_step = 1'b1;
        end else begin
          st_start = 1'b1;
        end
      end
    end
  end

  assign st_adv_o        = st_adv;
  assign st_step_o       = st_step;
  assign st_none_o       = st_none;
  assign st_skip_abort_o = st_skip_abort;
  assign el_start_o      = el_st_start;

  // Store sequencer
  assign st_eng_e        = entries_i[st_idx];
  assign st_abort        = st_eng_e.aborting || (abort_i && (abort_tag_i == st_eng_e.tag));
  assign st_kill         = kill_i[st_eng_e.tag];

  bv_lsu_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (st_start),
      .start_idx_i(st_idx_i),
      .base_i     (st_e.base[11:0]),
      .rs_i       (st_e.rs),
      .r0_i       (st_lim.r0),
      .rlim_i     (st_lim.rlim),
      .eew_i      (st_e.eew),
      .masked_i   (st_e.masked),
      .eg0_i      (st_e.eg0),
      .cross_i    (st_e.two_pages),
      .split_i    (st_e.split),
      .ppn_i      (st_e.ppn),
      .abort_i    (st_abort),
      .kill_i     (st_kill),
      .v0_i       (v0_i),
      .q_req_o    (q_req_o),
      .q_eg_o     (q_eg_o),
      .q_masked_o (q_masked_o),
      .q_gnt_i    (q_gnt_i),
      .sb_ok_i    (sb_ok_i),
      .rd_valid_o (rd_valid_o),
      .rd_eg_o    (rd_eg_o),
      .rd_gnt_i   (rd_gnt_i),
      .rd_data_i  (rd_data_i),
      .aw_valid_o (st_aw_valid),
      .aw_ready_i (aw_ready_i),
      .aw_addr_o  (aw_addr_o),
      .aw_len_o   (aw_len_o),
      .w_valid_o  (w_valid_o),
      .w_room_i   (w_room_i),
      .w_data_o   (w_data_o),
      .w_strb_o   (w_strb_o),
      .w_last_o   (w_last_o),
      .busy_o     (st_busy),
      .idx_o      (st_idx),
      .fin_o      (st_fin),
      .stopped_o  (st_stopped),
      .stop_byte_o(stop_byte_o)
  );

  assign q_tag_o    = st_start ? st_e.tag : st_eng_e.tag;
  assign tag_o      = st_eng_e.tag;
  assign aw_valid_o = st_aw_valid;
  assign st_aw_fire = st_aw_valid && aw_ready_i;
  assign busy_o     = st_busy;
  assign idx_o      = st_idx;
  assign fin_o      = st_fin;
  assign stopped_o  = st_stopped;

  // Store completion in program order
  bv_lsu_bq #(
      .Depth(BqDepth),
      .CntW (Cfg.CntW)
  ) u_bq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (st_start || st_none || el_st_start),
      .push_lo_i    (st_e.lo),
      .push_hi_i    (st_e.hi),
      .push_sealed_i(st_none),
      .push_count_i (!st_lim.fault),
      .full_o       (bq_full),
      .burst_i      (st_aw_fire || el_aw_fire_i),
      .seal_i       (st_fin || (el_fin_i && el_store_i)),
      .seal_count_i (el_fin_i ? el_normal_i : (!st_stopped && !st_eng_e.lim.fault)),
      .b_done_i     (b_done_i),
      .chk_lo_i     (chk_lo_i),
      .chk_hi_i     (chk_hi_i),
      .chk_hit_o    (chk_hit_o),
      .done_cnt_o   (done_cnt_o)
  );

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_aw_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_aw_valid |-> wr_perm_i[st_eng_e.tag]);
  a_w_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> wr_perm_i[st_eng_e.tag]);
  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_start && el_st_start));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
