// AXI4 manager of the load-store unit. Reads take a read ID and a run of LROB slots when they
// are accepted, so R beats are never refused and leave for the LSU in allocation order.
// Writes use one AWID, so they leave and complete in program order, and W beats wait in a
// 16-beat buffer and follow their AW. Write errors go to the syndrome. Read errors travel
// with their beat to the LSU and are also reported to it a cycle after the beat arrives.
// Besides the beat at its output, the LSU sees the live beat right behind it, from the LROB
// registers that took it at its R handshake, so it can ask for that beat's write slot a cycle
// before it takes the beat.
module bv_mem_if #(
    parameter bv_pkg::bv_cfg_t Cfg       = bv_pkg::BvDefaultCfg,
    parameter type             axi_req_t = bv_pkg::bv_axi_req_t,
    parameter type             axi_rsp_t = bv_pkg::bv_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  bv_mem_pkg::bv_lsu2mem_t lsu2mem_i,
    output bv_mem_pkg::bv_mem2lsu_t mem2lsu_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output bv_mem_pkg::bv_buserr_t buserr_o
);

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned AxiSize = $clog2(BeatBytes);
  localparam int unsigned IdW = $clog2(Cfg.MaxReads);
  localparam int unsigned LenW = bv_mem_pkg::MemBurstW;
  localparam int unsigned Writes = Cfg.MaxWrites;
  localparam int unsigned WrPtrW = $clog2(Writes);
  localparam int unsigned ArqDepth = 2;
  localparam int unsigned WbufDepth = 16;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [3:0] WriteId = 4'd0;

  typedef struct packed {
    logic [63:0]     addr;
    logic [LenW-1:0] len;
    logic [IdW-1:0]  id;
  } ar_entry_t;

  typedef struct packed {
    logic [63:0]     addr;
    logic [LenW-1:0] len;
  } aw_entry_t;

  // Read path
  logic                              lrob_alloc_ready;
  logic      [    IdW-1:0]           lrob_alloc_id;
  logic                              arq_push_ready;
  logic                              arq_pop_valid;
  logic                              ar_accept;
  ar_entry_t                         arq_in;
  ar_entry_t                         arq_out;
  logic      [        1:0]           arq_count;
  logic                              r_beat;

  // Write path
  logic                              awq_push_ready;
  logic                              awq_pop_valid;
  aw_entry_t                         awq_in;
  aw_entry_t                         awq_out;
  logic      [        1:0]           awq_count;
  logic                              aw_fire;
  logic                              w_fire;
  logic                              b_fire;
  logic                              wbuf_valid;
  logic      [  DataW-1:0]           wbuf_data;
  logic      [DataW/8-1:0]           wbuf_strb;
  logic                              wbuf_last;
  logic                              wbuf_room2;

  // Write burst table: AW sent, WLAST sent, B received, all in order
  logic      [ Writes-1:0][    63:0] wt_addr_q;
  logic      [ Writes-1:0][LenW-1:0] wt_len_q;
  logic      [   WrPtrW:0]           wt_aw_q;
  logic      [   WrPtrW:0]           wt_w_q;
  logic      [   WrPtrW:0]           wt_b_q;
  logic      [   WrPtrW:0]           wr_outstanding;
  logic      [   WrPtrW:0]           wr_open;
  logic      [   LenW-1:0]           w_beat_q;

  // Every valid and ready waits for a register set on the first edge after reset, not for the
  // reset itself, so the reset net reaches only asynchronous clear pins
  logic                              reset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Reads: ID and slots are taken when the LSU request is accepted
  assign ar_accept   = reset_done_q && lsu2mem_i.ar_valid && lrob_alloc_ready && arq_push_ready;
  assign arq_in.addr = lsu2mem_i.ar_addr;
  assign arq_in.len  = lsu2mem_i.ar_len;
  assign arq_in.id   = lrob_alloc_id;

  bv_fifo #(
      .data_t(ar_entry_t),
      .Depth (ArqDepth)
  ) u_arq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(reset_done_q && lsu2mem_i.ar_valid && lrob_alloc_ready),
      .push_ready_o(arq_push_ready),
      .push_data_i (arq_in),
      .pop_valid_o (arq_pop_valid),
      .pop_ready_i (reset_done_q && axi_rsp_i.ar_ready),
      .pop_data_o  (arq_out),
      .count_o     (arq_count)
  );

  // R and B are taken without a ready term, because no burst is open before ready rises
  assign r_beat = axi_rsp_i.r_valid;

  bv_lrob #(
      .Cfg(Cfg)
  ) u_lrob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(reset_done_q && lsu2mem_i.ar_valid && arq_push_ready),
      .alloc_ready_o(lrob_alloc_ready),
      .alloc_len_i  (lsu2mem_i.ar_len),
      .alloc_tag_i  (lsu2mem_i.ar_tag),
      .alloc_beat_i (lsu2mem_i.ar_beat),
      .alloc_id_o   (lrob_alloc_id),
      .kill_i       (lsu2mem_i.kill),
      .beat_valid_i (r_beat),
      .beat_id_i    (IdW'(axi_rsp_i.r.id)),
      .beat_data_i  (DataW'(axi_rsp_i.r.data)),
      .beat_resp_i  (axi_rsp_i.r.resp),
      .beat_last_i  (axi_rsp_i.r.last),
      .land_valid_o (mem2lsu_o.land),
      .land_tag_o   (mem2lsu_o.land_tag),
      .next_valid_o (mem2lsu_o.r_next),
      .next_tag_o   (mem2lsu_o.r_next_tag),
      .next_err_o   (mem2lsu_o.r_next_err),
      .err_valid_o  (mem2lsu_o.rerr),
      .err_tag_o    (mem2lsu_o.rerr_tag),
      .err_beat_o   (mem2lsu_o.rerr_beat),
      .err_resp_o   (mem2lsu_o.rerr_resp),
      .out_valid_o  (mem2lsu_o.r_valid),
      .out_ready_i  (lsu2mem_i.r_ready),
      .out_data_o   (mem2lsu_o.r_data[DataW-1:0]),
      .out_tag_o    (mem2lsu_o.r_tag),
      .out_resp_o   (mem2lsu_o.r_resp)
  );

  if (DataW < bv_mem_pkg::MemDataW) begin : g_pad_rdata
    assign mem2lsu_o.r_data[bv_mem_pkg::MemDataW-1:DataW] = '0;
  end

  assign mem2lsu_o.ar_ready = ar_accept;

  // Read side settled, from the queue count. The queue head is always on AR, so only a full
  // queue holds a read that has not been offered yet.
  assign mem2lsu_o.ar_settled = (arq_count < 2'(ArqDepth));

  // Writes: bursts queue for AW, beats queue in the buffer
  assign awq_in.addr = lsu2mem_i.aw_addr;
  assign awq_in.len = lsu2mem_i.aw_len;

  bv_fifo #(
      .data_t(aw_entry_t),
      .Depth (2)
  ) u_awq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(reset_done_q && lsu2mem_i.aw_valid),
      .push_ready_o(awq_push_ready),
      .push_data_i (awq_in),
      .pop_valid_o (awq_pop_valid),
      .pop_ready_i (aw_fire),
      .pop_data_o  (awq_out),
      .count_o     (awq_count)
  );

  assign mem2lsu_o.aw_ready = reset_done_q && awq_push_ready;

  bv_wbuf #(
      .DataW(DataW),
      .Depth(WbufDepth)
  ) u_wbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (lsu2mem_i.w_valid),
      .push_data_i(lsu2mem_i.w_data[DataW-1:0]),
      .push_strb_i(lsu2mem_i.w_strb[DataW/8-1:0]),
      .push_last_i(lsu2mem_i.w_last),
      .pop_valid_o(wbuf_valid),
      .pop_i      (w_fire),
      .pop_data_o (wbuf_data),
      .pop_strb_o (wbuf_strb),
      .pop_last_o (wbuf_last),
      .room2_o    (wbuf_room2)
  );

  assign mem2lsu_o.w_ready = reset_done_q && wbuf_room2;

  assign wr_outstanding    = wt_aw_q - wt_b_q;
  assign wr_open           = wt_aw_q - wt_w_q;
  assign aw_fire           = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire            = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire            = axi_rsp_i.b_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_aw_q  <= '0;
      wt_w_q   <= '0;
      wt_b_q   <= '0;
      w_beat_q <= '0;
      wt_len_q <= '0;
    end else begin
      if (aw_fire) begin
        wt_len_q[wt_aw_q[WrPtrW-1:0]] <= awq_out.len;
        wt_aw_q                       <= wt_aw_q + 1'b1;
      end
      if (w_fire) begin
        if (wbuf_last) begin
          wt_w_q   <= wt_w_q + 1'b1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      if (b_fire) begin
        wt_b_q <= wt_b_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      wt_addr_q[wt_aw_q[WrPtrW-1:0]] <= awq_out.addr;
    end
  end

  assign mem2lsu_o.b_done = b_fire;

  // Write side empty, from registers only. A beat or AW handed over in this cycle shows here in
  // the next, and the LSU does not report itself idle in the cycle it hands one over.
  assign mem2lsu_o.w_idle = !awq_pop_valid && !wbuf_valid && (wt_aw_q == wt_w_q);

  // AXI manager outputs
  always_comb begin
    axi_req_o          = '0;

    axi_req_o.ar_valid = reset_done_q && arq_pop_valid;
    axi_req_o.ar.id    = arq_out.id;
    axi_req_o.ar.addr  = arq_out.addr;
    axi_req_o.ar.len   = 8'(arq_out.len);
    axi_req_o.ar.size  = 3'(AxiSize);
    axi_req_o.ar.burst = BurstIncr;
    axi_req_o.ar.cache = CacheModifiable;
    axi_req_o.r_ready  = reset_done_q;

    axi_req_o.aw_valid = reset_done_q && awq_pop_valid && (wr_outstanding < (WrPtrW + 1)'(Writes));
    axi_req_o.aw.id    = WriteId;
    axi_req_o.aw.addr  = awq_out.addr;
    axi_req_o.aw.len   = 8'(awq_out.len);
    axi_req_o.aw.size  = 3'(AxiSize);
    axi_req_o.aw.burst = BurstIncr;
    axi_req_o.aw.cache = CacheModifiable;

    // A beat follows its AW, never leads it
    axi_req_o.w_valid  = reset_done_q && wbuf_valid && (wr_open != '0);
    axi_req_o.w.data   = wbuf_data;
    axi_req_o.w.strb   = wbuf_strb;
    axi_req_o.w.last   = wbuf_last;
    axi_req_o.b_ready  = reset_done_q;
  end

  // Write errors. Read errors go with their beat, and commit classifies them.
  assign mem2lsu_o.r_err = mem2lsu_o.r_resp[1];

  always_comb begin
    buserr_o = '0;
    if (b_fire && axi_rsp_i.b.resp[1]) begin
      buserr_o.valid = 1'b1;
      buserr_o.write = 1'b1;
      buserr_o.resp  = axi_rsp_i.b.resp;
      buserr_o.addr  = wt_addr_q[wt_b_q[WrPtrW-1:0]];
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic [12:0] ar_page_end;
  logic [12:0] aw_page_end;

  // Address of the last byte of the burst within its page
  assign ar_page_end = {1'b0, axi_req_o.ar.addr[11:0]} + (13'(axi_req_o.ar.len) << AxiSize)
                       + 13'(BeatBytes - 1);
  assign aw_page_end = {1'b0, axi_req_o.aw.addr[11:0]} + (13'(axi_req_o.aw.len) << AxiSize)
                       + 13'(BeatBytes - 1);

  // Bursts stay inside one 4 KiB page and are beat-aligned
  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> ar_page_end < 13'h1000);
  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> aw_page_end < 13'h1000);
  a_ar_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> axi_req_o.ar.addr[AxiSize-1:0] == '0);
  a_aw_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.addr[AxiSize-1:0] == '0);

  // Outstanding limits
  a_queue_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (arq_count <= 2'd2) && (awq_count <= 2'd2));
  a_wr_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_outstanding <= (WrPtrW + 1)'(Writes));

  // Every B matches an outstanding write on the one write ID
  a_b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> (wr_outstanding != '0) && (wt_b_q != wt_w_q));
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> axi_rsp_i.b.id == '0);

  // WLAST exactly on the last beat of the burst
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid |-> axi_req_o.w.last == (w_beat_q == wt_len_q[wt_w_q[WrPtrW-1:0]]));
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> wr_open != '0);

  // An empty write side sends nothing and stays empty until the LSU hands it a beat or an AW
  a_w_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem2lsu_o.w_idle |-> !axi_req_o.aw_valid && !axi_req_o.w_valid);
  a_w_idle_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem2lsu_o.w_idle && !lsu2mem_i.aw_valid && !lsu2mem_i.w_valid |=> mem2lsu_o.w_idle);

  // A settled read side starts no new AR and stays settled until the LSU hands it a read
  a_ar_settled_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem2lsu_o.ar_settled && !ar_accept |=> !axi_req_o.ar_valid || $past(
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready
  ));
  a_ar_settled_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem2lsu_o.ar_settled && !ar_accept |=> mem2lsu_o.ar_settled);

  // R and B are never stalled after the first cycle out of reset. Every read holds its LROB slots
  // from the LSU's request on, and a B response only moves the write count.
  a_r_b_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reset_done_q |-> axi_req_o.r_ready && axi_req_o.b_ready);

  // Stores leave in program order: one ID, and the table retires in order
  a_aw_one_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.id == '0);

  // AXI valid stays up with a stable payload until accepted
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
