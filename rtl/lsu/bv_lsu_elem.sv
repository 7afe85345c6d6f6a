// Element-path engine. A load goes through address generation into the element load path, and
// a store runs address generation twice, first as a probe pass that only translates and then as
// the access pass that writes the segments below the first fault, with the probe's translations
// when they all fit. Once a load has sent its last read the engine takes the next access, while
// the load path still writes the older load's beats. The load path's register writes ask the
// scoreboard a cycle ahead on their own question, and the store data, v0 and index reads share
// the other.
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

    input logic [Cfg.Vlen-1:0] v0_i,

    // Scoreboard questions through the unit arbiter: reads now, register writes a cycle ahead
    output logic                                          q_req_o,
    output bv_pkg::bv_sb_query_t                          query_o,
    input  logic                                          q_gnt_i,
    input  logic                                          q_ok_i,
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

    // Translation
    output logic                                            xreq_valid_o,
    input  logic                                            xreq_ready_i,
    output logic                     [bv_lsu_pkg::VpnW-1:0] xreq_vpn_o,
    input  logic                                            xrsp_valid_i,
    input  bv_lsu_pkg::bv_lsu_page_t                        xrsp_i,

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
    output logic                            wb_busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] wb_idx_o,
    output logic [     bv_pkg::UopTagW-1:0] wb_tag_o,

    // Progress and outcome, issued for idx_o and finished for fin_idx_o
    output logic                                               issued_o,
    output logic                                               fin_o,
    output logic                    [$clog2(Cfg.PtqDepth)-1:0] fin_idx_o,
    output bv_lsu_pkg::bv_lsu_end_e                            result_o,
    output logic                    [   bv_lsu_pkg::ElemW-1:0] vstart_o,
    output logic                    [                     5:0] cause_o,
    output logic                    [                    63:0] tval_o
);

  import bv_pkg::*;
  import bv_lsu_pkg::*;

  localparam int unsigned IdxW = $clog2(Cfg.PtqDepth);

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StProbe,
    StAccessStart,
    StAccess
  } state_e;

  state_e                      state_q;
  bv_lsu_einst_t               inst_q;
  logic          [   IdxW-1:0] idx_q;

  // Probe result of a store
  logic                        pfault_q;
  logic          [  ElemW-1:0] pseg_q;
  logic          [        5:0] pcause_q;
  logic          [       63:0] ptval_q;

  // Address generation
  logic                        ag_start;
  bv_lsu_einst_t               ag_inst;
  logic                        ag_stop;
  logic                        ag_q_req;
  logic                        ag_q_v0;
  logic          [    EgW-1:0] ag_q_eg;
  logic                        ag_rd_valid;
  logic                        piece_valid;
  bv_lsu_piece_t               piece;
  bv_lsu_page_t                page;
  logic                        piece_ready;
  logic                        gen_done;
  logic                        gen_quiet;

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
  logic                        st_piece_ready;
  logic                        st_stop;
  logic                        st_q_req;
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
  logic                        gnt_st;
  logic                        gnt_ag;
  logic                        kill;

  assign kill = (state_q != StIdle) && kill_i[inst_q.tag];

  // Access pass of a store ends before the first segment that faulted in the probe
  always_comb begin
    ag_inst = start_i ? inst_i : inst_q;
    if ((state_q == StAccessStart) && pfault_q) begin
      ag_inst.evl = pseg_q;
    end
  end

  assign ag_start = (start_i && (state_q == StIdle)) || (state_q == StAccessStart);
  assign ld_start = start_i && !inst_i.store;
  assign st_start = (start_i && inst_i.store) || (state_q == StAccessStart);
  assign st_probe = (state_q == StIdle);
  assign ag_stop = (state_q == StLoad) ? ld_stop : st_stop;
  assign piece_ready = (state_q == StLoad) ? ld_piece_ready : st_piece_ready;

  bv_lsu_eagen #(
      .Cfg(Cfg)
  ) u_eagen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (ag_start),
      .inst_i       (ag_inst),
      .keep_i       (st_start && st_probe),
      .reuse_i      (state_q == StAccessStart),
      .stop_i       (ag_stop),
      .abort_i      (abort_all_i),
      .kill_i       (kill),
      .v0_i         (v0_i),
      .q_req_o      (ag_q_req),
      .q_v0_only_o  (ag_q_v0),
      .q_eg_o       (ag_q_eg),
      .q_gnt_i      (gnt_ag),
      .sb_ok_i      (q_ok_i),
      .rd_valid_o   (ag_rd_valid),
      .rd_gnt_i     (rd_idx_gnt_i),
      .rd_data_i    (rd_idx_i),
      .xreq_valid_o (xreq_valid_o),
      .xreq_ready_i (xreq_ready_i),
      .xreq_vpn_o   (xreq_vpn_o),
      .xrsp_valid_i (xrsp_valid_i),
      .xrsp_i       (xrsp_i),
      .piece_valid_o(piece_valid),
      .piece_o      (piece),
      .page_o       (page),
      .piece_ready_i(piece_ready),
      .done_o       (gen_done),
      .quiet_o      (gen_quiet)
  );

  bv_lsu_eld #(
      .Cfg(Cfg)
  ) u_eld (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (ld_start),
      .start_idx_i   (start_idx_i),
      .inst_i        (inst_i),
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
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (st_start),
      .probe_i      (st_probe),
      .inst_i       (ag_inst),
      .abort_i      (abort_i && ((state_q == StProbe) || (state_q == StAccess))),
      .kill_i       (kill),
      .piece_valid_i(piece_valid && ((state_q == StProbe) || (state_q == StAccess))),
      .piece_i      (piece),
      .page_i       (page),
      .piece_ready_o(st_piece_ready),
      .gen_done_i   (gen_done),
      .gen_quiet_i  (gen_quiet),
      .gen_stop_o   (st_stop),
      .q_req_o      (st_q_req),
      .q_eg_o       (st_q_eg),
      .q_gnt_i      (gnt_st),
      .sb_ok_i      (q_ok_i),
      .rd_valid_o   (st_rd_valid),
      .rd_gnt_i     (rd_data_gnt_i),
      .rd_data_i    (rd_data_i),
      .rd_prog_o    (st_rd_prog),
      .aw_valid_o   (aw_valid_o),
      .aw_ready_i   (aw_ready_i),
      .aw_addr_o    (aw_addr_o),
      .w_valid_o    (w_valid_o),
      .w_room_i     (w_room_i),
      .w_data_o     (w_data_o),
      .w_strb_o     (w_strb_o),
      .fin_o        (st_fin),
      .fault_o      (st_fault),
      .intr_o       (st_intr),
      .seg_o        (st_seg),
      .cause_o      (st_cause),
      .tval_o       (st_tval)
  );

  // Scoreboard questions: register writes of the oldest load on their own, then store data,
  // then v0 and index reads
  assign wr_q_req_o    = ld_q_req;
  assign wr_q_tag_o    = ld_wb_tag;
  assign wr_q_eg_o     = ld_q_eg;
  assign wr_q_masked_o = ld_wb_masked;
  assign gnt_st        = q_gnt_i && st_q_req;
  assign gnt_ag        = q_gnt_i && !st_q_req && ag_q_req;
  assign q_req_o       = st_q_req || ag_q_req;

  always_comb begin
    query_o       = '0;
    query_o.valid = q_req_o;
    query_o.tag   = inst_q.tag;
    if (st_q_req) begin
      query_o.rd_use   = {inst_q.masked, 3'b100};
      query_o.eg_vd_rd = st_q_eg;
    end else if (ag_q_v0) begin
      query_o.rd_use = 4'b1000;
    end else begin
      query_o.rd_use = {inst_q.masked, 3'b010};
      query_o.eg_vs2 = ag_q_eg;
    end
  end

  assign rd_idx_valid_o  = ag_rd_valid;
  assign rd_data_valid_o = st_rd_valid;
  assign rd_eg_o         = st_rd_valid ? st_q_eg : ag_q_eg;

  // Read progress of ordered reads; segment stores release their source at the end
  always_comb begin
    rd_prog_o = '0;
    if (ag_rd_valid && rd_idx_gnt_i) begin
      rd_prog_o.valid   = 1'b1;
      rd_prog_o.tag     = inst_q.tag;
      rd_prog_o.opnd    = OpndVs2;
      rd_prog_o.next_eg = ag_q_eg + 1'b1;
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
    end else if (kill) begin
      state_q <= StIdle;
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
          end
        end
        default: state_q <= StIdle;
      endcase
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
        fin_o = st_fin;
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

  // The issued report waits a cycle when an older load finishes, because both share the queue's
  // index port
  assign ready_o   = (state_q == StIdle) && ld_ready;
  assign busy_o    = (state_q != StIdle);
  assign idx_o     = idx_q;
  assign tag_o     = inst_q.tag;
  assign store_o   = inst_q.store && !ld_fin;
  assign issued_o  = (state_q == StLoad) && ld_issued && !ld_fin && !kill;
  assign wb_busy_o = ld_wb_busy;
  assign wb_idx_o  = ld_wb_idx;
  assign wb_tag_o  = ld_wb_tag;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);
  a_store_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && inst_i.store |-> ld_empty);
  a_one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issued_o && fin_o));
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
