// Proof harness of the memory interface's read path: read requests leave on AR in order with
// free IDs, and every R beat reaches the LSU once, in request order, with its tag and response,
// unless its load is killed
module bv_fv_memif_read
  import bv_pkg::*;
  import bv_mem_pkg::*;
#(
    // LROB slots, read IDs and tags, the rest as in the reduced configuration
    parameter int unsigned LrobDepth = BvReducedCfg.LrobDepth,
    parameter int unsigned MaxReads  = BvReducedCfg.MaxReads,
    parameter int unsigned Window    = BvReducedCfg.Window,
    // Longest burst the LSU asks for, as len (beats minus one)
    parameter int unsigned MaxLen    = 15
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              watch_pick_i,
    input logic        [          bv_mem_pkg::MemBurstW-1:0] watch_offset_i,
    input bv_lsu2mem_t                                       lsu2mem_i,
    input logic                                              ar_ready_i,
    input logic                                              r_valid_i,
    input logic        [                $clog2(MaxReads)-1:0] r_id_i,
    input logic        [                                1:0] r_resp_i
);

  function automatic bv_cfg_t read_cfg();
    bv_cfg_t cfg;
    cfg = BvReducedCfg;
    cfg.LrobDepth = LrobDepth;
    cfg.MaxReads = MaxReads;
    cfg.Window = Window;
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
  localparam int unsigned ArqDepth = 2;

  // Beats are numbered in request order, modulo Span. The harness keeps every number from the
  // oldest beat not yet delivered to the newest requested one inside the span. The LROB and its
  // output stages hold at most Slots + 3 beats, so only kills can stretch that range, by beats
  // that were dropped while an older live beat waited for the LSU, and the harness then holds
  // back requests.
  localparam int unsigned SeqW = SlotW + 1;
  localparam int unsigned Span = 2 ** SeqW;
  localparam int unsigned Ahead = Span - MaxLen - 2;

  // Cycles the watched beat may wait once it is the next beat due, counting only cycles in
  // which the LSU takes beats and no R beat comes in
  localparam int unsigned ReadBound = 2;

  typedef logic [IdW-1:0] id_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TagW-1:0] tag_t;

  bv_mem2lsu_t   mem2lsu;
  bv_axi_r_req_t axi_req;
  bv_axi_r_rsp_t axi_rsp;

  // First beat of the next request, of the next AR, and the beat after the last one delivered
  seq_t          acc_q;
  seq_t          ar_q;
  seq_t          due_q;

  // AXI read side: one burst per ID at a time, beats counted per ID
  logic [Ids-1:0]           open_q;
  logic [Ids-1:0][LenW-1:0] len_q;
  logic [Ids-1:0][  LenW:0] cnt_q;
  seq_t [Ids-1:0]           base_q;

  // Request address: the first beat's number and the length above the page offset
  function automatic logic [63:0] req_addr(seq_t number, logic [LenW-1:0] len);
    return ((64'(number) << LenW) | 64'(len)) << PageBits;
  endfunction

  // LSU side: tags inside the window, bursts up to MaxLen, and each request's first beat number
  // and length in its address
  bv_lsu2mem_t lsu2mem;

  always_comb begin
    lsu2mem = '0;
    lsu2mem.ar_valid = lsu2mem_i.ar_valid && (lsu2mem_i.ar_len <= LenW'(MaxLen)) &&
        ((acc_q - due_q) <= seq_t'(Ahead));
    lsu2mem.ar_addr = req_addr(acc_q, lsu2mem_i.ar_len);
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

  assign rd_acc     = lsu2mem.ar_valid && mem2lsu.ar_ready;
  assign ar_fire    = axi_req.ar_valid && ar_ready_i;
  assign out_fire   = mem2lsu.r_valid && lsu2mem.r_ready;
  assign out_number = mem2lsu.r_data[SeqW-1:0];
  assign ar_id      = id_t'(axi_req.ar.id);

  // Watched beat: picked by a free input at any accepted request while no other is pending. It
  // is pending from then until a beat at or after it is delivered.
  logic watch_armed_q;
  logic watch_gone_q;
  seq_t watch_number_q;
  tag_t watch_tag_q;
  logic watch_killed_q;
  logic watch_arrived_q;
  logic [1:0] watch_resp_q;
  logic watch_pending;
  logic watch_live;

  assign watch_pending = watch_armed_q && !watch_gone_q;
  assign watch_live = !watch_killed_q && !lsu2mem.kill[watch_tag_q];

  // Position of a beat counted from the oldest one not delivered
  function automatic seq_t age(seq_t number);
    return number - due_q;
  endfunction

  // Progress counter of the watched beat once it is the next one due
  logic       watch_due;
  logic [2:0] r_wait_q;

  assign watch_due = watch_pending && watch_arrived_q && watch_live && (watch_number_q == due_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q           <= '0;
      ar_q            <= '0;
      due_q           <= '0;
      open_q          <= '0;
      len_q           <= '0;
      cnt_q           <= '0;
      base_q          <= '0;
      watch_armed_q   <= 1'b0;
      watch_gone_q    <= 1'b0;
      watch_number_q  <= '0;
      watch_tag_q     <= '0;
      watch_killed_q  <= 1'b0;
      watch_arrived_q <= 1'b0;
      watch_resp_q    <= '0;
      r_wait_q        <= '0;
    end else begin
      // Requests and the watched beat
      if (rd_acc) begin
        acc_q <= acc_q + seq_t'(lsu2mem.ar_len) + 1'b1;
      end
      if (rd_acc && watch_pick_i && !watch_pending && (watch_offset_i <= lsu2mem.ar_len)) begin
        watch_armed_q   <= 1'b1;
        watch_gone_q    <= 1'b0;
        watch_number_q  <= acc_q + seq_t'(watch_offset_i);
        watch_tag_q     <= tag_t'(lsu2mem.ar_tag);
        watch_killed_q  <= lsu2mem.kill[lsu2mem.ar_tag[TagW-1:0]];
        watch_arrived_q <= 1'b0;
      end
      if (watch_pending && lsu2mem.kill[watch_tag_q]) begin
        watch_killed_q <= 1'b1;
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
        if (watch_pending && (r_number == watch_number_q)) begin
          watch_arrived_q <= 1'b1;
          watch_resp_q    <= r_resp_i;
        end
      end

      // Delivery
      if (out_fire) begin
        due_q <= out_number + 1'b1;
        if (watch_pending && (age(out_number) >= age(watch_number_q))) begin
          watch_gone_q <= 1'b1;
        end
      end
      if (out_fire || !watch_due) begin
        r_wait_q <= '0;
      end else if (lsu2mem.r_ready && !r_valid && (r_wait_q != '1)) begin
        r_wait_q <= r_wait_q + 1'b1;
      end
    end
  end

  // Read requests leave on AR in request order with their length, each on an ID whose burst is
  // not open
  logic ar_exact;

  assign ar_exact = !ar_fire || ((ar_q != acc_q) && !open_q[ar_id] &&
                                 (axi_req.ar.len[7:LenW] == '0) &&
                                 (axi_req.ar.addr == req_addr(ar_q, axi_req.ar.len[LenW-1:0])));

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

  // Every beat delivered was requested and comes after the last one delivered, so none is
  // delivered twice or out of order. The watched beat, once it has arrived, is delivered live
  // with its tag and response, and no later beat passes it unless it was killed.
  logic read_exact;

  always_comb begin
    read_exact = 1'b1;
    if (out_fire) begin
      if (!(age(out_number) < age(acc_q))) begin
        read_exact = 1'b0;
      end
      if (watch_pending && (out_number == watch_number_q) &&
          (!watch_arrived_q || !watch_live || (mem2lsu.r_tag[TagW-1:0] != watch_tag_q) ||
           (mem2lsu.r_resp != watch_resp_q))) begin
        read_exact = 1'b0;
      end
      if (watch_pending && (age(out_number) > age(watch_number_q)) && !watch_killed_q) begin
        read_exact = 1'b0;
      end
    end
  end

  // Progress: the watched beat, once it has arrived and every beat before it was delivered,
  // reaches the LSU within the bound
  logic read_progress;

  assign read_progress = (r_wait_q <= 3'(ReadBound));

  // Induction strengthening. The AR queue holds the requests taken and not sent, the runs of the
  // LROB follow the requests back to back from the launch point to the newest request, sent runs
  // match the open bursts, and every slot, staging register, bank word, launch stage and output
  // queue entry holds the beat that its place stands for. The watched beat is where its number
  // says, with its tag, kill, arrival and response.
  seq_t                launch;
  logic [      IdW:0]  runs;
  logic [      IdW:0]  queued;
  logic [      IdW:0]  sent_runs;
  id_t                 oldest_run;
  seq_t [    Ids-1:0]  run_first;
  logic [OutDepth:0]   held_vld;
  seq_t [OutDepth:0]   held_number;
  logic [      1:0]    held_resp[OutDepth+1];
  tag_t [OutDepth:0]   held_tag;
  logic [OutDepth:0]   held_killed;
  logic                read_state_ok;
  logic [20:0]         state_err;

  assign launch = acc_q - seq_t'(u_mem_if.u_lrob.slot_used);
  assign runs = u_mem_if.u_lrob.run_wr_q - u_mem_if.u_lrob.run_rd_q;
  assign queued = (IdW + 1)'(u_mem_if.u_arq.count_q);
  assign sent_runs = runs - queued;
  assign oldest_run = u_mem_if.u_lrob.run_rd_q[IdW-1:0];

  // First beat of each run: from the open burst once sent, from the AR queue before
  always_comb begin
    for (int r = 0; r < Ids; r++) begin
      id_t run_age;
      run_age = id_t'(r) - oldest_run;
      run_first[r] = base_q[r];
      for (int q = 0; q < ArqDepth; q++) begin
        if ({1'b0, run_age} == sent_runs + (IdW + 1)'(q)) begin
          run_first[r] = u_mem_if.u_arq.mem_q[1'(u_mem_if.u_arq.rd_ptr_q + 1'(q))].addr[PageBits+LenW+:SeqW];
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
      held_resp[e] = u_mem_if.u_lrob.oq_resp_q[place];
      held_tag[e] = u_mem_if.u_lrob.oq_tag_q[place];
      held_killed[e] = u_mem_if.u_lrob.oq_killed_q[place];
    end
    held_vld[OutDepth] = u_mem_if.u_lrob.inf_vld_q;
    held_number[OutDepth] = launch - 1'b1;
    held_resp[OutDepth] = u_mem_if.u_lrob.inf_resp_q;
    held_tag[OutDepth] = u_mem_if.u_lrob.inf_tag_q;
    held_killed[OutDepth] = 1'b0;
  end

  always_comb begin
    seq_t previous;
    logic previous_vld;
    logic watch_held;
    logic [7:0] held_slots;
    state_err = '0;

    // Counters and the AR queue
    if ((age(launch) > age(acc_q)) || (u_mem_if.u_lrob.slot_used > (SlotW + 1)'(Slots)) ||
        (u_mem_if.u_lrob.slot_alloc_q != acc_q[SlotW:0]) || (age(acc_q) > seq_t'(Ahead + MaxLen + 1)) ||
        (runs > (IdW + 1)'(Ids)) || (queued > runs) || (queued > (IdW + 1)'(ArqDepth)) ||
        (u_mem_if.u_arq.wr_ptr_q != u_mem_if.u_arq.rd_ptr_q + 1'(queued)) ||
        ((queued == '0) && (ar_q != acc_q)) ||
        ((runs == '0) && ((acc_q != launch) || (u_mem_if.u_lrob.launch_idx_q != '0)))) begin
      state_err[0] = 1'b1;
    end
    for (int q = 0; q < ArqDepth; q++) begin
      logic [1:0] place;
      id_t        queued_id;
      place = 1'(u_mem_if.u_arq.rd_ptr_q + 1'(q));
      queued_id = id_t'(u_mem_if.u_lrob.run_wr_q[IdW-1:0] - id_t'(queued) + id_t'(q));
      if (((IdW + 1)'(q) < queued) &&
          ((u_mem_if.u_arq.mem_q[place].id != queued_id) ||
           (u_mem_if.u_arq.mem_q[place].addr !=
            req_addr(run_first[queued_id], u_mem_if.u_lrob.run_len_q[queued_id])) ||
           (u_mem_if.u_arq.mem_q[place].len != u_mem_if.u_lrob.run_len_q[queued_id]))) begin
        state_err[1] = 1'b1;
      end
    end

    // Runs, their slots and the watched beat among them
    held_slots = '0;
    for (int r = 0; r < Ids; r++) begin
      id_t  run_age;
      logic live;
      logic sent;
      seq_t first;
      seq_t next;
      run_age = id_t'(r) - oldest_run;
      live = {1'b0, run_age} < runs;
      sent = {1'b0, run_age} < sent_runs;
      first = run_first[r];
      next = first + seq_t'(u_mem_if.u_lrob.run_len_q[r]) + 1'b1;
      if (open_q[r] != (sent && (u_mem_if.u_lrob.run_cnt_q[r] <=
                                 {1'b0, u_mem_if.u_lrob.run_len_q[r]}))) begin
        state_err[2] = 1'b1;
      end
      if (live) begin
        held_slots = held_slots + 8'(u_mem_if.u_lrob.run_len_q[r]) + 1'b1;
        if ((u_mem_if.u_lrob.run_base_q[r] != first[SlotW-1:0]) ||
            (u_mem_if.u_lrob.run_len_q[r] > LenW'(MaxLen)) ||
            (u_mem_if.u_lrob.run_cnt_q[r] > {1'b0, u_mem_if.u_lrob.run_len_q[r]} + 1'b1)) begin
          state_err[3] = 1'b1;
        end
        if (sent && ((cnt_q[r] != u_mem_if.u_lrob.run_cnt_q[r]) ||
                     (len_q[r] != u_mem_if.u_lrob.run_len_q[r]))) begin
          state_err[4] = 1'b1;
        end
        if (!sent && (u_mem_if.u_lrob.run_cnt_q[r] != '0)) begin
          state_err[5] = 1'b1;
        end
        if (({1'b0, run_age} == runs - 1'b1) ? (next != acc_q) : (run_first[id_t'(r+1)] != next))
        begin
          state_err[6] = 1'b1;
        end
        if ((id_t'(r) == oldest_run) &&
            ((first + seq_t'(u_mem_if.u_lrob.launch_idx_q) != launch) ||
             (u_mem_if.u_lrob.launch_idx_q > u_mem_if.u_lrob.run_len_q[r]) ||
             ({1'b0, u_mem_if.u_lrob.launch_idx_q} > u_mem_if.u_lrob.run_cnt_q[r]))) begin
          state_err[7] = 1'b1;
        end
        if (({1'b0, run_age} == sent_runs) && (queued != '0) && (first != ar_q)) begin
          state_err[8] = 1'b1;
        end

        for (int o = 0; o <= MaxLen; o++) begin
          seq_t number;
          logic in_run;
          logic here;
          logic arrived;
          number = first + seq_t'(o);
          in_run = (LenW'(o) <= u_mem_if.u_lrob.run_len_q[r]);
          here = in_run && !((id_t'(r) == oldest_run) && (LenW'(o) < u_mem_if.u_lrob.launch_idx_q));
          arrived = (LenW + 1)'(o) < u_mem_if.u_lrob.run_cnt_q[r];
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
                (arrived && !u_mem_if.u_lrob.run_killed_q[r] && (stored != number)) ||
                (staged && (!arrived || u_mem_if.u_lrob.run_killed_q[r]))) begin
              state_err[9] = 1'b1;
            end
            if (watch_pending && (number == watch_number_q) &&
                ((watch_tag_q != u_mem_if.u_lrob.run_tag_q[r]) ||
                 (watch_killed_q != u_mem_if.u_lrob.run_killed_q[r]) ||
                 (watch_arrived_q != arrived) ||
                 (arrived && (u_mem_if.u_lrob.slot_resp_q[slot] != watch_resp_q)))) begin
              state_err[10] = 1'b1;
            end
          end
        end
      end
    end

    if ((runs != '0) &&
        (8'(u_mem_if.u_lrob.slot_used) != held_slots - 8'(u_mem_if.u_lrob.launch_idx_q))) begin
      state_err[20] = 1'b1;
    end

    // Free slots are empty, and a staging register holds a slot between launch and allocation
    for (int t = 0; t < Slots; t++) begin
      if (u_mem_if.u_lrob.slot_vld_q[t] && ((SlotW + 1)'(SlotW'(SlotW'(t) - launch[SlotW-1:0])) >=
                                            u_mem_if.u_lrob.slot_used)) begin
        state_err[11] = 1'b1;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (u_mem_if.u_lrob.stage_vld_q[b] &&
          ((u_mem_if.u_lrob.stage_slot_q[b][0] != 1'(b)) ||
           ((SlotW + 1)'(SlotW'(u_mem_if.u_lrob.stage_slot_q[b] - launch[SlotW-1:0])) >=
            u_mem_if.u_lrob.slot_used))) begin
        state_err[12] = 1'b1;
      end
    end

    // Launch stage and output queue: beats between the oldest undelivered and the launch point,
    // in order. The launch stage holds the beat launched last, with its data in the bank's read
    // register or the bypass register.
    if ((u_mem_if.u_lrob.oq_cnt_q > 2'(OutDepth)) ||
        (({1'b0, u_mem_if.u_lrob.oq_cnt_q} + 3'(u_mem_if.u_lrob.inf_vld_q)) > 3'(OutDepth)) ||
        (u_mem_if.u_lrob.oq_rd_q > 2'(OutDepth - 1)) ||
        (u_mem_if.u_lrob.oq_wr_q > 2'(OutDepth - 1)) ||
        (oq_place(u_mem_if.u_lrob.oq_rd_q, int'(u_mem_if.u_lrob.oq_cnt_q)) !=
         u_mem_if.u_lrob.oq_wr_q) ||
        u_mem_if.u_lrob.inf_killed_q || (u_mem_if.u_lrob.inf_src_q == 2'd3)) begin
      state_err[13] = 1'b1;
    end
    if (u_mem_if.u_lrob.inf_vld_q) begin
      seq_t data;
      unique case (u_mem_if.u_lrob.inf_src_q)
        2'd0: data = u_mem_if.u_lrob.g_bank[0].u_ram.rdata_q[SeqW-1:0];
        2'd1: data = u_mem_if.u_lrob.g_bank[1].u_ram.rdata_q[SeqW-1:0];
        default: data = u_mem_if.u_lrob.byp_q[SeqW-1:0];
      endcase
      if ((launch == due_q) || (data != launch - 1'b1)) begin
        state_err[14] = 1'b1;
      end
    end
    previous = due_q;
    previous_vld = 1'b0;
    watch_held = 1'b0;
    for (int e = 0; e <= OutDepth; e++) begin
      if (held_vld[e]) begin
        if (!(age(held_number[e]) < age(launch)) ||
            (previous_vld && !(age(previous) < age(held_number[e])))) begin
          state_err[15] = 1'b1;
        end
        if (watch_pending && (held_number[e] == watch_number_q)) begin
          watch_held = 1'b1;
          if (!watch_arrived_q || (held_tag[e] != watch_tag_q) ||
              (held_resp[e] != watch_resp_q) || (held_killed[e] != watch_killed_q)) begin
            state_err[16] = 1'b1;
          end
        end
        previous = held_number[e];
        previous_vld = 1'b1;
      end
    end

    // The watched beat: pending only inside the window, and once launched either held or
    // dropped after its kill
    if (watch_pending && !(age(watch_number_q) < age(acc_q))) begin
      state_err[17] = 1'b1;
    end
    if (watch_pending && (age(watch_number_q) < age(launch)) && !watch_held &&
        !(watch_killed_q && watch_arrived_q)) begin
      state_err[18] = 1'b1;
    end

    // The watched beat, once due, waits at the launch point only while a staging register holds
    // its bank, which an R beat in the cycle before must have filled, so a counted cycle there is
    // followed by the launch
    if (watch_due && !watch_held &&
        ((r_wait_q > 3'd1) ||
         ((r_wait_q != '0) && u_mem_if.u_lrob.stage_vld_q[watch_number_q[0]]))) begin
      state_err[19] = 1'b1;
    end
  end

  assign read_state_ok = (state_err == '0);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  a_ar_exact :
  assert property (@(posedge clk_i) !rst_ni || ar_exact);
  a_ready_high :
  assert property (@(posedge clk_i) !rst_ni || ready_high);
  a_read_exact :
  assert property (@(posedge clk_i) !rst_ni || read_exact);
  a_read_progress :
  assert property (@(posedge clk_i) !rst_ni || read_progress);
  a_read_state :
  assert property (@(posedge clk_i) !rst_ni || read_state_ok);
`else
  a_ar_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_exact);
  a_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_high);
  a_read_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_exact);
  a_read_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_progress);
  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_state_ok);
`endif

endmodule
