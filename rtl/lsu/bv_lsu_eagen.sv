// Element address generation. It walks the active elements of a strided, indexed or segment
// access from vstart, one field per cycle, and cuts every field that crosses a beat into two
// pieces. A piece on a page other than the one before it sends a translation request, with up
// to MaxXlate outstanding, and pieces leave in order together with their translation. An abort
// of any access drops every translation then outstanding, so we keep the page numbers sent until
// they are answered and send the unanswered ones again, in order, once the abort is over. A
// store's probe pass keeps the first Kept translations it takes, and if they were all of its
// pages the access pass takes them in order instead of asking the TLB again.
module bv_lsu_eagen #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input bv_lsu_pkg::bv_lsu_einst_t inst_i,
    input logic                      keep_i,   // with start_i: keep the translations taken
    input logic                      reuse_i,  // with start_i: take the kept translations
    input logic                      stop_i,   // drop every piece not yet taken
    input logic                      abort_i,  // outstanding translations are dropped
    input logic                      kill_i,

    input logic [Cfg.Vlen-1:0] v0_i,

    // Scoreboard query for v0 or the next index EG, and the index read
    output logic                         q_req_o,
    output logic                         q_v0_only_o,
    output logic [  bv_lsu_pkg::EgW-1:0] q_eg_o,
    input  logic                         q_gnt_i,
    input  logic                         sb_ok_i,
    output logic                         rd_valid_o,
    input  logic                         rd_gnt_i,
    input  logic [bv_pkg::dlen(Cfg)-1:0] rd_data_i,

    // Translation requests and the responses that belong to this access
    output logic                                            xreq_valid_o,
    input  logic                                            xreq_ready_i,
    output logic                     [bv_lsu_pkg::VpnW-1:0] xreq_vpn_o,
    input  logic                                            xrsp_valid_i,
    input  bv_lsu_pkg::bv_lsu_page_t                        xrsp_i,

    // Pieces in order with their translation
    output logic                      piece_valid_o,
    output bv_lsu_pkg::bv_lsu_piece_t piece_o,
    output bv_lsu_pkg::bv_lsu_page_t  page_o,
    input  logic                      piece_ready_i,
    output logic                      done_o,         // every piece has been taken
    output logic                      final_o,        // the piece waiting is the last one
    output logic                      quiet_o,        // no translation outstanding
    output logic                      busy_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned Credits = Cfg.MaxXlate;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned PieceDepth = 8;
  localparam int unsigned IdxByteW = ElemW + 3;
  localparam int unsigned IdxRelW = IdxByteW - BeatShift;
  localparam int unsigned SlotW = (Credits > 1) ? $clog2(Credits) : 1;
  localparam int unsigned Kept = 8;
  localparam int unsigned KeptW = $clog2(Kept + 1);
  localparam int unsigned PieceCntW = $clog2(PieceDepth + 1);

  // Field record between the walk and the split
  typedef struct packed {
    logic [ElemW-1:0]    seg;
    logic                first;
    logic                last;
    logic [63:0]         va;
    logic [EgW-1:0]      eg;
    logic [BeatOffW-1:0] rb;
    logic [SegByteW-1:0] sb;
  } field_t;

  // Instruction, of which the tag and the store flag are not read here
  logic                                  busy_q;
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_einst_t                         inst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [           PieceW-1:0] elem_bytes;

  // Start-up multiply, base + vstart * stride by shift and add
  logic                                  setup_q;
  logic          [            ElemW-1:0] mul_cnt_q;
  logic          [                 63:0] mul_step_q;

  // Walk over elements and fields
  logic                                  v0_ok_q;
  logic          [            ElemW-1:0] seg_q;
  logic          [           FieldW-1:0] field_q;
  logic          [                 63:0] elem_va_q;
  logic          [                 63:0] field_va_q;
  logic                                  walk_left;
  logic                                  seg_active;
  logic                                  walk_go;
  logic                                  walk_skip;
  logic          [                 63:0] walk_va;
  logic          [         IdxByteW-1:0] idx_byte;
  logic          [         IdxByteW-1:0] data_byte;

  // Index buffer, two EGs of the index register group in the slots of their parity
  logic          [                  1:0] idx_vld_q;
  logic                                  idx_pend_q;
  logic                                  idx_pend_slot_q;
  logic          [            DataW-1:0] idx_data_q      [      2];
  logic          [          IdxRelW-1:0] idx_rel_need;
  logic          [          IdxRelW-1:0] idx_rel_last;
  logic          [          IdxRelW-1:0] fetch_rel_q;
  logic                                  idx_have;
  logic                                  fetch_want;
  logic          [                 63:0] idx_value;

  // Split and translation
  logic                                  fld_vld_q;
  field_t                                fld_q;
  logic                                  part_q;
  logic          [           PieceW-1:0] first_size;
  logic                                  split;
  bv_lsu_piece_t                         piece_new;
  logic                                  vpn_vld_q;
  logic          [             VpnW-1:0] vpn_q;
  logic          [          CreditW-1:0] credit_q;
  logic          [          CreditW-1:0] inflight_q;
  logic                                  push;
  logic                                  fld_take;
  logic                                  xreq_fire;
  logic                                  new_fire;

  // Pages sent and not yet answered, of which the last resend_q go again after an abort
  logic          [             VpnW-1:0] sent_vpn_q      [Credits];
  logic          [            SlotW-1:0] sent_head_q;
  logic          [          CreditW-1:0] unans_q;
  logic          [          CreditW-1:0] resend_q;
  logic                                  replay;
  logic          [            SlotW-1:0] replay_slot;
  logic          [            SlotW-1:0] sent_tail;
  logic                                  sent_answer;

  // Translations of the probe pass
  logic                                  keep_q;
  logic                                  reuse_q;
  logic                                  kept_ok_q;
  logic          [            KeptW-1:0] kept_cnt_q;
  logic          [            KeptW-1:0] reuse_rd_q;
  bv_lsu_page_t                          kept_q          [   Kept];
  logic                                  reuse_fire;

  // Output queues
  logic                                  pq_ready;
  logic                                  pq_valid;
  bv_lsu_piece_t                         pq_head;
  logic          [        PieceCntW-1:0] pq_count;
  logic                                  rq_valid;
  logic                                  rq_ready;
  bv_lsu_page_t                          rq_head;
  logic          [$clog2(Credits+1)-1:0] rq_count;
  bv_lsu_page_t                          page_q;
  logic                                  take;
  logic                                  flush;

  assign elem_bytes = PieceW'(1) << inst_q.deew;
  assign flush = stop_i || kill_i;

  // Walk
  assign walk_left = busy_q && !setup_q && (!inst_q.masked || v0_ok_q) && (seg_q < inst_q.evl);
  assign seg_active = !inst_q.masked || v0_i[seg_q[$clog2(Cfg.Vlen)-1:0]];
  assign idx_byte = IdxByteW'(seg_q) << inst_q.ieew;
  assign data_byte = IdxByteW'(seg_q) << inst_q.deew;
  assign idx_rel_need = IdxRelW'(idx_byte >> BeatShift);
  assign idx_rel_last = IdxRelW'((IdxByteW'(inst_q.evl - 1'b1) << inst_q.ieew) >> BeatShift);
  assign idx_have = !inst_q.indexed || (field_q != '0)
                    || ((idx_rel_need < fetch_rel_q) && idx_vld_q[idx_rel_need[0]]);

  // Only the low 64 bits of the shifted buffer are read
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [DataW-1:0] shifted;
    shifted = idx_data_q[idx_rel_need[0]] >> {idx_byte[BeatShift-1:0], 3'b000};
    unique case (inst_q.ieew)
      2'd0:    idx_value = 64'(shifted[7:0]);
      2'd1:    idx_value = 64'(shifted[15:0]);
      2'd2:    idx_value = 64'(shifted[31:0]);
      default: idx_value = 64'(shifted[63:0]);
    endcase
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_skip = walk_left && (field_q == '0) && !seg_active;
  assign walk_go = walk_left && seg_active && idx_have && !flush && (!fld_vld_q || fld_take);
  assign walk_va   = (field_q != '0) ? field_va_q
                   : (inst_q.indexed ? inst_q.base + idx_value : elem_va_q);

  // v0 check first, then index reads in order, one EG ahead of the walk. The slot taken by a
  // fetch holds the EG two behind it, which the walk has left.
  assign fetch_want = inst_q.indexed && (!inst_q.masked || v0_ok_q) && (fetch_rel_q <= idx_rel_last)
                      && (fetch_rel_q <= idx_rel_need + 1'b1);
  assign q_req_o = busy_q && !flush && ((inst_q.masked && !v0_ok_q) || fetch_want);
  assign q_v0_only_o = inst_q.masked && !v0_ok_q;
  assign q_eg_o = inst_q.vs2_eg0 + EgW'(fetch_rel_q);
  assign rd_valid_o = q_req_o && !q_v0_only_o && q_gnt_i && sb_ok_i;

  // Split at the beat boundary
  assign first_size = ((BeatOffW + 1)'(fld_q.va[BeatShift-1:0]) + (BeatOffW + 1)'(elem_bytes)
                       > (BeatOffW + 1)'(BeatBytes))
                      ? PieceW'(BeatBytes - int'(fld_q.va[BeatShift-1:0])) : elem_bytes;
  assign split = (first_size != elem_bytes);

  always_comb begin
    piece_new     = '0;
    piece_new.seg = fld_q.seg;
    piece_new.eg  = fld_q.eg;
    if (!part_q) begin
      piece_new.first = fld_q.first;
      piece_new.last  = fld_q.last && !split;
      piece_new.va    = fld_q.va;
      piece_new.size  = first_size;
      piece_new.rb    = fld_q.rb;
      piece_new.sb    = fld_q.sb;
    end else begin
      piece_new.first = 1'b0;
      piece_new.last  = fld_q.last;
      piece_new.va    = {fld_q.va[63:BeatShift] + 1'b1, BeatShift'(0)};
      piece_new.size  = elem_bytes - first_size;
      piece_new.rb    = fld_q.rb + BeatOffW'(first_size);
      piece_new.sb    = fld_q.sb + SegByteW'(first_size);
    end
    piece_new.newpage = !vpn_vld_q || (piece_new.va[63:bv_pkg::PageBits] != vpn_q);
  end

  // Slot k after the oldest unanswered page, wrapping at Credits
  function automatic logic [SlotW-1:0] slot_after(logic [SlotW-1:0] head, logic [CreditW-1:0] k);
    logic [CreditW:0] sum;
    sum = (CreditW + 1)'(head) + (CreditW + 1)'(k);
    if (sum >= (CreditW + 1)'(Credits)) begin
      sum = sum - (CreditW + 1)'(Credits);
    end
    return SlotW'(sum);
  endfunction

  // Pages to send again go ahead of any new page
  assign replay = busy_q && !flush && (resend_q != '0);
  assign replay_slot = slot_after(sent_head_q, unans_q - resend_q);
  assign sent_tail = slot_after(sent_head_q, unans_q);
  assign sent_answer = xrsp_valid_i && busy_q && !flush;

  assign xreq_valid_o = replay || (fld_vld_q && !flush && piece_new.newpage && pq_ready
                                   && (credit_q != CreditW'(Credits)) && !reuse_q);
  assign xreq_vpn_o = replay ? sent_vpn_q[replay_slot] : piece_new.va[63:bv_pkg::PageBits];
  assign xreq_fire = xreq_valid_o && xreq_ready_i;
  assign new_fire = xreq_fire && !replay;
  assign reuse_fire = reuse_q && fld_vld_q && !flush && piece_new.newpage && pq_ready
                      && (credit_q != CreditW'(Credits));
  assign push = fld_vld_q && !flush && pq_ready && (!piece_new.newpage || new_fire || reuse_fire);
  assign fld_take = push && (part_q || !split);

  bv_fifo #(
      .data_t(bv_lsu_piece_t),
      .Depth (PieceDepth)
  ) u_pieces (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(push),
      .push_ready_o(pq_ready),
      .push_data_i (piece_new),
      .pop_valid_o (pq_valid),
      .pop_ready_i (take),
      .pop_data_o  (pq_head),
      .count_o     (pq_count)
  );

  // Responses that arrive after a stop are counted and dropped
  bv_fifo #(
      .data_t(bv_lsu_page_t),
      .Depth (Credits)
  ) u_pages (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i((xrsp_valid_i && busy_q && !flush) || reuse_fire),
      .push_ready_o(rq_ready),
      .push_data_i (reuse_fire ? kept_q[reuse_rd_q[KeptW-2:0]] : xrsp_i),
      .pop_valid_o (rq_valid),
      .pop_ready_i (take && pq_head.newpage),
      .pop_data_o  (rq_head),
      .count_o     (rq_count)
  );

  assign piece_valid_o = busy_q && pq_valid && (!pq_head.newpage || rq_valid);
  assign piece_o = pq_head;
  assign page_o = pq_head.newpage ? rq_head : page_q;
  assign take = piece_valid_o && piece_ready_i && !flush;
  assign done_o        = busy_q && !setup_q && (!inst_q.masked || v0_ok_q)
                         && (seg_q >= inst_q.evl) && !fld_vld_q && !pq_valid;
  assign quiet_o = (inflight_q == '0);
  assign busy_o = busy_q;

  assign final_o = busy_q && !setup_q && (!inst_q.masked || v0_ok_q) && (seg_q >= inst_q.evl)
                   && !fld_vld_q && (pq_count == PieceCntW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      inst_q          <= '0;
      setup_q         <= 1'b0;
      mul_cnt_q       <= '0;
      mul_step_q      <= '0;
      v0_ok_q         <= 1'b0;
      seg_q           <= '0;
      field_q         <= '0;
      elem_va_q       <= '0;
      field_va_q      <= '0;
      idx_vld_q       <= '0;
      idx_pend_q      <= 1'b0;
      idx_pend_slot_q <= 1'b0;
      fetch_rel_q     <= '0;
      fld_vld_q       <= 1'b0;
      fld_q           <= '0;
      part_q          <= 1'b0;
      vpn_vld_q       <= 1'b0;
      vpn_q           <= '0;
      credit_q        <= '0;
      inflight_q      <= '0;
      page_q          <= '0;
      sent_head_q     <= '0;
      unans_q         <= '0;
      resend_q        <= '0;
      keep_q          <= 1'b0;
      reuse_q         <= 1'b0;
      kept_ok_q       <= 1'b0;
      kept_cnt_q      <= '0;
      reuse_rd_q      <= '0;
    end else begin
      // Translations in flight, dead ones forgotten at an abort or kill
      if (abort_i || kill_i) begin
        inflight_q <= '0;
      end else begin
        inflight_q <= inflight_q + CreditW'(xreq_fire) - CreditW'(xrsp_valid_i);
      end
      if (flush) begin
        credit_q <= '0;
      end else begin
        credit_q <= credit_q + CreditW'(new_fire || reuse_fire) - CreditW'(take && pq_head.newpage);
      end

      // Probe translations, of which an overflow disables the reuse
      if (start_i) begin
        keep_q     <= keep_i;
        reuse_q    <= reuse_i && kept_ok_q;
        reuse_rd_q <= '0;
        if (keep_i) begin
          kept_cnt_q <= '0;
          kept_ok_q  <= 1'b1;
        end
      end else begin
        if (keep_q && take && pq_head.newpage) begin
          if (kept_cnt_q == KeptW'(Kept)) begin
            kept_ok_q <= 1'b0;
          end else begin
            kept_cnt_q <= kept_cnt_q + 1'b1;
          end
        end
        if (reuse_fire) begin
          reuse_rd_q <= reuse_rd_q + 1'b1;
        end
      end

      // Pages sent, answered and to be sent again
      if (flush || start_i) begin
        sent_head_q <= '0;
        unans_q     <= '0;
        resend_q    <= '0;
      end else begin
        if (sent_answer) begin
          sent_head_q <= slot_after(sent_head_q, CreditW'(1));
        end
        unans_q <= unans_q + CreditW'(new_fire) - CreditW'(sent_answer);
        if (abort_i) begin
          resend_q <= unans_q - CreditW'(sent_answer);
        end else begin
          resend_q <= resend_q - CreditW'(xreq_fire && replay);
        end
      end
      if (take && pq_head.newpage) begin
        page_q <= rq_head;
      end

      if (start_i) begin
        busy_q      <= 1'b1;
        inst_q      <= inst_i;
        setup_q     <= !inst_i.indexed && (inst_i.vstart != '0);
        mul_cnt_q   <= inst_i.vstart;
        mul_step_q  <= inst_i.stride;
        v0_ok_q     <= 1'b0;
        seg_q       <= inst_i.vstart;
        field_q     <= '0;
        elem_va_q   <= inst_i.base;
        idx_vld_q   <= '0;
        idx_pend_q  <= 1'b0;
        fetch_rel_q <= IdxRelW'((IdxByteW'(inst_i.vstart) << inst_i.ieew) >> BeatShift);
        fld_vld_q   <= 1'b0;
        part_q      <= 1'b0;
        vpn_vld_q   <= 1'b0;
      end else if (flush) begin
        busy_q     <= 1'b0;
        fld_vld_q  <= 1'b0;
        part_q     <= 1'b0;
        idx_pend_q <= 1'b0;
      end else if (busy_q) begin
        // Start-up multiply, one bit of vstart per cycle
        if (setup_q) begin
          if (mul_cnt_q[0]) begin
            elem_va_q <= elem_va_q + mul_step_q;
          end
          mul_step_q <= mul_step_q << 1;
          mul_cnt_q  <= mul_cnt_q >> 1;
          setup_q    <= (mul_cnt_q >> 1) != '0;
        end

        if (q_req_o && q_v0_only_o && q_gnt_i && sb_ok_i) begin
          v0_ok_q <= 1'b1;
        end

        // Index reads land the cycle after their grant
        idx_pend_q <= rd_valid_o && rd_gnt_i;
        if (idx_pend_q) begin
          idx_vld_q[idx_pend_slot_q] <= 1'b1;
        end
        if (rd_valid_o && rd_gnt_i) begin
          idx_pend_slot_q <= fetch_rel_q[0];
          idx_vld_q[fetch_rel_q[0]] <= 1'b0;
          fetch_rel_q <= fetch_rel_q + 1'b1;
        end

        // Masked-off elements advance the address without a piece
        if (walk_skip) begin
          seg_q     <= seg_q + 1'b1;
          elem_va_q <= elem_va_q + inst_q.stride;
        end else if (walk_go) begin
          fld_q.seg <= seg_q;
          fld_q.first <= (field_q == '0);
          fld_q.last <= (field_q == inst_q.nf);
          fld_q.va <= walk_va;
          fld_q.eg    <= inst_q.vd_eg0 + (EgW'(field_q) << inst_q.field_log)
                         + EgW'(data_byte >> BeatShift);
          fld_q.rb <= BeatOffW'(data_byte[BeatShift-1:0]);
          fld_q.sb <= SegByteW'(field_q) << inst_q.deew;
          if (field_q == inst_q.nf) begin
            field_q   <= '0;
            seg_q     <= seg_q + 1'b1;
            elem_va_q <= elem_va_q + inst_q.stride;
          end else begin
            field_q    <= field_q + 1'b1;
            field_va_q <= walk_va + 64'(elem_bytes);
          end
        end

        if (walk_go) begin
          fld_vld_q <= 1'b1;
        end else if (fld_take) begin
          fld_vld_q <= 1'b0;
        end
        if (push) begin
          part_q    <= !part_q && split;
          vpn_vld_q <= 1'b1;
          vpn_q     <= piece_new.va[63:bv_pkg::PageBits];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (idx_pend_q) begin
      idx_data_q[idx_pend_slot_q] <= rd_data_i;
    end
    if (new_fire) begin
      sent_vpn_q[sent_tail] <= xreq_vpn_o;
    end
    if (!start_i && keep_q && take && pq_head.newpage && (kept_cnt_q != KeptW'(Kept))) begin
      kept_q[kept_cnt_q[KeptW-2:0]] <= rq_head;
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  a_credit_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(Credits));
  a_page_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xrsp_valid_i && busy_q && !flush |-> rq_ready && (rq_count < ($clog2(
      Credits + 1
  ))'(Credits)));
  a_piece_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (piece_new.size != '0)
    && (int'(piece_new.va[BeatShift-1:0]) + int'(piece_new.size) <= BeatBytes));
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_answer |-> (unans_q != '0));
  a_resend_within_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resend_q <= unans_q);
  a_unanswered_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unans_q <= CreditW'(Credits));
  a_no_request_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !xreq_fire);
  a_index_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_go && inst_q.indexed && (field_q == '0) |-> fetch_rel_q <= idx_rel_need + IdxRelW'(2));
  a_reuse_within_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reuse_fire |-> kept_ok_q && (reuse_rd_q < kept_cnt_q));
  a_no_answer_in_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_q && busy_q |-> !xrsp_valid_i);
  a_split_second_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && part_q |-> piece_new.va[BeatShift-1:0] == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
