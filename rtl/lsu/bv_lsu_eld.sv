// Element load path. Each translated piece leaves as a single-beat read, and its place in the
// registers waits in order with up to MaxReads others. Two loads can be in the path: once the
// older one has sent its last read, the next one issues while the older one still takes its
// beats. Returning beats are rotated into a collect buffer that holds one EG, or one whole
// segment, and the buffer is written only once every piece of an element or segment is in, so a
// fault or bus error at element k leaves no byte of k written. A drain register then writes the
// EG, or the fields of the segment one per cycle, while the next unit collects.
module bv_lsu_eld #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [$clog2(Cfg.PtqDepth)-1:0] start_idx_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input bv_lsu_pkg::bv_lsu_einst_t inst_i,  // the geometry and policy fields are read here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic abort_i,  // the issuing load is aborting
    input logic [Cfg.Window-1:0] kill_i,

    // Pieces from address generation
    input  logic                      piece_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bv_lsu_pkg::bv_lsu_piece_t piece_i,        // the page flag is read by address generation
    /* verilator lint_on UNUSEDSIGNAL */
    input  bv_lsu_pkg::bv_lsu_page_t  page_i,
    output logic                      piece_ready_o,
    input  logic                      gen_done_i,
    input  logic                      gen_quiet_i,
    output logic                      gen_stop_o,

    // Reads
    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output logic [63:0] ar_addr_o,

    // Beats of the oldest load in allocation order, once older loads have taken theirs
    input  logic                         wb_go_i,
    input  logic                         r_valid_i,
    input  logic [bv_pkg::dlen(Cfg)-1:0] r_data_i,
    input  logic                         r_err_i,
    output logic                         r_ready_o,

    // Register writes: next cycle's scoreboard question, and the answer to this cycle's
    output logic                           q_req_o,
    output logic [    bv_lsu_pkg::EgW-1:0] q_eg_o,
    input  logic                           q_gnt_i,
    input  logic                           sb_ok_i,
    output logic                           wr_ann_valid_o,
    output logic [    bv_lsu_pkg::EgW-1:0] wr_ann_eg_o,
    input  logic                           wr_gnt_i,
    output logic [  bv_pkg::dlen(Cfg)-1:0] wr_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] wr_be_o,

    // Loads in the path
    output logic                            ready_o,     // a new load may start
    output logic                            end_o,       // the issuing load sent its last read
    output logic                            empty_o,
    output logic                            issued_o,    // no more reads, translations quiet
    output logic                            wb_busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] wb_idx_o,
    output logic [     bv_pkg::UopTagW-1:0] wb_tag_o,
    output logic                            wb_masked_o,

    // Outcome of the oldest load
    output logic                                            fin_o,
    output bv_lsu_pkg::bv_lsu_end_e                         result_o,
    output logic                    [bv_lsu_pkg::ElemW-1:0] vstart_o,
    output logic                    [                  5:0] cause_o,
    output logic                    [                 63:0] tval_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned Reads = Cfg.MaxReads;
  localparam int unsigned SegW = SegBytes * 8;
  localparam int unsigned IdxW = $clog2(Cfg.PtqDepth);

  // A load in the path and its outcome so far
  typedef struct packed {
    logic [IdxW-1:0]            idx;
    logic [bv_pkg::UopTagW-1:0] tag;
    logic                       masked;
    logic                       fof;
    logic [FieldW-1:0]          nf;
    logic [1:0]                 deew;
    logic [EgW-1:0]             vd_eg0;
    logic [2:0]                 field_log;
    logic                       fault;
    logic                       intr;
    logic [ElemW-1:0]           stop_seg;
    logic [5:0]                 cause;
    logic [63:0]                tval;
  } slot_t;

  // Where a requested beat goes
  typedef struct packed {
    logic                 slot;
    logic [ElemW-1:0]     seg;
    logic                 last;
    logic [63:0]          va;
    logic [BeatShift-1:0] off;
    logic [PieceW-1:0]    size;
    logic [EgW-1:0]       eg;
    logic [SegByteW-1:0]  pos;
  } rinfo_t;

  // Loads in the path: the head takes beats, the issue slot sends reads
  logic   [          1:0] sl_vld_q;
  logic   [          1:0] sl_dead_q;  // flushed behind a live head
  slot_t                  sl_q                                                [2];
  logic                   head_q;
  slot_t                  hd;
  logic                   seg_mode;
  logic   [   PieceW-1:0] elem_bytes;
  logic   [          1:0] sl_kill;
  logic                   flush_all;
  logic                   new_slot;

  // Issue state
  logic                   issuing_q;
  logic                   iss_q;  // slot of the issuing load
  logic                   iss_seg_mode;
  logic                   iss_drop;
  logic                   any_q;
  logic   [    ElemW-1:0] last_seg_q;
  logic                   last_end_q;
  logic                   stop_now;
  logic                   fault_now;
  logic                   end_now;
  logic                   send;
  logic   [    ElemW-1:0] next_seg;
  logic                   head_issuing;
  logic                   head_last;
  logic   [    ElemW-1:0] iss_vstart_q;

  // Read info
  logic                   ri_ready;
  logic                   ri_valid;
  rinfo_t                 ri_in;
  rinfo_t                 ri_head;

  // Collect buffer
  logic   [     SegW-1:0] col_data_q;
  logic                   ri_valid_h;  // the head load has a read outstanding
  logic   [ SegBytes-1:0] col_ok_q;  // bytes of complete elements
  logic   [ SegBytes-1:0] col_tent_q;  // bytes of the open element
  logic   [      EgW-1:0] col_eg_q;
  logic   [    ElemW-1:0] col_seg_q;
  logic                   col_any;
  logic                   col_flush;
  logic                   col_final;
  logic                   take;
  logic                   pop;
  logic                   err_stop;
  logic                   beat_ok;
  logic   [    DataW-1:0] rot;
  logic   [ SegBytes-1:0] piece_be;
  logic   [     SegW-1:0] merged_data;
  logic   [ SegBytes-1:0] merged_ok;
  logic   [ SegBytes-1:0] merged_tent;
  logic                   seg_done;
  logic                   drop_q;  // discard the remaining beats
  logic                   wb_end;

  // Drain register
  logic                   dr_vld_q;
  logic                   dr_seg_mode_q;
  logic   [     SegW-1:0] dr_data_q;
  logic   [BeatBytes-1:0] dr_be_q;
  logic   [      EgW-1:0] dr_eg_q;
  logic   [    ElemW-1:0] dr_seg_q;
  logic   [   FieldW-1:0] dr_field_q;
  logic                   dr_free;
  logic                   dr_load;
  logic                   go;
  logic   [      EgW-1:0] wr_eg;
  logic   [    DataW-1:0] wr_data;
  logic   [BeatBytes-1:0] wr_be;
  logic   [    DataW-1:0] wdata_q;
  logic   [BeatBytes-1:0] wbe_q;

  // Write permission of the drain, and the drain of the next cycle
  logic                   perm_q;  // this drain write was answered ok
  logic                   answer_ok;
  logic                   permitted;
  logic                   nx_vld;
  logic                   nx_seg_mode;
  logic   [      EgW-1:0] nx_eg;
  logic   [    ElemW-1:0] nx_seg;
  logic   [   FieldW-1:0] nx_field;
  logic                   nx_same;

  // Slots. A flush always takes the youngest loads, so a flushed head takes the other slot with
  // it, and a slot flushed behind a live head is dropped once the head has finished.
  assign hd = sl_q[head_q];
  assign seg_mode = (hd.nf != '0);
  assign elem_bytes = PieceW'(1) << hd.deew;
  assign sl_kill[0] = sl_vld_q[0] && kill_i[sl_q[0].tag];
  assign sl_kill[1] = sl_vld_q[1] && kill_i[sl_q[1].tag];
  assign flush_all = sl_kill[head_q] || (sl_vld_q[head_q] && sl_dead_q[head_q]);
  assign new_slot = sl_vld_q[head_q] ? !head_q : head_q;
  assign ready_o = (!issuing_q || end_now) && !sl_vld_q[new_slot] && !flush_all
                   && !(sl_dead_q[!head_q] && sl_vld_q[!head_q]);
  assign empty_o = (sl_vld_q == '0);
  assign head_issuing = issuing_q && (iss_q == head_q);
  assign head_last = (iss_q == head_q);

  // Issue: abort stops at a segment start or where no piece is ready, faults stop at once
  assign iss_seg_mode = (sl_q[iss_q].nf != '0);
  assign iss_drop = drop_q && head_issuing;
  assign next_seg = !any_q ? iss_vstart_q : (last_end_q ? last_seg_q + 1'b1 : last_seg_q);
  assign stop_now   = issuing_q && !iss_drop && abort_i && (!piece_valid_i || piece_i.first)
                      && !(gen_done_i && !piece_valid_i);
  assign end_now = issuing_q && !iss_drop && gen_done_i && !piece_valid_i;
  assign fault_now  = issuing_q && !iss_drop && !stop_now && piece_valid_i
                      && (page_i.page_fault || page_i.access_fault);
  assign ar_valid_o = issuing_q && !iss_drop && !stop_now && piece_valid_i && !fault_now && ri_ready
                      && !sl_kill[iss_q];
  assign ar_addr_o = {8'(0), page_i.ppn, piece_i.va[bv_pkg::PageBits-1:BeatShift], BeatShift'(0)};
  assign send = ar_valid_o && ar_ready_i;
  assign piece_ready_o = send;
  assign err_stop = issuing_q && iss_drop;
  assign gen_stop_o = stop_now || fault_now || end_now || err_stop;
  assign issued_o = !issuing_q && gen_quiet_i;
  assign end_o = end_now;

  assign ri_in = '{
          slot: iss_q,
          seg: piece_i.seg,
          last: piece_i.last,
          va: piece_i.va,
          off: piece_i.va[BeatShift-1:0],
          size: piece_i.size,
          eg: piece_i.eg,
          pos: iss_seg_mode ? piece_i.sb : SegByteW'(piece_i.rb)
      };

  bv_fifo #(
      .data_t(rinfo_t),
      .Depth (Reads)
  ) u_rinfo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_all),
      .push_valid_i(send),
      .push_ready_o(ri_ready),
      .push_data_i (ri_in),
      .pop_valid_o (ri_valid),
      .pop_ready_i (pop),
      .pop_data_o  (ri_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Placement of the head beat
  assign rot = DataW'(rot_up(
      256'(r_data_i), 5'(BeatShift'(ri_head.pos[BeatShift-1:0] - ri_head.off)), BeatBytes
  ));

  always_comb begin
    for (int j = 0; j < SegBytes; j++) begin
      piece_be[j] = (j >= int'(ri_head.pos)) && (j < int'(ri_head.pos) + int'(ri_head.size));
      merged_data[j*8+:8] = piece_be[j] ? rot[(j%BeatBytes)*8+:8] : col_data_q[j*8+:8];
    end
  end

  // Reads of the next load queue behind those of the head
  assign ri_valid_h = ri_valid && (ri_head.slot == head_q);

  // A new EG in EG mode first moves the buffer to the drain register
  assign col_any = (col_ok_q != '0) || (col_tent_q != '0);
  assign col_flush = !seg_mode && ri_valid_h && wb_go_i && (col_ok_q != '0)
                     && (ri_head.eg != col_eg_q);
  assign beat_ok = wb_go_i && ri_valid_h && r_valid_i && !drop_q;
  assign seg_done = seg_mode && ri_head.last && !r_err_i;

  always_comb begin
    logic [SegBytes-1:0] ok_base;
    ok_base = col_flush ? '0 : col_ok_q;
    if (ri_head.last) begin
      merged_ok   = ok_base | col_tent_q | piece_be;
      merged_tent = '0;
    end else begin
      merged_ok   = ok_base;
      merged_tent = col_tent_q | piece_be;
    end
  end

  // The drain register is free, or frees this cycle with its last write
  assign dr_free = !dr_vld_q || (go && (!dr_seg_mode_q || (dr_field_q == hd.nf)));
  assign take = beat_ok && ((!col_flush && !seg_done) || dr_free) && !(col_flush && seg_done);

  // Once no read is left, EG mode writes its complete elements and segment mode drops the open
  // segment
  assign wb_end = sl_vld_q[head_q] && !head_issuing && !ri_valid_h;
  assign col_final = wb_end && !seg_mode && (col_ok_q != '0) && dr_free;
  assign dr_load = (take && (col_flush || seg_done)) || (col_flush && !take && dr_free)
                   || col_final;

  // Register EG of a drain write: a field of a segment, or the collected EG
  function automatic logic [EgW-1:0] drain_eg(logic seg_drain, logic [EgW-1:0] eg,
                                              logic [ElemW-1:0] seg, logic [FieldW-1:0] field);
    logic [ElemW+3:0] byte_pos;
    byte_pos = (ElemW + 4)'(seg) << hd.deew;
    if (seg_drain) begin
      return hd.vd_eg0 + (EgW'(field) << hd.field_log) + EgW'(byte_pos >> BeatShift);
    end
    return eg;
  endfunction

  // Drain writes. A segment drain reads one field of the buffer, an EG drain its low beat.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [ SegW-1:0] field_data;
    logic [     63:0] value;
    logic [ElemW+3:0] byte_pos;
    byte_pos   = (ElemW + 4)'(dr_seg_q) << hd.deew;
    field_data = dr_data_q >> {(SegByteW'(dr_field_q) << hd.deew), 3'b000};
    value      = field_data[63:0];
    wr_eg      = drain_eg(dr_seg_mode_q, dr_eg_q, dr_seg_q, dr_field_q);
    if (dr_seg_mode_q) begin
      for (int x = 0; x < BeatBytes; x++) begin
        wr_data[x*8+:8] = value[(x&((1<<hd.deew)-1))*8+:8];
        wr_be[x] = (x >= int'(byte_pos[BeatShift-1:0]))
                   && (x < int'(byte_pos[BeatShift-1:0]) + int'(elem_bytes));
      end
    end else begin
      wr_data = dr_data_q[DataW-1:0];
      wr_be   = dr_be_q;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // A drain write may announce once its question was answered ok, in this cycle or before. The
  // question of the next cycle's drain write is asked now, so a segment writes a field per
  // cycle although every field lies in another EG.
  assign answer_ok      = dr_vld_q && q_gnt_i && sb_ok_i;
  assign permitted      = perm_q || answer_ok;
  assign wr_ann_valid_o = dr_vld_q && !flush_all && permitted;
  assign wr_ann_eg_o    = wr_eg;
  assign go             = wr_ann_valid_o && wr_gnt_i;

  // Drain of the next cycle, as the register updates below leave it
  always_comb begin
    nx_vld      = dr_vld_q;
    nx_seg_mode = dr_seg_mode_q;
    nx_eg       = dr_eg_q;
    nx_seg      = dr_seg_q;
    nx_field    = dr_field_q;
    nx_same     = 1'b1;
    if (go) begin
      nx_field = dr_field_q + 1'b1;
      nx_same  = 1'b0;
      if (!dr_seg_mode_q || (dr_field_q == hd.nf)) begin
        nx_vld = 1'b0;
      end
    end
    if (dr_load) begin
      nx_vld      = 1'b1;
      nx_seg_mode = seg_mode;
      nx_eg       = col_eg_q;
      nx_seg      = seg_done ? ri_head.seg : col_seg_q;
      nx_field    = '0;
      nx_same     = 1'b0;
    end
  end

  assign q_req_o   = nx_vld && !flush_all && !(nx_same && permitted);
  assign q_eg_o    = drain_eg(nx_seg_mode, nx_eg, nx_seg, nx_field);
  assign pop       = take || (wb_go_i && ri_valid_h && r_valid_i && drop_q);
  assign r_ready_o = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sl_vld_q      <= '0;
      sl_dead_q     <= '0;
      sl_q[0]       <= '0;
      sl_q[1]       <= '0;
      head_q        <= 1'b0;
      issuing_q     <= 1'b0;
      iss_q         <= 1'b0;
      iss_vstart_q  <= '0;
      any_q         <= 1'b0;
      last_seg_q    <= '0;
      last_end_q    <= 1'b0;
      col_ok_q      <= '0;
      col_tent_q    <= '0;
      col_eg_q      <= '0;
      col_seg_q     <= '0;
      drop_q        <= 1'b0;
      dr_vld_q      <= 1'b0;
      dr_seg_mode_q <= 1'b0;
      dr_be_q       <= '0;
      dr_eg_q       <= '0;
      dr_seg_q      <= '0;
      dr_field_q    <= '0;
      perm_q        <= 1'b0;
    end else if (flush_all) begin
      sl_vld_q   <= '0;
      sl_dead_q  <= '0;
      issuing_q  <= 1'b0;
      col_ok_q   <= '0;
      col_tent_q <= '0;
      drop_q     <= 1'b0;
      dr_vld_q   <= 1'b0;
      perm_q     <= 1'b0;
    end else begin
      // New load in the free slot
      if (start_i) begin
        sl_vld_q[new_slot] <= 1'b1;
        sl_dead_q[new_slot] <= 1'b0;
        sl_q[new_slot] <= '{
            idx: start_idx_i,
            tag: inst_i.tag,
            masked: inst_i.masked,
            fof: inst_i.fof,
            nf: inst_i.nf,
            deew: inst_i.deew,
            vd_eg0: inst_i.vd_eg0,
            field_log: inst_i.field_log,
            fault: 1'b0,
            intr: 1'b0,
            stop_seg: inst_i.vstart,
            cause: '0,
            tval: '0
        };
        iss_q <= new_slot;
        issuing_q <= 1'b1;
        iss_vstart_q <= inst_i.vstart;
        any_q <= 1'b0;
      end

      // The younger load is flushed behind a live head
      if (sl_kill[!head_q]) begin
        sl_dead_q[!head_q] <= 1'b1;
        if (iss_q != head_q) begin
          issuing_q <= 1'b0;
        end
      end

      // Issue
      if (send) begin
        any_q      <= 1'b1;
        last_seg_q <= piece_i.seg;
        last_end_q <= piece_i.last;
      end
      if (stop_now) begin
        issuing_q            <= 1'b0;
        sl_q[iss_q].intr     <= 1'b1;
        sl_q[iss_q].stop_seg <= next_seg;
      end else if (fault_now) begin
        issuing_q            <= 1'b0;
        sl_q[iss_q].fault    <= 1'b1;
        sl_q[iss_q].stop_seg <= piece_i.seg;
        sl_q[iss_q].cause    <= fault_cause(1'b0, page_i.page_fault);
        sl_q[iss_q].tval     <= piece_i.va;
      end else if (end_now && !start_i) begin
        issuing_q <= 1'b0;
      end

      // A bus error on an uncommitted read is a precise access fault at its element, and it
      // wins over a later translation fault or abort of the same load
      if (err_stop) begin
        issuing_q <= 1'b0;
      end
      if (take && r_err_i) begin
        drop_q                <= 1'b1;
        sl_q[head_q].fault    <= 1'b1;
        sl_q[head_q].intr     <= 1'b0;
        sl_q[head_q].stop_seg <= ri_head.seg;
        sl_q[head_q].cause    <= bv_pkg::CauseLoadAccess;
        sl_q[head_q].tval     <= ri_head.va;
      end

      // Collect
      if (take && !r_err_i) begin
        col_ok_q   <= merged_ok;
        col_tent_q <= merged_tent;
        col_eg_q   <= ri_head.eg;
        col_seg_q  <= ri_head.seg;
        if (seg_done) begin
          col_ok_q   <= '0;
          col_tent_q <= '0;
        end
      end else if (take) begin
        col_tent_q <= '0;
        if (col_flush) begin
          col_ok_q <= '0;
        end
      end else if (col_flush && dr_free) begin
        col_ok_q <= '0;
      end
      // The open element is dropped even when no complete element waits, as when the second
      // piece of the first element of an EG faults
      if (wb_end || (drop_q && !ri_valid_h)) begin
        col_tent_q <= '0;
        if (seg_mode || col_final) begin
          col_ok_q <= '0;
        end
      end

      // Drain, whose permission holds while the write port is lost
      perm_q <= nx_same && permitted;
      if (go) begin
        dr_field_q <= dr_field_q + 1'b1;
        if (!dr_seg_mode_q || (dr_field_q == hd.nf)) begin
          dr_vld_q <= 1'b0;
        end
      end
      if (dr_load) begin
        dr_vld_q      <= 1'b1;
        dr_seg_mode_q <= seg_mode;
        dr_field_q    <= '0;
        dr_eg_q       <= col_eg_q;
        dr_seg_q      <= seg_done ? ri_head.seg : col_seg_q;
        dr_be_q       <= col_ok_q[BeatBytes-1:0];
      end

      // The head leaves once nothing of it is left to read or write
      if (fin_o) begin
        sl_vld_q[head_q] <= 1'b0;
        head_q           <= !head_q;
        drop_q           <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !r_err_i) begin
      col_data_q <= merged_data;
    end
    if (dr_load) begin
      dr_data_q <= seg_done ? merged_data : col_data_q;
    end
    if (go) begin
      wdata_q <= wr_data;
      wbe_q   <= wr_be;
    end
  end

  assign wr_data_o = wdata_q;
  assign wr_be_o = wbe_q;

  // Outcome of the head. Its translations are quiet once a younger load has started.
  assign fin_o = wb_end && !col_any && !dr_vld_q && (!head_last || gen_quiet_i) && !flush_all;
  assign vstart_o = hd.stop_seg;
  assign cause_o = hd.cause;
  assign tval_o = hd.tval;
  assign wb_busy_o = sl_vld_q[head_q] && !sl_dead_q[head_q];
  assign wb_idx_o = hd.idx;
  assign wb_tag_o = hd.tag;
  assign wb_masked_o = hd.masked;

  always_comb begin
    if (hd.fault) begin
      result_o = (hd.fof && (hd.stop_seg != '0)) ? EndTrim : EndExc;
    end else if (hd.intr) begin
      result_o = EndIntr;
    end else begin
      result_o = EndNormal;
    end
  end

`ifndef SYNTHESIS
  logic           asked_q;
  logic [EgW-1:0] asked_eg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q    <= 1'b0;
      asked_eg_q <= '0;
    end else begin
      asked_q    <= q_req_o;
      asked_eg_q <= q_eg_o;
    end
  end

  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sl_vld_q != '0) |-> sl_vld_q[head_q]);
  a_issue_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issuing_q |-> sl_vld_q[iss_q]);
  a_younger_issues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sl_vld_q == 2'b11) |-> (iss_q != head_q));
  a_flush_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sl_kill[head_q] && sl_vld_q[!head_q] |-> sl_kill[!head_q] || sl_dead_q[!head_q]);
  a_take_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && !seg_mode && (col_ok_q != '0) && !col_flush |-> ri_head.eg == col_eg_q);
  a_no_write_past_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && (hd.fault || hd.intr) && dr_seg_mode_q |-> dr_seg_q < hd.stop_seg);
  a_drain_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_load |-> dr_free);
  a_answer_of_this_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    q_gnt_i && dr_vld_q && !flush_all |-> asked_q && (asked_eg_q == wr_eg));
  a_drain_asks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dr_vld_q && !flush_all && !permitted |-> q_req_o);
  a_open_element_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_end |=> col_tent_q == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
