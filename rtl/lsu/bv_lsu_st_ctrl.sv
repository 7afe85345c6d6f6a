// Store data control. The store issue pointer takes stores from the pre-translation queue in
// program order. A unit-stride store moves into the store queue here as soon as it is translated
// and its ordering waits are met, which frees its queue entry, and the store sequencer starts it
// from there once it may write. Element-path stores and stores with nothing to write wait until
// the store queue and the sequencer are empty. The completion queue counts write bursts and B
// responses in program order, and the end of every unit-stride store is reported from here.
module bv_lsu_st_ctrl #(
    parameter bv_pkg::bv_cfg_t Cfg    = bv_pkg::BvDefaultCfg,
    parameter type             done_t = bv_pkg::bv_done_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries and the store issue pointer
    input  bv_lsu_pkg::bv_lsu_entry_t [        Cfg.PtqDepth-1:0] entries_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] st_idx_i,
    input  logic                                                 st_live_i,
    input  logic                                                 st_at_xl_i,
    output logic                                                 st_adv_o,
    output logic                                                 st_step_o,
    output logic                                                 st_none_o,
    output logic                                                 st_skip_abort_o,

    // Ready pointer, whose store can move in the cycle it becomes ready
    input logic                      [$clog2(Cfg.PtqDepth)-1:0] sf_idx_i,
    input logic                                                 sf_ready_i,
    input bv_lsu_pkg::bv_lsu_limit_t                            sf_lim_i,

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
    input  logic                            el_fin_i,      // the store sent its last beat
    input  logic                            el_store_i,
    input  logic                            el_normal_i,   // the element path ended normally
    input  logic                            el_aw_fire_i,
    input  logic                            el_drain_i,    // a reported store sends its last piece

    // Next cycle's scoreboard question of the store in the sequencer, the first one of a store
    // that starts in this cycle instead, and the answer to the one asked in this cycle
    output logic                          q_req_o,
    output logic [   bv_lsu_pkg::EgW-1:0] q_eg_o,
    output logic                          q_masked_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] q_tag_o,
    output logic                          q_start_o,
    output logic [   bv_lsu_pkg::EgW-1:0] q_first_eg_o,
    output logic                          q_first_masked_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] q_first_tag_o,
    input  logic                          q_gnt_i,
    input  logic                          sb_ok_i,

    // Operand read of the store data, also given for both values of this cycle's answer
    output logic                         rd_valid_o,
    output logic                         rd_valid_ok_o,
    output logic                         rd_valid_no_ok_o,
    output logic [  bv_lsu_pkg::EgW-1:0] rd_eg_o,
    input  logic                         rd_gnt_i,
    output logic                         rd_take_o,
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

    // End reports of unit-stride stores in program order with the queue's own reports. A store
    // is reported only once it has left the queue, which the queue tells by the number of its
    // entries still handed to the store path.
    output done_t                          rep_o,
    output logic  [$clog2(Cfg.PtqDepth):0] open_o,
    input  logic  [$clog2(Cfg.PtqDepth):0] handed_i,
    output logic  [bv_pkg::tag_w(Cfg)-1:0] tag_o,

    // Range check of the load at the ready pointer
    input  logic [63:0] chk_lo_i,
    input  logic [63:0] chk_hi_i,
    output logic        chk_hit_o,

    output logic [Cfg.CntW-1:0] done_cnt_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned BqDepth = 16;
  localparam int unsigned SqDepth = 4;
  localparam int unsigned SqIdxW = $clog2(SqDepth);
  localparam int unsigned SqPtrW = SqIdxW + 1;
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);
  localparam int unsigned RfDepth = 4;
  localparam int unsigned RfIdxW = $clog2(RfDepth);
  localparam int unsigned RfPtrW = RfIdxW + 1;
  localparam int unsigned OpenW = $clog2(Cfg.PtqDepth) + 1;

  // A translated unit-stride store, with all the sequencer and its end report need
  typedef struct packed {
    logic [TagW-1:0]      tag;
    logic [11:0]          base;
    logic [ByteW-1:0]     rs;
    logic [1:0]           eew;
    logic                 masked;
    logic [EgW-1:0]       eg0;
    logic                 two_pages;
    logic [ByteW-1:0]     split;
    logic [1:0][PpnW-1:0] ppn;
    logic [ElemW-1:0]     vstart;
    bv_lsu_limit_t        lim;
    logic [63:0]          lo;
    logic [63:0]          hi;
    logic                 aborting;
  } sq_entry_t;

  // Entries are read field by field
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t               st_e;
  bv_lsu_limit_t               st_lim;
  sq_entry_t                   sq_in;
  sq_entry_t                   sq_head;
  sq_entry_t     [SqDepth-1:0] sq_q;
  bv_lsu_limit_t               act_lim_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store queue
  logic          [ SqPtrW-1:0] sq_head_q;
  logic          [ SqPtrW-1:0] sq_tail_q;
  logic          [ SqPtrW-1:0] sq_count;
  logic          [ SqPtrW-1:0] sq_survivors;
  logic          [SqDepth-1:0] sq_live;
  logic          [SqDepth-1:0] sq_killed;
  logic          [ SqIdxW-1:0] sq_head_idx;
  logic                        sq_room;
  logic                        sq_empty;
  logic                        sq_valid;
  logic                        sq_hit;
  logic                        head_abort;
  logic                        sq_skip;

  // Store issue pointer
  logic                        st_rdy;
  logic                        st_abort_now;
  logic                        path_idle;
  logic                        st_adv;
  logic                        st_step;
  logic                        st_none;
  logic                        st_skip_abort;
  logic                        el_st_start;

  // Store in the sequencer
  logic                        st_start;
  logic                        st_start_ready;
  logic                        st_start_granted;
  logic                        st_start_ungranted;
  logic                        st_busy;
  logic                        st_fin;
  logic                        st_fin_granted;
  logic                        st_fin_ungranted;
  logic                        st_stopped;
  logic          [  ByteW-1:0] st_stop_byte;
  logic                        st_abort;
  logic                        st_kill;
  logic                        st_aw_valid;
  logic                        st_aw_fire;
  logic          [   TagW-1:0] act_tag_q;
  logic          [  ElemW-1:0] act_vstart_q;
  logic          [        1:0] act_eew_q;
  logic                        act_abort_q;
  logic          [  ElemW-1:0] stop_elem;
  done_t                       rep_d;

  // End reports waiting for their store to leave the queue
  done_t         [RfDepth-1:0] rf_q;
  logic          [ RfPtrW-1:0] rf_head_q;
  logic          [ RfPtrW-1:0] rf_tail_q;
  logic          [ RfPtrW-1:0] rf_count;
  logic                        rf_room;
  logic                        rf_pop;
  logic          [  OpenW-1:0] open;
  logic                        bq_full;
  logic                        bq_hit;

  // Store queue occupancy, and kills, which take the youngest entries
  assign sq_count = sq_tail_q - sq_head_q;
  assign sq_head_idx = SqIdxW'(sq_head_q);

  always_comb begin
    sq_survivors = '0;
    for (int i = 0; i < SqDepth; i++) begin
      logic [SqIdxW-1:0] age;
      age          = SqIdxW'(i) - sq_head_idx;
      sq_live[i]   = (SqPtrW'(age) < sq_count);
      sq_killed[i] = sq_live[i] && kill_i[sq_q[i].tag];
      if (sq_live[i] && !sq_killed[i]) begin
        sq_survivors = sq_survivors + 1'b1;
      end
    end
  end

  assign sq_room  = (sq_count != SqPtrW'(SqDepth));
  assign sq_empty = (sq_count == '0);
  assign sq_head  = sq_q[sq_head_idx];
  assign sq_valid = !sq_empty && !sq_killed[sq_head_idx];

  // Stores waiting here are checked against younger loads like the ones in the completion queue
  always_comb begin
    sq_hit = 1'b0;
    for (int i = 0; i < SqDepth; i++) begin
      if (sq_live[i] && (sq_q[i].lo < chk_hi_i) && (chk_lo_i < sq_q[i].hi)) begin
        sq_hit = 1'b1;
      end
    end
  end

  // Store issue pointer. A unit-stride store may move in the cycle the ready pointer clears
  // it, so a stream of them frees an entry every cycle.
  assign st_e         = entries_i[st_idx_i];
  assign st_rdy       = st_e.ready || (sf_ready_i && (sf_idx_i == st_idx_i));
  assign st_lim       = st_e.ready ? st_e.lim : sf_lim_i;
  assign st_abort_now = st_e.aborting || (abort_i && (abort_tag_i == st_e.tag));
  assign path_idle    = sq_empty && !st_busy && !el_drain_i;

  always_comb begin
    st_adv        = 1'b0;
    st_step       = 1'b0;
    st_none       = 1'b0;
    st_skip_abort = 1'b0;
    el_st_start   = 1'b0;
    if (st_live_i) begin
      if (!st_e.store || st_e.issued) begin
        st_step = 1'b1;
      end else if (el_busy_i && (el_idx_i == st_idx_i)) begin
        st_step = 1'b0;
      end else if (st_abort_now && st_e.elem && st_e.empty) begin
        // An element-path store with no element left completes and is counted
        st_none = path_idle && !bq_full;
        st_step = path_idle && !bq_full;
      end else if (st_abort_now) begin
        st_skip_abort = 1'b1;
        st_step       = 1'b1;
      end else if (st_e.elem && !st_e.empty) begin
        el_st_start = st_e.ready && wr_perm_i[st_e.tag] && !bq_full && el_ready_i && st_at_xl_i
                      && path_idle;
      end else if (st_rdy && !st_lim.none) begin
        if (sq_room) begin
          st_adv = 1'b1;
        end
      end else if (st_e.ready && wr_perm_i[st_e.tag] && !bq_full && path_idle) begin
        st_none = 1'b1;
        st_step = 1'b1;
      end
    end
  end

  assign st_adv_o        = st_adv;
  assign st_step_o       = st_step;
  assign st_none_o       = st_none;
  assign st_skip_abort_o = st_skip_abort;
  assign el_start_o      = el_st_start;

  always_comb begin
    sq_in           = '0;
    sq_in.tag       = st_e.tag;
    sq_in.base      = st_e.base[11:0];
    sq_in.rs        = st_e.rs;
    sq_in.eew       = st_e.eew;
    sq_in.masked    = st_e.masked;
    sq_in.eg0       = st_e.eg0;
    sq_in.two_pages = st_e.two_pages;
    sq_in.split     = st_e.split;
    sq_in.ppn       = st_e.ppn;
    sq_in.vstart    = st_e.vstart;
    sq_in.lim       = st_lim;
    sq_in.lo        = st_e.lo;
    sq_in.hi        = st_e.hi;
    sq_in.aborting  = 1'b0;
  end

  // Store queue head: start it once it may write, or end it at once when it was aborted
  // before it started
  assign head_abort = sq_head.aborting || (abort_i && (abort_tag_i == sq_head.tag));
  // The store data read's grant ends the store in work late in the cycle, so the start is formed
  // for both of its values and the grant is the last term
  assign st_start_ready = sq_valid && !head_abort && wr_perm_i[sq_head.tag] && !bq_full && rf_room
                          && !el_drain_i;
  assign st_start_granted = st_start_ready && (!st_busy || st_fin_granted);
  assign st_start_ungranted = st_start_ready && (!st_busy || st_fin_ungranted);
  assign st_start = st_start_ungranted || (rd_gnt_i && st_start_granted);
  assign sq_skip = sq_valid && head_abort && wr_perm_i[sq_head.tag] && !st_busy && rf_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_q      <= '0;
      sq_head_q <= '0;
      sq_tail_q <= '0;
    end else begin
      if (st_start || sq_skip) begin
        sq_head_q <= sq_head_q + 1'b1;
      end
      sq_tail_q <= sq_head_q + sq_survivors + SqPtrW'(st_adv);
      for (int i = 0; i < SqDepth; i++) begin
        if (sq_live[i] && abort_i && (abort_tag_i == sq_q[i].tag)) begin
          sq_q[i].aborting <= 1'b1;
        end
      end
      if (st_adv) begin
        sq_q[SqIdxW'(sq_head_q+sq_survivors)] <= sq_in;
      end
    end
  end

  // Store in the sequencer
  assign st_abort = act_abort_q || (abort_i && (abort_tag_i == act_tag_q));
  assign st_kill  = kill_i[act_tag_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_tag_q    <= '0;
      act_vstart_q <= '0;
      act_eew_q    <= '0;
      act_lim_q    <= '0;
      act_abort_q  <= 1'b0;
    end else if (st_start) begin
      act_tag_q    <= sq_head.tag;
      act_vstart_q <= sq_head.vstart;
      act_eew_q    <= sq_head.eew;
      act_lim_q    <= sq_head.lim;
      act_abort_q  <= 1'b0;
    end else if (st_abort) begin
      act_abort_q <= 1'b1;
    end
  end

  bv_lsu_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (st_start),
      .base_i         (sq_head.base),
      .rs_i           (sq_head.rs),
      .r0_i           (sq_head.lim.r0),
      .rlim_i         (sq_head.lim.rlim),
      .eew_i          (sq_head.eew),
      .masked_i       (sq_head.masked),
      .eg0_i          (sq_head.eg0),
      .cross_i        (sq_head.two_pages),
      .split_i        (sq_head.split),
      .ppn_i          (sq_head.ppn),
      .abort_i        (st_abort),
      .aborted_i      (act_abort_q),
      .kill_i         (st_kill),
      .v0_i           (v0_i),
      .q_req_o        (q_req_o),
      .q_eg_o         (q_eg_o),
      .q_masked_o     (q_masked_o),
      .q_first_eg_o   (q_first_eg_o),
      .q_gnt_i        (q_gnt_i),
      .sb_ok_i        (sb_ok_i),
      .rd_valid_o     (rd_valid_o),
      .rd_ok_o        (rd_valid_ok_o),
      .rd_no_ok_o     (rd_valid_no_ok_o),
      .rd_eg_o        (rd_eg_o),
      .rd_gnt_i       (rd_gnt_i),
      .rd_take_o      (rd_take_o),
      .rd_data_i      (rd_data_i),
      .aw_valid_o     (st_aw_valid),
      .aw_ready_i     (aw_ready_i),
      .aw_addr_o      (aw_addr_o),
      .aw_len_o       (aw_len_o),
      .w_valid_o      (w_valid_o),
      .w_room_i       (w_room_i),
      .w_data_o       (w_data_o),
      .w_strb_o       (w_strb_o),
      .w_last_o       (w_last_o),
      .busy_o         (st_busy),
      .fin_o          (st_fin),
      .fin_granted_o  (st_fin_granted),
      .fin_ungranted_o(st_fin_ungranted),
      .stopped_o      (st_stopped),
      .stop_byte_o    (st_stop_byte)
  );

  assign q_tag_o          = act_tag_q;
  assign q_start_o        = st_start;
  assign q_first_masked_o = sq_head.masked;
  assign q_first_tag_o    = sq_head.tag;
  assign tag_o            = act_tag_q;
  assign aw_valid_o       = st_aw_valid;
  assign st_aw_fire       = st_aw_valid && aw_ready_i;

  // End report. A stopped store resumes at its first element whose beat was not sent.
  assign stop_elem        = ElemW'(st_stop_byte >> act_eew_q);

  // The end of the busy store hangs on the data read's grant, and a skip only happens while no
  // store is busy, so the skip picks the report fields and the end only validates them
  always_comb begin
    rep_d = '0;
    if (sq_skip) begin
      rep_d.tag    = sq_head.tag;
      rep_d.intr   = 1'b1;
      rep_d.vstart = sq_head.vstart;
    end else begin
      rep_d.tag    = act_tag_q;
      rep_d.vstart = act_vstart_q;
      if (st_stopped) begin
        rep_d.intr = 1'b1;
        if (stop_elem > act_vstart_q) begin
          rep_d.vstart = stop_elem;
        end
      end else if (act_lim_q.fault) begin
        rep_d.exc    = 1'b1;
        rep_d.cause  = act_lim_q.cause;
        rep_d.tval   = act_lim_q.tval;
        rep_d.vstart = act_lim_q.fault_elem;
      end
    end
    rep_d.valid = st_fin || sq_skip;
  end

  // Report queue. The busy store's report needs a place too, so a store starts only with room
  // for it.
  assign rf_count = rf_tail_q - rf_head_q;
  assign rf_room = (RfPtrW'(rf_count + RfPtrW'(st_busy)) < RfPtrW'(RfDepth));
  assign open = OpenW'(sq_count) + OpenW'(st_busy) + OpenW'(rf_count);
  assign rf_pop = (rf_count != '0) && (open > handed_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_q      <= '0;
      rf_head_q <= '0;
      rf_tail_q <= '0;
    end else begin
      if (rep_d.valid) begin
        rf_q[RfIdxW'(rf_tail_q)] <= rep_d;
        rf_tail_q                <= rf_tail_q + 1'b1;
      end
      if (rf_pop) begin
        rf_head_q <= rf_head_q + 1'b1;
      end
    end
  end

  always_comb begin
    rep_o = rf_q[RfIdxW'(rf_head_q)];
    rep_o.valid = rf_pop;
  end

  assign open_o = open;

  // Store completion in program order. A push that is neither st_none nor el_st_start is a
  // store start, so those two pick the pushed fields and the late start only enables the push.
  bv_lsu_bq #(
      .Depth(BqDepth),
      .CntW (Cfg.CntW)
  ) u_bq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (st_start_ungranted || st_none || el_st_start),
      .push_granted_i(st_start_granted),
      .gnt_i         (rd_gnt_i),
      .push_lo_i     ((st_none || el_st_start) ? st_e.lo : sq_head.lo),
      .push_hi_i     ((st_none || el_st_start) ? st_e.hi : sq_head.hi),
      .push_sealed_i (st_none),
      .push_count_i  ((st_none || el_st_start) ? !st_e.lim.fault : !sq_head.lim.fault),
      .push_burst_i  (el_st_start && el_aw_fire_i),
      .full_o        (bq_full),
      .burst_i       (st_aw_fire || (el_aw_fire_i && !el_st_start)),
      .seal_i        (st_fin || (el_fin_i && el_store_i)),
      .seal_count_i  (el_fin_i ? el_normal_i : (!st_stopped && !act_lim_q.fault)),
      .b_done_i      (b_done_i),
      .chk_lo_i      (chk_lo_i),
      .chk_hi_i      (chk_hi_i),
      .chk_hit_o     (bq_hit),
      .done_cnt_o    (done_cnt_o)
  );

  assign chk_hit_o = bq_hit || sq_hit;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_aw_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_aw_valid |-> wr_perm_i[act_tag_q]);
  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_start && el_st_start));
  a_sq_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_count <= SqPtrW'(SqDepth));
  a_sq_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_adv |-> sq_room);
  a_sq_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (el_st_start || st_none) |-> sq_empty && !st_busy);
  a_one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_fin && sq_skip));
  a_rf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rep_d.valid |-> rf_count < RfPtrW'(RfDepth));
  a_open_handed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open >= handed_i);
  a_sq_kill_suffix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_adv |-> sq_survivors == sq_count);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
