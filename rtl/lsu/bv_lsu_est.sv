// Element store path. A probe pass takes every translated piece without data and finds the
// first faulting segment, so no write leaves before every page of the store is translated.
// The access pass then reads each source EG once through the scoreboard, rotates the field
// into its beat and sends one AW and one W beat per piece, stopping before the faulting
// segment. An abort stops the access pass at the next segment. The access pass of the next
// store may start in the cycle this one sends its last piece, and it reads ahead but holds its
// first write until go_i.
module bv_lsu_est #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input logic                      probe_i,  // with start_i: probe pass, else access pass
    input bv_lsu_pkg::bv_lsu_einst_t inst_i,
    input logic                      abort_i,
    input logic                      kill_i,
    input logic                      go_i,     // the access pass may write

    // Pieces from address generation
    input  logic                      piece_valid_i,
    input  bv_lsu_pkg::bv_lsu_piece_t piece_i,
    input  bv_lsu_pkg::bv_lsu_page_t  page_i,
    output logic                      piece_ready_o,
    input  logic                      gen_done_i,
    input  logic                      gen_final_i,
    input  logic                      gen_quiet_i,
    output logic                      gen_stop_o,

    // Source EG reads through the scoreboard
    output logic                         q_req_o,
    output logic                         q_want_o,    // q_req_o before abort and kill
    output logic [  bv_lsu_pkg::EgW-1:0] q_eg_o,
    input  logic                         q_ok_i,      // the wanted EG may be read
    output logic                         rd_valid_o,
    input  logic                         rd_gnt_i,
    input  logic [bv_pkg::dlen(Cfg)-1:0] rd_data_i,
    output logic                         rd_prog_o,   // the read moves the pointer

    // Single-beat writes
    output logic                           aw_valid_o,
    input  logic                           aw_ready_i,
    output logic [                   63:0] aw_addr_o,
    output logic                           w_valid_o,
    input  logic                           w_room_i,
    output logic [  bv_pkg::dlen(Cfg)-1:0] w_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] w_strb_o,
    output logic                           last_o,               // the pass sends its last piece
    output logic                           read_all_o,           // every piece has its data
    output logic                           read_all_granted_o,   // read_all_o under rd_gnt_i
    output logic                           read_all_ungranted_o, // read_all_o without it

    // Outcome of the pass
    output logic                         fin_o,
    output logic                         fault_o,
    output logic                         intr_o,
    output logic [bv_lsu_pkg::ElemW-1:0] seg_o,    // faulting or stopping segment
    output logic [                  5:0] cause_o,
    output logic [                 63:0] tval_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  // Only the bounds of the instruction and its field count are read here
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_einst_t                 inst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          probe_q;
  logic                          active_q;
  logic                          done_q;

  // Outcome
  logic                          fault_q;
  logic                          intr_q;
  logic          [    ElemW-1:0] seg_q;
  logic          [          5:0] cause_q;
  logic          [         63:0] tval_q;
  logic                          any_q;
  logic          [    ElemW-1:0] last_seg_q;
  logic                          last_end_q;
  logic          [    ElemW-1:0] next_seg;

  // Read stage
  logic                          have_eg_q;
  logic          [      EgW-1:0] have_eg_q_eg;
  logic                          need_read;
  logic                          ws_room;
  logic                          read_go;
  logic                          advance;
  logic                          piece_fault;

  // Write stage
  logic                          ws_vld_q;
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_piece_t                 ws_piece_q;  // the segment buffer place is a load field
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     PpnW-1:0] ws_ppn_q;
  logic                          arrive_q;
  logic                          ws_fresh_q;
  logic          [    DataW-1:0] data_q;
  logic          [    DataW-1:0] src;
  logic                          send;
  logic                          send_unstopped;
  logic                          ws_free_unstopped;
  logic                          req_unstopped;
  logic                          advance_unstopped;
  logic                          advance_granted;
  logic                          advance_ungranted;
  logic                          ws_last;
  logic                          stop_now;
  logic                          end_now;
  logic                          fault_now;
  logic          [BeatShift-1:0] off;

  assign piece_fault = page_i.page_fault || page_i.access_fault;
  assign next_seg = !any_q ? inst_q.vstart : (last_end_q ? last_seg_q + 1'b1 : last_seg_q);

  // Probe: take every piece until the first fault. Access: an abort stops at a segment start,
  // or at once while the write stage is empty, and the write stage drains before a fault stops.
  assign stop_now = active_q && abort_i && (probe_q || !ws_vld_q || ws_piece_q.first)
                    && !(gen_done_i && !piece_valid_i && !ws_vld_q);
  assign end_now = active_q && (probe_q || go_i) && gen_done_i && !piece_valid_i && !ws_vld_q;
  assign fault_now = active_q && !stop_now && piece_valid_i && piece_fault
                     && (probe_q || !ws_vld_q);

  // Read stage. Commit's abort arrives late, and without it nothing stops, so the read and
  // the step are formed as if there were no abort and the abort is their last term.
  assign send_unstopped = active_q && !probe_q && ws_vld_q && go_i && aw_ready_i && w_room_i;
  assign send = send_unstopped && !stop_now;
  assign ws_free_unstopped = !ws_vld_q || send_unstopped;
  assign need_read = !(have_eg_q && (have_eg_q_eg == piece_i.eg));
  // The next EG is not wanted while a full write stage waits for AW or W room, because a kept
  // answer would request it in every cycle and hold its bank. Both rooms come from counter
  // registers of the memory interface.
  assign ws_room = !ws_vld_q || (aw_ready_i && w_room_i);
  assign q_want_o = active_q && !probe_q && piece_valid_i && !piece_fault && need_read && ws_room;
  assign req_unstopped = q_want_o && ws_free_unstopped && !kill_i;
  assign q_req_o = req_unstopped && !abort_i;
  assign q_eg_o = piece_i.eg;
  assign rd_valid_o = q_req_o && q_ok_i;
  assign read_go = rd_valid_o && rd_gnt_i;
  assign rd_prog_o = (inst_q.nf == '0);
  assign advance_unstopped = active_q && !probe_q && piece_valid_i && !piece_fault
                             && ws_free_unstopped
                             && (!need_read || (req_unstopped && q_ok_i && rd_gnt_i));
  assign advance = advance_unstopped && !abort_i;
  assign advance_granted = active_q && !probe_q && !abort_i && piece_valid_i && !piece_fault
                           && ws_free_unstopped && (!need_read || (req_unstopped && q_ok_i));
  assign advance_ungranted = active_q && !probe_q && !abort_i && piece_valid_i && !piece_fault
                             && ws_free_unstopped && !need_read;
  assign piece_ready_o = (active_q && probe_q && piece_valid_i && !piece_fault && !stop_now)
                         || advance;
  assign gen_stop_o = stop_now || fault_now || end_now;

  // Write stage
  assign src = ws_fresh_q ? rd_data_i : data_q;
  assign off = ws_piece_q.va[BeatShift-1:0];
  assign w_data_o = DataW'(rot_up(
      256'(src), 5'(BeatShift'(off - ws_piece_q.rb[BeatShift-1:0])), BeatBytes
  ));

  always_comb begin
    for (int p = 0; p < BeatBytes; p++) begin
      w_strb_o[p] = (p >= int'(off)) && (p < int'(off) + int'(ws_piece_q.size));
    end
  end

  assign aw_valid_o = send;
  assign aw_addr_o = {8'(0), ws_ppn_q, ws_piece_q.va[bv_pkg::PageBits-1:BeatShift], BeatShift'(0)};
  assign w_valid_o = send;

  // Last piece sent, and last piece read
  assign last_o = send && gen_done_i && !piece_valid_i;
  // The store data read's grant comes late from the bank arbiter, so the last read is also
  // formed for both of its values
  assign ws_last = ws_vld_q && gen_done_i && !piece_valid_i;
  assign read_all_o = active_q && !probe_q && ((advance && gen_final_i) || ws_last);
  assign read_all_granted_o = active_q && !probe_q && ((advance_granted && gen_final_i) || ws_last);
  assign read_all_ungranted_o = active_q && !probe_q
                                && ((advance_ungranted && gen_final_i) || ws_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_q       <= '0;
      probe_q      <= 1'b0;
      active_q     <= 1'b0;
      done_q       <= 1'b1;
      fault_q      <= 1'b0;
      intr_q       <= 1'b0;
      seg_q        <= '0;
      cause_q      <= '0;
      tval_q       <= '0;
      any_q        <= 1'b0;
      last_seg_q   <= '0;
      last_end_q   <= 1'b0;
      have_eg_q    <= 1'b0;
      have_eg_q_eg <= '0;
      ws_vld_q     <= 1'b0;
      ws_piece_q   <= '0;
      ws_ppn_q     <= '0;
      arrive_q     <= 1'b0;
      ws_fresh_q   <= 1'b0;
    end else if (start_i) begin
      inst_q    <= inst_i;
      probe_q   <= probe_i;
      active_q  <= 1'b1;
      done_q    <= 1'b0;
      fault_q   <= 1'b0;
      intr_q    <= 1'b0;
      seg_q     <= inst_i.evl;
      any_q     <= 1'b0;
      have_eg_q <= 1'b0;
      ws_vld_q  <= 1'b0;
      arrive_q  <= 1'b0;
    end else if (kill_i) begin
      active_q <= 1'b0;
      ws_vld_q <= 1'b0;
      done_q   <= 1'b1;
    end else begin
      arrive_q <= read_go;
      if (read_go) begin
        have_eg_q    <= 1'b1;
        have_eg_q_eg <= piece_i.eg;
      end

      if (send) begin
        any_q      <= 1'b1;
        last_seg_q <= ws_piece_q.seg;
        last_end_q <= ws_piece_q.last;
      end
      if (advance) begin
        ws_piece_q <= piece_i;
        ws_ppn_q   <= page_i.ppn;
        ws_fresh_q <= read_go;
      end else if (ws_vld_q) begin
        ws_fresh_q <= 1'b0;
      end
      if (advance) begin
        ws_vld_q <= 1'b1;
      end else if (send) begin
        ws_vld_q <= 1'b0;
      end

      if (stop_now) begin
        active_q <= 1'b0;
        intr_q   <= 1'b1;
        ws_vld_q <= 1'b0;
        seg_q    <= probe_q ? inst_q.vstart : next_seg;
        if (!probe_q && ws_vld_q) begin
          seg_q <= ws_piece_q.seg;
        end
      end else if (fault_now) begin
        active_q <= 1'b0;
        fault_q  <= 1'b1;
        seg_q    <= piece_i.seg;
        cause_q  <= fault_cause(1'b1, page_i.page_fault);
        tval_q   <= piece_i.va;
      end else if (end_now) begin
        active_q <= 1'b0;
      end

      if (!active_q && !done_q && gen_quiet_i) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_q) begin
      data_q <= rd_data_i;
    end
  end

  assign fin_o   = !active_q && !done_q && gen_quiet_i && !kill_i;
  assign fault_o = fault_q;
  assign intr_o  = intr_q;
  assign seg_o   = seg_q;
  assign cause_o = cause_q;
  assign tval_o  = tval_q;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> done_q || last_o);
  a_no_write_before_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> go_i);
  a_no_write_in_probe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> !probe_q);
  a_write_below_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> ws_piece_q.seg < inst_q.evl);
  a_data_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send |-> have_eg_q && (have_eg_q_eg == ws_piece_q.eg));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
