// Element load path. Each translated piece leaves as a single-beat read, and its place in the
// registers waits in order with up to MaxReads others. Returning beats are rotated into a
// collect buffer that holds one EG, or one whole segment, and the buffer is written only once
// every piece of an element or segment is in, so a fault or bus error at element k leaves no
// byte of k written. A drain register then writes the EG, or the fields of the segment one per
// cycle, while the next unit collects.
module bv_lsu_eld #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input bv_lsu_pkg::bv_lsu_einst_t inst_i,
    input logic                      abort_i,  // the access is aborting
    input logic                      kill_i,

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

    // Beats in allocation order, once older loads have taken theirs
    input  logic                         wb_go_i,
    input  logic                         r_valid_i,
    input  logic [bv_pkg::dlen(Cfg)-1:0] r_data_i,
    input  logic                         r_err_i,
    output logic                         r_ready_o,

    // Register writes through the scoreboard
    output logic                           q_req_o,
    output logic [    bv_lsu_pkg::EgW-1:0] q_eg_o,
    input  logic                           q_gnt_i,
    input  logic                           sb_ok_i,
    output logic                           wr_ann_valid_o,
    input  logic                           wr_gnt_i,
    output logic [  bv_pkg::dlen(Cfg)-1:0] wr_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] wr_be_o,

    // Outcome
    output logic issued_o,  // no more reads, translations quiet
    output logic fin_o,
    output bv_lsu_pkg::bv_lsu_end_e result_o,
    output logic [bv_lsu_pkg::ElemW-1:0] vstart_o,
    output logic [5:0] cause_o,
    output logic [63:0] tval_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned Reads = Cfg.MaxReads;
  localparam int unsigned SegW = SegBytes * 8;

  // Where a requested beat goes
  typedef struct packed {
    logic [ElemW-1:0]     seg;
    logic                 last;
    logic [63:0]          va;
    logic [BeatShift-1:0] off;
    logic [PieceW-1:0]    size;
    logic [EgW-1:0]       eg;
    logic [SegByteW-1:0]  pos;
  } rinfo_t;

  // Only the geometry and the policy fields of the instruction are read here
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_einst_t                 inst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          seg_mode;
  logic          [   PieceW-1:0] elem_bytes;

  // Issue state
  logic                          issuing_q;
  logic                          any_q;
  logic          [    ElemW-1:0] last_seg_q;
  logic                          last_end_q;
  logic                          stop_now;
  logic                          fault_now;
  logic                          end_now;
  logic                          send;
  logic          [    ElemW-1:0] next_seg;

  // Outcome so far
  logic                          fault_q;
  logic                          intr_q;
  logic          [    ElemW-1:0] stop_seg_q;
  logic          [          5:0] cause_q;
  logic          [         63:0] tval_q;

  // Read info
  logic                          ri_ready;
  logic                          ri_valid;
  rinfo_t                        ri_in;
  rinfo_t                        ri_head;

  // Collect buffer
  logic          [     SegW-1:0] col_data_q;
  logic          [ SegBytes-1:0] col_ok_q;  // bytes of complete elements
  logic          [ SegBytes-1:0] col_tent_q;  // bytes of the open element
  logic          [      EgW-1:0] col_eg_q;
  logic          [    ElemW-1:0] col_seg_q;
  logic                          col_any;
  logic                          col_flush;
  logic                          col_final;
  logic                          take;
  logic                          pop;
  logic                          err_stop;
  logic                          beat_ok;
  logic          [    DataW-1:0] rot;
  logic          [ SegBytes-1:0] piece_be;
  logic          [     SegW-1:0] merged_data;
  logic          [ SegBytes-1:0] merged_ok;
  logic          [ SegBytes-1:0] merged_tent;
  logic                          seg_done;
  logic                          drop_q;  // discard the remaining beats
  logic                          wb_end;

  // Drain register
  logic                          dr_vld_q;
  logic                          dr_seg_mode_q;
  logic          [     SegW-1:0] dr_data_q;
  logic          [BeatBytes-1:0] dr_be_q;
  logic          [      EgW-1:0] dr_eg_q;
  logic          [    ElemW-1:0] dr_seg_q;
  logic          [   FieldW-1:0] dr_field_q;
  logic                          dr_free;
  logic                          dr_load;
  logic                          go;
  logic          [      EgW-1:0] wr_eg;
  logic          [    DataW-1:0] wr_data;
  logic          [BeatBytes-1:0] wr_be;
  logic          [    DataW-1:0] wdata_q;
  logic          [BeatBytes-1:0] wbe_q;
  logic                          done_q;

  assign seg_mode = (inst_q.nf != '0);
  assign elem_bytes = PieceW'(1) << inst_q.deew;

  // Issue: abort stops at a segment start or where no piece is ready, faults stop at once
  assign next_seg = !any_q ? inst_q.vstart : (last_end_q ? last_seg_q + 1'b1 : last_seg_q);
  assign stop_now   = issuing_q && !drop_q && abort_i && (!piece_valid_i || piece_i.first)
                      && !(gen_done_i && !piece_valid_i);
  assign end_now = issuing_q && !drop_q && gen_done_i && !piece_valid_i;
  assign fault_now  = issuing_q && !drop_q && !stop_now && piece_valid_i
                      && (page_i.page_fault || page_i.access_fault);
  assign ar_valid_o = issuing_q && !drop_q && !stop_now && piece_valid_i && !fault_now && ri_ready && !kill_i;
  assign ar_addr_o = {8'(0), page_i.ppn, piece_i.va[bv_pkg::PageBits-1:BeatShift], BeatShift'(0)};
  assign send = ar_valid_o && ar_ready_i;
  assign piece_ready_o = send;
  assign err_stop = issuing_q && drop_q;
  assign gen_stop_o = stop_now || fault_now || end_now || err_stop;
  assign issued_o = !issuing_q && gen_quiet_i;

  assign ri_in = '{
          seg: piece_i.seg,
          last: piece_i.last,
          va: piece_i.va,
          off: piece_i.va[BeatShift-1:0],
          size: piece_i.size,
          eg: piece_i.eg,
          pos: seg_mode ? piece_i.sb : SegByteW'(piece_i.rb)
      };

  bv_fifo #(
      .data_t(rinfo_t),
      .Depth (Reads)
  ) u_rinfo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (kill_i),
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

  // A new EG in EG mode first moves the buffer to the drain register
  assign col_any = (col_ok_q != '0) || (col_tent_q != '0);
  assign col_flush = !seg_mode && ri_valid && wb_go_i && (col_ok_q != '0) && (ri_head.eg != col_eg_q);
  assign beat_ok = wb_go_i && ri_valid && r_valid_i && !drop_q;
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
  assign dr_free = !dr_vld_q || (go && (!dr_seg_mode_q || (dr_field_q == inst_q.nf)));
  assign take = beat_ok && ((!col_flush && !seg_done) || dr_free) && !(col_flush && seg_done);

  // Once no read is left, EG mode writes its complete elements and segment mode drops the open
  // segment
  assign wb_end = !issuing_q && !ri_valid;
  assign col_final = wb_end && !seg_mode && (col_ok_q != '0) && dr_free;
  assign dr_load = (take && (col_flush || seg_done)) || (col_flush && !take && dr_free)
                   || col_final;

  // Drain writes. A segment drain reads one field of the buffer, an EG drain its low beat.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [ SegW-1:0] field_data;
    logic [     63:0] value;
    logic [ElemW+3:0] byte_pos;
    byte_pos   = (ElemW + 4)'(dr_seg_q) << inst_q.deew;
    field_data = dr_data_q >> {(SegByteW'(dr_field_q) << inst_q.deew), 3'b000};
    value      = field_data[63:0];
    if (dr_seg_mode_q) begin
      wr_eg = inst_q.vd_eg0 + (EgW'(dr_field_q) << inst_q.field_log) + EgW'(byte_pos >> BeatShift);
      for (int x = 0; x < BeatBytes; x++) begin
        wr_data[x*8+:8] = value[(x&((1<<inst_q.deew)-1))*8+:8];
        wr_be[x] = (x >= int'(byte_pos[BeatShift-1:0]))
                   && (x < int'(byte_pos[BeatShift-1:0]) + int'(elem_bytes));
      end
    end else begin
      wr_eg   = dr_eg_q;
      wr_data = dr_data_q[DataW-1:0];
      wr_be   = dr_be_q;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign q_req_o        = dr_vld_q && !kill_i;
  assign q_eg_o         = wr_eg;
  assign wr_ann_valid_o = q_req_o && q_gnt_i && sb_ok_i;
  assign go             = wr_ann_valid_o && wr_gnt_i;
  assign pop            = take || (wb_go_i && ri_valid && r_valid_i && drop_q);
  assign r_ready_o      = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_q        <= '0;
      issuing_q     <= 1'b0;
      any_q         <= 1'b0;
      last_seg_q    <= '0;
      last_end_q    <= 1'b0;
      fault_q       <= 1'b0;
      intr_q        <= 1'b0;
      stop_seg_q    <= '0;
      cause_q       <= '0;
      tval_q        <= '0;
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
      done_q        <= 1'b1;
    end else if (start_i) begin
      inst_q     <= inst_i;
      issuing_q  <= 1'b1;
      any_q      <= 1'b0;
      fault_q    <= 1'b0;
      intr_q     <= 1'b0;
      stop_seg_q <= inst_i.vstart;
      col_ok_q   <= '0;
      col_tent_q <= '0;
      drop_q     <= 1'b0;
      dr_vld_q   <= 1'b0;
      done_q     <= 1'b0;
    end else if (kill_i) begin
      issuing_q  <= 1'b0;
      col_ok_q   <= '0;
      col_tent_q <= '0;
      drop_q     <= 1'b0;
      dr_vld_q   <= 1'b0;
      done_q     <= 1'b1;
    end else begin
      // Issue
      if (send) begin
        any_q      <= 1'b1;
        last_seg_q <= piece_i.seg;
        last_end_q <= piece_i.last;
      end
      if (stop_now) begin
        issuing_q  <= 1'b0;
        intr_q     <= 1'b1;
        stop_seg_q <= next_seg;
      end else if (fault_now) begin
        issuing_q  <= 1'b0;
        fault_q    <= 1'b1;
        stop_seg_q <= piece_i.seg;
        cause_q    <= fault_cause(1'b0, page_i.page_fault);
        tval_q     <= piece_i.va;
      end else if (end_now) begin
        issuing_q <= 1'b0;
      end

      // A bus error on an uncommitted read is a precise access fault at its element, and it
      // wins over a later translation fault or abort
      if (err_stop) begin
        issuing_q <= 1'b0;
      end
      if (take && r_err_i) begin
        drop_q     <= 1'b1;
        fault_q    <= 1'b1;
        intr_q     <= 1'b0;
        stop_seg_q <= ri_head.seg;
        cause_q    <= bv_pkg::CauseLoadAccess;
        tval_q     <= ri_head.va;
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
      if (col_final || (wb_end && seg_mode) || (drop_q && !ri_valid)) begin
        col_tent_q <= '0;
        if (seg_mode || col_final) begin
          col_ok_q <= '0;
        end
      end

      // Drain
      if (go) begin
        dr_field_q <= dr_field_q + 1'b1;
        if (!dr_seg_mode_q || (dr_field_q == inst_q.nf)) begin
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

      // Finished once nothing is left to read or write
      if (wb_end && !col_any && !dr_vld_q && !done_q && gen_quiet_i) begin
        done_q <= 1'b1;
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
  assign wr_be_o   = wbe_q;
  assign fin_o     = wb_end && !col_any && !dr_vld_q && !done_q && gen_quiet_i && !kill_i;
  assign vstart_o  = stop_seg_q;
  assign cause_o   = cause_q;
  assign tval_o    = tval_q;

  always_comb begin
    if (fault_q) begin
      result_o = (inst_q.fof && (stop_seg_q != '0)) ? EndTrim : EndExc;
    end else if (intr_q) begin
      result_o = EndIntr;
    end else begin
      result_o = EndNormal;
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> done_q);
  a_take_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && !seg_mode && (col_ok_q != '0) && !col_flush |-> ri_head.eg == col_eg_q);
  a_no_write_past_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && (fault_q || intr_q) && dr_seg_mode_q |-> dr_seg_q < stop_seg_q);
  a_drain_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_load |-> dr_free);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
