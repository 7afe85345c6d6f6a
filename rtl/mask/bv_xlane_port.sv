// Register-file and scoreboard port of a cross-lane unit (mask, permute).
// The unit offers one step at a time: the EGs it reads through the three read slots and whether
// it uses v0. We take the step into a request register while we ask the scoreboard about it, and
// the bank requests go out from that register and the registered answer, so they never wait on
// the scoreboard's check or on another unit's grant in the same cycle. Every slot is held until
// its bank grants it, and the step comes back with all its operands two cycles after its last
// grant. Results enter a short write queue whose head and next entry ask their own write query
// ahead of time, and the head is written one cycle after its grant. Steps and results carry
// their tag, so several instructions can be in flight, and a killed tag is dropped from every
// stage at once.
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
    output wr_ann_t                                                  vrf_wr_ann_o,
    input  logic                                                     vrf_wr_gnt_i,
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

  // Request register
  logic                                  req_valid_q;
  logic      [       TagW-1:0]           req_tag_q;
  logic      [NumOperands-1:0]           req_use_q;
  logic      [NumOperands-1:0][     6:0] req_eg_q;
  logic                                  req_v0_q;
  logic      [NumOperands-1:0]           req_prog_q;
  step_t                                 req_info_q;
  logic                                  req_ok_q;  // scoreboard answered ok
  logic      [NumOperands-1:0]           slot_got_q;
  logic      [NumOperands-1:0]           slot_need;
  logic      [NumOperands-1:0]           slot_req;
  logic      [NumOperands-1:0]           slot_gnt;
  logic      [NumOperands-1:0]           slot_gnt_q;
  logic      [NumOperands-1:0][Dlen-1:0] opnd_q;
  logic                                  req_killed;
  logic                                  req_go;
  logic                                  step_take;
  logic                                  query_req;

  // Operand pipeline
  logic                                  arrive_valid_q;
  logic      [       TagW-1:0]           arrive_tag_q;
  step_t                                 arrive_info_q;
  logic                                  ready_valid_q;
  logic      [       TagW-1:0]           ready_tag_q;
  step_t                                 ready_info_q;
  logic      [            1:0]           in_flight;

  // Write queue
  logic      [    WqDepth-1:0]           wq_live_q;  // cleared when the tag is killed
  logic      [       TagW-1:0]           wq_tag_q                                        [WqDepth];
  wr_entry_t                             wq_q                                            [WqDepth];
  logic      [       TagW-1:0]           wq_head_tag;
  logic                                  wq_head_live;
  logic      [       PtrW-1:0]           wq_head_q;
  logic      [       PtrW-1:0]           wq_tail_q;
  logic      [     CountW-1:0]           wq_count;
  logic                                  wq_push;
  logic                                  wq_pop_valid;
  logic                                  wq_pop;
  logic                                  wq_drop;
  wr_entry_t                             wq_head;
  logic                                  wr_data_valid_q;
  logic      [       TagW-1:0]           wr_tag_q;
  logic      [       Dlen-1:0]           wr_data_q;
  logic      [  DlenBytes-1:0]           wr_be_q;

  // Scoreboard queries
  logic                                  credit_ok;
  logic                                  wr_ok_q;  // head may write
  logic                                  wr_next_ok_q;  // entry after the head may write
  logic      [       PtrW-1:0]           wr_query_ptr;
  logic                                  wr_query_queued;
  logic                                  wr_query_valid;
  logic                                  wr_query_hit;

  assign in_flight  = 2'(arrive_valid_q) + 2'(ready_valid_q);
  assign credit_ok  = (32'(wq_count) + 32'(in_flight)) < WqDepth;
  assign slot_need  = req_use_q & ~slot_got_q;
  assign req_killed = kill_i[req_tag_q];

  // The scoreboard answers for the held step until it is ok, then for the step behind it. A
  // read that is ok stays ok, because older writers only move forward.
  assign query_req  = req_valid_q && !req_ok_q;

  always_comb begin
    sb_query_o       = '0;
    sb_query_o.valid = query_req || step_valid_i;
    if (query_req) begin
      sb_query_o.tag      = req_tag_q;
      sb_query_o.rd_use   = {req_v0_q, req_use_q};
      sb_query_o.eg_vs1   = req_eg_q[OpndVs1];
      sb_query_o.eg_vs2   = req_eg_q[OpndVs2];
      sb_query_o.eg_vd_rd = req_eg_q[OpndVd];
    end else begin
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

  // The held step goes when its last slot is granted, and the next step is taken in its place
  assign req_go = req_valid_q && req_ok_q && credit_ok && !req_killed
      && ((slot_need & ~vrf_rd_gnt_i) == '0);
  assign step_take = step_valid_i && !kill_i[step_tag_i] && (!req_valid_q || req_go || req_killed);
  assign step_ready_o = step_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_ok_q    <= 1'b0;
      req_tag_q   <= '0;
      slot_got_q  <= '0;
      slot_gnt_q  <= '0;
    end else begin
      slot_gnt_q <= slot_gnt;
      if (step_take) begin
        req_valid_q <= 1'b1;
        req_ok_q    <= (!query_req && sb_ok_i) || ((step_rd_use_i == '0) && !step_v0_i);
        req_tag_q   <= step_tag_i;
        slot_got_q  <= '0;
      end else if (req_go || req_killed) begin
        req_valid_q <= 1'b0;
        req_ok_q    <= 1'b0;
        slot_got_q  <= '0;
      end else begin
        req_ok_q   <= req_ok_q || (req_valid_q && sb_ok_i);
        slot_got_q <= slot_got_q | slot_gnt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_take) begin
      req_use_q  <= step_rd_use_i;
      req_eg_q   <= step_rd_eg_i;
      req_v0_q   <= step_v0_i;
      req_prog_q <= step_prog_i;
      req_info_q <= step_info_i;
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
      arrive_info_q <= req_info_q;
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
  assign wq_push      = res_valid_i && !kill_i[res_tag_i];
  assign wq_head      = wq_q[wq_head_q];
  assign wq_head_tag  = wq_tag_q[wq_head_q];
  assign wq_head_live = wq_live_q[wq_head_q];
  assign wq_pop_valid = (wq_count != '0) && wq_head_live && !kill_i[wq_head_tag];
  assign wq_drop      = (wq_count != '0) && !wq_pop_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_head_q <= '0;
      wq_tail_q <= '0;
      wq_count  <= '0;
      wq_live_q <= '0;
      for (int e = 0; e < WqDepth; e++) begin
        wq_tag_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < WqDepth; e++) begin
        if (kill_i[wq_tag_q[e]]) begin
          wq_live_q[e] <= 1'b0;
        end
      end
      if (wq_push) begin
        wq_live_q[wq_tail_q] <= 1'b1;
        wq_tag_q[wq_tail_q]  <= res_tag_i;
        wq_tail_q            <= PtrW'(32'(wq_tail_q) + 1);
      end
      if (wq_pop || wq_drop) begin
        wq_live_q[wq_head_q] <= 1'b0;
        wq_head_q            <= PtrW'(32'(wq_head_q) + 1);
      end
      wq_count <= wq_count + CountW'(wq_push) - CountW'(wq_pop || wq_drop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_push) begin
      wq_q[wq_tail_q] <= '{eg: res_eg_i, data: res_data_i, be: res_be_i};
    end
  end

  // Write queries ahead of the announce: the head until it is ok, then the entry after it, so
  // back-to-back writes need no query cycle. When that entry is not queued yet and a step
  // returns, we ask for the result of that step and keep the answer only if it is pushed, so a
  // result that enters an empty queue announces in the next cycle. A write that is ok stays ok,
  // because older readers and writers only move forward.
  assign wr_query_ptr = PtrW'(32'(wq_head_q) + 32'(wr_ok_q));
  assign wr_query_queued = 32'(wq_count) > 32'(wr_ok_q);
  assign wr_query_valid = wr_query_queued
      ? (wq_live_q[wr_query_ptr] && !kill_i[wq_tag_q[wr_query_ptr]]) : out_valid_o;
  assign wr_query_hit = sb_wr_ok_i && (wr_query_queued || wq_push);

  always_comb begin
    sb_wr_query_o        = '0;
    sb_wr_query_o.valid  = wr_query_valid;
    sb_wr_query_o.tag    = wr_query_queued ? wq_tag_q[wr_query_ptr] : res_tag_i;
    sb_wr_query_o.wr_use = 1'b1;
    sb_wr_query_o.eg_wr  = wr_query_queued ? wq_q[wr_query_ptr].eg : res_eg_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ok_q      <= 1'b0;
      wr_next_ok_q <= 1'b0;
    end else if (wq_pop || wq_drop) begin
      wr_ok_q      <= wr_next_ok_q || (wr_ok_q && wr_query_hit);
      wr_next_ok_q <= 1'b0;
    end else if (!wr_ok_q) begin
      wr_ok_q <= wr_query_hit;
    end else begin
      wr_next_ok_q <= wr_next_ok_q || wr_query_hit;
    end
  end

  // Announce the head; the data follows one cycle after the grant
  always_comb begin
    vrf_wr_ann_o       = '0;
    vrf_wr_ann_o.valid = wq_pop_valid && wr_ok_q;
    vrf_wr_ann_o.tag   = wq_head_tag;
    vrf_wr_ann_o.eg    = wq_head.eg;
  end

  assign wq_pop = vrf_wr_ann_o.valid && vrf_wr_gnt_i;

  // A granted write is completed even if its tag is killed, because the bank takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_data_valid_q <= 1'b0;
      wr_tag_q        <= '0;
    end else begin
      wr_data_valid_q <= wq_pop;
      if (wq_pop) begin
        wr_tag_q <= wq_head_tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_pop) begin
      wr_data_q <= wq_head.data;
      wr_be_q   <= wq_head.be;
    end
  end

  assign vrf_wr_data_o = wr_data_q;
  assign vrf_wr_be_o   = wr_data_valid_q ? wr_be_q : '0;

  // Tags with work in any stage
  always_comb begin
    busy_o = '0;
    if (req_valid_q) begin
      busy_o[req_tag_q] = 1'b1;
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
    if (wr_data_valid_q) begin
      busy_o[wr_tag_q] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_i |-> (32'(wq_count) < WqDepth));
  a_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_wr_gnt_i |-> vrf_wr_ann_o.valid);
  a_ann_needs_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_wr_ann_o.valid |-> wr_ok_q);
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
