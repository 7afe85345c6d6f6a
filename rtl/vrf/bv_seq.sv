// Sequencer of a pipelined unit: input queue, read front, operand buffer and issue/writeback.
// The owning unit classifies each micro-op (iterative or not, v0 as an operand or as a mask) and
// wires the lane datapaths.
module bv_seq
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg        = BvDefaultCfg,
    parameter  type         uop_t      = bv_uop_t,
    parameter  type         query_t    = bv_sb_query_t,
    parameter  type         prog_t     = bv_sb_rd_prog_t,
    parameter  type         fin_t      = bv_sb_fin_t,
    parameter  type         rd_req_t   = bv_vrf_rd_req_t,
    parameter  type         wr_ann_t   = bv_vrf_wr_ann_t,
    parameter  type         done_t     = bv_done_t,
    parameter  type         ctl_t      = bv_lane_ctl_t,
    parameter  type         opnd_t     = bv_lane_opnd_t,
    parameter  type         res_t      = bv_lane_res_t,
    parameter  int unsigned Latency    = 1,
    parameter  bit          HasIter    = 1'b0,
    parameter  int unsigned QueueDepth = 2,
    parameter  int unsigned BufDepth   = 3,
    localparam int unsigned Dlen       = dlen(Cfg),
    localparam int unsigned Lanes      = Cfg.Lanes,
    localparam int unsigned TagW       = tag_w(Cfg)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     uop_valid_i,
    output logic                                     uop_ready_o,
    input  uop_t                                     uop_i,
    // Classification of the micro-op about to start
    output uop_t                                     class_uop_o,
    input  bv_op_class_t                             class_i,
    input  logic         [ Cfg.Window-1:0]           kill_i,
    input  logic                                     abort_i,
    input  logic         [       TagW-1:0]           abort_tag_i,
    // Scoreboard
    output query_t                                   sb_query_o,
    input  logic                                     sb_ok_i,
    output prog_t                                    sb_rd_prog_o,
    output fin_t                                     sb_fin_o,
    // Register file
    output rd_req_t      [NumOperands-1:0]           vrf_rd_req_o,
    input  logic         [NumOperands-1:0]           vrf_rd_gnt_i,
    input  logic         [NumOperands-1:0][Dlen-1:0] vrf_rd_data_i,
    output wr_ann_t                                  vrf_wr_req_o,
    input  logic                                     vrf_wr_req_gnt_i,
    output wr_ann_t                                  vrf_wr_ann_o,
    output wr_ann_t                                  vrf_wr_fix_o,
    output logic                                     vrf_wr_full_o,
    output logic         [       Dlen-1:0]           vrf_wr_data_o,
    output logic         [     Dlen/8-1:0]           vrf_wr_be_o,
    output logic                                     resv_valid_o,
    output logic         [     SeqEgW-1:0]           resv_eg_o,
    input  logic                                     resv_gnt_i,
    input  logic         [   Cfg.Vlen-1:0]           v0_i,
    // Lanes
    output ctl_t                                     pipe_ctl_o,
    output ctl_t                                     pipe_ctl_next_o,
    output opnd_t        [      Lanes-1:0]           pipe_opnd_o,
    input  res_t         [      Lanes-1:0]           pipe_res_i,
    output ctl_t                                     iter_ctl_o,
    output opnd_t        [      Lanes-1:0]           iter_opnd_o,
    output logic                                     iter_kill_o,
    input  logic         [      Lanes-1:0]           iter_ready_i,
    input  res_t         [      Lanes-1:0]           iter_res_i,
    // Commit
    output done_t                                    done_o,
    output logic                                     idle_o
);

  // Commit holds abort until the named tag reports, so the request is used as a level
  logic            stop_valid;
  logic [TagW-1:0] stop_tag;

  assign stop_valid = abort_i;
  assign stop_tag   = abort_tag_i;

  // Input queue
  logic queue_valid;
  logic queue_ready;
  uop_t queue_uop;
  logic queue_empty;

  bv_uop_queue #(
      .Cfg  (Cfg),
      .uop_t(uop_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(uop_valid_i),
      .push_ready_o(uop_ready_o),
      .push_uop_i  (uop_i),
      .kill_i      (kill_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_ready),
      .pop_uop_o   (queue_uop),
      .empty_o     (queue_empty)
  );

  assign class_uop_o = queue_uop;

  // Read front
  logic                buf_free;
  logic                push;
  bv_step_t            push_step;
  logic                abandon;
  logic                front_idle;
  logic                dropped_valid;
  logic     [TagW-1:0] dropped_tag;
  logic                buf_empty;

  bv_seq_front #(
      .Cfg     (Cfg),
      .uop_t   (uop_t),
      .query_t (query_t),
      .prog_t  (prog_t),
      .rd_req_t(rd_req_t)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .uop_valid_i    (queue_valid),
      .uop_ready_o    (queue_ready),
      .uop_i          (queue_uop),
      .class_i        (class_i),
      .kill_i         (kill_i),
      .stop_valid_i   (stop_valid),
      .stop_tag_i     (stop_tag),
      .dropped_valid_i(dropped_valid),
      .dropped_tag_i  (dropped_tag),
      .sb_query_o     (sb_query_o),
      .sb_ok_i        (sb_ok_i),
      .sb_rd_prog_o   (sb_rd_prog_o),
      .fin_valid_i    (sb_fin_o.valid),
      .fin_tag_i      (sb_fin_o.tag),
      .rd_req_o       (vrf_rd_req_o),
      .rd_gnt_i       (vrf_rd_gnt_i),
      .buf_free_i     (buf_free),
      .push_o         (push),
      .push_step_o    (push_step),
      .abandon_o      (abandon),
      .idle_o         (front_idle)
  );

  // Operand buffer
  logic                  head_valid;
  logic                  head_dead;
  bv_step_t              head_step;
  opnd_t    [ Lanes-1:0] head_opnd;
  logic     [Dlen/8-1:0] head_be;
  logic     [  Dlen-1:0] head_vd;
  logic                  pop;
  logic                  next_ready;
  bv_step_t              next_step;
  logic     [Dlen/8-1:0] next_be;

  bv_opnd_buf #(
      .Cfg   (Cfg),
      .opnd_t(opnd_t),
      .Depth (BufDepth)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill_i),
      .push_i      (push),
      .push_step_i (push_step),
      .abandon_i   (abandon),
      .free_o      (buf_free),
      .rd_gnt_i    (vrf_rd_gnt_i),
      .rd_data_i   (vrf_rd_data_i),
      .v0_i        (v0_i),
      .head_valid_o(head_valid),
      .head_dead_o (head_dead),
      .head_step_o (head_step),
      .head_opnd_o (head_opnd),
      .head_be_o   (head_be),
      .head_vd_o   (head_vd),
      .pop_i       (pop),
      .next_ready_o(next_ready),
      .next_step_o (next_step),
      .next_be_o   (next_be),
      .empty_o     (buf_empty)
  );

  // Issue and writeback
  logic back_idle;

  bv_seq_back #(
      .Cfg     (Cfg),
      .ctl_t   (ctl_t),
      .opnd_t  (opnd_t),
      .res_t   (res_t),
      .wr_ann_t(wr_ann_t),
      .done_t  (done_t),
      .fin_t   (fin_t),
      .Latency (Latency),
      .HasIter (HasIter)
  ) u_back (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .stop_valid_i   (stop_valid),
      .stop_tag_i     (stop_tag),
      .drained_i      (front_idle && buf_empty),
      .dropped_valid_o(dropped_valid),
      .dropped_tag_o  (dropped_tag),
      .head_valid_i   (head_valid),
      .head_dead_i    (head_dead),
      .head_step_i    (head_step),
      .head_opnd_i    (head_opnd),
      .head_be_i      (head_be),
      .head_vd_i      (head_vd),
      .pop_o          (pop),
      .next_ready_i   (next_ready),
      .next_step_i    (next_step),
      .next_be_i      (next_be),
      .resv_valid_o   (resv_valid_o),
      .resv_eg_o      (resv_eg_o),
      .resv_gnt_i     (resv_gnt_i),
      .pipe_ctl_o     (pipe_ctl_o),
      .pipe_ctl_next_o(pipe_ctl_next_o),
      .pipe_opnd_o    (pipe_opnd_o),
      .pipe_res_i     (pipe_res_i),
      .iter_ctl_o     (iter_ctl_o),
      .iter_opnd_o    (iter_opnd_o),
      .iter_kill_o    (iter_kill_o),
      .iter_ready_i   (iter_ready_i),
      .iter_res_i     (iter_res_i),
      .wr_fix_o       (vrf_wr_fix_o),
      .wr_full_o      (vrf_wr_full_o),
      .wr_req_o       (vrf_wr_req_o),
      .wr_req_gnt_i   (vrf_wr_req_gnt_i),
      .wr_ann_o       (vrf_wr_ann_o),
      .wr_data_o      (vrf_wr_data_o),
      .wr_be_o        (vrf_wr_be_o),
      .done_o         (done_o),
      .fin_o          (sb_fin_o),
      .idle_o         (back_idle)
  );

  assign idle_o = queue_empty && front_idle && buf_empty && back_idle;

`ifndef SYNTHESIS
  a_done_fin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid == sb_fin_o.valid);
  a_done_not_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |-> !kill_i[done_o.tag]);
`endif

endmodule
