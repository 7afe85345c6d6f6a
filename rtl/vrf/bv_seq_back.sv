// Issue and writeback half of a pipelined unit's sequencer.
// A step whose operands are present issues into the lanes once its destination bank's write slot
// is reserved for the cycle the result leaves the fixed-latency pipeline; the write is announced
// a cycle before. A one-stage pipeline reserves its slot in the cycle before issue, for the step
// that will be at the head of the operand buffer then, so that its announce leaves a register. Narrowing results are assembled over two steps and mask results are merged into
// the old destination EG. Steps of the iterative datapath (divide, square root) run one EG at a
// time; a finished EG requests its write slot, announces from a register in the next cycle and
// writes in the one after. Flags accrue per instruction and the final write reports completion.
module bv_seq_back
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter  type         step_t   = bv_step_t,
    parameter  type         ctl_t    = bv_lane_ctl_t,
    parameter  type         opnd_t   = bv_lane_opnd_t,
    parameter  type         res_t    = bv_lane_res_t,
    parameter  type         wr_ann_t = bv_vrf_wr_ann_t,
    parameter  type         done_t   = bv_done_t,
    parameter  type         fin_t    = bv_sb_fin_t,
    parameter  int unsigned Latency  = 1,
    parameter  bit          HasIter  = 1'b0,
    localparam int unsigned Dlen     = dlen(Cfg),
    localparam int unsigned Lanes    = Cfg.Lanes,
    localparam int unsigned TagW     = tag_w(Cfg)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic    [Cfg.Window-1:0] kill_i,
    input  logic                     stop_valid_i,
    input  logic    [      TagW-1:0] stop_tag_i,
    input  logic                     drained_i,
    output logic                     dropped_valid_o,
    output logic    [      TagW-1:0] dropped_tag_o,
    // Operand buffer head
    input  logic                     head_valid_i,
    input  logic                     head_dead_i,
    input  step_t                    head_step_i,
    input  opnd_t   [     Lanes-1:0] head_opnd_i,
    input  logic    [    Dlen/8-1:0] head_be_i,
    input  logic    [      Dlen-1:0] head_vd_i,
    output logic                     pop_o,
    // Head of the next cycle, read by a one-stage pipeline only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     next_ready_i,
    input  step_t                    next_step_i,
    input  logic    [    Dlen/8-1:0] next_be_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Write-slot reservation
    output logic                     resv_valid_o,
    output logic    [    SeqEgW-1:0] resv_eg_o,
    input  logic                     resv_gnt_i,
    // Pipelined lanes
    output ctl_t                     pipe_ctl_o,
    output ctl_t                     pipe_ctl_next_o,
    output opnd_t   [     Lanes-1:0] pipe_opnd_o,
    input  res_t    [     Lanes-1:0] pipe_res_i,
    // Iterative lanes
    output ctl_t                     iter_ctl_o,
    output opnd_t   [     Lanes-1:0] iter_opnd_o,
    output logic                     iter_kill_o,
    input  logic    [     Lanes-1:0] iter_ready_i,
    input  res_t    [     Lanes-1:0] iter_res_i,
    // Register file writes
    output wr_ann_t                  wr_fix_o,
    output logic                     wr_full_o,
    output wr_ann_t                  wr_req_o,
    input  logic                     wr_req_gnt_i,
    output wr_ann_t                  wr_ann_o,
    output logic    [      Dlen-1:0] wr_data_o,
    output logic    [    Dlen/8-1:0] wr_be_o,
    // Completion
    output done_t                    done_o,
    output fin_t                     fin_o,
    output logic                     idle_o
);

  localparam int unsigned DlenLog = $clog2(Dlen);

  typedef logic [Lanes-1:0][7:0] lane_bits_t;

  typedef struct packed {
    step_t             step;
    logic [Dlen/8-1:0] be;
    logic [Dlen-1:0]   vd;
    lane_bits_t        active;
  } track_t;

  // Iterative datapath: one EG at a time, the lanes finish in any order
  typedef struct packed {
    step_t             step;
    logic [Dlen/8-1:0] be;
  } iter_t;

  typedef struct packed {
    step_t             step;
    logic [Dlen/8-1:0] be;
    logic [Dlen-1:0]   data;
    logic              vxsat;
    logic [4:0]        fflags;
  } iter_wb_t;

  iter_t                      iter_q;
  logic                       iter_valid_q;
  logic                       iwb_valid_q;
  logic                       iwb_ann_q;
  logic                       iwb_writing_q;
  logic     [Lanes-1:0]       iter_got_q;
  logic     [Lanes-1:0][63:0] iter_data_q;
  logic                       iter_vxsat_q;
  logic     [      4:0]       iter_fflags_q;
  iter_wb_t                   iwb_q;
  logic                       iter_all;
  logic                       iter_move;
  logic                       iter_stop;
  logic                       iter_killed;
  logic                       iwb_killed;
  logic                       iwb_write;
  logic                       iwb_finish;
  logic     [Lanes-1:0]       iter_res_valid;
  logic     [Lanes-1:0]       iter_res_vxsat;
  logic     [      4:0]       iter_fflags_now;

  always_comb begin
    iter_fflags_now = '0;
    for (int j = 0; j < Lanes; j++) begin
      iter_res_valid[j] = iter_res_i[j].valid;
      iter_res_vxsat[j] = iter_res_i[j].vxsat;
      if (iter_res_i[j].valid) begin
        iter_fflags_now = iter_fflags_now | iter_res_i[j].fflags;
      end
    end
  end


  // Issue
  track_t [Latency:1] trk_q;
  logic [Latency:1] trk_valid_q;
  logic head_live;
  logic drop_valid_q;
  logic [TagW-1:0] drop_tag_q;
  logic drop;
  logic convert;
  logic iter_step;
  logic iter_idle;
  logic pipe_empty;
  logic issue_pipe;
  logic issue_iter;
  step_t issue_step;

  assign head_live = head_valid_i && !head_dead_i;
  assign drop = head_valid_i && !head_dead_i && drop_valid_q && (drop_tag_q == head_step_i.tag);
  // A step whose write was announced ahead issues with that write. The stop then takes the
  // next boundary, and the step's EG counts below the reported vstart.
  logic slot_held;

  assign convert   = head_live && !drop && !slot_held && stop_valid_i &&
      (stop_tag_i == head_step_i.tag) && head_step_i.boundary && !head_step_i.term;
  assign iter_step = HasIter && head_step_i.iter && !convert;

  always_comb begin
    issue_step = head_step_i;
    if (convert) begin
      issue_step.term = 1'b1;
      issue_step.intr = 1'b1;
      issue_step.last = 1'b1;
      issue_step.wr   = 1'b0;
    end
  end

  // The pipeline and the iterative datapath never hold work at the same time, so their writes
  // and completions stay in order and never meet on the write port.
  logic slot_ok;

  if (Latency == 1) begin : g_resv_ahead
    // A step killed after its reservation still has its announce out. Its write carries no byte
    // enables, and every reader of it is younger and killed with it. A step of a stopped
    // instruction is dropped and a step where an abort may stop is converted, so neither
    // reserves.
    logic    pre_ok_q;
    wr_ann_t pre_ann_q;
    logic    pre_full_q;

    assign resv_valid_o = next_ready_i && !kill_i[next_step_i.tag] && next_step_i.wr &&
        !next_step_i.term && !(drop_valid_q && (drop_tag_q == next_step_i.tag)) &&
        !(issue_pipe && issue_step.intr && (head_step_i.tag == next_step_i.tag)) &&
        !(stop_valid_i && (stop_tag_i == next_step_i.tag) && next_step_i.boundary);
    assign resv_eg_o = next_step_i.dst_eg;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pre_ok_q   <= 1'b0;
        pre_ann_q  <= '0;
        pre_full_q <= 1'b0;
      end else begin
        pre_ok_q        <= resv_valid_o && resv_gnt_i;
        pre_ann_q       <= '0;
        pre_ann_q.valid <= resv_valid_o && resv_gnt_i;
        pre_ann_q.tag   <= next_step_i.tag;
        pre_ann_q.eg    <= next_step_i.dst_eg;
        pre_full_q      <= (next_be_i == '1) && !next_step_i.narrow && !next_step_i.dst_mask;
      end
    end

    assign slot_ok   = pre_ok_q;
    assign slot_held = pre_ok_q;
    assign wr_fix_o  = pre_ann_q;
    assign wr_full_o = pre_ok_q && pre_full_q;
  end else begin : g_resv_issue
    // Only the tag, EG and write flag of these steps are used
    /* verilator lint_off UNUSEDSIGNAL */
    step_t ann_step;
    /* verilator lint_on UNUSEDSIGNAL */
    logic  ann_valid;

    assign resv_valid_o = head_live && !drop && !iter_step && issue_step.wr && iter_idle;
    assign resv_eg_o = head_step_i.dst_eg;
    assign slot_ok = resv_gnt_i;
    assign slot_held = 1'b0;

    // Announce one cycle before the result leaves the pipeline
    assign ann_step = trk_q[Latency-1].step;
    assign ann_valid = trk_valid_q[Latency-1];

    // The announce leaves the stage register as it is. A kill in the announce cycle still drops
    // the write's byte enables in the next cycle, and every reader of it is younger and killed
    // with it.
    always_comb begin
      wr_fix_o       = '0;
      wr_fix_o.valid = ann_valid && ann_step.wr;
      wr_fix_o.tag   = ann_step.tag;
      wr_fix_o.eg    = ann_step.dst_eg;
    end

    assign wr_full_o = 1'b0;
  end

  assign issue_pipe = head_live && !drop && !iter_step && iter_idle && (!issue_step.wr || slot_ok);
  assign issue_iter = head_live && !drop && iter_step && pipe_empty && iter_idle && (&iter_ready_i);
  assign pop_o = issue_pipe || issue_iter || head_dead_i || drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_tag_q   <= '0;
    end else begin
      // No step of the stopped tag is left once another tag reaches the head or the front and
      // the buffer are empty. Clearing then keeps a later owner of the tag from being dropped.
      if ((head_live && drop_valid_q && (drop_tag_q != head_step_i.tag)) || drained_i) begin
        drop_valid_q <= 1'b0;
      end
      if (issue_pipe && issue_step.intr) begin
        drop_valid_q <= 1'b1;
        drop_tag_q   <= head_step_i.tag;
      end
      if (iter_stop) begin
        drop_valid_q <= 1'b1;
        drop_tag_q   <= iter_q.step.tag;
      end
    end
  end

  assign dropped_valid_o = drop_valid_q;
  assign dropped_tag_o   = drop_tag_q;

  always_comb begin
    pipe_ctl_o       = issue_step.ctl;
    pipe_ctl_o.valid = issue_pipe && !issue_step.term;
    pipe_ctl_o.tag   = head_step_i.tag;
    pipe_opnd_o      = head_opnd_i;
    iter_ctl_o       = issue_step.ctl;
    iter_ctl_o.valid = issue_iter;
    iter_ctl_o.tag   = head_step_i.tag;
    iter_opnd_o      = head_opnd_i;
  end

  // Control of the step at the head in the next cycle, which a one-stage lane decodes ahead. A
  // step pushed in this cycle cannot issue in the next, so the stale entry it replaces is harmless.
  always_comb begin
    pipe_ctl_next_o       = next_step_i.ctl;
    pipe_ctl_next_o.valid = next_ready_i;
    pipe_ctl_next_o.tag   = next_step_i.tag;
  end

  // Pipeline tracking, stage i holds the step issued i cycles ago
  track_t trk_in;
  logic   trk_in_valid;

  assign trk_in_valid = issue_pipe;

  always_comb begin
    trk_in      = '0;
    trk_in.step = issue_step;
    trk_in.be   = head_be_i;
    trk_in.vd   = head_vd_i;
    for (int j = 0; j < Lanes; j++) begin
      trk_in.active[j] = head_opnd_i[j].active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 1; i <= Latency; i++) begin
        trk_valid_q[i] <= 1'b0;
      end
    end else begin
      trk_valid_q[1] <= trk_in_valid && !kill_i[trk_in.step.tag];
      for (int i = 2; i <= Latency; i++) begin
        trk_valid_q[i] <= trk_valid_q[i-1] && !kill_i[trk_q[i-1].step.tag];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    trk_q[1].step   <= trk_in.step;
    trk_q[1].be     <= trk_in.be;
    trk_q[1].vd     <= trk_in.vd;
    trk_q[1].active <= trk_in.active;
    for (int i = 2; i <= Latency; i++) begin
      trk_q[i].step   <= trk_q[i-1].step;
      trk_q[i].be     <= trk_q[i-1].be;
      trk_q[i].vd     <= trk_q[i-1].vd;
      trk_q[i].active <= trk_q[i-1].active;
    end
  end

  always_comb begin
    pipe_empty = 1'b1;
    for (int i = 1; i <= Latency; i++) begin
      if (trk_valid_q[i]) begin
        pipe_empty = 1'b0;
      end
    end
  end

  // Pipeline writeback
  track_t               wb;
  logic                 wb_valid;
  logic                 wb_live;
  logic   [ Dlen/2-1:0] narrow_now;
  logic   [   Dlen-1:0] step_bits;
  logic   [   Dlen-1:0] step_act;
  logic   [   Dlen-1:0] mask_base;
  logic   [   Dlen-1:0] mask_merged;
  logic   [   Dlen-1:0] pipe_data;
  logic   [ Dlen/8-1:0] pipe_be;
  logic   [        3:0] work_log;
  logic   [        3:0] lane_log;
  logic                 pipe_vxsat;
  logic   [        4:0] pipe_fflags;

  logic   [   Dlen-1:0] mask_acc_q;
  logic   [ Dlen/2-1:0] narrow_acc_q;
  logic   [Dlen/16-1:0] narrow_be_q;
  logic                 narrow_valid_q;
  logic   [   TagW-1:0] narrow_tag_q;

  assign wb       = trk_q[Latency];
  assign wb_valid = trk_valid_q[Latency];
  assign wb_live  = wb_valid && !wb.step.term;
  assign work_log = 4'(wb.step.ctl.sew) + 4'd3 + 4'(wb.step.ctl.dst_wide | wb.step.ctl.vs2_wide);
  assign lane_log = 4'd6 - work_log;

  always_comb begin
    step_bits = '0;
    step_act = '0;
    pipe_vxsat = 1'b0;
    pipe_fflags = '0;
    for (int j = 0; j < Lanes; j++) begin
      narrow_now[j*32+:32] = pipe_res_i[j].data[31:0];
      for (int i = 0; i < 8; i++) begin
        if (i < (1 << lane_log)) begin
          step_bits[(j<<lane_log)+i] = pipe_res_i[j].mask[i];
          step_act[(j<<lane_log)+i]  = wb.active[j][i];
        end
      end
      pipe_vxsat  = pipe_vxsat | pipe_res_i[j].vxsat;
      pipe_fflags = pipe_fflags | pipe_res_i[j].fflags;
    end
  end

  // Mask results land at bit elem0 of the destination EG
  always_comb begin
    logic [DlenLog-1:0] offset;
    logic [Dlen-1:0]    place_bits;
    logic [Dlen-1:0]    place_act;
    offset      = wb.step.elem0[DlenLog-1:0];
    place_bits  = step_bits << offset;
    place_act   = step_act << offset;
    mask_base   = wb.step.mask_first ? wb.vd : mask_acc_q;
    mask_merged = (mask_base & ~place_act) | (place_bits & place_act);
  end

  always_comb begin
    pipe_be = wb.be;
    for (int j = 0; j < Lanes; j++) begin
      pipe_data[j*64+:64] = pipe_res_i[j].data;
    end
    if (wb.step.dst_mask) begin
      pipe_data = mask_merged;
    end else if (wb.step.narrow) begin
      if (wb.step.step[0]) begin
        pipe_data = {narrow_now, narrow_acc_q};
        if (narrow_valid_q && (narrow_tag_q == wb.step.tag)) begin
          pipe_be[Dlen/16-1:0] = narrow_be_q;
        end
      end else begin
        pipe_data = {{(Dlen / 2) {1'b0}}, narrow_now};
      end
    end
    if (!wb_live || !wb.step.wr) begin
      pipe_be = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      narrow_valid_q <= 1'b0;
      narrow_tag_q   <= '0;
    end else if (wb_live && wb.step.narrow) begin
      narrow_valid_q <= !wb.step.step[0] && !wb.step.wr;
      narrow_tag_q   <= wb.step.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_live && wb.step.dst_mask) begin
      mask_acc_q <= mask_merged;
    end
    if (wb_live && wb.step.narrow && !wb.step.step[0]) begin
      narrow_acc_q <= narrow_now;
      narrow_be_q  <= wb.be[Dlen/16-1:0];
    end
  end

  assign iter_all = iter_valid_q && ((iter_got_q | iter_res_valid) == '1);
  assign iter_killed = iter_valid_q && kill_i[iter_q.step.tag];
  assign iter_stop   = HasIter && iter_valid_q && !iter_killed && !iwb_valid_q &&
      stop_valid_i && (stop_tag_i == iter_q.step.tag);
  assign iter_move = iter_all && !iter_killed && !iwb_valid_q && !iter_stop;
  assign iter_kill_o = iter_killed || iter_stop;
  assign iwb_killed = iwb_valid_q && kill_i[iwb_q.step.tag];
  assign iwb_write = iwb_valid_q && iwb_writing_q;
  assign iwb_finish = iwb_valid_q && !iwb_killed && (iwb_write || !iwb_q.step.wr);
  assign iter_idle = !iter_valid_q && !iwb_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_valid_q  <= 1'b0;
      iter_got_q    <= '0;
      iter_vxsat_q  <= 1'b0;
      iter_fflags_q <= '0;
      iwb_valid_q   <= 1'b0;
      iwb_ann_q     <= 1'b0;
      iwb_writing_q <= 1'b0;
    end else begin
      if (issue_iter) begin
        iter_valid_q  <= 1'b1;
        iter_got_q    <= '0;
        iter_vxsat_q  <= 1'b0;
        iter_fflags_q <= '0;
      end else if (iter_valid_q) begin
        for (int j = 0; j < Lanes; j++) begin
          if (iter_res_i[j].valid) begin
            iter_got_q[j] <= 1'b1;
            iter_vxsat_q  <= iter_vxsat_q | iter_res_i[j].vxsat;
          end
        end
        iter_fflags_q <= iter_fflags_q | iter_fflags_now;
        if (iter_killed || iter_stop || iter_move) begin
          iter_valid_q <= 1'b0;
        end
      end

      if (iter_move || iter_stop) begin
        iwb_valid_q   <= 1'b1;
        iwb_ann_q     <= 1'b0;
        iwb_writing_q <= 1'b0;
      end else if (iwb_killed || iwb_finish) begin
        iwb_valid_q   <= 1'b0;
        iwb_ann_q     <= 1'b0;
        iwb_writing_q <= 1'b0;
      end else if (iwb_ann_q) begin
        iwb_ann_q     <= 1'b0;
        iwb_writing_q <= 1'b1;
      end else if (wr_req_o.valid && wr_req_gnt_i) begin
        iwb_ann_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_iter) begin
      iter_q.step <= head_step_i;
      iter_q.be   <= head_be_i;
    end
    for (int j = 0; j < Lanes; j++) begin
      if (iter_valid_q && iter_res_i[j].valid) begin
        iter_data_q[j] <= iter_res_i[j].data;
      end
    end
    if (iter_move) begin
      iwb_q.step <= iter_q.step;
      iwb_q.be   <= iter_q.be;
      for (int j = 0; j < Lanes; j++) begin
        iwb_q.data[j*64+:64] <= iter_res_i[j].valid ? iter_res_i[j].data : iter_data_q[j];
      end
      iwb_q.vxsat  <= iter_vxsat_q | (|(iter_res_valid & iter_res_vxsat));
      iwb_q.fflags <= iter_fflags_q | iter_fflags_now;
    end else if (iter_stop) begin
      iwb_q.step      <= iter_q.step;
      iwb_q.step.term <= 1'b1;
      iwb_q.step.intr <= 1'b1;
      iwb_q.step.last <= 1'b1;
      iwb_q.step.wr   <= 1'b0;
      iwb_q.be        <= '0;
      iwb_q.vxsat     <= 1'b0;
      iwb_q.fflags    <= '0;
    end
  end

  // Write request and the announce that follows its grant
  always_comb begin
    wr_req_o = '0;
    wr_req_o.valid = HasIter && iwb_valid_q && iwb_q.step.wr && !iwb_ann_q && !iwb_writing_q &&
        !iwb_killed;
    wr_req_o.tag = iwb_q.step.tag;
    wr_req_o.eg = iwb_q.step.dst_eg;
    wr_ann_o = '0;
    wr_ann_o.valid = iwb_ann_q;
    wr_ann_o.tag = iwb_q.step.tag;
    wr_ann_o.eg = iwb_q.step.dst_eg;
  end

  // Write data of this cycle
  always_comb begin
    wr_data_o = pipe_data;
    wr_be_o   = pipe_be;
    if (iwb_write) begin
      wr_data_o = iwb_q.data;
      wr_be_o   = iwb_killed ? '0 : iwb_q.be;
    end
  end

  // Flags accrue over the steps of one instruction
  logic             flag_valid_q;
  logic  [TagW-1:0] flag_tag_q;
  logic             flag_vxsat_q;
  logic  [     4:0] flag_fflags_q;
  logic             step_flags;
  /* verilator lint_off UNUSEDSIGNAL */
  step_t            fin_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             fin_now;
  logic             new_vxsat;
  logic  [     4:0] new_fflags;

  always_comb begin
    fin_now    = 1'b0;
    fin_step   = wb.step;
    step_flags = 1'b0;
    new_vxsat  = 1'b0;
    new_fflags = '0;
    if (wb_valid) begin
      step_flags = 1'b1;
      fin_now    = wb.step.last && !kill_i[wb.step.tag];
      if (wb_live) begin
        new_vxsat  = pipe_vxsat;
        new_fflags = pipe_fflags;
      end
    end else if (iwb_finish) begin
      step_flags = 1'b1;
      fin_now    = iwb_q.step.last;
      fin_step   = iwb_q.step;
      new_vxsat  = iwb_q.vxsat;
      new_fflags = iwb_q.fflags;
    end
    if (step_flags && flag_valid_q && (flag_tag_q == fin_step.tag)) begin
      new_vxsat  = new_vxsat | flag_vxsat_q;
      new_fflags = new_fflags | flag_fflags_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_valid_q  <= 1'b0;
      flag_tag_q    <= '0;
      flag_vxsat_q  <= 1'b0;
      flag_fflags_q <= '0;
    end else if (step_flags) begin
      flag_valid_q  <= !fin_now && !kill_i[fin_step.tag];
      flag_tag_q    <= fin_step.tag;
      flag_vxsat_q  <= new_vxsat;
      flag_fflags_q <= new_fflags;
    end else if (kill_i[flag_tag_q]) begin
      flag_valid_q <= 1'b0;
    end
  end

  // Completion
  always_comb begin
    done_o        = '0;
    done_o.valid  = fin_now;
    done_o.tag    = fin_step.tag;
    done_o.intr   = fin_step.intr;
    done_o.vstart = fin_step.intr ? fin_step.vstart : '0;
    done_o.vxsat  = new_vxsat;
    done_o.fflags = new_fflags;
    fin_o         = '0;
    fin_o.valid   = fin_now;
    fin_o.tag     = fin_step.tag;
  end

  assign idle_o = pipe_empty && iter_idle;

`ifndef SYNTHESIS
  // Lanes answer exactly Latency cycles after issue
  for (genvar j = 0; j < Lanes; j++) begin : g_sva_lane
    a_pipe_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_ctl_o.valid |-> ##Latency pipe_res_i[j].valid);
    a_iter_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) iter_res_i[j].valid |-> iter_valid_q);
  end
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wb_valid && iwb_valid_q && iwb_writing_q));
  a_no_mixed_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_pipe && issue_iter));
  a_iter_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iter_valid_q || iwb_valid_q |-> !issue_pipe);
  a_ann_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.valid && wr_req_gnt_i && !iwb_killed |=> wr_ann_o.valid);
  a_fix_ann_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wr_fix_o.valid));
`endif

endmodule
