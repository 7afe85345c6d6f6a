// Register file write port of the load-store unit. A writer offers an EG with its tag in one
// cycle and its data in the next. Offers wait in a two-entry queue, which asks the register file
// for the write slot from its head a cycle before the announce, and only granted writes are
// announced, from a register. The writers see only whether the queue has room, so no grant
// reaches their state. When the queue is empty, a writer may ask for the slot of a write it will
// make in the next cycle, and a grant then comes back from a register as the promise that it
// writes. The request never depends on this cycle's offer, which keeps the scoreboard answer
// behind an offer off the path to the register file.
module bv_lsu_wport #(
    parameter bv_pkg::bv_cfg_t Cfg      = bv_pkg::BvDefaultCfg,
    parameter type             wr_ann_t = bv_pkg::bv_vrf_wr_ann_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Cfg.Window-1:0] kill_i,

    // Offer of this cycle, and the data of last cycle's offer
    input  logic                           offer_valid_i,
    input  logic [ bv_pkg::tag_w(Cfg)-1:0] offer_tag_i,
    input  logic [    bv_lsu_pkg::EgW-1:0] offer_eg_i,
    input  logic                           offer_full_i,   // every byte of the EG
    input  logic [  bv_pkg::dlen(Cfg)-1:0] offer_data_i,
    input  logic [bv_pkg::dlen(Cfg)/8-1:0] offer_be_i,
    output logic                           room_o,
    output logic [         Cfg.Window-1:0] pend_tags_o,    // tags with a queued write

    // Request for next cycle's offer, and its grant, which makes that offer an announce
    input  logic                          early_valid_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] early_tag_i,
    input  logic [   bv_lsu_pkg::EgW-1:0] early_eg_i,
    input  logic                          early_full_i,
    output logic                          early_gnt_o,
    output logic                          early_room_o,   // an early request would go out

    // Register file
    output wr_ann_t                           wr_req_o,
    input  logic                              wr_req_gnt_i,
    output wr_ann_t                           wr_ann_o,
    output logic    [  bv_pkg::dlen(Cfg)-1:0] wr_data_o,
    output logic    [bv_pkg::dlen(Cfg)/8-1:0] wr_be_o
);

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);
  localparam int unsigned Slots = 2;

  typedef struct packed {
    logic [TagW-1:0]            tag;
    logic [bv_lsu_pkg::EgW-1:0] eg;
    logic                       full;
    logic                       due;   // data arrives in this cycle
  } slot_t;

  slot_t   [Slots-1:0]            slot_q;
  logic    [Slots-1:0][DataW-1:0] slot_data_q;
  logic    [Slots-1:0][  BeW-1:0] slot_be_q;
  logic                           head_q;
  logic    [      1:0]            count_q;

  logic                           live0;
  logic                           live1;
  logic    [      1:0]            kept;
  logic                           from_queue;
  logic                           push;
  logic                           pop;
  logic                           tail;

  wr_ann_t                        ann_q;
  logic                           ann_slot_q;
  logic    [DataW-1:0]            wdata_q;
  logic    [  BeW-1:0]            wbe_q;
  logic    [ TagW-1:0]            wtag_q;
  logic                           wkill_q;
  logic                           early_now;
  logic                           early_q;
  logic                           ann_early_q;
  logic                           wsrc_q;  // the data of this cycle's write is the offer's

  // Queue survivors. A kill takes every tag from some point on and the queue is in program
  // order, so a killed head means an empty queue.
  assign live0 = (count_q != '0) && !kill_i[slot_q[head_q].tag];
  assign live1 = (count_q == 2'd2) && live0 && !kill_i[slot_q[!head_q].tag];
  assign kept = 2'(live0) + 2'(live1);
  assign from_queue = (count_q != '0);

  // The queued head asks first, else the early request. A writer never offers in a cycle in
  // which it asks early, so the offers stay in order behind an early write.
  assign early_now = !from_queue && early_valid_i && !kill_i[early_tag_i];

  always_comb begin
    wr_req_o = '0;
    if (from_queue) begin
      wr_req_o.valid = live0;
      wr_req_o.tag   = slot_q[head_q].tag;
      wr_req_o.eg    = slot_q[head_q].eg;
      wr_req_o.full  = slot_q[head_q].full;
    end else begin
      wr_req_o.valid = early_now;
      wr_req_o.tag   = early_tag_i;
      wr_req_o.eg    = early_eg_i;
      wr_req_o.full  = early_full_i;
    end
  end

  assign pop  = from_queue && wr_req_o.valid && wr_req_gnt_i;
  assign push = offer_valid_i && !kill_i[offer_tag_i];
  // A push finds at most one survivor, so it goes behind the old head or takes its place
  assign tail = head_q ^ kept[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      head_q  <= 1'b0;
      count_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        slot_q[s].due <= 1'b0;
      end
      if (push) begin
        slot_q[tail] <= '{tag: offer_tag_i, eg: offer_eg_i, full: offer_full_i, due: 1'b1};
      end
      head_q  <= head_q ^ pop;
      count_q <= kept - 2'(pop) + 2'(push);
    end
  end

  // Data of an offer arrives a cycle after it, and a granted head keeps its data for the cycle
  // of its announce, since a new offer fills a slot's data only a cycle after taking it
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (slot_q[s].due) begin
        slot_data_q[s] <= offer_data_i;
        slot_be_q[s]   <= offer_be_i;
      end
    end
  end

  assign room_o = (count_q != 2'd2);

  always_comb begin
    pend_tags_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if ((count_q == 2'd2) || ((count_q == 2'd1) && (1'(s) == head_q))) begin
        pend_tags_o[slot_q[s].tag] = 1'b1;
      end
    end
  end

  // Announce of a granted write, and its data in the cycle after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ann_q       <= '0;
      ann_slot_q  <= 1'b0;
      wtag_q      <= '0;
      wkill_q     <= 1'b0;
      early_q     <= 1'b0;
      ann_early_q <= 1'b0;
      wsrc_q      <= 1'b0;
    end else begin
      early_q     <= early_now && wr_req_gnt_i;
      ann_early_q <= early_now;
      wsrc_q      <= ann_q.valid && ann_early_q;
      ann_q       <= wr_req_o;
      ann_q.valid <= wr_req_o.valid && wr_req_gnt_i;
      ann_slot_q  <= head_q;
      wtag_q      <= ann_q.tag;
      wkill_q     <= ann_q.valid && kill_i[ann_q.tag];
    end
  end

  always_ff @(posedge clk_i) begin
    if (ann_q.valid) begin
      wdata_q <= slot_data_q[ann_slot_q];
      wbe_q   <= slot_be_q[ann_slot_q];
    end
  end

  // A write whose tag is killed after its grant is still announced, as the grant promised,
  // but writes no byte
  assign wr_ann_o     = ann_q;
  assign wr_data_o    = wsrc_q ? offer_data_i : wdata_q;
  assign wr_be_o      = (wkill_q || kill_i[wtag_q]) ? '0 : wsrc_q ? offer_be_i : wbe_q;
  assign early_gnt_o  = early_q;
  assign early_room_o = !from_queue;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> room_o);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'(Slots));
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> kept <= 2'd1);
  a_early_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(early_valid_i && offer_valid_i));
  a_gnt_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_gnt_i |-> wr_req_o.valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
