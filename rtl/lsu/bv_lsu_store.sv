// Store sequencer. It reads the data element groups of one store in order through the
// scoreboard and an operand read slot, rotates them into memory order with one group held back
// when the base is misaligned, and hands AW requests and W beats to the memory interface. The
// AW of each burst leaves once the sequencer reaches its first beat, without waiting for that
// beat's data read. After an abort a burst whose AW is out is finished with beats that have no
// strobes, and the store stops.
module bv_lsu_store #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [11:0] base_i,  // page offset of the base
    input logic [bv_lsu_pkg::ByteW-1:0] rs_i,
    input logic [bv_lsu_pkg::ByteW-1:0] r0_i,
    input logic [bv_lsu_pkg::ByteW-1:0] rlim_i,
    input logic [1:0] eew_i,
    input logic masked_i,
    input logic [bv_lsu_pkg::EgW-1:0] eg0_i,
    input logic cross_i,
    input logic [bv_lsu_pkg::ByteW-1:0] split_i,
    input logic [1:0][bv_lsu_pkg::PpnW-1:0] ppn_i,

    input logic                abort_i,
    input logic                aborted_i,  // abort seen in an earlier cycle
    input logic                kill_i,
    input logic [Cfg.Vlen-1:0] v0_i,

    // Next cycle's scoreboard question of the store in work and the first one of a starting
    // store, and the answer to the one asked in this cycle
    output logic                       q_req_o,
    output logic [bv_lsu_pkg::EgW-1:0] q_eg_o,
    output logic                       q_masked_o,
    output logic [bv_lsu_pkg::EgW-1:0] q_first_eg_o,
    input  logic                       q_gnt_i,
    input  logic                       sb_ok_i,

    // Operand read of the store data, also given for both values of this cycle's answer
    output logic                         rd_valid_o,
    output logic                         rd_ok_o,
    output logic                         rd_no_ok_o,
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

    output logic                         busy_o,
    output logic                         fin_o,
    output logic                         fin_granted_o,    // fin_o under a data read grant
    output logic                         fin_ungranted_o,  // fin_o without one
    output logic                         stopped_o,
    output logic [bv_lsu_pkg::ByteW-1:0] stop_byte_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  // Geometry of the store in work
  logic                                 busy_q;
  logic [      BeatShift-1:0]           offset_q;
  logic [      BeatShift-1:0]           d_offset_q;
  logic [          ByteW-1:0]           rs_q;
  logic [          ByteW-1:0]           rlim_q;
  logic [                1:0]           eew_q;
  logic                                 masked_q;
  logic [bv_lsu_pkg::EgW-1:0]           eg0_q;
  logic [          BeatW-1:0]           k0_q;
  logic [          BeatW-1:0]           k1_q;
  logic [          BeatW-1:0]           j1_q;
  logic [          BeatW-1:0]           page_q;
  logic                                 cross_q;
  logic [               11:0]           beat0_q;
  logic [                1:0][PpnW-1:0] ppn_q;

  // Sequence state
  logic                                 pre_q;  // EG k0 still to read before the first beat
  logic [          BeatW-1:0]           beat_q;  // next beat to send
  logic                                 in_burst_q;
  logic [          BeatW-1:0]           bend_q;
  logic                                 sent_q;  // a beat with data has been sent
  logic                                 aw_sent_q;  // AW of the next burst is out
  logic [          BeatW-1:0]           perm_q;  // first EG not yet cleared by the scoreboard

  // Data stage
  logic                                 d_valid_q;
  logic                                 d_first_q;  // first step of its store
  logic                                 d_read_q;
  logic                                 d_emit_q;
  logic                                 d_last_q;
  logic [      BeatBytes-1:0]           d_be_q;
  logic [          DataW-1:0]           prev_q;
  logic [      BeatBytes-1:0]           prev_be_q;

  logic                                 emit;
  logic                                 pad_now;
  logic                                 pad;
  logic                                 pad_q;
  logic [          BeatW-1:0]           stop_beat_q;
  logic                                 d_pad_q;
  logic                                 read;
  logic                                 bstart;
  logic                                 unannounced;  // burst start with its AW not out
  logic                                 stop;
  logic                                 finish;
  logic                                 last_go;
  logic                                 last_step;
  logic                                 first_q;
  logic                                 go;
  logic                                 go_base;
  logic                                 go_granted;
  logic                                 go_ungranted;
  logic                                 room_ok;
  logic [          BeatW-1:0]           k;
  logic [          BeatW-1:0]           burst_end;
  logic [          BeatW-1:0]           cap;
  logic [          BeatW-1:0]           cur_end;
  logic [               11:0]           beat_va;
  logic [      BeatBytes-1:0]           be;
  logic [          DataW-1:0]           cur_rot;
  logic [      BeatBytes-1:0]           cur_be_rot;
  logic [          ByteW-1:0]           start_first;
  logic [          ByteW-1:0]           start_last;
  logic [          BeatW-1:0]           start_j0;
  logic [          BeatW-1:0]           start_k0;
  logic                                 answer_ok;
  logic                                 permitted;
  logic [          BeatW-1:0]           perm_next;

  assign start_first = ByteW'(base_i[BeatShift-1:0]) + r0_i;
  assign start_last  = ByteW'(base_i[BeatShift-1:0]) + rlim_i - 1'b1;
  assign start_j0    = BeatW'(start_first >> BeatShift);
  assign start_k0    = BeatW'(r0_i >> BeatShift);

  // Step of this cycle. An abort after the AW of a burst sends its remaining beats with no
  // strobes, and the store stops at the burst end.
  assign emit        = busy_q && !pre_q && (beat_q <= j1_q);
  assign pad_now     = emit && (in_burst_q || aw_sent_q) && !pad_q && abort_i;
  assign pad         = pad_q || pad_now;
  assign read        = busy_q && !pad && (pre_q || (emit && (beat_q <= k1_q)));
  assign bstart      = emit && !in_burst_q;
  assign unannounced = bstart && !aw_sent_q;
  assign stop        = busy_q && ((abort_i && (pre_q || unannounced)) || (pad_q && !in_burst_q));
  assign finish      = busy_q && (stop || (!pre_q && (beat_q > j1_q)));
  assign k           = pre_q ? k0_q : beat_q;

  always_comb begin
    cap       = beat_q + BeatW'(MaxBeats - 1);
    burst_end = j1_q;
    if (cross_q && (beat_q < page_q) && (page_q - 1'b1 < burst_end)) begin
      burst_end = page_q - 1'b1;
    end
    if (cap < burst_end) begin
      burst_end = cap;
    end
  end

  assign cur_end = bstart ? burst_end : bend_q;
  assign room_ok = (!emit || w_room_i) && (!bstart || aw_sent_q || aw_ready_i);
  // Read permission. The EGs are read in order from k0, and every EG below perm_q has been
  // cleared, so an EG may be read below perm_q or when this cycle's answer clears it.
  assign answer_ok = busy_q && q_gnt_i && sb_ok_i;
  assign permitted = (k != perm_q) || answer_ok;
  assign perm_next = perm_q + BeatW'(answer_ok);

  // The data read's grant arrives late from the bank arbiter, so the step is formed for both
  // of its values and the grant is the last term
  assign go_base = busy_q && !finish && (read || emit) && room_ok;
  assign go_granted = go_base && (!read || permitted);
  assign go_ungranted = go_base && !read;
  assign go = go_ungranted || (rd_gnt_i && go_granted);

  // A store that was not aborted ends with the step of its last beat, and the next store may
  // start in that cycle while the beat is still in the data stage
  assign last_step = emit && !pad && (beat_q == j1_q);
  assign last_go = go && last_step;

  // Next cycle's question: the next EG to clear, at most one ahead of the next read. A starting
  // store asks for its first EG instead, which the store queue picks.
  assign q_req_o = busy_q && !kill_i && !pad_q && (perm_next <= k1_q) && (perm_next <= k + 1'b1);
  assign q_eg_o = eg0_q + 7'(perm_next);
  assign q_masked_o = masked_q;
  assign q_first_eg_o = eg0_i + 7'(start_k0);

  // The read request is formed from registers and this cycle's answer only, to keep commit's
  // abort off the path into the bank arbiter. A request in the cycle of an abort or a kill goes
  // out anyway, and the step then leaves its grant unused. A step that waits for W or AW room
  // does not request, which leaves the bank to younger readers. Both rooms come from counter
  // registers of the memory interface.
  assign rd_valid_o = busy_q && !pad_q && !aborted_i && (pre_q || (emit && (beat_q <= k1_q)))
                      && room_ok && permitted;
  assign rd_ok_o = busy_q && !pad_q && !aborted_i && (pre_q || (emit && (beat_q <= k1_q)))
                   && room_ok && ((k != perm_q) || q_gnt_i);
  assign rd_no_ok_o = busy_q && !pad_q && !aborted_i && (pre_q || (emit && (beat_q <= k1_q)))
                      && room_ok && (k != perm_q);
  assign rd_eg_o = eg0_q + 7'(k);
  assign rd_take_o = read && go;

  assign beat_va = beat0_q + (12'(beat_q) << BeatShift);
  // The AW does not wait for the scoreboard or the read grant, which keeps both off the path
  // into the memory interface's AW queue
  assign aw_valid_o = unannounced && !stop;
  assign aw_addr_o = {8'(0), ppn_q[cross_q&&(beat_q>=page_q)], beat_va};
  assign aw_len_o = bv_mem_pkg::MemBurstW'(burst_end - beat_q);

  assign be = BeatBytes'(eg_byte_enable(512'(v0_i), k, rs_q, rlim_q, eew_q, masked_q, BeatShift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      offset_q    <= '0;
      rs_q        <= '0;
      rlim_q      <= '0;
      eew_q       <= '0;
      masked_q    <= 1'b0;
      eg0_q       <= '0;
      k0_q        <= '0;
      k1_q        <= '0;
      j1_q        <= '0;
      page_q      <= '0;
      cross_q     <= 1'b0;
      beat0_q     <= '0;
      ppn_q       <= '0;
      pre_q       <= 1'b0;
      beat_q      <= '0;
      in_burst_q  <= 1'b0;
      bend_q      <= '0;
      sent_q      <= 1'b0;
      aw_sent_q   <= 1'b0;
      d_valid_q   <= 1'b0;
      d_read_q    <= 1'b0;
      d_emit_q    <= 1'b0;
      d_last_q    <= 1'b0;
      d_pad_q     <= 1'b0;
      d_first_q   <= 1'b0;
      d_offset_q  <= '0;
      first_q     <= 1'b0;
      pad_q       <= 1'b0;
      stop_beat_q <= '0;
      prev_be_q   <= '0;
      perm_q      <= '0;
    end else begin
      d_valid_q <= go && !kill_i;
      d_read_q <= read;
      d_emit_q <= emit;
      d_last_q <= emit && (beat_q == cur_end);
      d_pad_q <= pad;
      d_first_q <= first_q;
      d_offset_q <= offset_q;

      if (start_i) begin
        busy_q     <= 1'b1;
        offset_q   <= base_i[BeatShift-1:0];
        rs_q       <= rs_i;
        rlim_q     <= rlim_i;
        eew_q      <= eew_i;
        masked_q   <= masked_i;
        eg0_q      <= eg0_i;
        k0_q       <= start_k0;
        k1_q       <= BeatW'((rlim_i - 1'b1) >> BeatShift);
        j1_q       <= BeatW'(start_last >> BeatShift);
        page_q     <= BeatW'((ByteW'(base_i[BeatShift-1:0]) + split_i) >> BeatShift);
        cross_q    <= cross_i;
        beat0_q    <= {base_i[11:BeatShift], BeatShift'(0)};
        ppn_q      <= ppn_i;
        // The first beat takes its low bytes from the group before it when that group
        // holds accessed bytes
        pre_q      <= (base_i[BeatShift-1:0] != '0) && (start_j0 != start_k0);
        beat_q     <= start_j0;
        in_burst_q <= 1'b0;
        sent_q     <= 1'b0;
        aw_sent_q  <= 1'b0;
        pad_q      <= 1'b0;
        first_q    <= 1'b1;
        perm_q     <= start_k0;
      end else if (busy_q) begin
        perm_q <= perm_next;
        if (finish || last_go || kill_i) begin
          busy_q <= 1'b0;
        end
        if (aw_valid_o && aw_ready_i) begin
          aw_sent_q <= 1'b1;
        end
        if (go) begin
          first_q <= 1'b0;
          if (pre_q) begin
            pre_q <= 1'b0;
          end else begin
            beat_q    <= beat_q + 1'b1;
            sent_q    <= sent_q || !pad;
            aw_sent_q <= 1'b0;
            if (pad_now) begin
              pad_q       <= 1'b1;
              stop_beat_q <= beat_q;
            end
            bend_q     <= cur_end;
            in_burst_q <= (beat_q != cur_end);
          end
        end
      end
      if (d_valid_q && d_read_q) begin
        prev_be_q <= cur_be_rot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      d_be_q <= be;
    end
    if (d_valid_q && d_read_q) begin
      prev_q <= cur_rot;
    end
  end

  // Data stage: rotate into memory order and merge with the group held back, which the first
  // step of a store never takes, since it may still hold the last group of the store before
  assign cur_rot    = DataW'(rot_up(256'(rd_data_i), 5'(d_offset_q), BeatBytes));
  assign cur_be_rot = BeatBytes'(rot_up_be(32'(d_be_q), 5'(d_offset_q), BeatBytes));

  always_comb begin
    for (int p = 0; p < BeatBytes; p++) begin
      if (p >= int'(d_offset_q)) begin
        w_data_o[p*8+:8] = cur_rot[p*8+:8];
        w_strb_o[p]      = d_read_q && !d_pad_q && cur_be_rot[p];
      end else begin
        w_data_o[p*8+:8] = prev_q[p*8+:8];
        w_strb_o[p]      = !d_pad_q && !d_first_q && prev_be_q[p];
      end
    end
  end

  assign w_valid_o       = d_valid_q && d_emit_q;
  assign w_last_o        = d_last_q;

  assign busy_o          = busy_q;
  assign fin_o           = (finish || last_go) && !kill_i;
  assign fin_granted_o   = (finish || (go_granted && last_step)) && !kill_i;
  assign fin_ungranted_o = (finish || (go_ungranted && last_step)) && !kill_i;
  assign stopped_o       = stop;
  // First byte not written: the first padded beat, or the first beat not started
  always_comb begin
    if (!sent_q) begin
      stop_byte_o = rs_q;
    end else if (pad_q) begin
      stop_byte_o = (ByteW'(stop_beat_q) << BeatShift) - ByteW'(offset_q);
    end else begin
      stop_byte_o = (ByteW'(beat_q) << BeatShift) - ByteW'(offset_q);
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q || finish || last_go);
  a_aw_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && aw_ready_i |-> bstart && !aw_sent_q);
  a_aw_burst_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_sent_q |-> busy_q && !finish);
  a_read_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> k <= perm_q);
  a_take_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take_o |-> rd_valid_o && rd_gnt_i);
  a_w_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go && emit |-> w_room_i);
  a_burst_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && cross_q && (beat_q < page_q) |-> burst_end < page_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
