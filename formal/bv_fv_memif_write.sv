// Proof harness of the memory interface's write path: stores leave in program order, every B is
// passed on once, W and AW leave as soon as they are due, and the write side reports itself
// empty exactly when it holds nothing
module bv_fv_memif_write
  import bv_pkg::*;
  import bv_mem_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvReducedCfg
) (
    input logic        clk_i,
    input logic        rst_ni,
    input bv_lsu2mem_t lsu2mem_i,
    input logic        aw_ready_i,
    input logic        w_ready_i,
    input logic        b_valid_i,
    input logic [1:0]  b_resp_i
);

  localparam int unsigned SeqW = 8;
  localparam int unsigned Writes = Cfg.MaxWrites;

  typedef logic [SeqW-1:0] seq_t;

  bv_mem2lsu_t   mem2lsu;
  bv_axi_r_req_t axi_req;
  bv_axi_r_rsp_t axi_rsp;

  // Beats pushed and sent, bursts opened and closed, responses
  seq_t          w_push_q;
  seq_t          w_sent_q;
  seq_t          aw_push_q;
  seq_t          aw_sent_q;
  seq_t          w_last_q;
  seq_t          b_q;

  // LSU side: no reads, W beats pushed only with room, and every pushed beat and burst carries
  // its sequence number
  bv_lsu2mem_t   lsu2mem;

  always_comb begin
    lsu2mem = lsu2mem_i;
    lsu2mem.ar_valid = 1'b0;
    lsu2mem.kill = '0;
    lsu2mem.aw_addr = {44'h0, aw_push_q, 12'h000};
    lsu2mem.w_valid = lsu2mem_i.w_valid && mem2lsu.w_ready;
    lsu2mem.w_data = '0;
    lsu2mem.w_data[SeqW-1:0] = w_push_q;
  end

  // Memory side: B only for bursts whose AW and last W have gone, and no R beats
  logic b_valid;

  always_comb begin
    b_valid = b_valid_i && (b_q != aw_sent_q) && (b_q != w_last_q);

    axi_rsp = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready = w_ready_i;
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
      .buserr_o ()
  );

  logic aw_fire;
  logic w_fire;

  assign aw_fire = axi_req.aw_valid && aw_ready_i;
  assign w_fire  = axi_req.w_valid && w_ready_i;

  // Oldest unsent W beat with its AW gone, AW with room
  logic w_due;
  logic aw_due;

  assign w_due  = (w_push_q != w_sent_q) && (aw_sent_q != w_last_q);
  assign aw_due = (aw_push_q != aw_sent_q) && ((aw_sent_q - b_q) < SeqW'(Writes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_push_q  <= '0;
      w_sent_q  <= '0;
      aw_push_q <= '0;
      aw_sent_q <= '0;
      w_last_q  <= '0;
      b_q       <= '0;
    end else begin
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

  // B is taken in every cycle after the first out of reset, and every B is passed on once
  logic started_q;
  logic b_once;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign b_once = (axi_req.b_ready || !started_q) && (mem2lsu.b_done == b_valid);

  // W beats and AW bursts leave in the order they were pushed, and a beat never leads its AW
  logic write_exact;

  assign write_exact = (!w_fire || ((axi_req.w.data[SeqW-1:0] == w_sent_q) &&
                                    (w_last_q != aw_sent_q))) &&
      (!aw_fire || (axi_req.aw.addr[12+:SeqW] == aw_sent_q));

  // Progress: W beats and AW bursts leave in the first cycle they are due and their channel is
  // ready
  logic write_progress;

  assign write_progress = (!w_due || !w_ready_i || w_fire) && (!aw_due || !aw_ready_i || aw_fire);

  // The write side reports empty exactly when every pushed beat and AW has left and every AW
  // sent has had its WLAST, and then it sends nothing
  logic idle_exact;

  assign idle_exact = (mem2lsu.w_idle ==
                       ((w_push_q == w_sent_q) && (aw_push_q == aw_sent_q) &&
                        (w_last_q == aw_sent_q))) &&
      (!mem2lsu.w_idle || (!axi_req.aw_valid && !axi_req.w_valid));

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

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  a_b_once :
  assert property (@(posedge clk_i) !rst_ni || b_once);
  a_write_exact :
  assert property (@(posedge clk_i) !rst_ni || write_exact);
  a_write_progress :
  assert property (@(posedge clk_i) !rst_ni || write_progress);
  a_write_state :
  assert property (@(posedge clk_i) !rst_ni || write_state_ok);
  a_idle_exact :
  assert property (@(posedge clk_i) !rst_ni || idle_exact);
`else
  a_b_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_once);
  a_write_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_exact);
  a_write_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_progress);
  a_write_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_state_ok);
  a_idle_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_exact);
`endif

endmodule
