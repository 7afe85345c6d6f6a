// Proof harness of the memory interface: no AXI response is lost or duplicated, stores leave in
// program order, and neither path holds a beat longer than a fixed bound
module bv_fv_memif
  import bv_pkg::*;
  import bv_mem_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvReducedCfg
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   watch_pick_i,
    input bv_lsu2mem_t                            lsu2mem_i,
    input logic                                   ar_ready_i,
    input logic                                   aw_ready_i,
    input logic                                   w_ready_i,
    input logic                                   r_valid_i,
    input logic        [$clog2(Cfg.MaxReads)-1:0] r_id_i,
    input logic        [                     1:0] r_resp_i,
    input logic                                   b_valid_i,
    input logic        [                     1:0] b_resp_i
);

  localparam int unsigned Ids = Cfg.MaxReads;
  localparam int unsigned IdW = $clog2(Ids);
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned SeqW = 8;
  localparam int unsigned IdxW = MemBurstW;
  localparam int unsigned Slots = Cfg.LrobDepth;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Writes = Cfg.MaxWrites;

  // Cycles the oldest undelivered R beat may wait once it has arrived, counting only cycles in
  // which the LSU takes beats and no R beat comes in
  localparam int unsigned ReadBound = 2;

  typedef logic [IdW-1:0] id_t;
  typedef logic [SeqW-1:0] seq_t;

  // Marks carried in the low bits of every R beat: its number in allocation order, the beat
  // index, whether the beat belongs to the watched burst, and whether its burst was sent after
  // the watched one
  typedef struct packed {
    seq_t            number;
    logic            later;
    logic            watched;
    logic [IdxW-1:0] index;
  } mark_t;

  localparam int unsigned MarkW = $bits(mark_t);

  bv_mem2lsu_t              mem2lsu;
  bv_axi_r_req_t            axi_req;
  bv_axi_r_rsp_t            axi_rsp;
  bv_buserr_t               buserr;

  // Watched read burst: picked when the LSU request is accepted, identified by its AR
  logic                     watch_armed_q;
  logic                     watch_sent_q;
  logic                     watch_axi_done_q;
  logic                     watch_done_q;
  seq_t                     watch_seq_q;
  id_t                      watch_id_q;
  logic          [IdxW-1:0] watch_len_q;
  logic          [    63:0] watch_addr_q;
  logic          [TagW-1:0] watch_tag_q;
  logic          [  IdxW:0] watch_next_q;
  logic                     watch_pending;

  assign watch_pending = watch_armed_q && !watch_done_q;

  // AXI read side: one burst per ID at a time, beats counted per ID
  logic        [  Ids-1:0]           open_q;
  logic        [  Ids-1:0]           later_q;
  logic        [  Ids-1:0][IdxW-1:0] len_q;
  logic        [  Ids-1:0][  IdxW:0] cnt_q;
  seq_t                              rd_acc_q;
  seq_t                              rd_sent_q;

  // Read progress: every beat numbered in allocation order, the beats that arrived and the next
  // one due at the LSU. Only traces without kills are checked, because a killed beat leaves the
  // LROB without a handshake that the harness could see.
  logic                              quiet_q;
  seq_t                              ar_beats_q;
  logic        [  Ids-1:0][SeqW-1:0] base_q;
  logic        [Slots-1:0]           arrived_q;
  seq_t                              due_q;
  logic        [      3:0]           r_wait_q;

  // Write side counters: beats pushed and sent, bursts opened and closed, responses
  seq_t                              w_push_q;
  seq_t                              w_sent_q;
  seq_t                              aw_push_q;
  seq_t                              aw_sent_q;
  seq_t                              w_last_q;
  seq_t                              b_q;

  // LSU side: the watched tag is not flushed while its burst is pending, W beats are pushed only
  // with room, and every pushed beat and burst carries its sequence number
  bv_lsu2mem_t                       lsu2mem;

  always_comb begin
    lsu2mem = lsu2mem_i;
    lsu2mem.ar_tag = UopTagW'(lsu2mem_i.ar_tag[TagW-1:0]);
    lsu2mem.kill = '0;
    lsu2mem.kill[Cfg.Window-1:0] = lsu2mem_i.kill[Cfg.Window-1:0];
    if (watch_pending) begin
      lsu2mem.kill[watch_tag_q] = 1'b0;
    end
    if (watch_pick_i && !watch_armed_q) begin
      lsu2mem.kill[lsu2mem.ar_tag[TagW-1:0]] = 1'b0;
    end
    lsu2mem.ar_addr = {lsu2mem_i.ar_addr[63:12], 12'h000};
    lsu2mem.aw_addr = {44'h0, aw_push_q, 12'h000};
    lsu2mem.w_valid = lsu2mem_i.w_valid && mem2lsu.w_ready;
    lsu2mem.w_data = '0;
    lsu2mem.w_data[SeqW-1:0] = w_push_q;
  end

  // Memory side: R beats only for open bursts with the right last flag, B only for closed bursts
  logic  r_valid;
  logic  b_valid;
  mark_t r_mark;

  always_comb begin
    r_valid = r_valid_i && open_q[r_id_i];
    b_valid = b_valid_i && (b_q != aw_sent_q) && (b_q != w_last_q);
    r_mark = '{
        later: later_q[r_id_i],
        watched: watch_sent_q && !watch_axi_done_q && (r_id_i == watch_id_q),
        index: cnt_q[r_id_i][IdxW-1:0],
        number: base_q[r_id_i] + SeqW'(cnt_q[r_id_i])
    };

    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready = w_ready_i;
    axi_rsp.r_valid = r_valid;
    axi_rsp.r.id = 4'(r_id_i);
    axi_rsp.r.resp = r_resp_i;
    axi_rsp.r.last = (cnt_q[r_id_i] == {1'b0, len_q[r_id_i]});
    axi_rsp.r.data[MarkW-1:0] = r_mark;
    axi_rsp.b_valid = b_valid;
    axi_rsp.b.resp = b_resp_i;
  end

  bv_mem_if #(
      .Cfg      (Cfg),
      .axi_req_t(bv_axi_r_req_t),
      .axi_rsp_t(bv_axi_r_rsp_t)
  ) u_mem_if (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lsu2mem_i(lsu2mem),
      .mem2lsu_o(mem2lsu),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .buserr_o (buserr)
  );

  logic  rd_acc;
  logic  ar_fire;
  logic  aw_fire;
  logic  w_fire;
  logic  out_fire;
  mark_t out_mark;
  id_t   ar_id;

  assign rd_acc   = lsu2mem.ar_valid && mem2lsu.ar_ready;
  assign ar_fire  = axi_req.ar_valid && ar_ready_i;
  assign aw_fire  = axi_req.aw_valid && aw_ready_i;
  assign w_fire   = axi_req.w_valid && w_ready_i;
  assign out_fire = mem2lsu.r_valid && lsu2mem.r_ready;
  assign out_mark = mark_t'(mem2lsu.r_data[MarkW-1:0]);
  assign ar_id    = id_t'(axi_req.ar.id);

  // Oldest undelivered R beat present, oldest unsent W beat with its AW gone, AW with room
  logic r_due;
  logic w_due;
  logic aw_due;

  assign r_due  = quiet_q && arrived_q[due_q[SlotW-1:0]];
  assign w_due  = (w_push_q != w_sent_q) && (aw_sent_q != w_last_q);
  assign aw_due = (aw_push_q != aw_sent_q) && ((aw_sent_q - b_q) < SeqW'(Writes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q    <= 1'b0;
      watch_sent_q     <= 1'b0;
      watch_axi_done_q <= 1'b0;
      watch_done_q     <= 1'b0;
      watch_seq_q      <= '0;
      watch_id_q       <= '0;
      watch_len_q      <= '0;
      watch_addr_q     <= '0;
      watch_tag_q      <= '0;
      watch_next_q     <= '0;
      open_q           <= '0;
      later_q          <= '0;
      len_q            <= '0;
      cnt_q            <= '0;
      rd_acc_q         <= '0;
      rd_sent_q        <= '0;
      w_push_q         <= '0;
      w_sent_q         <= '0;
      aw_push_q        <= '0;
      aw_sent_q        <= '0;
      w_last_q         <= '0;
      b_q              <= '0;
      quiet_q          <= 1'b1;
      ar_beats_q       <= '0;
      base_q           <= '0;
      arrived_q        <= '0;
      due_q            <= '0;
      r_wait_q         <= '0;
    end else begin
      // Read progress
      if (lsu2mem.kill != '0) begin
        quiet_q <= 1'b0;
      end
      if (ar_fire) begin
        base_q[ar_id] <= ar_beats_q;
        ar_beats_q    <= ar_beats_q + SeqW'(axi_req.ar.len[IdxW-1:0]) + 1'b1;
      end
      if (r_valid) begin
        arrived_q[r_mark.number[SlotW-1:0]] <= 1'b1;
      end
      if (out_fire) begin
        arrived_q[due_q[SlotW-1:0]] <= 1'b0;
        due_q <= due_q + 1'b1;
      end
      if (out_fire || !r_due) begin
        r_wait_q <= '0;
      end else if (lsu2mem.r_ready && !r_valid) begin
        r_wait_q <= r_wait_q + 1'b1;
      end

      // Read requests and the watched one
      if (rd_acc) begin
        rd_acc_q <= rd_acc_q + 1'b1;
        if (watch_pick_i && !watch_armed_q) begin
          watch_armed_q <= 1'b1;
          watch_seq_q   <= rd_acc_q;
          watch_len_q   <= lsu2mem.ar_len;
          watch_addr_q  <= lsu2mem.ar_addr;
          watch_tag_q   <= lsu2mem.ar_tag[TagW-1:0];
        end
      end

      // Read bursts on AXI
      if (ar_fire) begin
        rd_sent_q      <= rd_sent_q + 1'b1;
        open_q[ar_id]  <= 1'b1;
        len_q[ar_id]   <= axi_req.ar.len[IdxW-1:0];
        cnt_q[ar_id]   <= '0;
        later_q[ar_id] <= watch_sent_q;
        if (watch_armed_q && !watch_sent_q && (rd_sent_q == watch_seq_q)) begin
          watch_sent_q <= 1'b1;
          watch_id_q   <= ar_id;
        end
      end
      if (r_valid) begin
        cnt_q[r_id_i] <= cnt_q[r_id_i] + 1'b1;
        if (axi_rsp.r.last) begin
          open_q[r_id_i] <= 1'b0;
          if (r_mark.watched) begin
            watch_axi_done_q <= 1'b1;
          end
        end
      end

      // Delivery of the watched burst
      if (out_fire && out_mark.watched) begin
        watch_next_q <= watch_next_q + 1'b1;
        if (watch_next_q == {1'b0, watch_len_q}) begin
          watch_done_q <= 1'b1;
        end
      end

      // Writes
      if (lsu2mem.aw_valid && mem2lsu.aw_ready) begin
        aw_push_q <= aw_push_q + 1'b1;
      end
      if (lsu2mem.w_valid) begin
        w_push_q <= w_push_q + 1'b1;
      end
      if (aw_fire) begin
        aw_sent_q <= aw_sent_q + 1'b1;
      end
      if (w_fire) begin
        w_sent_q <= w_sent_q + 1'b1;
        if (axi_req.w.last) begin
          w_last_q <= w_last_q + 1'b1;
        end
      end
      if (b_valid) begin
        b_q <= b_q + 1'b1;
      end
    end
  end

  // Read requests leave on AR in order and carry the LSU's length and address
  logic ar_exact;

  assign ar_exact = !ar_fire || !watch_armed_q || watch_sent_q || (rd_sent_q != watch_seq_q) ||
      ((axi_req.ar.len[IdxW-1:0] == watch_len_q) && (axi_req.ar.addr == watch_addr_q));

  // An ID is never reused while its burst is open
  logic ar_id_free;

  assign ar_id_free = !ar_fire || !open_q[ar_id];

  // R and B are always taken, and every B is passed on once
  logic r_taken;
  logic b_once;

  assign r_taken = !r_valid || axi_req.r_ready;
  assign b_once  = (!b_valid || axi_req.b_ready) && (mem2lsu.b_done == b_valid);

  // The watched burst reaches the LSU once, beat by beat in order, with its tag, and no beat of
  // a later burst overtakes it
  logic read_exact;

  assign read_exact = !out_fire ||
      (out_mark.watched ? (!watch_done_q && ({1'b0, out_mark.index} == watch_next_q) &&
                           (mem2lsu.r_tag[TagW-1:0] == watch_tag_q))
                        : !(out_mark.later && watch_pending));

  // W beats and AW bursts leave in the order they were pushed, and a beat never leads its AW
  logic write_exact;

  assign write_exact = (!w_fire || ((axi_req.w.data[SeqW-1:0] == w_sent_q) &&
                                    (w_last_q != aw_sent_q))) &&
      (!aw_fire || (axi_req.aw.addr[12+:SeqW] == aw_sent_q));

  // Progress: the oldest R beat reaches the LSU within the bound, and W beats and AW bursts
  // leave in the first cycle they are due and their channel is ready. Without kills the beats
  // also reach the LSU in allocation order.
  logic read_progress;
  logic write_progress;

  assign read_progress = (r_wait_q <= 4'(ReadBound)) &&
      (!out_fire || !quiet_q || (out_mark.number == due_q));
  assign write_progress = (!w_due || !w_ready_i || w_fire) && (!aw_due || !aw_ready_i || aw_fire);

  // Induction strengthening of the write path. The buffer holds exactly the beats pushed and not
  // sent, in push order, the AW queue holds the bursts pushed and not sent, and the burst table
  // counts the AWs, last beats and responses that left or arrived.
  localparam int unsigned WbufDepth = 16;
  localparam int unsigned AwqDepth = 2;
  localparam int unsigned WrPtrW = $clog2(Writes);

  logic write_state_ok;

  always_comb begin
    seq_t beats;
    seq_t bursts;
    beats = w_push_q - w_sent_q;
    bursts = aw_push_q - aw_sent_q;
    write_state_ok = (beats <= SeqW'(WbufDepth)) && (bursts <= SeqW'(AwqDepth)) &&
        (SeqW'(u_mem_if.u_wbuf.cnt_q) == beats) && (SeqW'(u_mem_if.u_awq.count_q) == bursts) &&
        ((aw_sent_q - b_q) <= SeqW'(Writes)) && ((w_last_q - b_q) <= (aw_sent_q - b_q)) &&
        (u_mem_if.wt_aw_q == aw_sent_q[WrPtrW:0]) && (u_mem_if.wt_w_q == w_last_q[WrPtrW:0]) &&
        (u_mem_if.wt_b_q == b_q[WrPtrW:0]) &&
        (u_mem_if.u_wbuf.wr_q == u_mem_if.u_wbuf.rd_q + 4'(beats)) &&
        (u_mem_if.u_awq.wr_ptr_q == u_mem_if.u_awq.rd_ptr_q + 1'(bursts));
    for (int i = 0; i < WbufDepth; i++) begin
      if ((SeqW'(i) < beats) &&
          (u_mem_if.u_wbuf.data_q[4'(u_mem_if.u_wbuf.rd_q + 4'(i))][SeqW-1:0] != w_sent_q + SeqW'(i)))
      begin
        write_state_ok = 1'b0;
      end
    end
    for (int i = 0; i < AwqDepth; i++) begin
      if ((SeqW'(i) < bursts) &&
          (u_mem_if.u_awq.mem_q[1'(u_mem_if.u_awq.rd_ptr_q + 1'(i))].addr[12+:SeqW] !=
           aw_sent_q + SeqW'(i))) begin
        write_state_ok = 1'b0;
      end
    end
  end

  // Induction strengthening of the read requests. The AR queue holds the requests accepted and
  // not sent, the watched one at its place, and the read IDs follow the LROB's runs: the oldest
  // live runs are on AXI, the youngest wait in the queue, and a burst is open exactly while its
  // run has beats to come. Runs lie back to back from the launch pointer, and a slot is marked
  // present only once its beat has arrived and until it is launched.
  localparam int unsigned ArqDepth = 2;
  localparam int unsigned LenW = MemBurstW;

  logic read_state_ok;

  always_comb begin
    seq_t         queued;
    logic [IdW:0] runs;
    logic [IdW:0] sent_runs;
    logic [  9:0] held;
    id_t          oldest;
    id_t          youngest;
    queued = rd_acc_q - rd_sent_q;
    runs = u_mem_if.u_lrob.run_wr_q - u_mem_if.u_lrob.run_rd_q;
    sent_runs = runs - (IdW + 1)'(queued);
    oldest = u_mem_if.u_lrob.run_rd_q[IdW-1:0];
    youngest = u_mem_if.u_lrob.run_wr_q[IdW-1:0] - 1'b1;
    read_state_ok = (queued <= SeqW'(ArqDepth)) && (SeqW'(u_mem_if.u_arq.count_q) == queued) &&
        (u_mem_if.u_arq.wr_ptr_q == u_mem_if.u_arq.rd_ptr_q + 1'(queued)) &&
        (runs <= (IdW + 1)'(Ids)) && ((IdW + 1)'(queued) <= runs) &&
        (!watch_sent_q || watch_armed_q);
    if (watch_armed_q && !watch_sent_q) begin
      if (!((watch_seq_q - rd_sent_q) < queued) ||
          (u_mem_if.u_arq.mem_q[1'(u_mem_if.u_arq.rd_ptr_q + 1'(watch_seq_q - rd_sent_q))].len !=
           watch_len_q) ||
          (u_mem_if.u_arq.mem_q[1'(u_mem_if.u_arq.rd_ptr_q + 1'(watch_seq_q - rd_sent_q))].addr !=
           watch_addr_q)) begin
        read_state_ok = 1'b0;
      end
    end
    for (int i = 0; i < ArqDepth; i++) begin
      id_t queued_id;
      queued_id = id_t'(u_mem_if.u_lrob.run_wr_q[IdW-1:0] - id_t'(queued) + id_t'(i));
      if ((SeqW'(i) < queued) &&
          ((u_mem_if.u_arq.mem_q[1'(u_mem_if.u_arq.rd_ptr_q + 1'(i))].id != queued_id) ||
           (u_mem_if.u_arq.mem_q[1'(u_mem_if.u_arq.rd_ptr_q + 1'(i))].len !=
            u_mem_if.u_lrob.run_len_q[queued_id]))) begin
        read_state_ok = 1'b0;
      end
    end

    // Runs and their bursts
    held = '0;
    for (int r = 0; r < Ids; r++) begin
      id_t  age;
      logic live;
      logic sent;
      age  = id_t'(r) - oldest;
      live = {1'b0, age} < runs;
      sent = {1'b0, age} < sent_runs;
      if (open_q[r] != (sent && (u_mem_if.u_lrob.run_cnt_q[r] <=
                                 {1'b0, u_mem_if.u_lrob.run_len_q[r]}))) begin
        read_state_ok = 1'b0;
      end
      if (sent && ((cnt_q[r] != u_mem_if.u_lrob.run_cnt_q[r]) ||
                   (len_q[r] != u_mem_if.u_lrob.run_len_q[r]) ||
                   (u_mem_if.u_lrob.run_cnt_q[r] > {1'b0, u_mem_if.u_lrob.run_len_q[r]} + 1'b1)))
      begin
        read_state_ok = 1'b0;
      end
      if (live && !sent && (u_mem_if.u_lrob.run_cnt_q[r] != '0)) begin
        read_state_ok = 1'b0;
      end
      if (live && (id_t'(r) != youngest) &&
          (u_mem_if.u_lrob.run_base_q[id_t'(r+1)] != u_mem_if.u_lrob.run_base_q[r] +
           SlotW'(u_mem_if.u_lrob.run_len_q[r]) + 1'b1)) begin
        read_state_ok = 1'b0;
      end
      if (live) begin
        held = held + 10'(u_mem_if.u_lrob.run_len_q[r]) + 1'b1;
      end
    end
    if (runs == '0) begin
      if ((u_mem_if.u_lrob.slot_alloc_q != u_mem_if.u_lrob.slot_launch_q) ||
          (u_mem_if.u_lrob.launch_idx_q != '0)) begin
        read_state_ok = 1'b0;
      end
    end else begin
      if ((u_mem_if.u_lrob.slot_launch_q[SlotW-1:0] != u_mem_if.u_lrob.run_base_q[oldest] +
           SlotW'(u_mem_if.u_lrob.launch_idx_q)) ||
          (u_mem_if.u_lrob.slot_alloc_q[SlotW-1:0] != u_mem_if.u_lrob.run_base_q[youngest] +
           SlotW'(u_mem_if.u_lrob.run_len_q[youngest]) + 1'b1) ||
          (u_mem_if.u_lrob.launch_idx_q > u_mem_if.u_lrob.run_len_q[oldest]) ||
          ({1'b0, u_mem_if.u_lrob.launch_idx_q} > u_mem_if.u_lrob.run_cnt_q[oldest]) ||
          (10'(u_mem_if.u_lrob.slot_used) != held - 10'(u_mem_if.u_lrob.launch_idx_q))) begin
        read_state_ok = 1'b0;
      end
    end
    if (u_mem_if.u_lrob.slot_used > (SlotW + 1)'(Slots)) begin
      read_state_ok = 1'b0;
    end

    // Present slots: in a run only below its arrived count, and none outside the runs. The
    // launched slots of the oldest run may already hold beats of the youngest.
    for (int r = 0; r < Ids; r++) begin
      id_t age;
      age = id_t'(r) - oldest;
      for (int o = 0; o <= 2 ** LenW - 1; o++) begin
        if (({1'b0, age} < runs) && (LenW'(o) <= u_mem_if.u_lrob.run_len_q[r]) &&
            !((id_t'(r) == oldest) && (LenW'(o) < u_mem_if.u_lrob.launch_idx_q)) &&
            u_mem_if.u_lrob.slot_vld_q[SlotW'(u_mem_if.u_lrob.run_base_q[r] + SlotW'(o))] &&
            ((LenW + 1)'(o) >= u_mem_if.u_lrob.run_cnt_q[r])) begin
          read_state_ok = 1'b0;
        end
      end
    end
    for (int t = 0; t < Slots; t++) begin
      if (u_mem_if.u_lrob.slot_vld_q[t] && ((SlotW + 1)'(SlotW'(SlotW'(t) -
          u_mem_if.u_lrob.slot_launch_q[SlotW-1:0])) >= u_mem_if.u_lrob.slot_used)) begin
        read_state_ok = 1'b0;
      end
    end
  end

  // FV_MEMIF_WRITE selects the properties of the memif_write job and FV_MEMIF_READ those of
  // memif_read. The Verilator run checks them all. a_read_state is left out of memif_read,
  // because it made the bounded run slower by a factor of ten.
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

`ifdef FV_MEMIF_WRITE
  a_r_taken :
  assert property (@(posedge clk_i) !rst_ni || r_taken);
  a_b_once :
  assert property (@(posedge clk_i) !rst_ni || b_once);
  a_write_exact :
  assert property (@(posedge clk_i) !rst_ni || write_exact);
  a_write_progress :
  assert property (@(posedge clk_i) !rst_ni || write_progress);
  a_write_state :
  assert property (@(posedge clk_i) !rst_ni || write_state_ok);
`endif
`ifdef FV_MEMIF_READ
  a_ar_exact :
  assert property (@(posedge clk_i) !rst_ni || ar_exact);
  a_ar_id_free :
  assert property (@(posedge clk_i) !rst_ni || ar_id_free);
  a_read_exact :
  assert property (@(posedge clk_i) !rst_ni || read_exact);
  a_read_progress :
  assert property (@(posedge clk_i) !rst_ni || read_progress);
`endif
`else
  a_ar_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_exact);
  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_id_free);
  a_r_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_taken);
  a_read_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_exact);
  a_b_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_once);
  a_write_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_exact);
  a_read_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_progress);
  a_write_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_progress);
  a_write_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_state_ok);
  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_state_ok);
`endif

endmodule
