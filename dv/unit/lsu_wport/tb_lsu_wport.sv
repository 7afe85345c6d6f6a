// Unit testbench of the LSU write port: offers, early requests, random grants and kills, with
// many kills between a grant and its write
module tb_lsu_wport;

  import bv_pkg::*;

  localparam bv_cfg_t Cfg = BvDefaultCfg;
  localparam int unsigned DataW = dlen(Cfg);
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned Cycles = 200000;

  typedef struct {
    logic [3:0]       tag;
    logic [6:0]       eg;
    logic [DataW-1:0] data;
    logic [BeW-1:0]   be;
    bit               full;
    bit               early;
    bit               granted;
    bit               fresh;    // accepted in this cycle
  } item_t;

  logic                            clk;
  logic                            rst_n;
  logic           [Cfg.Window-1:0] kill;
  logic                            offer_valid;
  logic           [           3:0] offer_tag;
  logic           [           6:0] offer_eg;
  logic                            offer_full;
  logic           [     DataW-1:0] offer_data;
  logic           [       BeW-1:0] offer_be;
  logic                            room;
  logic           [Cfg.Window-1:0] pend_tags;
  logic                            early_valid;
  logic           [           3:0] early_tag;
  logic           [           6:0] early_eg;
  logic                            early_full;
  logic                            early_gnt;
  logic                            early_room;
  bv_vrf_wr_ann_t                  wr_req;
  logic                            wr_req_gnt;
  bv_vrf_wr_ann_t                  wr_ann;
  logic           [     DataW-1:0] wr_data;
  logic           [       BeW-1:0] wr_be;

  int unsigned                     passed;
  int unsigned                     failed;
  int unsigned                     cycle;

  bv_lsu_wport #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .kill_i       (kill),
      .offer_valid_i(offer_valid),
      .offer_tag_i  (offer_tag),
      .offer_eg_i   (offer_eg),
      .offer_full_i (offer_full),
      .offer_data_i (offer_data),
      .offer_be_i   (offer_be),
      .room_o       (room),
      .pend_tags_o  (pend_tags),
      .early_valid_i(early_valid),
      .early_tag_i  (early_tag),
      .early_eg_i   (early_eg),
      .early_full_i (early_full),
      .early_gnt_o  (early_gnt),
      .early_room_o (early_room),
      .wr_req_o     (wr_req),
      .wr_req_gnt_i (wr_req_gnt),
      .wr_ann_o     (wr_ann),
      .wr_data_o    (wr_data),
      .wr_be_o      (wr_be)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("%0d: ERROR: %s", cycle, what);
    end
  endfunction

  // Writer: instructions of one to eight EGs with tags in program order. Accepted EGs wait in
  // port order until announced, and data follows its emission by a cycle.
  item_t                   expect_q           [$];
  logic        [      3:0] cur_tag;
  int                      cur_left;
  logic        [      6:0] cur_eg;
  bit                      early_pend;
  item_t                   early_item;
  logic        [DataW-1:0] data_next;
  logic        [  BeW-1:0] be_next;
  bit                      data_due;
  int unsigned             killed_after_grant;
  int unsigned             early_grants;
  int unsigned             writes;

  function automatic item_t new_item();
    item_t it;
    it.tag     = cur_tag;
    it.eg      = cur_eg;
    it.data    = {8{$urandom()}};
    it.be      = BeW'({$urandom(), $urandom()});
    it.full    = $urandom_range(1) == 1;
    it.early   = 1'b0;
    it.granted = 1'b0;
    it.fresh   = 1'b1;
    return it;
  endfunction

  function automatic void next_insn();
    cur_tag++;
    cur_left = 1 + $urandom_range(7);
    cur_eg   = 7'($urandom_range(56));
  endfunction

  initial begin
    rst_n = 1'b0;
    kill = '0;
    offer_valid = 1'b0;
    early_valid = 1'b0;
    wr_req_gnt = 1'b0;
    cur_tag = '0;
    cur_left = 3;
    cur_eg = 7'd8;
    early_pend = 1'b0;
    data_due = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      bit killing;
      int granted_at;
      @(negedge clk);

      // Data of last cycle's emission, else noise
      offer_data = data_due ? data_next : {8{$urandom()}};
      offer_be   = data_due ? be_next : BeW'({$urandom(), $urandom()});
      data_due   = 1'b0;

      // Kills take a tag in flight and everything younger, and half of them hit a write that
      // was granted in the cycle before
      granted_at = -1;
      foreach (expect_q[i]) if (expect_q[i].granted && granted_at < 0) granted_at = i;
      killing = ($urandom_range(99) < 4) && (expect_q.size() != 0);
      kill = '0;
      if (killing) begin
        logic [3:0] from;
        from = (granted_at >= 0 && $urandom_range(1) == 1) ? expect_q[granted_at].tag :
            expect_q[$urandom_range(expect_q.size()-1)].tag;
        for (logic [3:0] t = from;; t++) begin
          kill[t] = 1'b1;
          if (t == cur_tag) break;
        end
      end

      // The EG granted early is emitted now, without an offer, unless it was killed
      if (early_pend && !kill[early_item.tag]) begin
        foreach (expect_q[i]) begin
          if (expect_q[i].early && expect_q[i].tag == early_item.tag &&
              expect_q[i].eg == early_item.eg) begin
            data_next = expect_q[i].data;
            be_next   = expect_q[i].be;
          end
        end
        data_due = 1'b1;
      end

      // Offer, else an early request, of the current instruction
      offer_valid = 1'b0;
      early_valid = 1'b0;
      if (!killing && !early_pend && room && $urandom_range(99) < 70) begin
        item_t it;
        it = new_item();
        offer_valid = 1'b1;
        offer_tag = it.tag;
        offer_eg = it.eg;
        offer_full = it.full;
        data_next = it.data;
        be_next = it.be;
        data_due = 1'b1;
        expect_q.push_back(it);
        cur_eg++;
        cur_left--;
      end else if (!killing && $urandom_range(99) < 60) begin
        early_item = new_item();
        early_item.early = 1'b1;
        early_valid = 1'b1;
        early_tag = early_item.tag;
        early_eg = early_item.eg;
        early_full = early_item.full;
      end
      early_pend = 1'b0;
      #1;
      wr_req_gnt = wr_req.valid && ($urandom_range(99) < 60);
      check(early_room == (dut.count_q == '0), "early room while the queue is empty");
      if (early_valid && wr_req_gnt && !offer_valid && (dut.count_q == '0)) begin
        early_pend = 1'b1;
        expect_q.push_back(early_item);
        cur_eg++;
        cur_left--;
      end

      // Accepted EGs of killed tags that were not granted are dropped, and the writer restarts
      // behind the kill with a fresh tag
      if (killing) begin
        for (int i = expect_q.size() - 1; i >= 0; i--) begin
          if (kill[expect_q[i].tag] && !expect_q[i].granted) expect_q.delete(i);
        end
        next_insn();
      end else if (cur_left <= 0) begin
        next_insn();
      end
    end
    $display("writes %0d, early grants %0d, grants killed before their write %0d", writes,
             early_grants, killed_after_grant);
    check(early_grants > 1000 && killed_after_grant > 100, "early grants and late kills occur");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Port checks: a request names the oldest accepted EG that has no grant, every grant is
  // announced in the next cycle, and the write in the cycle after carries its data or, if its
  // tag was killed in the announce or write cycle, no byte enable
  bv_vrf_wr_ann_t granted_q;
  item_t          wr_item;
  bit             wr_due;
  bit             wr_killed;
  bit             early_gnt_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_q   <= '0;
      wr_due      <= 1'b0;
      early_gnt_q <= 1'b0;
    end else begin
      check(wr_ann.valid == granted_q.valid && (!wr_ann.valid || wr_ann == granted_q),
            "announce follows its grant");
      check(early_gnt == early_gnt_q, "early grant comes back a cycle after the request");
      early_gnt_q <= early_pend;
      begin
        logic [Cfg.Window-1:0] queued;
        queued = '0;
        foreach (expect_q[i]) begin
          if (!expect_q[i].granted && !expect_q[i].fresh) queued[expect_q[i].tag] = 1'b1;
        end
        check((pend_tags & ~kill) == queued, $sformatf(
              "queued tags %h, expected %h", pend_tags, queued));
      end
      if (wr_due) begin
        if (wr_killed || kill[wr_item.tag]) begin
          check(wr_be == '0, $sformatf(
                "killed write of tag %0d eg %0d has no byte enable", wr_item.tag, wr_item.eg));
          killed_after_grant++;
        end else begin
          check(wr_data == wr_item.data && wr_be == wr_item.be, $sformatf(
                "data of the write of tag %0d eg %0d", wr_item.tag, wr_item.eg));
          writes++;
        end
      end
      wr_due <= 1'b0;
      if (wr_ann.valid) begin
        check(
            expect_q.size() != 0 && expect_q[0].granted && expect_q[0].tag == wr_ann.tag &&
              expect_q[0].eg == wr_ann.eg,
            $sformatf("announce of tag %0d eg %0d in order", wr_ann.tag, wr_ann.eg));
        if (expect_q.size() != 0) begin
          if (expect_q[0].early) early_grants++;
          wr_item <= expect_q[0];
          void'(expect_q.pop_front());
        end
        wr_due    <= 1'b1;
        wr_killed <= kill[wr_ann.tag];
      end
      if (wr_req.valid) begin
        check(!kill[wr_req.tag], "no request for a killed tag");
        if (wr_req_gnt) begin
          int first;
          first = -1;
          foreach (expect_q[i]) if (!expect_q[i].granted && first < 0) first = i;
          check(
              first >= 0 && expect_q[first].tag == wr_req.tag && expect_q[first].eg == wr_req.eg
                && expect_q[first].full == wr_req.full,
              $sformatf(
              "grant of tag %0d eg %0d in order with its whole-EG flag", wr_req.tag, wr_req.eg));
          if (first >= 0) expect_q[first].granted = 1'b1;
        end
      end
      foreach (expect_q[i]) expect_q[i].fresh = 1'b0;
      granted_q <= wr_req;
      granted_q.valid <= wr_req.valid && wr_req_gnt;
    end
  end

endmodule
