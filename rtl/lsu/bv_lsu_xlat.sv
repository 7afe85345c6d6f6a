// Translation port of the load-store unit. Requests leave from one holding register with at
// most MaxXlate outstanding, each numbered by a 2-bit sequence, and responses come back in order.
// An abort marks every request then outstanding as dead, and its response is dropped on
// arrival, so the unit never waits for the TLB to quiesce. A held request that an abort or a
// kill of its tag finds not yet offered is dropped, and one already offered goes out dead.
module bv_lsu_xlat #(
    parameter bv_pkg::bv_cfg_t Cfg        = bv_pkg::BvDefaultCfg,
    parameter type             xlat_req_t = bv_pkg::bv_xlat_req_t,
    parameter type             xlat_rsp_t = bv_pkg::bv_xlat_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reset_done_i,

    // Request from the queue
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  logic [$clog2(Cfg.PtqDepth)-1:0] req_idx_i,
    input  logic                            req_page_i,
    input  logic [  bv_pkg::tag_w(Cfg)-1:0] req_tag_i,
    input  logic [                    51:0] req_vpn_i,
    input  logic                            req_store_i,

    input logic                  abort_i,
    input logic [Cfg.Window-1:0] kill_i,

    // Port to the TLB
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    output logic      xlat_rsp_ready_o,
    input  xlat_rsp_t xlat_rsp_i,

    // Live response for the queue
    output logic                            rsp_valid_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] rsp_idx_o,
    output logic                            rsp_page_o,
    output logic [    bv_lsu_pkg::PpnW-1:0] rsp_ppn_o,
    output logic                            rsp_page_fault_o,
    output logic                            rsp_access_fault_o,

    // At the start of an abort: the oldest entry whose request is still unanswered
    output logic                            rewind_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] rewind_idx_o,

    // No request held or offered
    output logic idle_o
);

  localparam int unsigned Depth = Cfg.MaxXlate;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned IdxW = $clog2(Cfg.PtqDepth);
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);

  typedef struct packed {
    logic [IdxW-1:0] idx;
    logic            page;
    logic [TagW-1:0] tag;
    logic            dead;
  } pend_t;

  // Holding register
  logic              hold_vld_q;
  pend_t             hold_q;
  logic  [     51:0] hold_vpn_q;
  logic              hold_store_q;

  // Outstanding requests in order
  pend_t [Depth-1:0] pend_q;
  logic  [ PtrW-1:0] pend_rd_q;
  logic  [ PtrW-1:0] pend_wr_q;
  logic  [   PtrW:0] pend_cnt_q;
  logic  [      1:0] seq_req_q;
  logic  [      1:0] seq_rsp_q;
  logic              abort_q;

  logic              offer;
  logic              send;
  logic              rsp;
  logic              abort_start;
  logic              hold_drop;
  logic              hold_load;

  // Both readies stay low until the first edge after reset
  assign offer              = hold_vld_q && (pend_cnt_q != (PtrW + 1)'(Depth));
  assign send               = offer && xlat_req_ready_i;
  assign rsp                = xlat_rsp_valid_i;
  assign abort_start        = abort_i && !abort_q;
  assign hold_drop          = hold_vld_q && !offer && (abort_start || kill_i[hold_q.tag]);
  assign hold_load          = req_valid_i && req_ready_o;
  assign req_ready_o        = reset_done_i && !abort_i && (!hold_vld_q || send);

  assign xlat_req_valid_o   = offer;
  assign xlat_req_o         = '{vpn: hold_vpn_q, store: hold_store_q, id: seq_req_q};
  assign xlat_rsp_ready_o   = reset_done_i;

  assign rsp_valid_o        = rsp && !pend_q[pend_rd_q].dead && !kill_i[pend_q[pend_rd_q].tag];
  assign rsp_idx_o          = pend_q[pend_rd_q].idx;
  assign rsp_page_o         = pend_q[pend_rd_q].page;
  assign rsp_ppn_o          = xlat_rsp_i.ppn;
  assign rsp_page_fault_o   = xlat_rsp_i.page_fault;
  assign rsp_access_fault_o = xlat_rsp_i.access_fault;

  // Rewind to the oldest request without an answer
  assign rewind_o           = abort_start && ((pend_cnt_q != '0) || hold_vld_q);
  assign rewind_idx_o       = (pend_cnt_q != '0) ? pend_q[pend_rd_q].idx : hold_q.idx;
  assign idle_o             = !hold_vld_q;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_vld_q   <= 1'b0;
      hold_q       <= '0;
      hold_vpn_q   <= '0;
      hold_store_q <= 1'b0;
      pend_q       <= '0;
      pend_rd_q    <= '0;
      pend_wr_q    <= '0;
      pend_cnt_q   <= '0;
      seq_req_q    <= '0;
      seq_rsp_q    <= '0;
      abort_q      <= 1'b0;
    end else begin
      abort_q <= abort_i;

      // Dead marks for aborts and killed tags
      for (int i = 0; i < Depth; i++) begin
        if (abort_start || kill_i[pend_q[i].tag]) begin
          pend_q[i].dead <= 1'b1;
        end
      end
      if (abort_start || kill_i[hold_q.tag]) begin
        hold_q.dead <= 1'b1;
      end

      if (send) begin
        pend_q[pend_wr_q]      <= hold_q;
        pend_q[pend_wr_q].dead <= hold_q.dead || abort_start || kill_i[hold_q.tag];
        pend_wr_q              <= (pend_wr_q == PtrW'(Depth - 1)) ? '0 : pend_wr_q + 1'b1;
        seq_req_q              <= seq_req_q + 1'b1;
        hold_vld_q             <= 1'b0;
      end
      if (hold_drop) begin
        hold_vld_q <= 1'b0;
      end
      if (hold_load) begin
        hold_vld_q <= !kill_i[req_tag_i];
        hold_q <= '{idx: req_idx_i, page: req_page_i, tag: req_tag_i, dead: kill_i[req_tag_i]};
        hold_vpn_q <= req_vpn_i;
        hold_store_q <= req_store_i;
      end

      if (rsp) begin
        pend_rd_q <= (pend_rd_q == PtrW'(Depth - 1)) ? '0 : pend_rd_q + 1'b1;
        seq_rsp_q <= seq_rsp_q + 1'b1;
      end
      if (send && !rsp) begin
        pend_cnt_q <= pend_cnt_q + 1'b1;
      end else if (!send && rsp) begin
        pend_cnt_q <= pend_cnt_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic all_pend_dead;

  // Every outstanding request is dead
  always_comb begin
    all_pend_dead = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      int age;
      age = (i >= int'(pend_rd_q)) ? i - int'(pend_rd_q) : i + Depth - int'(pend_rd_q);
      if ((age < int'(pend_cnt_q)) && !pend_q[i].dead) begin
        all_pend_dead = 1'b0;
      end
    end
  end

  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xlat_rsp_valid_i |-> (pend_cnt_q != '0));
  a_rsp_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xlat_rsp_valid_i |-> xlat_rsp_i.id == seq_rsp_q);
  a_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_cnt_q <= (PtrW + 1)'(Depth));
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xlat_req_valid_o && !xlat_req_ready_i |=> xlat_req_valid_o && $stable(
      xlat_req_o
  ));
  a_no_request_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !hold_load);

  // A held request not yet offered is dropped by an abort or a kill of its tag, and a request
  // first offered is always live
  a_drop_unoffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_vld_q && !offer && (abort_start || kill_i[hold_q.tag]) |=> !hold_vld_q);
  a_offer_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer && !$past(
      offer && !xlat_req_ready_i
  ) |-> !hold_q.dead);

  // During an abort every request outstanding or held is dead. A dropped request never took a
  // sequence number, so exactly the dead requests that were sent have their responses discarded.
  a_abort_all_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_q |-> (!hold_vld_q || hold_q.dead) && all_pend_dead);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
