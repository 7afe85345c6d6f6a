// Load writeback. It takes the beats of one load in order from the LROB, realigns them into
// register order with one beat held back when the base is misaligned, and writes each element
// group through the scoreboard into the write port's queue. Byte enables cover prestart, tail,
// masked-off and faulting elements. A beat with a read error is held while a report is on its
// way to commit, and a precise answer ends the load below the reported element.
module bv_lsu_ldwb #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry to write back
    input logic                                   start_i,
    input logic [       $clog2(Cfg.PtqDepth)-1:0] start_idx_i,
    input logic [         bv_pkg::tag_w(Cfg)-1:0] tag_i,
    input logic [$clog2(bv_pkg::dlen(Cfg)/8)-1:0] offset_i,     // base offset within a beat
    input logic [          bv_lsu_pkg::ByteW-1:0] rs_i,
    input logic [          bv_lsu_pkg::ByteW-1:0] r0_i,
    input logic [          bv_lsu_pkg::ByteW-1:0] rlim_i,
    input logic [                            1:0] eew_i,
    input logic                                   masked_i,
    input logic [            bv_lsu_pkg::EgW-1:0] eg0_i,

    // Progress of the burst generator on this entry
    input logic                         issued_i,
    input logic                         stopped_i,
    input logic                         any_req_i,
    input logic [bv_lsu_pkg::BeatW-1:0] last_req_i,
    input logic                         kill_i,

    input logic [Cfg.Vlen-1:0] v0_i,

    // Beats in allocation order
    input  logic                          r_valid_i,
    input  logic [ bv_pkg::dlen(Cfg)-1:0] r_data_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] r_tag_i,
    input  logic                          r_err_i,
    output logic                          r_ready_o,

    // Beat right behind the output, from the LROB registers that took it at its R handshake
    input logic                          next_valid_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] next_tag_i,
    input logic                          next_err_i,

    // Read errors: a report in flight, and the precise answers per entry
    input  logic                                           err_busy_i,
    input  logic [Cfg.PtqDepth-1:0]                        cut_valid_i,
    input  logic [Cfg.PtqDepth-1:0][bv_lsu_pkg::ByteW-1:0] cut_byte_i,   // first failing byte
    output logic                                           err_cut_o,    // ended below a read error

    // Next cycle's scoreboard question, and the answer to the one asked in this cycle
    output logic                       q_req_o,
    output logic [bv_lsu_pkg::EgW-1:0] q_eg_o,
    output logic                       q_masked_o,
    input  logic                       q_gnt_i,
    input  logic                       sb_ok_i,

    // Register file write through the port queue, which has room for this cycle's write
    output logic                           wr_ann_valid_o,
    output logic [    bv_lsu_pkg::EgW-1:0] wr_ann_eg_o,
    output logic                           wr_full_o,       // every byte of the EG written
    input  logic                           wr_room_i,
    output logic                           early_valid_o,   // asks for the next cycle's write
    output logic [    bv_lsu_pkg::EgW-1:0] early_eg_o,
    output logic                           early_full_o,
    input  logic                           early_gnt_i,     // this cycle's write was granted
    input  logic                           early_room_i,    // an early request goes out now
    output logic [  bv_pkg::dlen(Cfg)-1:0] wr_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] wr_be_o,

    // Entry done: written_end is the first byte of the first element group not written
    output logic                            busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] idx_o,
    output logic                            fin_o,
    output logic                            wrote_o,
    output logic [   bv_lsu_pkg::ByteW-1:0] written_end_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  logic                            busy_q;
  logic [$clog2(Cfg.PtqDepth)-1:0] idx_q;
  logic [  bv_pkg::tag_w(Cfg)-1:0] tag_q;
  logic [           BeatShift-1:0] offset_q;
  logic [               ByteW-1:0] rs_q;
  logic [               ByteW-1:0] rlim_q;
  logic [                     1:0] eew_q;
  logic                            masked_q;
  logic [     bv_lsu_pkg::EgW-1:0] eg0_q;
  logic [               BeatW-1:0] k0_q;
  logic [               BeatW-1:0] k1_q;
  logic [               BeatW-1:0] j1_q;
  logic [               BeatW-1:0] beat_q;  // next beat to take
  logic                            flush_done_q;
  logic                            wrote_q;
  logic                            cut_q;
  logic [               BeatW-1:0] next_eg_q;  // first EG not yet written
  logic [               BeatW-1:0] perm_q;  // first EG not yet cleared by the scoreboard
  logic [               DataW-1:0] prev_q;  // last beat taken, rotated into register order
  logic [               DataW-1:0] wdata_q;
  logic [           BeatBytes-1:0] wbe_q;

  logic                            have_beat;
  logic                            emit_beat;
  logic                            flush;
  logic                            finish;
  logic                            flush_next;
  logic                            last_take;
  logic [               BeatW-1:0] emit_k;
  logic [               BeatW-1:0] k;
  logic                            emit;
  logic                            go;
  logic                            take;
  logic [               DataW-1:0] cur_rot;
  logic [               DataW-1:0] eg_data;
  logic [           BeatBytes-1:0] eg_be;
  logic [               ByteW-1:0] start_first;
  logic [               ByteW-1:0] start_last;
  logic [               BeatW-1:0] start_k0;
  logic                            answer_ok;
  logic                            hold;
  logic [               ByteW-1:0] start_cut;
  logic                            start_cut_hit;
  logic [               ByteW-1:0] cut_byte;
  logic                            cut_hit;
  logic [               BeatW-1:0] next_beat;
  logic [               BeatW-1:0] next_k;
  logic                            emit_live;
  logic                            flush_live;
  logic                            permitted;
  logic [               BeatW-1:0] perm_next;
  logic [               BeatW-1:0] write_next;
  logic                            next_here;
  logic                            early_hold;
  logic [               ByteW-1:0] next_first;

  // Where the beats fall
  assign start_first = ByteW'(offset_i) + r0_i;
  assign start_last = ByteW'(offset_i) + rlim_i - 1'b1;
  assign start_k0 = BeatW'(r0_i >> BeatShift);

  // Step of this cycle: take a beat (and maybe write the EG it completes) or flush the last EG.
  // An EG is written only if it holds a byte below the limit, which a precise read error
  // lowers.
  assign have_beat = busy_q && any_req_i && (beat_q <= last_req_i);
  assign emit_k = (offset_q == '0) ? beat_q : beat_q - 1'b1;
  assign emit_live = (ByteW'(emit_k) << BeatShift) < rlim_q;
  assign flush_live = (ByteW'(j1_q) << BeatShift) < rlim_q;
  assign emit_beat = have_beat && ((offset_q == '0) || (beat_q > k0_q)) && emit_live;
  assign flush     = busy_q && !have_beat && issued_i && !stopped_i && any_req_i
                     && (offset_q != '0) && (j1_q <= k1_q) && !flush_done_q && flush_live;
  assign flush_next = (offset_q != '0) && !stopped_i && (j1_q <= k1_q) && !flush_done_q
                      && flush_live;
  assign last_take = take && issued_i && (beat_q == last_req_i);

  // The entry ends in the cycle of its last write, so the next one can start right after
  assign finish    = busy_q && ((!have_beat && issued_i && !flush) || (last_take && !flush_next)
                                || (flush && go));
  assign emit = (emit_beat && r_valid_i && !hold && !early_hold) || flush;
  assign k = flush ? j1_q : emit_k;

  // Write permission. The EGs are written in order from k0, and every EG below perm_q has been
  // cleared, so an EG may be written below perm_q or when this cycle's answer clears it. An ok
  // answer stays true, because only older tags can block the write and they only move on.
  assign answer_ok = busy_q && q_gnt_i && sb_ok_i;
  assign permitted = (k != perm_q) || answer_ok;
  assign perm_next = perm_q + BeatW'(answer_ok);
  assign write_next = wrote_q ? next_eg_q : k0_q;

  // Next cycle's question: the first EG of a starting load, else the next EG to clear, at most
  // one ahead of the next write
  always_comb begin
    q_req_o    = busy_q && !kill_i && (perm_next <= k1_q) && (perm_next <= write_next + BeatW'(3));
    q_eg_o     = eg0_q + 7'(perm_next);
    q_masked_o = masked_q;
    if (start_i) begin
      q_req_o    = 1'b1;
      q_eg_o     = eg0_i + 7'(start_k0);
      q_masked_o = masked_i;
    end
  end

  assign wr_ann_valid_o = emit && permitted;
  assign wr_ann_eg_o = eg0_q + 7'(k);
  assign go = wr_ann_valid_o && (wr_room_i || early_gnt_i);
  assign take = have_beat && r_valid_i && !hold && !early_hold && (!emit_beat || go);
  assign r_ready_o = take;

  // Read errors. A failing beat waits while any report is in flight, and the answers lower the
  // limit to the reported element. The table is read at the start and in every busy cycle, and
  // the hold lasts a cycle past the answer so the new limit is in place before the beat moves.
  assign hold = have_beat && r_valid_i && r_err_i && err_busy_i;
  assign start_cut = (cut_byte_i[start_idx_i] >> eew_i) << eew_i;
  assign start_cut_hit = cut_valid_i[start_idx_i] && (start_cut < rlim_i);
  assign cut_byte = (cut_byte_i[idx_q] >> eew_q) << eew_q;
  assign cut_hit = busy_q && cut_valid_i[idx_q] && (cut_byte < rlim_q);
  assign err_cut_o = cut_q;

  // Early write request. When the beat we take next is already in the LROB's output registers
  // and completes an EG that is already cleared, we ask for the write slot now and take the
  // beat in the next cycle under the grant, with the announce. That beat is the one behind the
  // output when this cycle's beat goes under an early grant, else the output beat, which then
  // waits here for a cycle. Only registers decide, so no scoreboard answer reaches the request.
  // A granted EG is then written whatever the write queue holds.
  assign next_beat = beat_q + BeatW'(early_gnt_i);
  assign next_k = (offset_q == '0) ? next_beat : next_beat - 1'b1;
  assign next_here = early_gnt_i ? (next_valid_i && (next_tag_i == tag_q) && !next_err_i)
                                 : (r_valid_i && (r_tag_i == tag_q) && !r_err_i);
  assign early_valid_o = busy_q && !kill_i && early_room_i && next_here && !err_busy_i && !cut_hit &&
      any_req_i && (next_beat <= last_req_i) && ((offset_q == '0) || (next_beat > k0_q)) &&
      ((ByteW'(next_k) << BeatShift) < rlim_q) && (next_k < perm_q);
  assign early_hold = early_valid_o && !early_gnt_i;
  assign early_eg_o = eg0_q + 7'(next_k);

  // Whole-EG writes. The early one is judged from the registered limits, and a masked load
  // counts as partial, which only sends a chained reader through the bank arbiter.
  assign next_first = ByteW'(next_k) << BeatShift;
  assign early_full_o = !masked_q && (next_first >= rs_q)
                        && ({1'b0, next_first} + (ByteW + 1)'(BeatBytes) <= {1'b0, rlim_q});
  assign wr_full_o = (eg_be == '1);

  // Realignment
  assign cur_rot = DataW'(rot_down(256'(r_data_i), 5'(offset_q), BeatBytes));

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      if (flush || ((offset_q != '0) && (i < BeatBytes - int'(offset_q)))) begin
        eg_data[i*8+:8] = prev_q[i*8+:8];
      end else begin
        eg_data[i*8+:8] = cur_rot[i*8+:8];
      end
    end
  end

  // Byte enables of EG k
  assign eg_be = BeatBytes'(eg_byte_enable(
      512'(v0_i), k, rs_q, rlim_q, eew_q, masked_q, BeatShift
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      idx_q        <= '0;
      tag_q        <= '0;
      offset_q     <= '0;
      rs_q         <= '0;
      rlim_q       <= '0;
      eew_q        <= '0;
      masked_q     <= 1'b0;
      eg0_q        <= '0;
      k0_q         <= '0;
      k1_q         <= '0;
      j1_q         <= '0;
      beat_q       <= '0;
      flush_done_q <= 1'b0;
      wrote_q      <= 1'b0;
      next_eg_q    <= '0;
      perm_q       <= '0;
      cut_q        <= 1'b0;
    end else begin
      if (start_i) begin
        busy_q       <= 1'b1;
        idx_q        <= start_idx_i;
        tag_q        <= tag_i;
        offset_q     <= offset_i;
        rs_q         <= rs_i;
        rlim_q       <= start_cut_hit ? start_cut : rlim_i;
        eew_q        <= eew_i;
        masked_q     <= masked_i;
        eg0_q        <= eg0_i;
        k0_q         <= start_k0;
        k1_q         <= BeatW'((rlim_i - 1'b1) >> BeatShift);
        j1_q         <= BeatW'(start_last >> BeatShift);
        beat_q       <= BeatW'(start_first >> BeatShift);
        flush_done_q <= 1'b0;
        wrote_q      <= 1'b0;
        next_eg_q    <= '0;
        perm_q       <= start_k0;
        cut_q        <= start_cut_hit;
      end else if (busy_q) begin
        perm_q <= perm_next;
        if (cut_hit) begin
          rlim_q <= cut_byte;
          cut_q  <= 1'b1;
        end
        if (kill_i || finish) begin
          busy_q <= 1'b0;
        end
        if (take) begin
          beat_q <= beat_q + 1'b1;
        end
        if (go) begin
          wrote_q   <= 1'b1;
          next_eg_q <= k + 1'b1;
          if (flush) begin
            flush_done_q <= 1'b1;
          end
        end
      end
    end
  end

  // Data registers
  always_ff @(posedge clk_i) begin
    if (take) begin
      prev_q <= cur_rot;
    end
    if (go) begin
      wdata_q <= eg_data;
      wbe_q   <= eg_be;
    end
  end

  assign wr_data_o     = wdata_q;
  assign wr_be_o       = wbe_q;
  assign busy_o        = busy_q;
  assign idx_o         = idx_q;
  assign fin_o         = finish && !kill_i;
  assign wrote_o       = wrote_q || go;
  assign written_end_o = ByteW'(go ? BeatW'(k + 1'b1) : next_eg_q) << BeatShift;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q || finish);
  a_beat_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> r_tag_i == tag_q);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && r_valid_i && (r_tag_i == tag_q) && !kill_i |-> have_beat);
  a_eg_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go && wrote_q |-> k == next_eg_q);
  // A failing beat moves only once its limit is final
  a_early_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_gnt_i && !kill_i |-> go && !flush);
  a_err_beat_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && r_err_i |-> !cut_hit);
  a_write_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> k <= perm_q);
  a_first_eg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go && !wrote_q |-> k == k0_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
