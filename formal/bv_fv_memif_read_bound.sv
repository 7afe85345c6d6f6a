// Checker of the memory interface's read path for the Verilator run, with every beat numbered:
// every R beat reaches the LSU once, in request order, with its tag and response, unless its
// load is killed, and the oldest live beat within a bound that counts the killed beats before it
module bv_fv_memif_read_bound
  import bv_pkg::*;
  import bv_mem_pkg::*;
#(
    // LROB slots and read IDs, the rest as in the reduced configuration
    parameter int unsigned LrobDepth = BvReducedCfg.LrobDepth,
    parameter int unsigned MaxReads  = BvReducedCfg.MaxReads,
    // Longest burst the LSU asks for, as len (beats minus one)
    parameter int unsigned MaxLen    = 15
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input bv_lsu2mem_t                       lsu2mem_i,
    input logic                              ar_ready_i,
    input logic                              r_valid_i,
    input logic        [$clog2(MaxReads)-1:0] r_id_i,
    input logic        [                1:0] r_resp_i
);

  function automatic bv_cfg_t read_cfg();
    bv_cfg_t cfg;
    cfg = BvReducedCfg;
    cfg.LrobDepth = LrobDepth;
    cfg.MaxReads = MaxReads;
    return cfg;
  endfunction

  localparam bv_cfg_t Cfg = read_cfg();

  localparam int unsigned Ids = Cfg.MaxReads;
  localparam int unsigned IdW = $clog2(Ids);
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned LenW = MemBurstW;
  localparam int unsigned Slots = Cfg.LrobDepth;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned OutDepth = 3;

  // Beats are numbered in request order, modulo Span. The harness keeps every number from the
  // oldest beat not yet delivered to the newest requested one inside the span. Only kills can
  // stretch that range past the LROB and its output queue, by beats that were dropped while an
  // older live beat waited for the LSU, and the harness then holds back requests.
  localparam int unsigned SeqW = SlotW + 2;
  localparam int unsigned Span = 2 ** SeqW;
  localparam int unsigned Ahead = Span - MaxLen - 2;

  // Cycles the oldest live beat may wait once it and every beat before it have arrived, counting
  // only cycles in which the LSU takes beats and no R beat comes in, plus one per killed beat
  // before it
  localparam int unsigned ReadBound = 2;

  typedef logic [IdW-1:0] id_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TagW-1:0] tag_t;

  bv_mem2lsu_t   mem2lsu;
  bv_axi_r_req_t axi_req;
  bv_axi_r_rsp_t axi_rsp;

  // Every requested beat: its tag, whether it was killed, whether it arrived and with what
  // response, and for the first beat of a request the request's length
  tag_t [Span-1:0]           beat_tag_q;
  logic [Span-1:0]           beat_killed_q;
  logic [Span-1:0]           beat_arrived_q;
  logic [Span-1:0][     1:0] beat_resp_q;
  logic [Span-1:0][LenW-1:0] req_len_q;

  // First beat of the next request, of the next AR and the oldest beat not delivered
  seq_t                      acc_q;
  seq_t                      ar_q;
  seq_t                      due_q;

  // AXI read side: one burst per ID at a time, beats counted per ID
  logic [ Ids-1:0]           open_q;
  logic [ Ids-1:0][LenW-1:0] len_q;
  logic [ Ids-1:0][  LenW:0] cnt_q;
  seq_t [ Ids-1:0]           base_q;

  // LSU side: tags inside the window, bursts up to MaxLen, and each request's first beat number
  // in its address
  bv_lsu2mem_t               lsu2mem;

  always_comb begin
    lsu2mem = '0;
    lsu2mem.ar_valid = lsu2mem_i.ar_valid && (lsu2mem_i.ar_len <= LenW'(MaxLen)) &&
        ((acc_q - due_q) <= seq_t'(Ahead));
    lsu2mem.ar_addr = 64'(acc_q) << PageBits;
    lsu2mem.ar_len = lsu2mem_i.ar_len;
    lsu2mem.ar_tag = UopTagW'(lsu2mem_i.ar_tag[TagW-1:0]);
    lsu2mem.ar_beat = lsu2mem_i.ar_beat;
    lsu2mem.r_ready = lsu2mem_i.r_ready;
    lsu2mem.kill[Cfg.Window-1:0] = lsu2mem_i.kill[Cfg.Window-1:0];
  end

  // Memory side: R beats only for open bursts, with the right last flag and the beat number in
  // the low data bits. No writes.
  logic r_valid;
  seq_t r_number;

  always_comb begin
    r_valid = r_valid_i && open_q[r_id_i];
    r_number = base_q[r_id_i] + seq_t'(cnt_q[r_id_i]);

    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r_valid = r_valid;
    axi_rsp.r.id = 4'(r_id_i);
    axi_rsp.r.resp = r_resp_i;
    axi_rsp.r.last = (cnt_q[r_id_i] == {1'b0, len_q[r_id_i]});
    axi_rsp.r.data[SeqW-1:0] = r_number;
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
      .buserr_o ()
  );

  logic rd_acc;
  logic ar_fire;
  logic out_fire;
  seq_t out_number;
  id_t  ar_id;
  seq_t ar_number;

  assign rd_acc     = lsu2mem.ar_valid && mem2lsu.ar_ready;
  assign ar_fire    = axi_req.ar_valid && ar_ready_i;
  assign out_fire   = mem2lsu.r_valid && lsu2mem.r_ready;
  assign out_number = mem2lsu.r_data[SeqW-1:0];
  assign ar_id      = id_t'(axi_req.ar.id);
  assign ar_number  = axi_req.ar.addr[PageBits+:SeqW];

  // A beat is live if it was not killed before this cycle and its tag is not killed now
  function automatic logic live_now(seq_t number);
    return !beat_killed_q[number] && !lsu2mem.kill[beat_tag_q[number]];
  endfunction

  // Oldest live beat not delivered, and whether it and every beat before it have arrived
  seq_t oldest_live;
  logic oldest_found;
  logic oldest_due;

  always_comb begin
    oldest_live  = acc_q;
    oldest_found = 1'b0;
    oldest_due   = 1'b1;
    for (int i = 0; i < Span; i++) begin
      seq_t number;
      number = due_q + seq_t'(i);
      if (!oldest_found && (seq_t'(i) < (acc_q - due_q))) begin
        if (!beat_arrived_q[number]) begin
          oldest_due = 1'b0;
        end
        if (!beat_killed_q[number]) begin
          oldest_found = 1'b1;
          oldest_live  = number;
        end
      end
    end
    oldest_due = oldest_due && oldest_found;
  end

  // Read progress counter, restarted when the oldest live beat changes
  seq_t       wait_live_q;
  logic [5:0] r_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_tag_q     <= '0;
      beat_killed_q  <= '0;
      beat_arrived_q <= '0;
      beat_resp_q    <= '0;
      req_len_q      <= '0;
      acc_q          <= '0;
      ar_q           <= '0;
      due_q          <= '0;
      open_q         <= '0;
      len_q          <= '0;
      cnt_q          <= '0;
      base_q         <= '0;
      wait_live_q    <= '0;
      r_wait_q       <= '0;
    end else begin
      // Kills
      for (int n = 0; n < Span; n++) begin
        if (lsu2mem.kill[beat_tag_q[n]]) begin
          beat_killed_q[n] <= 1'b1;
        end
      end

      // Requests
      if (rd_acc) begin
        req_len_q[acc_q] <= lsu2mem.ar_len;
        for (int i = 0; i <= MaxLen; i++) begin
          if (LenW'(i) <= lsu2mem.ar_len) begin
            beat_tag_q[acc_q+seq_t'(i)]     <= tag_t'(lsu2mem.ar_tag);
            beat_killed_q[acc_q+seq_t'(i)]  <= lsu2mem.kill[lsu2mem.ar_tag[TagW-1:0]];
            beat_arrived_q[acc_q+seq_t'(i)] <= 1'b0;
          end
        end
        acc_q <= acc_q + seq_t'(lsu2mem.ar_len) + 1'b1;
      end

      // Bursts on AXI
      if (ar_fire) begin
        open_q[ar_id] <= 1'b1;
        len_q[ar_id]  <= axi_req.ar.len[LenW-1:0];
        cnt_q[ar_id]  <= '0;
        base_q[ar_id] <= ar_q;
        ar_q          <= ar_q + seq_t'(axi_req.ar.len[LenW-1:0]) + 1'b1;
      end
      if (r_valid) begin
        cnt_q[r_id_i] <= cnt_q[r_id_i] + 1'b1;
        if (axi_rsp.r.last) begin
          open_q[r_id_i] <= 1'b0;
        end
        beat_arrived_q[r_number] <= 1'b1;
        beat_resp_q[r_number]    <= r_resp_i;
      end

      // Delivery
      if (out_fire) begin
        due_q <= out_number + 1'b1;
      end
      wait_live_q <= oldest_live;
      if (out_fire || !oldest_due || (oldest_live != wait_live_q)) begin
        r_wait_q <= '0;
      end else if (lsu2mem.r_ready && !r_valid && (r_wait_q != '1)) begin
        r_wait_q <= r_wait_q + 1'b1;
      end
    end
  end

  // Read requests leave on AR in request order with their length, each on an ID whose burst is
  // not open
  logic ar_exact;

  assign ar_exact = !ar_fire || ((ar_q != acc_q) && (ar_number == ar_q) &&
                                 (axi_req.ar.addr == (64'(ar_q) << PageBits)) &&
                                 (axi_req.ar.len == 8'(req_len_q[ar_q])) && !open_q[ar_id]);

  // R and B are never stalled after the first cycle out of reset
  logic started_q;
  logic ready_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign ready_high = !started_q || (axi_req.r_ready && axi_req.b_ready);

  // Every beat delivered is the oldest live one, has arrived, and carries its tag and response.
  // The beats it passes were killed.
  logic read_exact;

  always_comb begin
    read_exact = 1'b1;
    if (out_fire) begin
      if (!((out_number - due_q) < (acc_q - due_q)) || !beat_arrived_q[out_number] ||
          !live_now(out_number) || (mem2lsu.r_tag[TagW-1:0] != beat_tag_q[out_number]) ||
          (mem2lsu.r_resp != beat_resp_q[out_number])) begin
        read_exact = 1'b0;
      end
      for (int i = 0; i < Span; i++) begin
        if ((seq_t'(i) < (out_number - due_q)) && !beat_killed_q[due_q+seq_t'(i)]) begin
          read_exact = 1'b0;
        end
      end
    end
  end

  // Progress: the oldest live beat, once it and every beat before it have arrived, reaches the
  // LSU within the bound
  logic read_progress;

  assign read_progress = ((SeqW + 1)'(r_wait_q) <=
                          (SeqW + 1)'(ReadBound) + (SeqW + 1)'(oldest_live - due_q));

  // State check. The AR queue holds the requests taken and not sent, the runs of the
  // LROB follow the requests back to back from the launch point to the newest request, sent runs
  // match the open bursts, and every slot, staging register, bank word, launch stage and output
  // queue entry holds the beat that its place stands for.
  localparam int unsigned ArqDepth = 2;

  seq_t                launch;
  logic [      IdW:0]  runs;
  logic [      IdW:0]  queued;
  logic [      IdW:0]  sent_runs;
  id_t                 oldest_run;
  logic                read_state_ok;
  seq_t [    Ids-1:0]  run_first;
  logic [OutDepth:0]   held_vld;
  seq_t [OutDepth:0]   held_number;

  assign launch = acc_q - seq_t'(u_mem_if.u_lrob.slot_used);
  assign runs = u_mem_if.u_lrob.run_wr_q - u_mem_if.u_lrob.run_rd_q;
  assign queued = (IdW + 1)'(u_mem_if.u_arq.count_q);
  assign sent_runs = runs - queued;
  assign oldest_run = u_mem_if.u_lrob.run_rd_q[IdW-1:0];

  // First beat of each run: from the open burst once sent, from the AR queue before
  always_comb begin
    for (int r = 0; r < Ids; r++) begin
      id_t age;
      age = id_t'(r) - oldest_run;
      run_first[r] = base_q[r];
      for (int q = 0; q < ArqDepth; q++) begin
        if (({1'b0, age} >= sent_runs) && ({1'b0, age} == sent_runs + (IdW + 1)'(q))) begin
          run_first[r] = u_mem_if.u_arq.mem_q[1'(u_mem_if.u_arq.rd_ptr_q + 1'(q))].addr[PageBits+:SeqW];
        end
      end
    end
  end

  // Place of the output queue entry e behind the read pointer
  function automatic logic [1:0] oq_place(logic [1:0] read, int e);
    logic [2:0] place;
    place = {1'b0, read} + 3'(e);
    return (place >= 3'(OutDepth)) ? 2'(place - 3'(OutDepth)) : place[1:0];
  endfunction

  // Beats held between the launch point and the LSU: the output queue, oldest first, then the
  // launch stage
  always_comb begin
    for (int e = 0; e < OutDepth; e++) begin
      logic [1:0] place;
      place = oq_place(u_mem_if.u_lrob.oq_rd_q, e);
      held_vld[e] = (2'(e) < u_mem_if.u_lrob.oq_cnt_q);
      held_number[e] = u_mem_if.u_lrob.oq_data_q[place][SeqW-1:0];
    end
    held_vld[OutDepth] = u_mem_if.u_lrob.inf_vld_q;
    held_number[OutDepth] = launch - 1'b1;
  end

  always_comb begin
    seq_t previous;
    logic previous_vld;
    read_state_ok = 1'b1;

    // Counters and the AR queue
    if (((acc_q - due_q) > seq_t'(Span - 1)) || ((acc_q - launch) > (acc_q - due_q)) ||
        (u_mem_if.u_lrob.slot_used > (SlotW + 1)'(Slots)) ||
        (u_mem_if.u_lrob.slot_alloc_q != acc_q[SlotW:0]) ||
        (runs > (IdW + 1)'(Ids)) || (queued > runs) || (queued > (IdW + 1)'(ArqDepth)) ||
        (u_mem_if.u_arq.wr_ptr_q != u_mem_if.u_arq.rd_ptr_q + 1'(queued)) ||
        ((queued == '0) && (ar_q != acc_q)) ||
        ((runs == '0) && ((acc_q != launch) || (u_mem_if.u_lrob.launch_idx_q != '0)))) begin
      read_state_ok = 1'b0;
    end
    for (int q = 0; q < ArqDepth; q++) begin
      logic [1:0] place;
      id_t        queued_id;
      place = 1'(u_mem_if.u_arq.rd_ptr_q + 1'(q));
      queued_id = id_t'(u_mem_if.u_lrob.run_wr_q[IdW-1:0] - id_t'(queued) + id_t'(q));
      if (((IdW + 1)'(q) < queued) &&
          ((u_mem_if.u_arq.mem_q[place].id != queued_id) ||
           (u_mem_if.u_arq.mem_q[place].addr != (64'(run_first[queued_id]) << PageBits)) ||
           (u_mem_if.u_arq.mem_q[place].len != u_mem_if.u_lrob.run_len_q[queued_id]))) begin
        read_state_ok = 1'b0;
      end
    end

    // Runs
    for (int r = 0; r < Ids; r++) begin
      id_t  age;
      logic live;
      logic sent;
      seq_t first;
      seq_t next;
      age = id_t'(r) - oldest_run;
      live = {1'b0, age} < runs;
      sent = {1'b0, age} < sent_runs;
      first = run_first[r];
      next = first + seq_t'(u_mem_if.u_lrob.run_len_q[r]) + 1'b1;
      if (open_q[r] != (sent && (u_mem_if.u_lrob.run_cnt_q[r] <=
                                 {1'b0, u_mem_if.u_lrob.run_len_q[r]}))) begin
        read_state_ok = 1'b0;
      end
      if (live) begin
        if ((u_mem_if.u_lrob.run_base_q[r] != first[SlotW-1:0]) ||
            (u_mem_if.u_lrob.run_len_q[r] != req_len_q[first]) ||
            (u_mem_if.u_lrob.run_len_q[r] > LenW'(MaxLen)) ||
            (u_mem_if.u_lrob.run_tag_q[r] != beat_tag_q[first]) ||
            (u_mem_if.u_lrob.run_killed_q[r] != beat_killed_q[first]) ||
            (u_mem_if.u_lrob.run_cnt_q[r] > {1'b0, u_mem_if.u_lrob.run_len_q[r]} + 1'b1)) begin
          read_state_ok = 1'b0;
        end
        if (sent && ((cnt_q[r] != u_mem_if.u_lrob.run_cnt_q[r]) ||
                     (len_q[r] != u_mem_if.u_lrob.run_len_q[r]))) begin
          read_state_ok = 1'b0;
        end
        if (!sent && (u_mem_if.u_lrob.run_cnt_q[r] != '0)) begin
          read_state_ok = 1'b0;
        end
        if (({1'b0, age} == runs - 1'b1) ? (next != acc_q) : (run_first[id_t'(r+1)] != next)) begin
          read_state_ok = 1'b0;
        end
        if ((id_t'(r) == oldest_run) &&
            ((first + seq_t'(u_mem_if.u_lrob.launch_idx_q) != launch) ||
             (u_mem_if.u_lrob.launch_idx_q > u_mem_if.u_lrob.run_len_q[r]) ||
             ({1'b0, u_mem_if.u_lrob.launch_idx_q} > u_mem_if.u_lrob.run_cnt_q[r]))) begin
          read_state_ok = 1'b0;
        end
        if (({1'b0, age} == sent_runs) && (queued != '0) && (first != ar_q)) begin
          read_state_ok = 1'b0;
        end

        // Beats of the run
        for (int o = 0; o <= MaxLen; o++) begin
          seq_t number;
          logic here;
          logic arrived;
          number = first + seq_t'(o);
          here = (LenW'(o) <= u_mem_if.u_lrob.run_len_q[r]) &&
              !((id_t'(r) == oldest_run) && (LenW'(o) < u_mem_if.u_lrob.launch_idx_q));
          arrived = (LenW + 1)'(o) < u_mem_if.u_lrob.run_cnt_q[r];
          if ((LenW'(o) <= u_mem_if.u_lrob.run_len_q[r]) &&
              ((beat_tag_q[number] != u_mem_if.u_lrob.run_tag_q[r]) ||
               (beat_killed_q[number] != u_mem_if.u_lrob.run_killed_q[r]) ||
               (beat_arrived_q[number] != arrived))) begin
            read_state_ok = 1'b0;
          end
          if (here) begin
            logic [SlotW-1:0] slot;
            logic             bank;
            logic             staged;
            seq_t             stored;
            slot = number[SlotW-1:0];
            bank = slot[0];
            staged = u_mem_if.u_lrob.stage_vld_q[bank] &&
                (u_mem_if.u_lrob.stage_slot_q[bank] == slot);
            if (bank) begin
              stored = u_mem_if.u_lrob.g_bank[1].u_ram.mem_q[slot[SlotW-1:1]][SeqW-1:0];
            end else begin
              stored = u_mem_if.u_lrob.g_bank[0].u_ram.mem_q[slot[SlotW-1:1]][SeqW-1:0];
            end
            if (staged) begin
              stored = u_mem_if.u_lrob.stage_data_q[bank][SeqW-1:0];
            end
            if ((u_mem_if.u_lrob.slot_vld_q[slot] != arrived) ||
                (arrived && (u_mem_if.u_lrob.slot_resp_q[slot] != beat_resp_q[number])) ||
                (arrived && !beat_killed_q[number] && (stored != number)) ||
                (staged && (!arrived || beat_killed_q[number]))) begin
              read_state_ok = 1'b0;
            end
          end
        end
      end
    end

    // Free slots are empty, and a staging register holds a slot between launch and allocation
    for (int t = 0; t < Slots; t++) begin
      if (u_mem_if.u_lrob.slot_vld_q[t] && ((SlotW + 1)'(SlotW'(SlotW'(t) - launch[SlotW-1:0])) >=
                                            u_mem_if.u_lrob.slot_used)) begin
        read_state_ok = 1'b0;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (u_mem_if.u_lrob.stage_vld_q[b] &&
          ((u_mem_if.u_lrob.stage_slot_q[b][0] != 1'(b)) ||
           ((SlotW + 1)'(SlotW'(u_mem_if.u_lrob.stage_slot_q[b] - launch[SlotW-1:0])) >=
            u_mem_if.u_lrob.slot_used))) begin
        read_state_ok = 1'b0;
      end
    end

    // Launch stage and output queue: beats between the oldest undelivered and the launch point,
    // in order, each with its tag, response and kill. The launch stage holds the beat launched
    // last, with its data in the bank's read register or the bypass register.
    if ((u_mem_if.u_lrob.oq_cnt_q > 2'(OutDepth)) ||
        (({1'b0, u_mem_if.u_lrob.oq_cnt_q} + 3'(u_mem_if.u_lrob.inf_vld_q)) > 3'(OutDepth)) ||
        (u_mem_if.u_lrob.oq_rd_q > 2'(OutDepth - 1)) || (u_mem_if.u_lrob.oq_wr_q > 2'(OutDepth - 1)) ||
        (oq_place(u_mem_if.u_lrob.oq_rd_q, int'(u_mem_if.u_lrob.oq_cnt_q)) !=
         u_mem_if.u_lrob.oq_wr_q) ||
        u_mem_if.u_lrob.inf_killed_q || (u_mem_if.u_lrob.inf_src_q == 2'd3)) begin
      read_state_ok = 1'b0;
    end
    if (u_mem_if.u_lrob.inf_vld_q) begin
      seq_t number;
      seq_t data;
      number = launch - 1'b1;
      unique case (u_mem_if.u_lrob.inf_src_q)
        2'd0: data = u_mem_if.u_lrob.g_bank[0].u_ram.rdata_q[SeqW-1:0];
        2'd1: data = u_mem_if.u_lrob.g_bank[1].u_ram.rdata_q[SeqW-1:0];
        default: data = u_mem_if.u_lrob.byp_q[SeqW-1:0];
      endcase
      if ((launch == due_q) || (data != number) || beat_killed_q[number] ||
          (u_mem_if.u_lrob.inf_tag_q != beat_tag_q[number]) ||
          (u_mem_if.u_lrob.inf_resp_q != beat_resp_q[number])) begin
        read_state_ok = 1'b0;
      end
    end
    previous = due_q;
    previous_vld = 1'b0;
    for (int e = 0; e < OutDepth; e++) begin
      logic [1:0] place;
      seq_t       number;
      place = oq_place(u_mem_if.u_lrob.oq_rd_q, e);
      number = held_number[e];
      if (held_vld[e]) begin
        if (!((number - due_q) < (launch - due_q)) ||
            (previous_vld && !((previous - due_q) < (number - due_q))) ||
            !beat_arrived_q[number] ||
            (u_mem_if.u_lrob.oq_tag_q[place] != beat_tag_q[number]) ||
            (u_mem_if.u_lrob.oq_resp_q[place] != beat_resp_q[number]) ||
            (u_mem_if.u_lrob.oq_killed_q[place] != beat_killed_q[number])) begin
          read_state_ok = 1'b0;
        end
        previous = number;
        previous_vld = 1'b1;
      end
    end
    if (u_mem_if.u_lrob.inf_vld_q && previous_vld &&
        !((previous - due_q) < (launch - 1'b1 - due_q))) begin
      read_state_ok = 1'b0;
    end

    // Every launched beat that is not held was dropped, so it was killed, and it had arrived
    for (int i = 0; i < Span; i++) begin
      seq_t number;
      logic held;
      number = due_q + seq_t'(i);
      held = 1'b0;
      for (int e = 0; e <= OutDepth; e++) begin
        if (held_vld[e] && (held_number[e] == number)) begin
          held = 1'b1;
        end
      end
      if ((seq_t'(i) < (launch - due_q)) &&
          (!beat_arrived_q[number] || (!held && !beat_killed_q[number]))) begin
        read_state_ok = 1'b0;
      end
    end
  end

  a_ar_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_exact);
  a_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_high);
  a_read_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_exact);
  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_state_ok);
  a_read_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_progress);

endmodule
