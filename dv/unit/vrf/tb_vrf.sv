// Unit testbench of the register-file control with its banks: random reads of five units on the
// registered protocol and one on the old one, random fixed and variable writes, write-through
// serves and kills, against a reference model of the registers and of the read queues
module tb_vrf;

  import bv_pkg::*;

  localparam bv_cfg_t Cfg = BvDefaultCfg;
  localparam int unsigned Dlen = dlen(Cfg);
  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned NumEgs = num_egs(Cfg);
  localparam int unsigned Words = NumEgs / NumBanks;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned NumReq = NumUnits * NumOperands;
  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Drain = 40;
  // The permute unit stays on the combinational grant, so both kinds meet in the arbiter
  localparam logic [NumUnits-1:0] RegRead = 6'b101111;
  localparam int unsigned Horizon = 8;

  typedef logic [Dlen-1:0] data_t;
  typedef logic [Dlen/8-1:0] be_t;

  // A read request as the model keeps it
  typedef struct {
    logic [3:0] tag;
    logic [6:0] eg;
    int         stream;  // index of its stream, -1 for none
  } rd_item_t;

  // A write in flight, from its grant to its write cycle
  typedef struct {
    bit         valid;
    int         unit;
    logic [3:0] tag;
    logic [6:0] eg;
    bit         full;
    data_t      data;
    be_t        be;
  } wr_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Ports
  logic           [            3:0]                           head_tag;
  logic           [     Window-1:0]                           kill;
  bv_vrf_rd_req_t [   NumUnits-1:0][NumOperands-1:0]           rd_req;
  logic           [   NumUnits-1:0][NumOperands-1:0]           rd_gnt;
  logic           [   NumUnits-1:0][NumOperands-1:0]           rd_room;
  logic           [   NumUnits-1:0][NumOperands-1:0]           rd_gnt_q;
  logic           [   NumUnits-1:0][NumOperands-1:0][Dlen-1:0] rd_data;
  logic           [   NumUnits-1:0][NumOperands-1:0]           rd_wt_vld;
  logic           [   NumUnits-1:0][NumOperands-1:0][Dlen-1:0] rd_wt_data;
  bv_vrf_wr_ann_t [   NumUnits-1:0]                            wr_req;
  logic           [   NumUnits-1:0]                            wr_req_gnt;
  bv_vrf_wr_ann_t [   NumUnits-1:0]                            wr_ann;
  logic           [   NumUnits-1:0]                            wr_gnt;
  bv_vrf_wr_ann_t [   NumUnits-1:0]                            wr_early;
  bv_vrf_wr_ann_t [   NumUnits-1:0]                            wr_fix;
  logic           [   NumUnits-1:0]                            wr_fix_full;
  logic           [   NumUnits-1:0][      Dlen-1:0]            wr_data;
  logic           [   NumUnits-1:0][    Dlen/8-1:0]            wr_be;
  logic           [   NumUnits-1:0]                            resv_valid;
  logic           [   NumUnits-1:0][           6:0]            resv_eg;
  logic           [   NumUnits-1:0]                            resv_gnt;
  logic           [   Cfg.Vlen-1:0]                            v0;
  logic           [   NumBanks-1:0]                            bank_rd_en;
  logic           [   NumBanks-1:0][     AddrW-1:0]            bank_rd_addr;
  logic           [      Lanes-1:0][  NumBanks-1:0][     63:0] bank_rd_data;
  logic           [   NumBanks-1:0]                            bank_wr_en;
  logic           [   NumBanks-1:0][     AddrW-1:0]            bank_wr_addr;
  logic           [      Lanes-1:0][  NumBanks-1:0][      7:0] bank_wr_be;
  logic           [      Lanes-1:0][  NumBanks-1:0][     63:0] bank_wr_data;

  bv_vrf #(
      .Cfg    (Cfg),
      .RegRead(RegRead)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .head_tag_i    (head_tag),
      .kill_i        (kill),
      .rd_req_i      (rd_req),
      .rd_gnt_o      (rd_gnt),
      .rd_room_o     (rd_room),
      .rd_gnt_q_o    (rd_gnt_q),
      .rd_data_o     (rd_data),
      .rd_wt_vld_o   (rd_wt_vld),
      .rd_wt_data_o  (rd_wt_data),
      .wr_req_i      (wr_req),
      .wr_req_gnt_o  (wr_req_gnt),
      .wr_ann_i      (wr_ann),
      .wr_gnt_o      (wr_gnt),
      .wr_early_o    (wr_early),
      .wr_fix_i      (wr_fix),
      .wr_fix_full_i (wr_fix_full),
      .wr_data_i     (wr_data),
      .wr_be_i       (wr_be),
      .resv_valid_i  (resv_valid),
      .resv_eg_i     (resv_eg),
      .resv_gnt_o    (resv_gnt),
      .v0_o          (v0),
      .bank_rd_en_o  (bank_rd_en),
      .bank_rd_addr_o(bank_rd_addr),
      .bank_rd_data_i(bank_rd_data),
      .bank_wr_en_o  (bank_wr_en),
      .bank_wr_addr_o(bank_wr_addr),
      .bank_wr_be_o  (bank_wr_be),
      .bank_wr_data_o(bank_wr_data)
  );

  for (genvar j = 0; j < Lanes; j++) begin : g_lane
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      bv_ram_1r1w #(
          .Words(Words),
          .Width(64)
      ) u_bank (
          .clk_i    (clk),
          .rst_ni   (rst_n),
          .rd_en_i  (bank_rd_en[b]),
          .rd_addr_i(bank_rd_addr[b]),
          .rd_data_o(bank_rd_data[j][b]),
          .wr_en_i  (bank_wr_en[b]),
          .wr_addr_i(bank_wr_addr[b]),
          .wr_be_i  (bank_wr_be[j][b]),
          .wr_data_i(bank_wr_data[j][b])
      );
    end
  end

  // Reference registers, and the banks as seen at the write ports
  data_t       ref_eg      [NumEgs];
  data_t       landed      [NumEgs];
  int          last_w      [NumEgs];  // write cycle of the last write given a slot
  int          last_seq    [NumEgs];  // its sequence number (tag order)

  // Tags: sequence numbers head_seq .. head_seq + Window - 1 are live
  int          head_seq;
  int          use_cnt     [Window];

  // Read side model, per requester
  rd_item_t    queue       [NumReq][$];  // waiting requests (registered protocol)
  rd_item_t    cand        [NumReq];  // offered to the arbiter in the cycle just ended
  bit          cand_valid  [NumReq];
  rd_item_t    sent        [NumReq];  // request of the cycle to come
  bit          sent_valid  [NumReq];
  bit          sent_wt     [NumReq];
  rd_item_t    pend_data   [NumReq];  // old-protocol data due in the cycle just ended
  bit          pend_valid  [NumReq];

  // Streams: a run of requests of one tag, sent whenever room allows
  int          str_id      [NumReq];
  int          str_left    [NumReq];
  int          str_total   [NumReq];
  int          str_out     [NumReq];
  int          str_start   [NumReq];
  int          str_lost    [NumReq];
  bit          str_ok      [NumReq];
  int          str_seq     [NumReq];
  int          next_stream;

  // Old-protocol requests, held until granted
  rd_item_t    old_req     [NumReq];
  bit          old_valid   [NumReq];
  bit          old_gnt_prev[NumReq];

  // Writes by write cycle, and the requests waiting for their grant
  wr_item_t    sched       [Horizon][NumUnits];
  wr_item_t    pending     [NumUnits];
  int          pending_w   [NumUnits];
  int          prev_w      [NumUnits];
  int          prev_seq    [NumUnits];

  int          cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned n_wt;
  int unsigned n_lost;
  int unsigned n_streams;
  int unsigned n_killed;
  int unsigned n_buf_merge;
  int unsigned n_bank_reads;
  int unsigned n_old_reads;
  bit          quiet;

  function automatic int bank_of(logic [6:0] eg);
    return int'(eg[1:0] ^ eg[3:2] ^ eg[5:4]);
  endfunction

  function automatic int age(logic [3:0] tag);
    return int'(4'(tag - head_tag));
  endfunction

  function automatic logic [3:0] tag_of(int seq);
    return 4'(seq % Window);
  endfunction

  function automatic int latency_of(int u);
    case (u)
      int'(UnitAlu): return 2;  // reserves a cycle before its announce
      int'(UnitMdu): return 3;
      int'(UnitFpu): return 5;
      default: return 2;  // request, announce, write
    endcase
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic data_t rand_data();
    data_t d;
    for (int i = 0; i < Dlen / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  // EG and sequence number of a new write in cycle w, keeping the writes of an EG in cycle
  // order and tag order, and apart from the other writes chosen in this cycle
  function automatic int pick_write(int w, ref bit taken[NumEgs], output int seq);
    int eg;
    seq = 0;
    for (int tries = 0; tries < 8; tries++) begin
      eg = $urandom_range(NumEgs - 1);
      if (!taken[eg] && (last_w[eg] < w)) begin
        int lo = (last_seq[eg] > head_seq) ? last_seq[eg] : head_seq;
        seq = $urandom_range(head_seq + Window - 1, lo);
        taken[eg] = 1'b1;
        return eg;
      end
    end
    return -1;
  endfunction

  // Arbitration of one cycle: in each bank the granted requests share one EG, that EG belongs to
  // a candidate of the oldest tag, and every candidate of that EG is granted
  task automatic check_arbitration(bit granted[NumReq]);
    for (int b = 0; b < NumBanks; b++) begin
      int best = Window;
      int gnt_eg = -1;
      bit any = 1'b0;
      bit same = 1'b1;
      bit oldest = 1'b0;
      bit shared = 1'b1;
      for (int r = 0; r < NumReq; r++) begin
        if (cand_valid[r] && (bank_of(cand[r].eg) == b)) begin
          any = 1'b1;
          if (age(cand[r].tag) < best) best = age(cand[r].tag);
        end
      end
      for (int r = 0; r < NumReq; r++) begin
        if (granted[r] && (bank_of(cand[r].eg) == b)) begin
          if ((gnt_eg >= 0) && (gnt_eg != int'(cand[r].eg))) same = 1'b0;
          gnt_eg = int'(cand[r].eg);
        end
      end
      for (int r = 0; r < NumReq; r++) begin
        if (cand_valid[r] && (bank_of(cand[r].eg) == b) && (int'(cand[r].eg) == gnt_eg)) begin
          if (age(cand[r].tag) == best) oldest = 1'b1;
          if (!granted[r]) shared = 1'b0;
        end
      end
      check(!any || ((gnt_eg >= 0) && same && oldest && shared),
            $sformatf("bank %0d arbitration: oldest age %0d, granted EG %0d", b, best, gnt_eg));
    end
    for (int r = 0; r < NumReq; r++) begin
      if (granted[r]) check(cand_valid[r], $sformatf("requester %0d granted without a request", r));
      if (cand_valid[r] && !granted[r]) begin
        n_lost++;
        if ((str_id[r] >= 0) && (cand[r].stream == str_id[r])) str_lost[r]++;
      end
    end
  endtask

  // One served read: its data against the reference, and the timing of its stream
  task automatic served(int r, rd_item_t item, data_t data, string how);
    check(data === ref_eg[item.eg], $sformatf("requester %0d %s read of EG %0d: got %h expected %h",
                                              r, how, item.eg, data, ref_eg[item.eg]));
    use_cnt[item.tag]--;
    if ((item.stream >= 0) && (item.stream == str_id[r])) begin
      str_out[r]--;
      if ((str_left[r] == 0) && (str_out[r] == 0)) begin
        // A stream of n requests ends n cycles after it starts, plus one per lost grant
        if (str_ok[r]) begin
          check(cycle - str_start[r] == str_total[r] + str_lost[r],
                $sformatf("requester %0d stream of %0d with %0d lost grants took %0d cycles", r,
                          str_total[r], str_lost[r], cycle - str_start[r]));
          n_streams++;
        end
        str_id[r] = -1;
      end
    end
  endtask

  // A request dropped by a kill
  task automatic dropped(int r, rd_item_t item);
    use_cnt[item.tag]--;
    n_killed++;
    if ((item.stream >= 0) && (item.stream == str_id[r])) begin
      str_out[r]--;
      str_ok[r]  = 1'b0;
      str_left[r] = 0;
      if (str_out[r] == 0) str_id[r] = -1;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      bit granted[NumReq];
      bit taken[NumEgs];
      logic [Window-1:0] killed;
      int w;

      // v0 shadow: every write before this cycle
      for (int e = 0; e < V0Egs; e++) begin
        check(v0[e*Dlen+:Dlen] === ref_eg[e], $sformatf("v0 EG %0d", e));
      end

      // Writes of this cycle
      w = cycle % Horizon;
      for (int u = 0; u < NumUnits; u++) begin
        if (sched[w][u].valid) begin
          for (int k = 0; k < Dlen / 8; k++) begin
            if (sched[w][u].be[k]) ref_eg[sched[w][u].eg][k*8+:8] = sched[w][u].data[k*8+:8];
          end
          use_cnt[sched[w][u].tag]--;
          sched[w][u].valid = 1'b0;
        end
      end

      // Banks as written at their ports, compared once nothing is in flight for the EG. The
      // writes of an EG landing out of tag order leave a stale EG here.
      for (int e = 0; e < NumEgs; e++) begin
        automatic int b = bank_of(7'(e));
        if (bank_wr_en[b] && (int'(bank_wr_addr[b]) == e / 4)) begin
          for (int j = 0; j < Lanes; j++) begin
            for (int k = 0; k < 8; k++) begin
              if (bank_wr_be[j][b][k]) landed[e][j*64+k*8+:8] = bank_wr_data[j][b][k*8+:8];
            end
          end
        end
        if (last_w[e] < cycle) begin
          check(landed[e] === ref_eg[e], $sformatf("EG %0d in its bank after its writes", e));
        end
      end

      // Bank data of the grants of the cycle before, and write-through serves of this cycle
      for (int r = 0; r < NumReq; r++) begin
        automatic int u = r / NumOperands;
        automatic int s = r % NumOperands;
        granted[r] = RegRead[u] ? rd_gnt_q[u][s] : old_gnt_prev[r];
        if (pend_valid[r]) begin
          served(r, pend_data[r], rd_data[u][s], "old-protocol");
          n_old_reads++;
          pend_valid[r] = 1'b0;
        end
        if (RegRead[u]) begin
          check(rd_wt_vld[u][s] == (sent_valid[r] && sent_wt[r]),
                $sformatf("requester %0d write-through valid", r));
          if (sent_valid[r] && sent_wt[r]) begin
            served(r, sent[r], rd_wt_data[u][s], "write-through");
            n_wt++;
          end
        end
      end

      // Arbitration of the cycle before. A granted head leaves its queue, and its bank data
      // comes with the registered grant.
      check_arbitration(granted);
      for (int r = 0; r < NumReq; r++) begin
        if (RegRead[r/NumOperands] && granted[r] && cand_valid[r]) begin
          void'(queue[r].pop_front());
          served(r, cand[r], rd_data[r/NumOperands][r%NumOperands], "bank");
          n_bank_reads++;
        end
      end

      // This cycle: room, kills, the arriving requests and the candidates
      killed = kill;
      for (int r = 0; r < NumReq; r++) begin
        automatic int u = r / NumOperands;
        automatic int s = r % NumOperands;
        if (!RegRead[u]) begin
          // Old protocol: granted now, forwarded or by the bank, with data in the next cycle
          automatic bit fwd = 1'b0;
          for (int v = 0; v < NumUnits; v++) begin
            if (wr_fix[v].valid && wr_fix_full[v] && (wr_fix[v].eg == old_req[r].eg)) fwd = 1'b1;
          end
          cand_valid[r] = old_valid[r] && !fwd;
          cand[r] = old_req[r];
          check(!rd_gnt[u][s] || old_valid[r], $sformatf("old requester %0d grant alone", r));
          check(!(old_valid[r] && fwd) || rd_gnt[u][s], $sformatf("old requester %0d forward", r));
          old_gnt_prev[r] = rd_gnt[u][s] && !fwd;
          if (old_valid[r] && rd_gnt[u][s]) begin
            pend_data[r]  = old_req[r];
            pend_valid[r] = 1'b1;
            old_valid[r]  = 1'b0;
          end
          continue;
        end
        // Room leaves reset low
        check(rd_room[u][s] == ((cycle > 0) && (queue[r].size() <= 1)),
              $sformatf("requester %0d room", r));
        if (sent_valid[r] && !sent_wt[r]) begin
          if (killed[sent[r].tag]) dropped(r, sent[r]);
          else queue[r].push_back(sent[r]);
        end
        cand_valid[r] = (queue[r].size() != 0) && !killed[queue[r][0].tag];
        if (queue[r].size() != 0) cand[r] = queue[r][0];
        for (int i = queue[r].size() - 1; i >= 0; i--) begin
          if (killed[queue[r][i].tag]) begin
            dropped(r, queue[r][i]);
            queue[r].delete(i);
          end
        end
      end

      // Write slots granted in this cycle; a refused one gives its EG back
      for (int u = 0; u < NumUnits; u++) begin
        automatic bit asked = (u <= int'(UnitFpu)) ? resv_valid[u] : wr_req[u].valid;
        automatic bit got = (u <= int'(UnitFpu)) ? resv_gnt[u] : wr_req_gnt[u];
        if (asked && got) begin
          sched[pending_w[u]%Horizon][u] = pending[u];
        end else if (asked) begin
          last_w[pending[u].eg] = prev_w[u];
          last_seq[pending[u].eg] = prev_seq[u];
          use_cnt[pending[u].tag]--;
        end
      end

      // The head moves past tags with nothing outstanding
      if (($urandom_range(99) < 40) && (use_cnt[head_seq%Window] == 0)) head_seq++;

      cycle++;
      for (int e = 0; e < NumEgs; e++) taken[e] = 1'b0;
      drive_next(taken);
    end
  end

  // Inputs of the cycle to come, all from the model's state
  task automatic drive_next(ref bit taken[NumEgs]);
    bv_vrf_rd_req_t [NumUnits-1:0][NumOperands-1:0] req_n;
    bv_vrf_wr_ann_t [NumUnits-1:0]                  wr_req_n;
    bv_vrf_wr_ann_t [NumUnits-1:0]                  wr_ann_n;
    bv_vrf_wr_ann_t [NumUnits-1:0]                  wr_fix_n;
    logic           [NumUnits-1:0]                  wr_fix_full_n;
    logic           [NumUnits-1:0][Dlen-1:0]        wr_data_n;
    logic           [NumUnits-1:0][Dlen/8-1:0]      wr_be_n;
    logic           [NumUnits-1:0]                  resv_valid_n;
    logic           [NumUnits-1:0][6:0]             resv_eg_n;
    logic           [Window-1:0]                    kill_n;
    int wc = cycle % Horizon;
    int seq;
    int eg;

    req_n = '0;
    wr_req_n = '0;
    wr_ann_n = '0;
    wr_fix_n = '0;
    wr_fix_full_n = '0;
    wr_data_n = '0;
    wr_be_n = '0;
    resv_valid_n = '0;
    resv_eg_n = '0;
    kill_n = '0;

    // Data of this cycle's writes, and the announces of the next cycle's
    for (int u = 0; u < NumUnits; u++) begin
      if (sched[wc][u].valid) begin
        wr_data_n[u] = sched[wc][u].data;
        wr_be_n[u]   = sched[wc][u].be;
      end
      if (sched[(cycle+1)%Horizon][u].valid) begin
        wr_item_t item = sched[(cycle+1)%Horizon][u];
        if (u <= int'(UnitFpu)) begin
          wr_fix_n[u] = '{valid: 1'b1, tag: item.tag, eg: item.eg, full: 1'b0};
          wr_fix_full_n[u] = item.full;
        end else begin
          wr_ann_n[u] = '{valid: 1'b1, tag: item.tag, eg: item.eg, full: item.full};
        end
      end
    end

    // New reservations and slot requests, none in the drain
    for (int u = 0; u < NumUnits; u++) begin
      int target = cycle + latency_of(u);
      if (!quiet && ($urandom_range(99) < 45)) begin
        eg = pick_write(target, taken, seq);
        if (eg >= 0) begin
          wr_item_t item;
          item.valid = 1'b1;
          item.unit = u;
          item.tag = tag_of(seq);
          item.eg = 7'(eg);
          item.full = ($urandom_range(99) < 55);
          item.data = rand_data();
          item.be = item.full ? '1 : be_t'($urandom & $urandom);
          if (!item.full && ($urandom_range(99) < 10)) item.be = '1;
          prev_w[u] = last_w[eg];
          prev_seq[u] = last_seq[eg];
          last_w[eg] = target;
          last_seq[eg] = seq;
          use_cnt[item.tag]++;
          pending[u] = item;
          pending_w[u] = target;
          if (u <= int'(UnitFpu)) begin
            resv_valid_n[u] = 1'b1;
            resv_eg_n[u] = item.eg;
          end else begin
            wr_req_n[u] = '{valid: 1'b1, tag: item.tag, eg: item.eg, full: item.full};
          end
        end
      end
    end

    // Kills of single tags, now and then
    if (!quiet && ($urandom_range(999) < 15)) begin
      kill_n[tag_of(head_seq + $urandom_range(Window - 1))] = 1'b1;
    end

    // Read requests
    for (int r = 0; r < NumReq; r++) begin
      int u = r / NumOperands;
      int s = r % NumOperands;
      sent_valid[r] = 1'b0;
      sent_wt[r] = 1'b0;
      if (!RegRead[u]) begin
        if (!old_valid[r] && !quiet && ($urandom_range(99) < 50)) begin
          old_req[r].tag = tag_of(head_seq + $urandom_range(Window - 1));
          old_req[r].eg = 7'($urandom_range(NumEgs - 1));
          old_req[r].stream = -1;
          old_valid[r] = 1'b1;
          use_cnt[old_req[r].tag]++;
        end
        if (old_valid[r]) begin
          req_n[u][s] = '{valid: 1'b1, tag: old_req[r].tag, eg: old_req[r].eg, wt: 1'b0};
        end
        continue;
      end
      if (!rd_room[u][s]) continue;
      // A write-through serve, when nothing of this requester waits
      if ((str_id[r] < 0) && (queue[r].size() == 0) && !quiet && ($urandom_range(99) < 30)) begin
        for (int v = 0; v < NumUnits; v++) begin
          if (sched[wc][v].valid && sched[wc][v].full && !sent_valid[r]) begin
            sent[r] = '{tag: tag_of(head_seq + $urandom_range(Window - 1)), eg: sched[wc][v].eg,
                        stream: -1};
            sent_valid[r] = 1'b1;
            sent_wt[r] = 1'b1;
          end
        end
        if (sent_valid[r]) begin
          use_cnt[sent[r].tag]++;
          req_n[u][s] = '{valid: 1'b1, tag: sent[r].tag, eg: sent[r].eg, wt: 1'b1};
          continue;
        end
      end
      // Streams
      if ((str_id[r] < 0) && (queue[r].size() == 0) && !quiet && ($urandom_range(99) < 20)) begin
        str_id[r] = next_stream++;
        str_total[r] = $urandom_range(12, 3);
        str_left[r] = str_total[r];
        str_out[r] = 0;
        str_lost[r] = 0;
        str_ok[r] = 1'b1;
        str_seq[r] = head_seq + $urandom_range(Window - 1);
        str_start[r] = cycle;
      end
      if ((str_id[r] >= 0) && (str_left[r] > 0)) begin
        sent[r] = '{tag: tag_of(str_seq[r]), eg: 7'($urandom_range(NumEgs - 1)),
                    stream: str_id[r]};
        sent_valid[r] = 1'b1;
        str_left[r]--;
        str_out[r]++;
        use_cnt[sent[r].tag]++;
        req_n[u][s] = '{valid: 1'b1, tag: sent[r].tag, eg: sent[r].eg, wt: 1'b0};
      end
    end

    rd_req <= req_n;
    wr_req <= wr_req_n;
    wr_ann <= wr_ann_n;
    wr_fix <= wr_fix_n;
    wr_fix_full <= wr_fix_full_n;
    wr_data <= wr_data_n;
    wr_be <= wr_be_n;
    resv_valid <= resv_valid_n;
    resv_eg <= resv_eg_n;
    kill <= kill_n;
    head_tag <= tag_of(head_seq);
  endtask

  // The banks start from the reference, loaded behind the ports
  function automatic int eg_at(int b, int word);
    for (int e = 0; e < NumEgs; e++) begin
      if ((bank_of(7'(e)) == b) && (e / 4 == word)) return e;
    end
    return 0;
  endfunction

  for (genvar j = 0; j < Lanes; j++) begin : g_load_lane
    for (genvar b = 0; b < NumBanks; b++) begin : g_load_bank
      initial begin
        #1;
        for (int word = 0; word < Words; word++) begin
          g_lane[j].g_bank[b].u_bank.mem_q[word] = ref_eg[eg_at(b, word)][j*64+:64];
        end
      end
    end
  end

  // Merges of a parked entry into a bank read, counted to show the case is reached
  for (genvar b = 0; b < NumBanks; b++) begin : g_merge_count
    always @(posedge clk) begin
      if (rst_n && u_dut.u_rdxbar.g_merge[b].buf_hit && bank_rd_en[b]) n_buf_merge++;
    end
  end

  initial begin
    cycle = 0;
    next_stream = 0;
    passed = 0;
    failed = 0;
    head_seq = 0;
    quiet = 1'b0;
    kill = '0;
    rd_req = '0;
    wr_req = '0;
    wr_ann = '0;
    wr_fix = '0;
    wr_fix_full = '0;
    wr_data = '0;
    wr_be = '0;
    resv_valid = '0;
    resv_eg = '0;
    head_tag = '0;
    for (int t = 0; t < Window; t++) use_cnt[t] = 0;
    for (int r = 0; r < NumReq; r++) begin
      cand_valid[r] = 1'b0;
      sent_valid[r] = 1'b0;
      sent_wt[r] = 1'b0;
      pend_valid[r] = 1'b0;
      str_id[r] = -1;
      str_left[r] = 0;
      str_out[r] = 0;
      old_valid[r] = 1'b0;
      old_gnt_prev[r] = 1'b0;
    end
    for (int i = 0; i < Horizon; i++) begin
      for (int u = 0; u < NumUnits; u++) sched[i][u].valid = 1'b0;
    end

    // Random registers, and v0 as the reset leaves its shadow
    for (int e = 0; e < NumEgs; e++) begin
      ref_eg[e] = (e < V0Egs) ? '0 : rand_data();
      landed[e] = ref_eg[e];
      last_w[e] = -1;
      last_seq[e] = 0;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    quiet = 1'b1;
    repeat (Drain) @(posedge clk);

    for (int r = 0; r < NumReq; r++) begin
      check((queue[r].size() == 0) && !pend_valid[r] && (str_id[r] < 0),
            $sformatf("requester %0d not drained", r));
    end
    $display("bank reads %0d, old-protocol reads %0d, write-through serves %0d", n_bank_reads,
             n_old_reads, n_wt);
    $display("lost grants %0d, streams timed %0d, killed requests %0d, parked-entry merges %0d",
             n_lost, n_streams, n_killed, n_buf_merge);
    check((n_wt > 100) && (n_lost > 100) && (n_streams > 100) && (n_killed > 10) &&
          (n_buf_merge > 100) && (n_old_reads > 100), "every case reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register-file mismatches");
    $finish;
  end

endmodule
