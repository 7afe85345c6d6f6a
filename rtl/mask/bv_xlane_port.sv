// Register-file and scoreboard port of a cross-lane unit (mask, permute).
// We hold the step the unit hands over in a request register while the scoreboard answers for
// it, and its bank requests leave from that register. A second register takes the next step
// meanwhile, so the unit's handshake never waits on a bank grant. The step returns with its
// operands two cycles after its last grant, and its result requests the write port in that cycle
// if its write question, asked a cycle earlier, was answered ok; other results wait in a short
// write queue. Every stage carries the tag, so a killed tag is dropped from all of them at once.
module bv_xlane_port
  import bv_pkg::*;
#(
    parameter bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter type         step_t   = logic,
    parameter type         query_t  = bv_sb_query_t,
    parameter type         prog_t   = bv_sb_rd_prog_t,
    parameter type         rd_req_t = bv_vrf_rd_req_t,
    parameter type         wr_ann_t = bv_vrf_wr_ann_t,
    parameter int unsigned WqDepth  = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [Cfg.Window-1:0] kill_i,

    // Step from the unit
    input logic step_valid_i,
    output logic step_ready_o,
    input logic [bv_pkg::tag_w(Cfg)-1:0] step_tag_i,
    input logic [NumOperands-1:0] step_rd_use_i,
    input logic [NumOperands-1:0][6:0] step_rd_eg_i,
    input logic step_v0_i,
    input logic [NumOperands-1:0] step_prog_i,  // slots whose read may release EGs below
    input logic step_wr_i,  // the returning step brings one result, for this EG
    input logic [6:0] step_wr_eg_i,
    input step_t step_info_i,

    // Step with its operands
    output logic                                           out_valid_o,
    output step_t                                          out_info_o,
    output logic  [NumOperands-1:0][bv_pkg::dlen(Cfg)-1:0] out_opnd_o,

    // Results to write
    input  logic                           res_valid_i,
    input  logic [ bv_pkg::tag_w(Cfg)-1:0] res_tag_i,
    input  logic [                    6:0] res_eg_i,
    input  logic [  bv_pkg::dlen(Cfg)-1:0] res_data_i,
    input  logic [bv_pkg::dlen(Cfg)/8-1:0] res_be_i,
    input  logic                           res_next_i,      // a result of this tag and EG follows
    input  logic [ bv_pkg::tag_w(Cfg)-1:0] res_next_tag_i,
    input  logic [                    6:0] res_next_eg_i,
    input  logic                           res_pend_i,      // a result on its way in the unit
    output logic [         Cfg.Window-1:0] busy_o,

    // Scoreboard
    output query_t sb_query_o,
    input  logic   sb_ok_i,
    output query_t sb_wr_query_o,
    input  logic   sb_wr_ok_i,
    output prog_t  sb_rd_prog_o,

    // Register file
    output rd_req_t [        NumOperands-1:0]                        vrf_rd_req_o,
    input  logic    [        NumOperands-1:0]                        vrf_rd_gnt_i,
    input  logic    [        NumOperands-1:0][bv_pkg::dlen(Cfg)-1:0] vrf_rd_data_i,
    output wr_ann_t                                                  vrf_wr_req_o,
    input  logic                                                     vrf_wr_req_gnt_i,
    output wr_ann_t                                                  vrf_wr_ann_o,
    // A requested announce is always granted, which only an assertion checks
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                                     vrf_wr_gnt_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    [  bv_pkg::dlen(Cfg)-1:0]                        vrf_wr_data_o,
    output logic    [bv_pkg::dlen(Cfg)/8-1:0]                        vrf_wr_be_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned CountW = $clog2(WqDepth + 1);
  localparam int unsigned PtrW = $clog2(WqDepth);
  localparam int unsigned TagW = tag_w(Cfg);

  typedef struct packed {
    logic [6:0]           eg;
    logic [Dlen-1:0]      data;
    logic [DlenBytes-1:0] be;
  } wr_entry_t;

  // Queue count after one entry in, one out, or both
  function automatic logic [CountW-1:0] count_move(logic [CountW-1:0] count, logic up, logic down);
    if (up && !down) begin
      return count + 1'b1;
    end
    if (down && !up) begin
      return count - 1'b1;
    end
    return count;
  endfunction

  // Request register
  logic                              req_valid_q;
  logic  [       TagW-1:0]           req_tag_q;
  logic  [NumOperands-1:0]           req_use_q;
  logic  [NumOperands-1:0][     6:0] req_eg_q;
  logic                              req_v0_q;
  logic  [NumOperands-1:0]           req_prog_q;
  logic                              req_wr_q;
  logic  [            6:0]           req_wr_eg_q;
  step_t                             req_info_q;
  logic                              req_ok_q;  // scoreboard answered ok
  logic  [NumOperands-1:0]           slot_got_q;
  logic  [NumOperands-1:0]           slot_need;
  logic  [NumOperands-1:0]           slot_req;
  logic  [NumOperands-1:0]           slot_gnt;
  logic  [NumOperands-1:0]           slot_gnt_q;
  logic  [NumOperands-1:0][Dlen-1:0] opnd_q;
  logic                              req_killed;
  logic                              req_free;
  logic                              req_free_held;
  logic                              go_ready;
  logic                              slots_granted;
  logic                              req_go;
  logic                              step_take;
  logic                              query_req;

  // Step waiting behind the request register
  typedef struct packed {
    logic [TagW-1:0]             tag;
    logic [NumOperands-1:0]      rd_use;
    logic [NumOperands-1:0][6:0] rd_eg;
    logic                        v0;
    logic [NumOperands-1:0]      prog;
    logic                        wr;
    logic [6:0]                  wr_eg;
    step_t                       info;
  } step_entry_t;

  logic                        next_valid_q;
  logic                        next_ok_q;
  step_entry_t                 next_q;
  step_entry_t                 step_entry;
  logic                        next_live;
  logic                        next_ok;
  logic                        step_ok;
  logic                        query_next;
  logic                        query_step;
  logic                        req_valid_free;
  logic                        req_ok_free;
  logic        [     TagW-1:0] req_tag_free;

  // Operand pipeline
  logic                        arrive_valid_q;
  logic        [     TagW-1:0] arrive_tag_q;
  logic                        arrive_wr_q;
  logic        [          6:0] arrive_wr_eg_q;
  step_t                       arrive_info_q;
  logic                        ready_valid_q;
  logic        [     TagW-1:0] ready_tag_q;
  step_t                       ready_info_q;
  logic        [          1:0] in_flight;

  // Write queue
  logic        [  WqDepth-1:0] wq_live_q;  // cleared when the tag is killed
  logic        [     TagW-1:0] wq_tag_q                                             [WqDepth];
  wr_entry_t                   wq_q                                                 [WqDepth];
  logic        [     TagW-1:0] wq_head_tag;
  logic                        wq_head_live;
  logic        [     PtrW-1:0] wq_head_q;
  logic        [     PtrW-1:0] wq_tail_q;
  logic        [   CountW-1:0] wq_count;
  logic        [   CountW-1:0] wq_ok_count;  // entries at the head that may write
  logic                        wq_push;
  logic                        wq_drop;
  logic                        wq_leave;
  logic                        res_live;
  logic                        head_req;
  logic                        push_granted;
  logic                        leave_granted;
  logic                        ok_up_idle;
  logic                        ok_up_granted;
  logic        [   CountW-1:0] count_idle;
  logic        [   CountW-1:0] count_granted;
  logic        [   CountW-1:0] ok_idle;
  logic        [   CountW-1:0] ok_granted;
  logic        [  WqDepth-1:0] fill_idle;
  logic        [  WqDepth-1:0] fill_granted;
  logic        [  WqDepth-1:0] fill;
  logic        [  WqDepth-1:0] live_idle;
  logic        [  WqDepth-1:0] live_granted;
  wr_entry_t                   wq_head;

  // Write questions and promised results
  logic                        credit_ok;
  logic        [     PtrW-1:0] wr_query_ptr;
  logic                        wr_query_queued;
  logic                        wr_query_live;
  logic                        ok_gain;
  logic                        promise_step;
  logic                        promise_valid;
  logic        [     TagW-1:0] promise_tag;
  logic        [          6:0] promise_eg;
  logic                        pre_valid_q;  // a promised result arrives this cycle
  logic                        pre_ok_q;  // and may write
  logic        [     TagW-1:0] pre_tag_q;
  logic        [          6:0] pre_eg_q;
  logic                        push_ok;

  // Write port request, announce and data
  logic                        bypass_req;
  logic                        ann_valid_q;
  logic        [     TagW-1:0] ann_tag_q;
  logic        [          6:0] ann_eg_q;
  logic        [     Dlen-1:0] ann_data_q;
  logic        [DlenBytes-1:0] ann_be_q;
  logic                        wr_data_valid_q;
  logic                        wr_live_q;
  logic        [     TagW-1:0] wr_tag_q;
  logic        [     Dlen-1:0] wr_data_q;
  logic        [DlenBytes-1:0] wr_be_q;

  assign in_flight  = 2'(arrive_valid_q) + 2'(ready_valid_q) + 2'(res_pend_i);
  assign credit_ok  = (32'(wq_count) + 32'(in_flight)) < WqDepth;
  assign slot_need  = req_use_q & ~slot_got_q;
  assign req_killed = req_valid_q && kill_i[req_tag_q];

  // One question per cycle: the held step until it is ok, then the waiting step, then the step
  // offered now. A read that is ok stays ok, because older writers only move forward.
  assign query_req  = req_valid_q && !req_ok_q;
  assign query_next = !query_req && next_valid_q && !next_ok_q;
  assign query_step = !query_req && !next_valid_q;

  always_comb begin
    sb_query_o = '0;
    if (query_req) begin
      sb_query_o.valid    = 1'b1;
      sb_query_o.tag      = req_tag_q;
      sb_query_o.rd_use   = {req_v0_q, req_use_q};
      sb_query_o.eg_vs1   = req_eg_q[OpndVs1];
      sb_query_o.eg_vs2   = req_eg_q[OpndVs2];
      sb_query_o.eg_vd_rd = req_eg_q[OpndVd];
    end else if (query_next) begin
      sb_query_o.valid    = 1'b1;
      sb_query_o.tag      = next_q.tag;
      sb_query_o.rd_use   = {next_q.v0, next_q.rd_use};
      sb_query_o.eg_vs1   = next_q.rd_eg[OpndVs1];
      sb_query_o.eg_vs2   = next_q.rd_eg[OpndVs2];
      sb_query_o.eg_vd_rd = next_q.rd_eg[OpndVd];
    end else begin
      sb_query_o.valid    = query_step && step_valid_i;
      sb_query_o.tag      = step_tag_i;
      sb_query_o.rd_use   = {step_v0_i, step_rd_use_i};
      sb_query_o.eg_vs1   = step_rd_eg_i[OpndVs1];
      sb_query_o.eg_vs2   = step_rd_eg_i[OpndVs2];
      sb_query_o.eg_vd_rd = step_rd_eg_i[OpndVd];
    end
  end

  // Bank requests, from the request register and held per slot until granted
  always_comb begin
    for (int s = 0; s < NumOperands; s++) begin
      slot_req[s]           = req_valid_q && req_ok_q && credit_ok && slot_need[s];
      vrf_rd_req_o[s]       = '0;
      vrf_rd_req_o[s].valid = slot_req[s];
      vrf_rd_req_o[s].tag   = req_tag_q;
      vrf_rd_req_o[s].eg    = req_eg_q[s];
    end
  end

  assign slot_gnt = slot_req & vrf_rd_gnt_i;

  // The held step goes when its last slot is granted. The unit may hand over a step whenever the
  // waiting register is empty, so its handshake never waits on a bank grant. The grant only
  // chooses whether the new step is held at once or waits behind the held one.
  // The bank grants come late from the register file's arbiter, so they only pick between
  // request register contents formed without them
  assign go_ready = req_valid_q && req_ok_q && credit_ok && !req_killed;
  assign slots_granted = (slot_need & ~vrf_rd_gnt_i) == '0;
  assign req_go = go_ready && slots_granted;
  assign req_free_held = !req_valid_q || req_killed;
  assign req_free = slots_granted ? (req_free_held || go_ready) : req_free_held;
  assign next_live = next_valid_q && !kill_i[next_q.tag];
  assign step_take = step_valid_i && !kill_i[step_tag_i] && !next_valid_q;
  assign step_ready_o = step_take;

  always_comb begin
    step_entry        = '0;
    step_entry.tag    = step_tag_i;
    step_entry.rd_use = step_rd_use_i;
    step_entry.rd_eg  = step_rd_eg_i;
    step_entry.v0     = step_v0_i;
    step_entry.prog   = step_prog_i;
    step_entry.wr     = step_wr_i;
    step_entry.wr_eg  = step_wr_eg_i;
    step_entry.info   = step_info_i;
  end

  assign step_ok = (query_step && sb_ok_i) || ((step_rd_use_i == '0) && !step_v0_i);
  assign next_ok = next_ok_q || (query_next && sb_ok_i);
  // Request register once it is free: the waiting step, else the step offered now
  assign req_valid_free = next_live || step_take;
  assign req_ok_free = next_live ? next_ok : (step_take && step_ok);
  assign req_tag_free = next_live ? next_q.tag : (step_take ? step_tag_i : req_tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_ok_q     <= 1'b0;
      req_tag_q    <= '0;
      slot_got_q   <= '0;
      slot_gnt_q   <= '0;
      next_valid_q <= 1'b0;
      next_ok_q    <= 1'b0;
      next_q       <= '0;
    end else begin
      slot_gnt_q <= slot_gnt;
      if (req_free) begin
        req_valid_q <= req_valid_free;
        req_ok_q    <= req_ok_free;
        req_tag_q   <= req_tag_free;
        slot_got_q  <= '0;
      end else begin
        req_ok_q   <= req_ok_q || (query_req && sb_ok_i);
        slot_got_q <= slot_got_q | slot_gnt;
      end

      // A step taken while the request register stays busy waits, and the waiting step leaves
      // when the request register frees
      if (req_free) begin
        next_valid_q <= 1'b0;
        next_ok_q    <= 1'b0;
      end else if (step_take) begin
        next_valid_q <= 1'b1;
        next_ok_q    <= step_ok;
        next_q       <= step_entry;
      end else if (!next_live) begin
        next_valid_q <= 1'b0;
        next_ok_q    <= 1'b0;
      end else begin
        next_ok_q <= next_ok;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_free) begin
      if (next_live) begin
        req_use_q   <= next_q.rd_use;
        req_eg_q    <= next_q.rd_eg;
        req_v0_q    <= next_q.v0;
        req_prog_q  <= next_q.prog;
        req_wr_q    <= next_q.wr;
        req_wr_eg_q <= next_q.wr_eg;
        req_info_q  <= next_q.info;
      end else if (step_take) begin
        req_use_q   <= step_rd_use_i;
        req_eg_q    <= step_rd_eg_i;
        req_v0_q    <= step_v0_i;
        req_prog_q  <= step_prog_i;
        req_wr_q    <= step_wr_i;
        req_wr_eg_q <= step_wr_eg_i;
        req_info_q  <= step_info_i;
      end
    end
  end

  // Operand capture, data of a grant arrives the next cycle
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumOperands; s++) begin
      if (slot_gnt_q[s]) begin
        opnd_q[s] <= vrf_rd_data_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q <= 1'b0;
      ready_valid_q  <= 1'b0;
      arrive_tag_q   <= '0;
      ready_tag_q    <= '0;
    end else begin
      arrive_valid_q <= req_go;
      ready_valid_q  <= arrive_valid_q && !kill_i[arrive_tag_q];
      if (req_go) begin
        arrive_tag_q <= req_tag_q;
      end
      if (arrive_valid_q) begin
        ready_tag_q <= arrive_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_go) begin
      arrive_wr_q    <= req_wr_q;
      arrive_wr_eg_q <= req_wr_eg_q;
      arrive_info_q  <= req_info_q;
    end
    if (arrive_valid_q) begin
      ready_info_q <= arrive_info_q;
    end
  end

  assign out_valid_o = ready_valid_q && !kill_i[ready_tag_q];
  assign out_info_o  = ready_info_q;
  assign out_opnd_o  = opnd_q;

  // Read progress of vs1 and vs2, one report per cycle in turn. A step reports the EG it
  // read as next_eg, so every EG below it is released; an access pattern that only stays or
  // climbs is then safe, and the unit turns it off for the ones that sweep back.
  logic [1:0]           prog_pend_q;
  logic [1:0][TagW-1:0] prog_tag_q;
  logic [1:0][     6:0] prog_eg_q;
  logic                 prog_turn_q;
  logic                 prog_sel;

  assign prog_sel = prog_pend_q[prog_turn_q] ? prog_turn_q : !prog_turn_q;

  always_comb begin
    sb_rd_prog_o         = '0;
    sb_rd_prog_o.valid   = prog_pend_q[prog_sel] && !kill_i[prog_tag_q[prog_sel]];
    sb_rd_prog_o.tag     = prog_tag_q[prog_sel];
    sb_rd_prog_o.opnd    = prog_sel ? OpndVs2 : OpndVs1;
    sb_rd_prog_o.next_eg = prog_eg_q[prog_sel];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_pend_q <= '0;
      prog_tag_q  <= '0;
      prog_eg_q   <= '0;
      prog_turn_q <= 1'b0;
    end else begin
      if (prog_pend_q != '0) begin
        prog_pend_q[prog_sel] <= 1'b0;
        prog_turn_q           <= !prog_sel;
      end
      for (int s = 0; s < 2; s++) begin
        if (kill_i[prog_tag_q[s]]) begin
          prog_pend_q[s] <= 1'b0;
        end
        if (req_go && req_use_q[s] && req_prog_q[s]) begin
          prog_pend_q[s] <= 1'b1;
          prog_tag_q[s]  <= req_tag_q;
          prog_eg_q[s]   <= req_eg_q[s];
        end
      end
    end
  end

  // Write queue; entries of a killed tag stay in order and leave without a write
  assign wq_head       = wq_q[wq_head_q];
  assign wq_head_tag   = wq_tag_q[wq_head_q];
  assign wq_head_live  = wq_live_q[wq_head_q] && !kill_i[wq_head_tag];
  assign wq_drop       = (wq_count != '0) && !wq_head_live;

  // The write grant comes late from the register file's arbiter, so we form each queue move
  // for both of its values and let the grant pick. A granted head leaves, and a granted bypass
  // takes the arriving result past the queue.
  assign res_live      = res_valid_i && !kill_i[res_tag_i];
  assign head_req      = (wq_count != '0) && (wq_ok_count != '0) && wq_head_live;
  assign push_granted  = res_live && !bypass_req;
  assign leave_granted = wq_drop || head_req;
  assign wq_push       = vrf_wr_req_gnt_i ? push_granted : res_live;
  assign wq_leave      = vrf_wr_req_gnt_i ? leave_granted : wq_drop;

  // Counts for both grant values, from the registers and the early signals
  assign ok_up_idle    = ok_gain || (res_live && push_ok);
  assign ok_up_granted = ok_gain || (push_granted && push_ok);
  assign count_idle    = count_move(wq_count, res_live, wq_drop);
  assign count_granted = count_move(wq_count, push_granted, leave_granted);
  assign ok_idle       = count_move(wq_ok_count, ok_up_idle, wq_drop);
  assign ok_granted    = count_move(wq_ok_count, ok_up_granted, leave_granted);

  // Entries for both grant values: the tail entry takes the result, the head entry leaves
  always_comb begin
    for (int e = 0; e < WqDepth; e++) begin
      fill_idle[e]    = res_live && (wq_tail_q == PtrW'(e));
      fill_granted[e] = push_granted && (wq_tail_q == PtrW'(e));
      fill[e]         = vrf_wr_req_gnt_i ? fill_granted[e] : fill_idle[e];
      live_idle[e]    = wq_live_q[e] && !kill_i[wq_tag_q[e]];
      live_granted[e] = live_idle[e];
      if (fill_idle[e]) begin
        live_idle[e] = 1'b1;
      end
      if (fill_granted[e]) begin
        live_granted[e] = 1'b1;
      end
      if (wq_drop && (wq_head_q == PtrW'(e))) begin
        live_idle[e] = 1'b0;
      end
      if (leave_granted && (wq_head_q == PtrW'(e))) begin
        live_granted[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_head_q   <= '0;
      wq_tail_q   <= '0;
      wq_count    <= '0;
      wq_ok_count <= '0;
      wq_live_q   <= '0;
      for (int e = 0; e < WqDepth; e++) begin
        wq_tag_q[e] <= '0;
      end
    end else begin
      wq_live_q <= vrf_wr_req_gnt_i ? live_granted : live_idle;
      for (int e = 0; e < WqDepth; e++) begin
        if (fill[e]) begin
          wq_tag_q[e] <= res_tag_i;
        end
      end
      if (wq_push) begin
        wq_tail_q <= PtrW'(32'(wq_tail_q) + 1);
      end
      if (wq_leave) begin
        wq_head_q <= PtrW'(32'(wq_head_q) + 1);
      end
      wq_count    <= vrf_wr_req_gnt_i ? count_granted : count_idle;
      wq_ok_count <= vrf_wr_req_gnt_i ? ok_granted : ok_idle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      wq_q[wq_tail_q] <= '{eg: res_eg_i, data: res_data_i, be: res_be_i};
    end
  end

  // Write questions, asked from registers. The entries at the head that may write form a prefix
  // of the queue, and we ask for the first entry behind it. Once every queued entry may write,
  // we ask for the result promised for the next cycle: the write of a returning step, or one the
  // unit names ahead. A promised result that is ok and finds the queue empty requests its write
  // port in the cycle it arrives. A write that is ok stays ok, because older readers and writers
  // only move forward, and an entry of a killed tag counts as ok, since it leaves unwritten.
  assign wr_query_queued = wq_ok_count != wq_count;
  assign wr_query_ptr = PtrW'(32'(wq_head_q) + 32'(wq_ok_count));
  assign wr_query_live = wq_live_q[wr_query_ptr] && !kill_i[wq_tag_q[wr_query_ptr]];
  assign ok_gain = wr_query_queued && (!wr_query_live || sb_wr_ok_i);

  assign promise_step = arrive_valid_q && arrive_wr_q && !kill_i[arrive_tag_q];
  assign promise_valid = promise_step || (res_next_i && !kill_i[res_next_tag_i]);
  assign promise_tag = promise_step ? arrive_tag_q : res_next_tag_i;
  assign promise_eg = promise_step ? arrive_wr_eg_q : res_next_eg_i;

  always_comb begin
    sb_wr_query_o        = '0;
    sb_wr_query_o.valid  = wr_query_queued ? wr_query_live : promise_valid;
    sb_wr_query_o.tag    = wr_query_queued ? wq_tag_q[wr_query_ptr] : promise_tag;
    sb_wr_query_o.wr_use = 1'b1;
    sb_wr_query_o.eg_wr  = wr_query_queued ? wq_q[wr_query_ptr].eg : promise_eg;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_ok_q    <= 1'b0;
      pre_tag_q   <= '0;
      pre_eg_q    <= '0;
    end else begin
      pre_valid_q <= promise_valid;
      pre_ok_q    <= promise_valid && !wr_query_queued && sb_wr_ok_i;
      pre_tag_q   <= promise_tag;
      pre_eg_q    <= promise_eg;
    end
  end

  assign push_ok = pre_valid_q && pre_ok_q && (wq_ok_count == wq_count);

  // Write port requests, a cycle ahead of the announce: the head of the queue, or the promised
  // result of this cycle when the queue is empty
  assign bypass_req = (wq_count == '0) && pre_valid_q && pre_ok_q && !kill_i[pre_tag_q];

  always_comb begin
    vrf_wr_req_o = '0;
    if (wq_count != '0) begin
      vrf_wr_req_o.valid = (wq_ok_count != '0) && wq_head_live;
      vrf_wr_req_o.tag   = wq_head_tag;
      vrf_wr_req_o.eg    = wq_head.eg;
    end else begin
      vrf_wr_req_o.valid = bypass_req;
      vrf_wr_req_o.tag   = pre_tag_q;
      vrf_wr_req_o.eg    = pre_eg_q;
    end
  end

  // A granted request is announced in the next cycle even if its tag is killed meanwhile, and
  // then writes with no byte enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ann_valid_q     <= 1'b0;
      ann_tag_q       <= '0;
      ann_eg_q        <= '0;
      wr_data_valid_q <= 1'b0;
      wr_live_q       <= 1'b0;
      wr_tag_q        <= '0;
    end else begin
      ann_valid_q     <= vrf_wr_req_o.valid && vrf_wr_req_gnt_i;
      ann_tag_q       <= vrf_wr_req_o.tag;
      ann_eg_q        <= vrf_wr_req_o.eg;
      wr_data_valid_q <= ann_valid_q;
      wr_live_q       <= ann_valid_q && !kill_i[ann_tag_q];
      wr_tag_q        <= ann_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ann_data_q <= (wq_count != '0) ? wq_head.data : res_data_i;
    ann_be_q   <= (wq_count != '0) ? wq_head.be : res_be_i;
    wr_data_q  <= ann_data_q;
    wr_be_q    <= ann_be_q;
  end

  always_comb begin
    vrf_wr_ann_o       = '0;
    vrf_wr_ann_o.valid = ann_valid_q;
    vrf_wr_ann_o.tag   = ann_tag_q;
    vrf_wr_ann_o.eg    = ann_eg_q;
  end

  assign vrf_wr_data_o = wr_data_q;
  assign vrf_wr_be_o   = (wr_live_q && !kill_i[wr_tag_q]) ? wr_be_q : '0;

  // Tags with work in any stage
  always_comb begin
    busy_o = '0;
    if (req_valid_q) begin
      busy_o[req_tag_q] = 1'b1;
    end
    if (next_valid_q) begin
      busy_o[next_q.tag] = 1'b1;
    end
    if (arrive_valid_q) begin
      busy_o[arrive_tag_q] = 1'b1;
    end
    if (ready_valid_q) begin
      busy_o[ready_tag_q] = 1'b1;
    end
    for (int e = 0; e < WqDepth; e++) begin
      if (wq_live_q[e]) begin
        busy_o[wq_tag_q[e]] = 1'b1;
      end
    end
    if (ann_valid_q) begin
      busy_o[ann_tag_q] = 1'b1;
    end
    if (wr_data_valid_q) begin
      busy_o[wr_tag_q] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_i |-> (32'(wq_count) < WqDepth));
  a_ann_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_wr_ann_o.valid |-> vrf_wr_gnt_i);
  a_ok_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_ok_count <= wq_count);
  // A promised result comes in the next cycle unless its tag is killed meanwhile
  a_promise_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pre_valid_q && !kill_i[pre_tag_q] |->
      res_valid_i && (res_tag_i == pre_tag_q) && (res_eg_i == pre_eg_q));
  a_one_promise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(promise_step && res_next_i));
  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(vrf_wr_req_o.valid));
  a_read_needs_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_req != '0) |-> req_ok_q);
  a_ok_queried :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q && !req_ok_q |-> sb_query_o.valid && (sb_query_o.tag == req_tag_q));
  a_step_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && !step_ready_o && !kill_i[step_tag_i] |=> step_valid_i && $stable(
      step_tag_i
  ) && $stable(
      step_rd_use_i
  ) && $stable(
      step_rd_eg_i
  ));
  a_grant_from_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot_gnt != '0) |-> req_valid_q && req_ok_q);
  a_write_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_data_valid_q |-> !$isunknown(
      vrf_wr_be_o
  ));
`endif

endmodule
