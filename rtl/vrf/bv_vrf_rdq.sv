// Read queue of one requester under the registered read protocol.
// We keep up to three refused requests of one unit's operand slot and offer only the oldest to
// the bank arbiter, or the arriving request when nothing waits, so the slot is served in request
// order. Killed entries leave without data. Room is registered and leaves space for the requests
// that the unit may still send before it sees room fall.
module bv_vrf_rdq
  import bv_pkg::*;
#(
    parameter  bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter  type         rd_req_t = bv_vrf_rd_req_t,
    localparam int unsigned Window   = Cfg.Window,
    localparam int unsigned TagW     = tag_w(Cfg),
    localparam int unsigned Depth    = 3,
    localparam int unsigned CntW     = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic    [Window-1:0] kill_i,
    input  rd_req_t              req_i,
    output rd_req_t              cand_o,
    input  logic                 gnt_i,
    output logic                 room_o,
    output logic    [  CntW-1:0] count_o
);

  rd_req_t [Depth-1:0] entry_q;
  rd_req_t [Depth-1:0] entry_d;
  logic    [ CntW-1:0] count_q;
  logic    [ CntW-1:0] count_d;
  logic                room_q;
  logic                head_live;
  logic                req_live;
  logic                pop;
  logic                push;

  // Candidate for the bank arbiter
  assign head_live = (count_q != '0) && !kill_i[entry_q[0].tag[TagW-1:0]];
  assign req_live  = req_i.valid && !req_i.wt && !kill_i[req_i.tag[TagW-1:0]];

  always_comb begin
    cand_o = req_i;
    cand_o.valid = req_live;
    if (count_q != '0) begin
      cand_o = entry_q[0];
      cand_o.valid = head_live;
    end
    cand_o.wt = 1'b0;
  end

  assign pop  = head_live && gnt_i;
  assign push = req_live && ((count_q != '0) || !gnt_i);

  // Survivors in order, then the arriving request
  always_comb begin
    entry_d = entry_q;
    count_d = '0;
    for (int i = 0; i < Depth; i++) begin
      if ((CntW'(i) < count_q) && !((i == 0) && pop) && !kill_i[entry_q[i].tag[TagW-1:0]]) begin
        entry_d[count_d] = entry_q[i];
        count_d = count_d + 1'b1;
      end
    end
    if (push && (count_d < CntW'(Depth))) begin
      entry_d[count_d] = req_i;
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      room_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      room_q  <= (count_d <= CntW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign room_o  = room_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  logic [CntW:0] fill;

  assign fill = (CntW + 1)'(count_q) - (CntW + 1)'(pop) + (CntW + 1)'(push);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill <= (CntW + 1)'(Depth));
  // A request arrives only after room was shown
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid && !req_i.wt |-> $past(
      room_q
  ));
  // A write-through request has nothing of its slot waiting ahead of it
  a_wt_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.valid && req_i.wt |-> (count_q == '0));
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i.valid));
`endif

endmodule
