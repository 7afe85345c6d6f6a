// Register-file and scoreboard port of a cross-lane unit (mask, permute).
// The unit offers one step at a time: the EGs it reads through the three read slots and whether
// it uses v0. We ask the scoreboard, hold every slot until its bank grants it, and hand the step
// back with all its operands two cycles after its last grant. Results enter a short write queue
// whose head asks its own write query and is written one cycle after the grant, so the reads of
// one instruction and the writes of an earlier one go ahead in the same cycle.
// Steps and results carry their tag, so several instructions can be in flight, and a killed tag is
// dropped from every stage at once.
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

  // Read slots
  logic      [NumOperands-1:0]           slot_got_q;
  logic      [NumOperands-1:0]           slot_need;
  logic      [NumOperands-1:0]           slot_req;
  logic      [NumOperands-1:0]           slot_gnt;
  logic      [NumOperands-1:0]           slot_gnt_q;
  logic      [       TagW-1:0]           got_tag_q;
  logic      [NumOperands-1:0][Dlen-1:0] opnd_q;

  // Operand pipeline
  logic                                  arrive_valid_q;
  logic      [       TagW-1:0]           arrive_tag_q;
  step_t                                 arrive_info_q;
  logic                                  ready_valid_q;
  logic      [       TagW-1:0]           ready_tag_q;
  step_t                                 ready_info_q;
  logic      [            1:0]           in_flight;
  logic                                  step_killed;

  // Write queue
  logic      [    WqDepth-1:0]           wq_live_q;  // cleared when the tag is killed
  logic      [       TagW-1:0]           wq_tag_q                                     [WqDepth];
  wr_entry_t                             wq_q                                         [WqDepth];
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
  logic                                  read_sel;
  logic                                  write_want;
  logic                                  credit_ok;
  logic                                  step_go;

  assign in_flight = 2'(arrive_valid_q) + 2'(ready_valid_q);
  assign credit_ok = (32'(wq_count) + 32'(in_flight)) < WqDepth;
  assign slot_need = step_rd_use_i & ~slot_got_q;
  assign step_killed = kill_i[step_tag_i];

  assign read_sel = step_valid_i && !step_killed && credit_ok && ((slot_need != '0) || step_v0_i);
  assign write_want = wq_pop_valid;

  always_comb begin
    sb_query_o          = '0;
    sb_query_o.valid    = read_sel;
    sb_query_o.tag      = step_tag_i;
    sb_query_o.rd_use   = {step_v0_i, slot_need};
    sb_query_o.eg_vs1   = step_rd_eg_i[OpndVs1];
    sb_query_o.eg_vs2   = step_rd_eg_i[OpndVs2];
    sb_query_o.eg_vd_rd = step_rd_eg_i[OpndVd];
  end

  always_comb begin
    sb_wr_query_o        = '0;
    sb_wr_query_o.valid  = write_want;
    sb_wr_query_o.tag    = wq_head_tag;
    sb_wr_query_o.wr_use = 1'b1;
    sb_wr_query_o.eg_wr  = wq_head.eg;
  end

  // Bank requests, held per slot until granted
  always_comb begin
    for (int s = 0; s < NumOperands; s++) begin
      slot_req[s]           = read_sel && sb_ok_i && slot_need[s];
      vrf_rd_req_o[s]       = '0;
      vrf_rd_req_o[s].valid = slot_req[s];
      vrf_rd_req_o[s].tag   = step_tag_i;
      vrf_rd_req_o[s].eg    = step_rd_eg_i[s];
    end
  end

  assign slot_gnt = slot_req & vrf_rd_gnt_i;

  // A step goes when its last slot is granted; a step with nothing to read goes at once
  always_comb begin
    if (!step_valid_i || step_killed || !credit_ok) begin
      step_go = 1'b0;
    end else if ((slot_need == '0) && !step_v0_i) begin
      step_go = 1'b1;
    end else begin
      step_go = read_sel && sb_ok_i && ((slot_need & ~vrf_rd_gnt_i) == '0);
    end
  end

  assign step_ready_o = step_go;

  // The tag of a partly granted step is kept in its own register, so the busy flags do not
  // wait on the unit's context select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_got_q <= '0;
      slot_gnt_q <= '0;
      got_tag_q  <= '0;
    end else begin
      slot_gnt_q <= slot_gnt;
      if (slot_gnt != '0) begin
        got_tag_q <= step_tag_i;
      end
      if (step_go || step_killed) begin
        slot_got_q <= '0;
      end else begin
        slot_got_q <= slot_got_q | slot_gnt;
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
      arrive_valid_q <= step_go;
      ready_valid_q  <= arrive_valid_q && !kill_i[arrive_tag_q];
      if (step_go) begin
        arrive_tag_q <= step_tag_i;
      end
      if (arrive_valid_q) begin
        ready_tag_q <= arrive_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_go) begin
      arrive_info_q <= step_info_i;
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
        if (step_go && step_rd_use_i[s] && step_prog_i[s]) begin
          prog_pend_q[s] <= 1'b1;
          prog_tag_q[s]  <= step_tag_i;
          prog_eg_q[s]   <= step_rd_eg_i[s];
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

  // Announce the head; the data follows one cycle after the grant
  always_comb begin
    vrf_wr_ann_o       = '0;
    vrf_wr_ann_o.valid = write_want && sb_wr_ok_i;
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
    if (slot_got_q != '0) begin
      busy_o[got_tag_q] = 1'b1;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vrf_wr_ann_o.valid |-> sb_wr_query_o.valid && sb_wr_ok_i);
  a_read_needs_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot_req != '0) |-> sb_query_o.valid && sb_ok_i);
  a_step_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && !step_ready_o && !step_killed |=> step_valid_i && $stable(
      step_tag_i
  ) && $stable(
      step_rd_use_i
  ) && $stable(
      step_rd_eg_i
  ));
  a_got_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot_got_q != '0) && step_valid_i |-> (got_tag_q == step_tag_i));
  a_write_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_data_valid_q |-> !$isunknown(
      vrf_wr_be_o
  ));
`endif

endmodule
