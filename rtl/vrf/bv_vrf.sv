// Register file control: read queues and arbitration, the read crossbar, write slots and the v0
// shadow. The banks sit in bv_lane, and we make one decision per bank for all lanes. Units of
// RegRead take the registered protocol: a request that the scoreboard promised a whole write of
// its EG is served from that write in its own cycle, and every other request waits in its
// requester's queue for the bank arbiter, whose grant leaves a register with the data beside it.
// Other units keep the combinational grant and the forward of announced fixed writes.
module bv_vrf
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t                    Cfg        = BvDefaultCfg,
    parameter  type                        rd_req_t   = bv_vrf_rd_req_t,
    parameter  type                        wr_ann_t   = bv_vrf_wr_ann_t,
    // Units on the registered read protocol, one bit per bv_unit_e
    parameter  logic        [NumUnits-1:0] RegRead    = '0,
    // Fixed pipeline latency of each unit, 0 for units without reservations
    parameter  int unsigned                AluLatency = 1,
    parameter  int unsigned                MduLatency = 3,
    parameter  int unsigned                FpuLatency = 5,
    localparam int unsigned                Dlen       = dlen(Cfg),
    localparam int unsigned                Lanes      = Cfg.Lanes,
    localparam int unsigned                Words      = num_egs(Cfg) / NumBanks,
    localparam int unsigned                AddrW      = $clog2(Words),
    localparam int unsigned                TagW       = tag_w(Cfg)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic    [      TagW-1:0]                            head_tag_i,
    input  logic    [Cfg.Window-1:0]                            kill_i,
    // Reads
    input  rd_req_t [  NumUnits-1:0][NumOperands-1:0]           rd_req_i,
    output logic    [  NumUnits-1:0][NumOperands-1:0]           rd_gnt_o,
    output logic    [  NumUnits-1:0][NumOperands-1:0]           rd_room_o,
    output logic    [  NumUnits-1:0][NumOperands-1:0]           rd_gnt_q_o,
    output logic    [  NumUnits-1:0][NumOperands-1:0][Dlen-1:0] rd_data_o,
    output logic    [  NumUnits-1:0][NumOperands-1:0]           rd_wt_vld_o,
    output logic    [  NumUnits-1:0][NumOperands-1:0][Dlen-1:0] rd_wt_data_o,
    // Writes
    input  wr_ann_t [  NumUnits-1:0]                            wr_req_i,
    output logic    [  NumUnits-1:0]                            wr_req_gnt_o,
    input  wr_ann_t [  NumUnits-1:0]                            wr_ann_i,
    output logic    [  NumUnits-1:0]                            wr_gnt_o,
    output wr_ann_t [  NumUnits-1:0]                            wr_early_o,
    input  wr_ann_t [  NumUnits-1:0]                            wr_fix_i,
    input  logic    [  NumUnits-1:0]                            wr_fix_full_i,
    input  logic    [  NumUnits-1:0][       Dlen-1:0]           wr_data_i,
    input  logic    [  NumUnits-1:0][     Dlen/8-1:0]           wr_be_i,
    // Write-slot reservation of the fixed-latency pipelines
    input  logic    [  NumUnits-1:0]                            resv_valid_i,
    input  logic    [  NumUnits-1:0][     SeqEgW-1:0]           resv_eg_i,
    output logic    [  NumUnits-1:0]                            resv_gnt_o,
    output logic    [  Cfg.Vlen-1:0]                            v0_o,
    // Bank ports, address shared by all lanes
    output logic    [  NumBanks-1:0]                            bank_rd_en_o,
    output logic    [  NumBanks-1:0][      AddrW-1:0]           bank_rd_addr_o,
    input  logic    [     Lanes-1:0][   NumBanks-1:0][    63:0] bank_rd_data_i,
    output logic    [  NumBanks-1:0]                            bank_wr_en_o,
    output logic    [  NumBanks-1:0][      AddrW-1:0]           bank_wr_addr_o,
    output logic    [     Lanes-1:0][   NumBanks-1:0][     7:0] bank_wr_be_o,
    output logic    [     Lanes-1:0][   NumBanks-1:0][    63:0] bank_wr_data_o
);

  localparam int unsigned NumReq = NumUnits * NumOperands;
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned UnitW = $clog2(NumUnits);
  localparam int unsigned EgW = eg_w(Cfg);
  localparam int unsigned QueueCntW = 2;

  typedef logic [1:0] bank_t;
  typedef logic [SeqEgW-1:0] eg_t;

  // The EG fields carry the default-configuration width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(eg_t eg);
    logic [5:0] p;
    p = 6'(eg[EgW-1:0]);
    return p[1:0] ^ p[3:2] ^ p[5:4];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned latency_of(int unsigned u);
    case (u)
      int'(UnitAlu): return AluLatency;
      int'(UnitMdu): return MduLatency;
      int'(UnitFpu): return FpuLatency;
      default: return 0;
    endcase
  endfunction

  localparam logic [NumUnits-1:0] FixUnits = (NumUnits'(AluLatency != 0) << UnitAlu) |
      (NumUnits'(MduLatency != 0) << UnitMdu) | (NumUnits'(FpuLatency != 0) << UnitFpu);

  // Requests, one per unit and operand slot
  rd_req_t [NumReq-1:0]                req_flat;
  rd_req_t [NumReq-1:0]                cand;
  bank_t   [NumReq-1:0]                cand_bank;
  logic    [NumReq-1:0]                cand_gnt;
  logic    [NumReq-1:0]                sel_valid;
  logic    [NumReq-1:0]                room;
  logic    [NumReq-1:0]                gnt_q;
  // Checked by the assertions of registered requesters only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NumReq-1:0][QueueCntW-1:0] queue_count;
  logic    [NumReq-1:0]                wt_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [NumReq-1:0][     Dlen-1:0] wt_data;
  logic    [NumReq-1:0][     Dlen-1:0] rd_data;

  for (genvar r = 0; r < NumReq; r++) begin : g_req
    assign req_flat[r] = rd_req_i[r/NumOperands][r%NumOperands];
  end

  // Old protocol: a read of an EG whose full write a fixed pipeline announces in this cycle takes
  // that unit's write data in the next cycle and leaves the bank port to other reads. A partial
  // write still needs the old bytes, so its readers go through the bank. Only the units with a
  // latency announce fixed writes, so only they are compared.
  logic [NumReq-1:0]            fwd_hit;
  logic [NumReq-1:0][UnitW-1:0] fwd_unit;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      fwd_hit[r]  = 1'b0;
      fwd_unit[r] = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (!RegRead[r/NumOperands] && FixUnits[u] && wr_fix_i[u].valid && wr_fix_full_i[u] &&
            (wr_fix_i[u].eg == req_flat[r].eg)) begin
          fwd_hit[r]  = 1'b1;
          fwd_unit[r] = UnitW'(u);
        end
      end
    end
  end

  // Arbiter candidates: the queue head of a registered requester, or the request itself
  for (genvar r = 0; r < NumReq; r++) begin : g_cand
    if (RegRead[r/NumOperands]) begin : g_queue
      bv_vrf_rdq #(
          .Cfg     (Cfg),
          .rd_req_t(rd_req_t)
      ) u_rdq (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .kill_i (kill_i),
          .req_i  (req_flat[r]),
          .cand_o (cand[r]),
          .gnt_i  (cand_gnt[r]),
          .room_o (room[r]),
          .count_o(queue_count[r])
      );

      assign cand_bank[r] = bank_of(cand[r].eg);
      assign sel_valid[r] = cand[r].valid;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gnt_q[r] <= 1'b0;
        end else begin
          gnt_q[r] <= cand_gnt[r];
        end
      end
    end else begin : g_direct
      always_comb begin
        cand[r] = req_flat[r];
        cand[r].valid = req_flat[r].valid && !fwd_hit[r];
      end
      assign cand_bank[r]   = bank_of(req_flat[r].eg);
      assign sel_valid[r]   = req_flat[r].valid;
      assign room[r]        = 1'b0;
      assign queue_count[r] = '0;
      assign gnt_q[r]       = 1'b0;
    end
  end

  bv_vrf_rdarb #(
      .Cfg     (Cfg),
      .rd_req_t(rd_req_t),
      .NumReq  (NumReq)
  ) u_rdarb (
      .req_i         (cand),
      .bank_i        (cand_bank),
      .head_tag_i    (head_tag_i),
      .gnt_o         (cand_gnt),
      .bank_rd_en_o  (bank_rd_en_o),
      .bank_rd_addr_o(bank_rd_addr_o)
  );

  // Write slots and write buffers, one per bank
  logic [NumBanks-1:0][NumUnits-1:0] fix_hit;
  logic [NumBanks-1:0][NumUnits-1:0] req_hit;
  logic [NumBanks-1:0][NumUnits-1:0] resv_hit;
  logic [NumBanks-1:0][NumUnits-1:0] bank_resv_gnt;
  logic [NumBanks-1:0]               req_take;
  logic [NumBanks-1:0][NumUnits-1:0] req_win;
  logic [NumBanks-1:0]               pre_valid;
  logic [NumBanks-1:0][NumUnits-1:0] pre_unit;
  logic [NumBanks-1:0]               first_valid;
  logic [NumBanks-1:0][  SeqEgW-1:0] first_eg;
  logic [NumBanks-1:0][    TagW-1:0] first_tag;
  logic [NumBanks-1:0]               first_full;
  logic [NumBanks-1:0][    Dlen-1:0] first_data;
  logic [NumBanks-1:0][  Dlen/8-1:0] first_be;
  logic [NumBanks-1:0]               second_valid;
  logic [NumBanks-1:0][  SeqEgW-1:0] second_eg;
  logic [NumBanks-1:0]               second_full;
  logic [NumBanks-1:0][    Dlen-1:0] second_data;
  logic [NumBanks-1:0][  Dlen/8-1:0] second_be;
  logic [NumBanks-1:0]               buf_valid;
  logic [NumBanks-1:0][  SeqEgW-1:0] buf_eg;
  logic [NumBanks-1:0][    TagW-1:0] buf_tag;
  logic [NumBanks-1:0][    Dlen-1:0] buf_data;
  logic [NumBanks-1:0][  Dlen/8-1:0] buf_be;
  logic [NumBanks-1:0][    Dlen-1:0] port_data;
  logic [NumBanks-1:0][  Dlen/8-1:0] port_be;

  for (genvar b = 0; b < NumBanks; b++) begin : g_wr_bank
    for (genvar u = 0; u < NumUnits; u++) begin : g_hit
      assign fix_hit[b][u]  = wr_fix_i[u].valid && (bank_of(wr_fix_i[u].eg) == bank_t'(b));
      assign req_hit[b][u]  = wr_req_i[u].valid && (bank_of(wr_req_i[u].eg) == bank_t'(b));
      assign resv_hit[b][u] = resv_valid_i[u] && (bank_of(resv_eg_i[u]) == bank_t'(b));
    end

    bv_vrf_wslot #(
        .Cfg       (Cfg),
        .wr_ann_t  (wr_ann_t),
        .AluLatency(AluLatency),
        .MduLatency(MduLatency),
        .FpuLatency(FpuLatency)
    ) u_wslot (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .head_tag_i    (head_tag_i),
        .fix_i         (wr_fix_i),
        .fix_hit_i     (fix_hit[b]),
        .fix_full_i    (wr_fix_full_i),
        .req_i         (wr_req_i),
        .req_hit_i     (req_hit[b]),
        .ann_i         (wr_ann_i),
        .req_take_o    (req_take[b]),
        .req_win_o     (req_win[b]),
        .pre_valid_o   (pre_valid[b]),
        .pre_unit_o    (pre_unit[b]),
        .resv_hit_i    (resv_hit[b]),
        .resv_gnt_o    (bank_resv_gnt[b]),
        .wr_data_i     (wr_data_i),
        .wr_be_i       (wr_be_i),
        .first_valid_o (first_valid[b]),
        .first_eg_o    (first_eg[b]),
        .first_tag_o   (first_tag[b]),
        .first_full_o  (first_full[b]),
        .first_data_o  (first_data[b]),
        .first_be_o    (first_be[b]),
        .second_valid_o(second_valid[b]),
        .second_eg_o   (second_eg[b]),
        .second_full_o (second_full[b]),
        .second_data_o (second_data[b]),
        .second_be_o   (second_be[b]),
        .buf_valid_o   (buf_valid[b]),
        .buf_eg_o      (buf_eg[b]),
        .buf_tag_o     (buf_tag[b]),
        .buf_data_o    (buf_data[b]),
        .buf_be_o      (buf_be[b]),
        .bank_wr_en_o  (bank_wr_en_o[b]),
        .bank_wr_addr_o(bank_wr_addr_o[b]),
        .bank_wr_data_o(port_data[b]),
        .bank_wr_be_o  (port_be[b])
    );

    for (genvar j = 0; j < Lanes; j++) begin : g_lane
      assign bank_wr_data_o[j][b] = port_data[b][j*64+:64];
      assign bank_wr_be_o[j][b]   = port_be[b][j*8+:8];
    end
  end

  // Read data: bank reads with the writes merged, forwards and write-through serves
  bv_vrf_rdxbar #(
      .Cfg     (Cfg),
      .rd_req_t(rd_req_t),
      .NumReq  (NumReq)
  ) u_rdxbar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bank_rd_en_i  (bank_rd_en_o),
      .bank_rd_addr_i(bank_rd_addr_o),
      .bank_rd_data_i(bank_rd_data_i),
      .first_valid_i (first_valid),
      .first_eg_i    (first_eg),
      .first_full_i  (first_full),
      .first_data_i  (first_data),
      .first_be_i    (first_be),
      .second_valid_i(second_valid),
      .second_eg_i   (second_eg),
      .second_full_i (second_full),
      .second_data_i (second_data),
      .second_be_i   (second_be),
      .buf_valid_i   (buf_valid),
      .buf_eg_i      (buf_eg),
      .buf_data_i    (buf_data),
      .buf_be_i      (buf_be),
      .sel_valid_i   (sel_valid),
      .sel_bank_i    (cand_bank),
      .fwd_i         (fwd_hit),
      .fwd_unit_i    (fwd_unit),
      .wr_data_i     (wr_data_i),
      .wt_req_i      (req_flat),
      .wt_hit_o      (wt_hit),
      .wt_data_o     (wt_data),
      .rd_data_o     (rd_data)
  );

  for (genvar r = 0; r < NumReq; r++) begin : g_rd_out
    localparam int unsigned U = r / NumOperands;
    localparam int unsigned S = r % NumOperands;

    assign rd_gnt_o[U][S] = !RegRead[U] && req_flat[r].valid && (fwd_hit[r] || cand_gnt[r]);
    assign rd_room_o[U][S]    = room[r];
    assign rd_gnt_q_o[U][S]   = gnt_q[r];
    assign rd_data_o[U][S]    = rd_data[r];
    assign rd_wt_vld_o[U][S]  = RegRead[U] && req_flat[r].valid && req_flat[r].wt;
    assign rd_wt_data_o[U][S] = wt_data[r];
  end

  // Write grants. A request is granted for the announce of the next cycle, which is then granted
  // already and shown to the scoreboard from a register.
  logic  [NumUnits-1:0] early_q;
  bank_t [NumUnits-1:0] ann_bank;
  bank_t [NumUnits-1:0] slot_bank;

  for (genvar u = 0; u < NumUnits; u++) begin : g_wr_gnt
    assign ann_bank[u] = bank_of(wr_ann_i[u].eg);
    assign slot_bank[u] = bank_of(wr_req_i[u].eg);
    assign wr_req_gnt_o[u] = wr_req_i[u].valid && req_take[slot_bank[u]] &&
        req_win[slot_bank[u]][u];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        early_q[u]    <= 1'b0;
        wr_early_o[u] <= '0;
      end else begin
        early_q[u]          <= wr_req_gnt_o[u];
        wr_early_o[u]       <= wr_req_i[u];
        wr_early_o[u].valid <= wr_req_gnt_o[u];
      end
    end

    assign wr_gnt_o[u] = wr_ann_i[u].valid && !wr_fix_i[u].valid && early_q[u];

    always_comb begin
      resv_gnt_o[u] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (resv_hit[b][u] && bank_resv_gnt[b][u]) begin
          resv_gnt_o[u] = 1'b1;
        end
      end
    end
  end

  // v0 shadow. Both writes of a bank are taken in their write cycle, so a parked write of v0 is
  // seen when it parks. The write cycle is not forwarded, to keep the write-data assembly of the
  // units off the mask paths of every reader, and the scoreboard holds masked reads back to match.
  logic [Cfg.Vlen-1:0] v0_q;
  logic [Cfg.Vlen-1:0] v0_d;

  always_comb begin
    v0_d = v0_q;
    for (int b = 0; b < NumBanks; b++) begin
      for (int e = 0; e < V0Egs; e++) begin
        if (first_valid[b] && (32'(first_eg[b]) == e)) begin
          for (int k = 0; k < Dlen / 8; k++) begin
            if (first_be[b][k]) begin
              v0_d[e*Dlen+k*8+:8] = first_data[b][k*8+:8];
            end
          end
        end
        if (second_valid[b] && (32'(second_eg[b]) == e)) begin
          for (int k = 0; k < Dlen / 8; k++) begin
            if (second_be[b][k]) begin
              v0_d[e*Dlen+k*8+:8] = second_data[b][k*8+:8];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v0_q <= '0;
    end else begin
      v0_q <= v0_d;
    end
  end

  assign v0_o = v0_q;

`ifndef SYNTHESIS
  for (genvar u = 0; u < NumUnits; u++) begin : g_sva_unit
    if (latency_of(u) == 0) begin : g_no_fix
      a_no_fix :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_fix_i[u].valid);
    end
    // Every variable announce was requested a cycle ahead, and names the granted slot
    a_ann_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_ann_i[u].valid |-> wr_early_o[u].valid);
    a_early_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_early_o[u].valid && wr_ann_i[u].valid |-> (wr_ann_i[u] == wr_early_o[u]) &&
        pre_valid[ann_bank[u]] && pre_unit[ann_bank[u]][u]);
    a_early_not_fix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(early_q[u] && wr_fix_i[u].valid));
    a_req_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wr_req_i[u].valid));
    a_ann_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        wr_ann_i[u].valid
    ) && !$isunknown(
        wr_fix_i[u].valid
    ));
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_sva_req
    a_eg_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_flat[r].valid |-> 32'(req_flat[r].eg) < num_egs(
        Cfg
    ));
    if (RegRead[r/NumOperands]) begin : g_reg
      // A write-through request meets a whole write of its EG in its bank
      a_wt_whole :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_flat[r].valid && req_flat[r].wt |-> wt_hit[r]);
      // Data order of one requester: a bank grant serves the oldest waiting request, and no
      // grant leaves beside a write-through serve, whose data lands a cycle sooner
      a_gnt_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_gnt[r] && (queue_count[r] != '0) |-> (cand[r] == g_cand[r].g_queue.u_rdq.entry_q[0]));
      a_wt_alone :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_flat[r].valid && req_flat[r].wt |-> !cand_gnt[r]);
    end else begin : g_old
      a_no_wt :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_flat[r].valid |-> !req_flat[r].wt);
      // A forwarded read gets a write of every byte of its EG
      a_fwd_full :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
          req_flat[r].valid && fwd_hit[r]
      ) |-> (wr_be_i[$past(
          fwd_unit[r]
      )] == '1));
    end
  end

  // The writes of one bank word land in tag order. We keep the tag of the last write that landed
  // in each word and forget it once the head passes that tag or the tag is killed. A write lands
  // at most two cycles after its announce, while its tag was live, and the head may pass the tag
  // meanwhile, so a write whose tag the head passed since then is neither checked nor kept.
  logic [NumBanks-1:0][Words-1:0]           land_valid_q;
  logic [NumBanks-1:0][Words-1:0][TagW-1:0] land_tag_q;
  logic [    TagW-1:0]                      head_q;
  logic [    TagW-1:0]                      head_q2;
  logic [NumBanks-1:0]                      land;
  logic [NumBanks-1:0]                      land_live;
  logic [NumBanks-1:0][ TagW-1:0]           land_tag;
  logic [NumBanks-1:0]                      land_prior;
  logic [NumBanks-1:0][ TagW-1:0]           prior_tag;

  for (genvar b = 0; b < NumBanks; b++) begin : g_land
    assign land[b] = bank_wr_en_o[b] && (port_be[b] != '0);
    assign land_tag[b] = buf_valid[b] ? buf_tag[b] : first_tag[b];
    assign land_live[b] = (TagW'(land_tag[b] - head_tag_i) <= TagW'(land_tag[b] - head_q2));
    assign prior_tag[b] = land_tag_q[b][bank_wr_addr_o[b]];
    assign land_prior[b] = land_valid_q[b][bank_wr_addr_o[b]] && !kill_i[prior_tag[b]] &&
        (TagW'(prior_tag[b] - head_tag_i) <= TagW'(prior_tag[b] - head_q));

    a_land_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      land[b] && land_live[b] && land_prior[b] |->
        (TagW'(land_tag[b] - head_tag_i) >= TagW'(prior_tag[b] - head_tag_i)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= '0;
      land_tag_q   <= '0;
      head_q       <= '0;
      head_q2      <= '0;
    end else begin
      head_q  <= head_tag_i;
      head_q2 <= head_q;
      for (int b = 0; b < NumBanks; b++) begin
        for (int w = 0; w < Words; w++) begin
          if (kill_i[land_tag_q[b][w]] ||
              (TagW'(land_tag_q[b][w] - head_tag_i) > TagW'(land_tag_q[b][w] - head_q))) begin
            land_valid_q[b][w] <= 1'b0;
          end
        end
        if (land[b]) begin
          land_valid_q[b][bank_wr_addr_o[b]] <= land_live[b];
          land_tag_q[b][bank_wr_addr_o[b]]   <= land_tag[b];
        end
      end
    end
  end

  // Chained reads, each served to a younger tag from its producer's write: an old-protocol grant
  // in the announce cycle, or a write-through serve in the write cycle
  logic    [NumUnits-1:0] chained_read;
  wr_ann_t [NumUnits-1:0] write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      for (int u = 0; u < NumUnits; u++) begin
        write_q[u] <= wr_fix_i[u].valid ? wr_fix_i[u] : wr_ann_i[u];
        write_q[u].valid <= wr_fix_i[u].valid || (wr_ann_i[u].valid && wr_gnt_o[u]);
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      chained_read[u] = 1'b0;
      for (int r = 0; r < NumReq; r++) begin
        if (rd_gnt_o[r/NumOperands][r%NumOperands] && ((wr_fix_i[u].valid &&
            (wr_fix_i[u].eg == req_flat[r].eg) && (wr_fix_i[u].tag != req_flat[r].tag)) ||
            (wr_ann_i[u].valid && wr_gnt_o[u] && (wr_ann_i[u].eg == req_flat[r].eg) &&
             (wr_ann_i[u].tag != req_flat[r].tag)))) begin
          chained_read[u] = 1'b1;
        end
        if (rd_wt_vld_o[r/NumOperands][r%NumOperands] && write_q[u].valid &&
            (write_q[u].eg == req_flat[r].eg) && (write_q[u].tag != req_flat[r].tag)) begin
          chained_read[u] = 1'b1;
        end
      end
    end
  end

  c_chained_read_alu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chained_read[UnitAlu]);
  c_chained_read_mdu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chained_read[UnitMdu]);
  c_chained_read_fpu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chained_read[UnitFpu]);
  c_chained_read_mask :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chained_read[UnitMask]);
  c_chained_read_perm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chained_read[UnitPerm]);
  c_chained_read_lsu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chained_read[UnitLsu]);
`endif

endmodule
