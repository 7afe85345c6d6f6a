// Element-path engine. A load goes through address generation into the element load path, and
// a store runs address generation twice, first as a probe pass that only translates and then as
// the access pass that writes the segments below the first fault, with the probe's translations
// when they all fit. Once a load has sent its last read the engine takes the next access, while
// the load path still writes the older load's beats. There are two address generators, and while
// a load sends its reads the other one walks and translates the next queue entry if that is an
// element-path load, which then takes over the load path in the cycle the older load ends. Behind
// a store the other generator runs the next store's probe pass and then walks its access pass,
// which takes the store path in the cycle the older store sends its last piece. The load path's
// register writes ask the scoreboard a cycle ahead on their own question, and the store data, v0
// and index reads share the other.
module bv_lsu_elem #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [$clog2(Cfg.PtqDepth)-1:0] start_idx_i,
    input bv_lsu_pkg::bv_lsu_einst_t inst_i,
    input logic abort_i,  // the access in work is aborting
    input logic abort_all_i,  // translations are dropped
    input logic [Cfg.Window-1:0] kill_i,  // tags flushed this cycle
    input logic wb_go_i,  // older loads have the beats of theirs

    // Queue entries, for the load behind the one in work
    input bv_lsu_pkg::bv_lsu_entry_t [Cfg.PtqDepth-1:0] entries_i,
    input logic [Cfg.PtqDepth-1:0] valid_i,
    input logic [bv_pkg::UopTagW-1:0] head_tag_i,

    input logic [Cfg.Vlen-1:0] v0_i,

    // Scoreboard questions through the unit arbiter: reads now, register writes a cycle ahead
    output logic                                          q_req_o,
    output bv_pkg::bv_sb_query_t                          query_o,
    output bv_pkg::bv_sb_query_t                          data_want_o,    // before abort and kill
    output bv_pkg::bv_sb_query_t                          gen_query_o,    // index and v0 form
    input  logic                                          gen_gnt_i,      // gen_query_o answered
    input  logic                                          data_ok_i,      // data_want_o may be read
    output logic                                          wr_q_req_o,
    output logic                 [bv_pkg::tag_w(Cfg)-1:0] wr_q_tag_o,
    output logic                 [   bv_lsu_pkg::EgW-1:0] wr_q_eg_o,
    output logic                                          wr_q_masked_o,
    input  logic                                          wr_q_gnt_i,
    input  logic                                          sb_ok_i,

    // Register reads: index EGs on the vs2 slot, store data on the vd slot
    output logic                                           rd_idx_valid_o,
    output logic                                           rd_data_valid_o,
    output logic                   [  bv_lsu_pkg::EgW-1:0] rd_eg_o,
    output logic                   [  bv_pkg::UopTagW-1:0] rd_tag_o,
    input  logic                                           rd_idx_gnt_i,
    input  logic                                           rd_data_gnt_i,
    input  logic                   [bv_pkg::dlen(Cfg)-1:0] rd_idx_i,
    input  logic                   [bv_pkg::dlen(Cfg)-1:0] rd_data_i,
    output bv_pkg::bv_sb_rd_prog_t                         rd_prog_o,

    // Register writes
    output logic                           wr_ann_valid_o,
    output logic [    bv_lsu_pkg::EgW-1:0] wr_ann_eg_o,
    input  logic                           wr_gnt_i,
    output logic [  bv_pkg::dlen(Cfg)-1:0] wr_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] wr_be_o,

    // Translation, and the responses for the entries of the generators
    output logic                                                xreq_valid_o,
    input  logic                                                xreq_ready_i,
    output logic                     [    bv_lsu_pkg::VpnW-1:0] xreq_vpn_o,
    output logic                     [$clog2(Cfg.PtqDepth)-1:0] xreq_idx_o,
    output logic                     [     bv_pkg::UopTagW-1:0] xreq_tag_o,
    output logic                                                xreq_store_o,
    input  logic                                                xrsp_valid_i,
    input  logic                     [$clog2(Cfg.PtqDepth)-1:0] xrsp_idx_i,
    output logic                                                xrsp_mine_o,
    input  bv_lsu_pkg::bv_lsu_page_t                            xrsp_i,

    // Memory interface
    output logic                           ar_valid_o,
    input  logic                           ar_ready_i,
    output logic [                   63:0] ar_addr_o,
    input  logic                           r_valid_i,
    input  logic [  bv_pkg::dlen(Cfg)-1:0] r_data_i,
    input  logic                           r_err_i,
    output logic                           r_ready_o,
    output logic                           aw_valid_o,
    input  logic                           aw_ready_i,
    output logic [                   63:0] aw_addr_o,
    output logic                           w_valid_o,
    input  logic                           w_room_i,
    output logic [  bv_pkg::dlen(Cfg)-1:0] w_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] w_strb_o,

    // Access in work, and the load whose beats are taken
    output logic                            ready_o,
    output logic                            busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] idx_o,
    output logic [     bv_pkg::UopTagW-1:0] tag_o,
    output logic                            store_o,
    output logic                            drain_o,    // a reported store sends its last pieces
    output logic                            wb_busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] wb_idx_o,
    output logic [     bv_pkg::UopTagW-1:0] wb_tag_o,

    // Progress and outcome, issued for idx_o and finished for fin_idx_o
    output logic                                               issued_o,
    output logic                                               fin_o,
    output logic                                               fin_granted_o,    // fin_o if granted
    output logic                                               fin_ungranted_o,  // fin_o if not
    output logic                    [$clog2(Cfg.PtqDepth)-1:0] fin_idx_o,
    output bv_lsu_pkg::bv_lsu_end_e                            result_o,
    output logic                    [   bv_lsu_pkg::ElemW-1:0] vstart_o,
    output logic                    [                     5:0] cause_o,
    output logic                    [                    63:0] tval_o,

    // End of the writes of a store, for its completion count
    output logic seal_o,
    output logic seal_normal_o
);

  import bv_pkg::*;
  import bv_lsu_pkg::*;

  localparam int unsigned IdxW = $clog2(Cfg.PtqDepth);

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StProbe,
    StAccessStart,
    StAccess,
    StAhead,
    StDrain
  } state_e;

  state_e                      state_q;
  bv_lsu_einst_t               inst_q;
  logic          [   IdxW-1:0] idx_q;

  // Probe result of a store
  logic                        pfault_q;
  logic          [  ElemW-1:0] pseg_q;
  logic          [        5:0] pcause_q;
  logic          [       63:0] ptval_q;

  // Address generation of the access in work
  logic                        ag_start;
  bv_lsu_einst_t               ag_inst;
  logic                        ag_stop;
  logic                        piece_valid;
  bv_lsu_piece_t               piece;
  bv_lsu_page_t                page;
  logic                        piece_ready;
  logic                        gen_done;
  logic                        gen_quiet;

  // The generators, by role
  logic                        swap;
  logic                        cur_final;
  logic                        la_piece_valid;
  // Only the segment, address and fault bits of the piece behind are read
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_piece_t               la_piece;
  bv_lsu_page_t                la_page;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        la_gdone;
  logic                        la_quiet;
  logic                        la_busy;
  logic                        la_gstart;
  logic                        la_gstop;
  logic                        g_q_req;
  logic                        g_q_v0;
  logic          [    EgW-1:0] g_q_eg;
  logic          [UopTagW-1:0] g_q_tag;
  logic                        g_q_masked;
  logic                        g_rd_valid;

  // Next load, walked and translated ahead by the other generator
  logic                        la_q;
  logic          [   IdxW-1:0] la_idx_q;
  bv_lsu_einst_t               la_inst_q;
  logic          [   IdxW-1:0] next_idx;
  bv_lsu_entry_t               next_e;
  logic                        next_ok;
  logic                        next_fits;
  logic                        la_start;
  logic                        la_kill;
  logic                        la_ready;
  logic                        la_aborting;
  logic                        la_go;
  logic                        promote;

  // Probe pass of a store walked ahead, and its result
  logic                        la_probing_q;
  logic                        la_pfault_q;
  logic          [  ElemW-1:0] la_pseg_q;
  logic          [        5:0] la_pcause_q;
  logic          [       63:0] la_ptval_q;
  logic                        la_fault;
  logic                        la_take;
  logic                        la_fault_now;
  logic                        la_end_now;
  logic                        la_stop;
  logic                        la_probed;
  logic                        la_gone;
  logic                        adopt;
  logic                        adopt_reuse;
  logic                        ld_end;

  // Access pass of the store behind, walked after its probe and started before it may write
  logic                        la_done_q;
  logic                        la_walk_q;
  logic                        la_walk_start;
  logic          [   IdxW-1:0] la_gen_idx;
  logic                        ahead_ok;
  logic                        ahead_start;
  logic                        chain;
  logic                        drop;
  logic                        early;
  logic                        early_granted;
  logic                        early_ungranted;
  bv_lsu_einst_t               st_inst;

  // Load path
  logic                        ld_start;
  logic                        ld_ready;
  logic                        ld_empty;
  logic                        ld_wb_busy;
  logic          [   IdxW-1:0] ld_wb_idx;
  logic          [UopTagW-1:0] ld_wb_tag;
  logic                        ld_wb_masked;
  logic                        ld_fin_front;
  logic                        ld_piece_ready;
  logic                        ld_stop;
  logic                        ld_q_req;
  logic          [    EgW-1:0] ld_q_eg;
  logic                        ld_issued;
  logic                        ld_fin;
  bv_lsu_end_e                 ld_result;
  logic          [  ElemW-1:0] ld_vstart;
  logic          [        5:0] ld_cause;
  logic          [       63:0] ld_tval;

  // Store path
  logic                        st_start;
  logic                        st_probe;
  logic                        st_go;
  logic                        st_last;
  logic                        st_read_all;
  logic                        st_read_all_granted;
  logic                        st_read_all_ungranted;
  logic                        st_piece_valid;
  logic                        st_piece_ready;
  logic                        st_stop;
  logic                        st_q_req;
  logic                        st_q_want;
  logic          [    EgW-1:0] st_q_eg;
  logic                        st_rd_valid;
  logic                        st_rd_prog;
  logic                        st_fin;
  logic                        st_fault;
  logic                        st_intr;
  logic          [  ElemW-1:0] st_seg;
  logic          [        5:0] st_cause;
  logic          [       63:0] st_tval;

  // Read question selection
  logic                        kill;

  // A store that has reported its end is never killed, and its tag may be in use again
  assign kill = (state_q != StIdle) && (state_q != StDrain) && kill_i[inst_q.tag];
  assign drop = (state_q == StAhead) && entries_i[idx_q].finished;

  // Access pass of a store ends before the first segment that faulted in the probe
  always_comb begin
    ag_inst = start_i ? inst_i : inst_q;
    if ((state_q == StAccessStart) && pfault_q) begin
      ag_inst.evl = pseg_q;
    end
  end

  assign ag_start = (start_i && (state_q == StIdle) && !adopt) || (state_q == StAccessStart);
  assign ld_start = (start_i && !inst_i.store) || promote;
  assign st_start = (start_i && inst_i.store && !adopt) || (state_q == StAccessStart) || ahead_start;
  assign st_probe = (state_q == StIdle) && !ahead_start;
  assign st_inst = ahead_start ? la_inst_q : ag_inst;
  assign st_go = (state_q == StAccess) || (state_q == StDrain) || ((state_q == StAhead) && adopt);
  assign st_piece_valid = piece_valid && ((state_q == StProbe) || (state_q == StAccess)
                                          || (state_q == StAhead) || (state_q == StDrain));
  assign ag_stop = (state_q == StLoad) ? ld_stop : st_stop;
  assign piece_ready = (state_q == StLoad) ? ld_piece_ready : st_piece_ready;

  // Next entry in the queue: an element-path access younger than the one in work, not yet
  // begun. A load is walked ahead of a load that sends its reads, and the probe pass of a store
  // runs while the access pass of the store before it writes.
  assign next_idx = idx_q + 1'b1;
  assign next_e = entries_i[next_idx];
  assign next_ok = valid_i[next_idx] && !kill_i[next_e.tag] && next_e.elem && !next_e.empty
                   && !next_e.issued && !next_e.finished && !next_e.aborting
                   && (UopTagW'(next_e.tag - head_tag_i) > UopTagW'(inst_q.tag - head_tag_i));
  assign next_fits = ((state_q == StLoad) && !next_e.store)
                     || (((state_q == StProbe) || (state_q == StAccessStart) || (state_q == StAccess)
                          || (state_q == StAhead)) && next_e.store);
  assign la_start = !kill && !drop && !la_q && !la_busy && la_quiet && next_ok
                    && next_fits && !abort_all_i;

  // A load takes over once the load in work has sent its last read and reported that, and once
  // it may read or must stop. While an abort is on, a load that is not the aborted one waits
  // for its kill.
  assign la_kill = la_q && kill_i[la_inst_q.tag];
  assign la_ready = entries_i[la_idx_q].ready;
  assign la_aborting = entries_i[la_idx_q].aborting;
  assign la_go = la_q && !la_inst_q.store && !la_kill
                 && (la_aborting || (la_ready && !abort_all_i));
  assign promote = la_go && ld_ready && (((state_q == StLoad) && issued_o) || (state_q == StIdle));

  // The probe pass of a store takes every piece up to the first fault. An abort of the store
  // stops it, and the store sequencer then ends the store without the engine. Once the probe is
  // over the store sequencer starts the store as usual, and the engine goes straight to the
  // access pass with the translations kept by the probe.
  assign la_fault = la_page.page_fault || la_page.access_fault;
  assign la_stop = la_probing_q && la_aborting;
  assign la_take = la_probing_q && !la_stop && la_piece_valid && !la_fault;
  assign la_fault_now = la_probing_q && !la_stop && la_piece_valid && la_fault;
  assign la_end_now = la_probing_q && !la_stop && la_gdone && !la_piece_valid;
  assign la_gone = la_q && (entries_i[la_idx_q].finished || entries_i[la_idx_q].issued);

  // A store whose probe found no fault walks its access pass at once in the same generator,
  // with the probe's translations. A probe that faulted or was stopped leaves the generator
  // idle, and the store starts as before.
  assign la_walk_start = la_q && la_inst_q.store && la_done_q && !la_pfault_q && !la_walk_q
                         && !la_probing_q && !la_busy && la_quiet && !la_kill
                         && !la_gone;
  assign la_probed = la_q && la_inst_q.store && !la_probing_q
                     && (la_walk_q || (!(la_done_q && !la_pfault_q) && !la_busy
                                       && la_quiet));

  // The walked store takes the write path ahead of its start, once the engine is idle or in
  // the cycle the store before sends its last piece, and then writes from its start on.
  assign ahead_ok = la_q && la_inst_q.store && la_walk_q && !la_kill && !la_gone && !la_aborting;
  assign chain = (state_q == StDrain) && st_last && ahead_ok;
  assign ahead_start = ((state_q == StIdle) && ahead_ok) || chain;
  assign adopt = start_i && (((state_q == StIdle) && la_probed && (start_idx_i == la_idx_q))
                             || (state_q == StAhead));
  assign adopt_reuse = adopt && (state_q == StIdle) && !la_walk_q;

  // A store reports its end once its last piece has been read and no abort stops it, so that
  // commit passes write permission to the store behind while that piece is still sent. It is
  // sent whatever comes after. No earlier, because once the store retires nothing holds a
  // younger writer off its source registers.
  assign early = (state_q == StAccess) && st_read_all && !abort_i && !pfault_q && !kill;
  assign early_granted = (state_q == StAccess) && st_read_all_granted && !abort_i && !pfault_q
                         && !kill;
  assign early_ungranted = (state_q == StAccess) && st_read_all_ungranted && !abort_i && !pfault_q
                           && !kill;

  // Generators
  assign la_gen_idx = la_start ? next_idx : la_idx_q;
  assign swap = promote || adopt_reuse || ahead_start;
  assign la_gstart = la_start || la_walk_start;
  assign la_gstop = la_stop || la_fault_now || la_end_now || (la_walk_q && la_gone);

  bv_lsu_gen_pair #(
      .Cfg(Cfg)
  ) u_gen_pair (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .swap_i           (swap),
      .abort_all_i      (abort_all_i),
      .v0_i             (v0_i),
      .cur_start_i      (ag_start),
      .cur_inst_i       (ag_inst),
      .cur_idx_i        (start_i ? start_idx_i : idx_q),
      .cur_keep_i       (st_start && st_probe),
      .cur_reuse_i      (state_q == StAccessStart),
      .cur_stop_i       (ag_stop || chain || drop),
      .cur_kill_i       (kill),
      .cur_piece_ready_i(piece_ready),
      .cur_piece_valid_o(piece_valid),
      .cur_piece_o      (piece),
      .cur_page_o       (page),
      .cur_done_o       (gen_done),
      .cur_final_o      (cur_final),
      .cur_quiet_o      (gen_quiet),
      .la_start_i       (la_gstart),
      .la_inst_i        (la_start ? make_einst(next_e) : la_inst_q),
      .la_idx_i         (la_gen_idx),
      .la_keep_i        (la_start && next_e.store),
      .la_reuse_i       (la_walk_start),
      .la_stop_i        (la_gstop),
      .la_kill_i        (la_kill),
      .la_piece_ready_i (la_take),
      .la_piece_valid_o (la_piece_valid),
      .la_piece_o       (la_piece),
      .la_page_o        (la_page),
      .la_done_o        (la_gdone),
      .la_quiet_o       (la_quiet),
      .la_busy_o        (la_busy),
      .q_req_o          (g_q_req),
      .q_v0_o           (g_q_v0),
      .q_eg_o           (g_q_eg),
      .q_tag_o          (g_q_tag),
      .q_masked_o       (g_q_masked),
      .q_gnt_i          (gen_gnt_i && !st_q_req),
      .q_ok_i           (sb_ok_i),
      .rd_valid_o       (g_rd_valid),
      .rd_gnt_i         (rd_idx_gnt_i),
      .rd_data_i        (rd_idx_i),
      .xreq_valid_o     (xreq_valid_o),
      .xreq_ready_i     (xreq_ready_i),
      .xreq_vpn_o       (xreq_vpn_o),
      .xreq_idx_o       (xreq_idx_o),
      .xreq_tag_o       (xreq_tag_o),
      .xreq_store_o     (xreq_store_o),
      .xrsp_valid_i     (xrsp_valid_i),
      .xrsp_idx_i       (xrsp_idx_i),
      .xrsp_mine_o      (xrsp_mine_o),
      .xrsp_i           (xrsp_i)
  );

  bv_lsu_eld #(
      .Cfg(Cfg)
  ) u_eld (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (ld_start),
      .start_idx_i   (promote ? la_idx_q : start_idx_i),
      .inst_i        (promote ? la_inst_q : inst_i),
      .abort_i       (abort_i && (state_q == StLoad)),
      .kill_i        (kill_i),
      .piece_valid_i (piece_valid && (state_q == StLoad)),
      .piece_i       (piece),
      .page_i        (page),
      .piece_ready_o (ld_piece_ready),
      .gen_done_i    (gen_done),
      .gen_quiet_i   (gen_quiet),
      .gen_stop_o    (ld_stop),
      .ar_valid_o    (ar_valid_o),
      .ar_ready_i    (ar_ready_i),
      .ar_addr_o     (ar_addr_o),
      .wb_go_i       (wb_go_i),
      .r_valid_i     (r_valid_i),
      .r_data_i      (r_data_i),
      .r_err_i       (r_err_i),
      .r_ready_o     (r_ready_o),
      .q_req_o       (ld_q_req),
      .q_eg_o        (ld_q_eg),
      .q_gnt_i       (wr_q_gnt_i),
      .sb_ok_i       (sb_ok_i),
      .wr_ann_valid_o(wr_ann_valid_o),
      .wr_ann_eg_o   (wr_ann_eg_o),
      .wr_gnt_i      (wr_gnt_i),
      .wr_data_o     (wr_data_o),
      .wr_be_o       (wr_be_o),
      .ready_o       (ld_ready),
      .end_o         (ld_end),
      .empty_o       (ld_empty),
      .issued_o      (ld_issued),
      .wb_busy_o     (ld_wb_busy),
      .wb_idx_o      (ld_wb_idx),
      .wb_tag_o      (ld_wb_tag),
      .wb_masked_o   (ld_wb_masked),
      .fin_o         (ld_fin),
      .result_o      (ld_result),
      .vstart_o      (ld_vstart),
      .cause_o       (ld_cause),
      .tval_o        (ld_tval)
  );

  bv_lsu_est #(
      .Cfg(Cfg)
  ) u_est (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (st_start),
      .probe_i             (st_probe),
      .inst_i              (st_inst),
      .abort_i             (abort_i && ((state_q == StProbe) || (state_q == StAccess))),
      .kill_i              (kill || drop),
      .go_i                (st_go),
      .piece_valid_i       (st_piece_valid),
      .piece_i             (piece),
      .page_i              (page),
      .piece_ready_o       (st_piece_ready),
      .gen_done_i          (gen_done),
      .gen_final_i         (cur_final),
      .gen_quiet_i         (gen_quiet),
      .gen_stop_o          (st_stop),
      .q_req_o             (st_q_req),
      .q_want_o            (st_q_want),
      .q_eg_o              (st_q_eg),
      .q_ok_i              (data_ok_i),
      .rd_valid_o          (st_rd_valid),
      .rd_gnt_i            (rd_data_gnt_i),
      .rd_data_i           (rd_data_i),
      .rd_prog_o           (st_rd_prog),
      .aw_valid_o          (aw_valid_o),
      .aw_ready_i          (aw_ready_i),
      .aw_addr_o           (aw_addr_o),
      .w_valid_o           (w_valid_o),
      .w_room_i            (w_room_i),
      .w_data_o            (w_data_o),
      .w_strb_o            (w_strb_o),
      .last_o              (st_last),
      .read_all_o          (st_read_all),
      .read_all_granted_o  (st_read_all_granted),
      .read_all_ungranted_o(st_read_all_ungranted),
      .fin_o               (st_fin),
      .fault_o             (st_fault),
      .intr_o              (st_intr),
      .seg_o               (st_seg),
      .cause_o             (st_cause),
      .tval_o              (st_tval)
  );

  // Scoreboard questions: register writes of the oldest load on their own, then store data,
  // then v0 and index reads
  assign wr_q_req_o    = ld_q_req;
  assign wr_q_tag_o    = ld_wb_tag;
  assign wr_q_eg_o     = ld_q_eg;
  assign wr_q_masked_o = ld_wb_masked;
  assign q_req_o       = st_q_req || g_q_req;

  // The store data question hangs on commit's late abort, so the generators' question is
  // also given on its own, for their answer to be matched without the abort
  always_comb begin
    gen_query_o       = '0;
    gen_query_o.valid = g_q_req;
    gen_query_o.tag   = g_q_tag;
    if (g_q_v0) begin
      gen_query_o.rd_use = 4'b1000;
    end else begin
      gen_query_o.rd_use = {g_q_masked, 3'b010};
      gen_query_o.eg_vs2 = g_q_eg;
    end
  end

  always_comb begin
    query_o = gen_query_o;
    if (st_q_req) begin
      query_o       = data_want_o;
      query_o.valid = 1'b1;
    end
  end

  // Store data question as query_o gives it, without its abort, kill and go terms
  always_comb begin
    data_want_o          = '0;
    data_want_o.valid    = st_q_want;
    data_want_o.tag      = inst_q.tag;
    data_want_o.rd_use   = {inst_q.masked, 3'b100};
    data_want_o.eg_vd_rd = st_q_eg;
  end

  assign rd_idx_valid_o  = g_rd_valid;
  assign rd_data_valid_o = st_rd_valid;
  assign rd_eg_o         = st_rd_valid ? st_q_eg : g_q_eg;
  assign rd_tag_o        = st_rd_valid ? inst_q.tag : g_q_tag;

  // Read progress of ordered reads; segment stores release their source at the end
  always_comb begin
    rd_prog_o = '0;
    if (g_rd_valid && rd_idx_gnt_i) begin
      rd_prog_o.valid   = 1'b1;
      rd_prog_o.tag     = g_q_tag;
      rd_prog_o.opnd    = OpndVs2;
      rd_prog_o.next_eg = g_q_eg + 1'b1;
    end else if (st_rd_valid && rd_data_gnt_i && st_rd_prog) begin
      rd_prog_o.valid   = 1'b1;
      rd_prog_o.tag     = inst_q.tag;
      rd_prog_o.opnd    = OpndVd;
      rd_prog_o.next_eg = st_q_eg + 1'b1;
    end
  end

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      inst_q   <= '0;
      idx_q    <= '0;
      pfault_q <= 1'b0;
      pseg_q   <= '0;
      pcause_q <= '0;
      ptval_q  <= '0;
    end else if (kill || drop) begin
      state_q <= StIdle;
    end else if (promote) begin
      state_q <= StLoad;
      inst_q  <= la_inst_q;
      idx_q   <= la_idx_q;
    end else if (ahead_start) begin
      state_q  <= adopt ? StAccess : StAhead;
      inst_q   <= la_inst_q;
      idx_q    <= la_idx_q;
      pfault_q <= 1'b0;
    end else if (adopt_reuse) begin
      state_q  <= StAccessStart;
      inst_q   <= inst_i;
      idx_q    <= start_idx_i;
      pfault_q <= la_pfault_q;
      pseg_q   <= la_pseg_q;
      pcause_q <= la_pcause_q;
      ptval_q  <= la_ptval_q;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q  <= inst_i.store ? StProbe : StLoad;
            inst_q   <= inst_i;
            idx_q    <= start_idx_i;
            pfault_q <= 1'b0;
          end
        end
        StLoad: begin
          if (issued_o || ld_fin_front) begin
            state_q <= StIdle;
          end
        end
        StProbe: begin
          if (st_fin) begin
            pfault_q <= st_fault;
            pseg_q   <= st_seg;
            pcause_q <= st_cause;
            ptval_q  <= st_tval;
            state_q  <= st_intr ? StIdle : StAccessStart;
          end
        end
        StAccessStart: state_q <= StAccess;
        StAccess: begin
          if (st_fin) begin
            state_q <= StIdle;
          end else if (early) begin
            state_q <= StDrain;
          end
        end
        StAhead: begin
          if (adopt) begin
            state_q <= StAccess;
          end
        end
        StDrain: begin
          if (st_fin) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Look-ahead generator. A kill of the access in work also takes every younger one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_q         <= 1'b0;
      la_idx_q     <= '0;
      la_inst_q    <= '0;
      la_probing_q <= 1'b0;
      la_pfault_q  <= 1'b0;
      la_pseg_q    <= '0;
      la_pcause_q  <= '0;
      la_ptval_q   <= '0;
      la_done_q    <= 1'b0;
      la_walk_q    <= 1'b0;
    end else begin
      if (kill || la_kill || promote || ahead_start || (start_i && (state_q != StAhead))
          || (la_gone && !la_probing_q)) begin
        la_q         <= 1'b0;
        la_probing_q <= 1'b0;
        la_walk_q    <= 1'b0;
      end else if (la_start) begin
        la_q         <= 1'b1;
        la_idx_q     <= next_idx;
        la_inst_q    <= make_einst(next_e);
        la_probing_q <= next_e.store;
        la_pfault_q  <= 1'b0;
        la_done_q    <= 1'b0;
        la_walk_q    <= 1'b0;
      end else begin
        if (la_stop || la_fault_now || la_end_now) begin
          la_probing_q <= 1'b0;
        end
        if (la_fault_now || la_end_now) begin
          la_done_q <= 1'b1;
        end
        if (la_walk_start) begin
          la_walk_q <= 1'b1;
        end
        if (la_fault_now) begin
          la_pfault_q <= 1'b1;
          la_pseg_q   <= la_piece.seg;
          la_pcause_q <= fault_cause(1'b1, la_page.page_fault);
          la_ptval_q  <= la_piece.va;
        end
      end
    end
  end

  // Outcome. A load finishes from the load path, whatever access is in work.
  assign ld_fin_front = ld_fin && (ld_wb_idx == idx_q) && (state_q == StLoad);

  always_comb begin
    fin_o     = 1'b0;
    fin_idx_o = idx_q;
    result_o  = EndNormal;
    vstart_o  = inst_q.vstart;
    cause_o   = pcause_q;
    tval_o    = ptval_q;
    unique case (state_q)
      StIdle, StLoad: begin
        fin_o     = ld_fin;
        fin_idx_o = ld_wb_idx;
        result_o  = ld_result;
        vstart_o  = ld_vstart;
        cause_o   = ld_cause;
        tval_o    = ld_tval;
      end
      StProbe: begin
        fin_o    = st_fin && st_intr;
        result_o = EndIntr;
      end
      StAccess: begin
        fin_o = st_fin || early;
        if (st_intr) begin
          result_o = EndIntr;
          vstart_o = st_seg;
        end else if (st_fault) begin
          result_o = EndExc;
          vstart_o = st_seg;
          cause_o  = st_cause;
          tval_o   = st_tval;
        end else if (pfault_q) begin
          result_o = EndExc;
          vstart_o = pseg_q;
        end
      end
      default: ;
    endcase
  end

  // The end of an access pass that reports early hangs on the store data read's late grant, so
  // it is also given for both values of the grant
  always_comb begin
    fin_granted_o   = 1'b0;
    fin_ungranted_o = 1'b0;
    unique case (state_q)
      StIdle, StLoad: begin
        fin_granted_o   = ld_fin;
        fin_ungranted_o = ld_fin;
      end
      StProbe: begin
        fin_granted_o   = st_fin && st_intr;
        fin_ungranted_o = st_fin && st_intr;
      end
      StAccess: begin
        fin_granted_o   = st_fin || early_granted;
        fin_ungranted_o = st_fin || early_ungranted;
      end
      default: ;
    endcase
  end

  // The issued report waits a cycle when an older load finishes, because both share the queue's
  // index port. It goes out in the cycle the load ends when its translations are quiet, so the
  // next load can take over then. A load waiting in the look-ahead generator is the access in
  // work for the pointers of the queue.
  assign ready_o = ((state_q == StIdle) && ld_ready && (!la_q || la_probed))
                   || ((state_q == StAhead) && ld_ready);
  assign busy_o = ((state_q != StIdle) && (state_q != StAhead))
                  || ((state_q == StIdle) && la_q && !la_probed);
  assign drain_o = (state_q == StDrain);
  assign idx_o = ((state_q == StIdle) && la_q) ? la_idx_q : idx_q;
  assign tag_o = ((state_q == StIdle) && la_q) ? la_inst_q.tag : inst_q.tag;
  assign store_o = inst_q.store && !ld_fin;
  assign issued_o = (state_q == StLoad) && (ld_issued || (ld_end && gen_quiet)) && !ld_fin && !kill;
  assign wb_busy_o = ld_wb_busy;
  assign wb_idx_o = ld_wb_idx;
  assign wb_tag_o = ld_wb_tag;

  // A reported store closes its completion count with its last piece
  assign seal_o = ((state_q == StProbe) && st_fin && st_intr) || ((state_q == StAccess) && st_fin)
                  || ((state_q == StDrain) && (chain || st_fin));
  assign seal_normal_o = (state_q == StDrain) || (result_o == EndNormal);

`ifndef SYNTHESIS
  // The entry behind the one in work is the next slot
  initial assert ((Cfg.PtqDepth & (Cfg.PtqDepth - 1)) == 0);

  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);
  a_store_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && inst_i.store |-> ld_empty);
  a_one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issued_o && fin_o));
  a_look_ahead_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    la_q && !la_inst_q.store |-> (state_q == StIdle) || (state_q == StLoad));
  a_look_ahead_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    la_q && la_inst_q.store |-> (state_q != StLoad));
  a_adopt_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adopt |-> inst_i.store
    && (inst_i.tag == ((state_q == StAhead) ? inst_q.tag : la_inst_q.tag)));
  a_start_is_look_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && la_probed && (state_q == StIdle) |-> start_idx_i == la_idx_q);
  a_start_ahead_adopts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && (state_q == StAhead) |-> adopt
    && (start_idx_i == idx_q));
  a_walked_store_goes_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adopt && (state_q == StIdle) && la_walk_q |-> ahead_ok);
  a_ahead_no_other_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ahead_start && start_i && !adopt));
  a_ahead_probe_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ahead_start |-> la_done_q && !la_pfault_q);
  a_no_write_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StAhead) |-> (adopt || !aw_valid_o) && !fin_o && !seal_o);
  a_drain_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StDrain) |-> !fin_o);
  a_early_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early |-> result_o == EndNormal);
  a_seal_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seal_o |-> inst_q.store);
  a_kill_takes_look_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill && la_q |-> la_kill);
  a_promote_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) promote |-> gen_quiet);
  a_look_ahead_no_piece_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) la_q && !la_inst_q.store |-> !la_take);
  a_one_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ld_q_req && st_q_req));
  a_no_store_data_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StLoad) |-> !aw_valid_o && !w_valid_o);
  a_no_read_in_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o && store_o |-> !ar_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
