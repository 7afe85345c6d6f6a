// Register file control: read arbitration, write slots and the v0 shadow.
// The banks themselves sit in bv_lane; this block makes one decision per bank for all lanes.
// Each bank grants one read per cycle to the oldest requesting tag (other requests for the same
// EG ride along) and returns the data a cycle later. A read of an EG whose full write the ALU or
// the multiplier announces in that cycle takes the write data instead and needs no bank port.
// Fixed-latency pipelines reserve their write slot at issue and always win it. A variable writer
// asks for its slot a cycle before its announce and gets either the port or, behind a reserved
// write, the bank's one-entry write buffer, which drains in the next cycle the port is idle.
// The v0 shadow takes every write of v0 in the write cycle and shows it from the next one.
module bv_vrf
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg        = BvDefaultCfg,
    parameter  type         rd_req_t   = bv_vrf_rd_req_t,
    parameter  type         wr_ann_t   = bv_vrf_wr_ann_t,
    // Fixed pipeline latency of each unit, 0 for units without reservations
    parameter  int unsigned AluLatency = 1,
    parameter  int unsigned MduLatency = 3,
    parameter  int unsigned FpuLatency = 5,
    localparam int unsigned Dlen       = dlen(Cfg),
    localparam int unsigned Lanes      = Cfg.Lanes,
    localparam int unsigned Words      = num_egs(Cfg) / NumBanks,
    localparam int unsigned AddrW      = $clog2(Words),
    localparam int unsigned TagW       = tag_w(Cfg)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic    [    TagW-1:0]                            head_tag_i,
    // Reads
    input  rd_req_t [NumUnits-1:0][NumOperands-1:0]           rd_req_i,
    output logic    [NumUnits-1:0][NumOperands-1:0]           rd_gnt_o,
    output logic    [NumUnits-1:0][NumOperands-1:0][Dlen-1:0] rd_data_o,
    // Writes
    input  wr_ann_t [NumUnits-1:0]                            wr_req_i,
    output logic    [NumUnits-1:0]                            wr_req_gnt_o,
    input  wr_ann_t [NumUnits-1:0]                            wr_ann_i,
    output logic    [NumUnits-1:0]                            wr_gnt_o,
    output wr_ann_t [NumUnits-1:0]                            wr_early_o,
    input  wr_ann_t [NumUnits-1:0]                            wr_fix_i,
    input  logic    [NumUnits-1:0]                            wr_fix_full_i,
    input  logic    [NumUnits-1:0][       Dlen-1:0]           wr_data_i,
    input  logic    [NumUnits-1:0][     Dlen/8-1:0]           wr_be_i,
    // Write-slot reservation of the fixed-latency pipelines
    input  logic    [NumUnits-1:0]                            resv_valid_i,
    input  logic    [NumUnits-1:0][     SeqEgW-1:0]           resv_eg_i,
    output logic    [NumUnits-1:0]                            resv_gnt_o,
    output logic    [Cfg.Vlen-1:0]                            v0_o,
    // Bank ports, address shared by all lanes
    output logic    [NumBanks-1:0]                            bank_rd_en_o,
    output logic    [NumBanks-1:0][      AddrW-1:0]           bank_rd_addr_o,
    input  logic    [   Lanes-1:0][   NumBanks-1:0][    63:0] bank_rd_data_i,
    output logic    [NumBanks-1:0]                            bank_wr_en_o,
    output logic    [NumBanks-1:0][      AddrW-1:0]           bank_wr_addr_o,
    output logic    [   Lanes-1:0][   NumBanks-1:0][     7:0] bank_wr_be_o,
    output logic    [   Lanes-1:0][   NumBanks-1:0][    63:0] bank_wr_data_o
);

  localparam int unsigned NumReq = NumUnits * NumOperands;
  localparam int unsigned EgW = eg_w(Cfg);
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned MaxLatency = 8;
  localparam int unsigned UnitW = $clog2(NumUnits);

  typedef logic [1:0] bank_t;
  typedef logic [SeqEgW-1:0] eg_t;

  // The EG fields carry the default-configuration width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(eg_t eg);
    logic [5:0] p;
    p = 6'(eg[EgW-1:0]);
    return p[1:0] ^ p[3:2] ^ p[5:4];
  endfunction

  function automatic logic [AddrW-1:0] word_of(eg_t eg);
    return eg[AddrW+1:2];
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

  // Read arbitration, oldest tag per bank
  rd_req_t [NumReq-1:0]           req_flat;
  logic    [NumReq-1:0][TagW-1:0] req_tag;
  bank_t   [NumReq-1:0]           req_bank;
  bank_t   [NumReq-1:0]           rd_bank_q;

  for (genvar r = 0; r < NumReq; r++) begin : g_req
    assign req_flat[r] = rd_req_i[r/NumOperands][r%NumOperands];
    assign req_tag[r]  = req_flat[r].tag;
    assign req_bank[r] = bank_of(req_flat[r].eg);
  end

  // A read of an EG whose full write a fixed pipeline announces this cycle takes the data from
  // that unit's write bus in the next cycle and leaves the bank port to other reads. Chained
  // readers of the ALU and the multiplier then never meet the producer's other consumers on a
  // bank. A partial write still needs the old bytes, so it is read from the bank as before.
  logic [NumReq-1:0]            fwd_hit;
  logic [NumReq-1:0][UnitW-1:0] fwd_unit;
  logic [NumReq-1:0]            fwd_q;
  logic [NumReq-1:0][UnitW-1:0] fwd_unit_q;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      fwd_hit[r]  = 1'b0;
      fwd_unit[r] = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (wr_fix_i[u].valid && wr_fix_full_i[u] && (wr_fix_i[u].eg == req_flat[r].eg)) begin
          fwd_hit[r]  = 1'b1;
          fwd_unit[r] = UnitW'(u);
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_rd_bank
    logic [NumReq-1:0] bank_req;
    logic [NumReq-1:0] bank_win;
    logic [SeqEgW-1:0] win_eg;

    for (genvar r = 0; r < NumReq; r++) begin : g_bank_req
      assign bank_req[r] = req_flat[r].valid && !fwd_hit[r] && (req_bank[r] == bank_t'(b));
    end

    bv_age_arb #(
        .N   (NumReq),
        .TagW(TagW)
    ) u_rd_arb (
        .req_i (bank_req),
        .tag_i (req_tag),
        .head_i(head_tag_i),
        .gnt_o (bank_win)
    );

    always_comb begin
      win_eg = '0;
      for (int r = 0; r < NumReq; r++) begin
        if (bank_win[r]) begin
          win_eg = req_flat[r].eg;
        end
      end
    end

    assign bank_rd_en_o[b]   = (bank_req != '0);
    assign bank_rd_addr_o[b] = word_of(win_eg);
  end

  // Write slots and the write buffer of each bank
  logic [NumBanks-1:0]                   wq_valid_q;
  logic [NumBanks-1:0][ UnitW-1:0]       wq_unit_q;
  logic [NumBanks-1:0][SeqEgW-1:0]       wq_eg_q;
  logic [NumBanks-1:0]                   wq2_valid_q;
  logic [NumBanks-1:0][ UnitW-1:0]       wq2_unit_q;
  logic [NumBanks-1:0][SeqEgW-1:0]       wq2_eg_q;
  logic [NumBanks-1:0]                   wbuf_valid_q;
  logic [NumBanks-1:0][SeqEgW-1:0]       wbuf_eg_q;
  logic [NumBanks-1:0][ Lanes-1:0][63:0] wbuf_data_q;
  logic [NumBanks-1:0][ Lanes-1:0][ 7:0] wbuf_be_q;
  logic [NumUnits-1:0]                   early_q;

  // Read data with the buffered and arriving writes laid over it, oldest first. The bank itself
  // forwards only its port write, so a held write must be visible here too.
  logic [NumBanks-1:0][ AddrW-1:0]       rd_word_q;
  logic [NumBanks-1:0][ Lanes-1:0][63:0] bank_data;

  for (genvar b = 0; b < NumBanks; b++) begin : g_rd_word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_word_q[b] <= '0;
      end else if (bank_rd_en_o[b]) begin
        rd_word_q[b] <= bank_rd_addr_o[b];
      end
    end

    for (genvar j = 0; j < Lanes; j++) begin : g_rd_merge
      always_comb begin
        bank_data[b][j] = bank_rd_data_i[j][b];
        for (int k = 0; k < 8; k++) begin
          if (wbuf_valid_q[b] && (word_of(
                  wbuf_eg_q[b]
              ) == rd_word_q[b]) && wbuf_be_q[b][j][k]) begin
            bank_data[b][j][k*8+:8] = wbuf_data_q[b][j][k*8+:8];
          end
          if (wq_valid_q[b] && (word_of(
                  wq_eg_q[b]
              ) == rd_word_q[b]) && wr_be_i[wq_unit_q[b]][j*8+k]) begin
            bank_data[b][j][k*8+:8] = wr_data_i[wq_unit_q[b]][j*64+k*8+:8];
          end
          if (wq2_valid_q[b] && (word_of(
                  wq2_eg_q[b]
              ) == rd_word_q[b]) && wr_be_i[wq2_unit_q[b]][j*8+k]) begin
            bank_data[b][j][k*8+:8] = wr_data_i[wq2_unit_q[b]][j*64+k*8+:8];
          end
        end
      end
    end
  end

  // Requests for the winning EG of a bank share its read
  logic [NumBanks-1:0][SeqEgW-1:0] bank_win_eg;
  logic [NumBanks-1:0]             bank_busy;

  for (genvar b = 0; b < NumBanks; b++) begin : g_win_eg
    assign bank_win_eg[b] = g_rd_bank[b].win_eg;
    assign bank_busy[b]   = bank_rd_en_o[b];
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_gnt
    assign rd_gnt_o[r/NumOperands][r%NumOperands] = req_flat[r].valid && (fwd_hit[r] ||
        (bank_busy[req_bank[r]] && (bank_win_eg[req_bank[r]] == req_flat[r].eg)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q[r]  <= '0;
        fwd_q[r]      <= 1'b0;
        fwd_unit_q[r] <= '0;
      end else begin
        fwd_q[r] <= req_flat[r].valid && fwd_hit[r];
        if (req_flat[r].valid) begin
          rd_bank_q[r]  <= req_bank[r];
          fwd_unit_q[r] <= fwd_unit[r];
        end
      end
    end

    for (genvar j = 0; j < Lanes; j++) begin : g_rd_lane
      assign rd_data_o[r/NumOperands][r%NumOperands][j*64+:64] = fwd_q[r] ?
          wr_data_i[fwd_unit_q[r]][j*64+:64] : bank_data[rd_bank_q[r]][j];
    end
  end

  // Write-slot reservations: bit i of a bank holds the write cycle i + 1 ahead
  logic [NumBanks-1:0]                 bank_alu_take;
  logic [NumBanks-1:0]                 bclaim_q;
  logic [NumBanks-1:0]                 pre_valid_q;
  logic [NumBanks-1:0]                 pre_buf_q;
  logic [NumBanks-1:0][     UnitW-1:0] pre_unit_q;
  logic [NumBanks-1:0][MaxLatency-1:0] resv_q;
  logic [NumBanks-1:0][MaxLatency-1:0] resv_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      resv_d[b] = resv_q[b] >> 1;
    end
    for (int u = 0; u < NumUnits; u++) begin
      resv_gnt_o[u] = 1'b0;
      // A one-stage pipeline reserves a cycle before its announce, beside the variable writers
      if (resv_valid_i[u] && (latency_of(u) == 1)) begin
        resv_gnt_o[u] = bank_alu_take[bank_of(resv_eg_i[u])];
      end
      if (resv_valid_i[u] && (latency_of(u) >= 2)) begin
        resv_gnt_o[u] = !resv_q[bank_of(resv_eg_i[u])][latency_of(u)-1];
        if (resv_gnt_o[u]) begin
          resv_d[bank_of(resv_eg_i[u])][latency_of(u)-2] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_d;
    end
  end

  // Write slots of each bank. A variable writer requests in cycle N - 1 and announces in N from
  // a register, and its data comes in N + 1. The one-stage ALU reserves in N - 1 in the same
  // way, ahead of the requests. The first of them takes the port of N + 1 unless a longer fixed
  // pipeline holds it, and the second takes the buffer when the buffer is sure to be empty then.
  // Announces that were not requested a cycle earlier are granted in their own cycle from what
  // is left.
  for (genvar b = 0; b < NumBanks; b++) begin : g_wr_bank
    logic [NumUnits-1:0]           fix_hit;
    logic [NumUnits-1:0]           fix_long;
    logic [NumUnits-1:0]           fix_short;
    logic                          alu_hit;
    logic                          long_hit;
    logic                          buf_sure;
    logic                          alu_take;
    logic                          bclaim_d;
    logic [NumUnits-1:0]           req_hit;
    logic [NumUnits-1:0]           req_win;
    logic [NumUnits-1:0][TagW-1:0] slot_tag;
    logic                          buf_next;
    logic                          req_port_ok;
    logic                          req_buf_ok;
    logic                          req_take;
    logic [   UnitW-1:0]           req_unit;
    logic                          pre_hit;
    logic [NumUnits-1:0]           var_req;
    logic [NumUnits-1:0]           var_win;
    logic [NumUnits-1:0][TagW-1:0] var_tag;
    logic                          first_busy;
    logic                          second_busy;
    logic                          var_ok;
    logic                          take;
    logic [   UnitW-1:0]           take_unit;
    logic [  SeqEgW-1:0]           take_eg;
    logic                          second_free;
    logic                          take2;
    logic [   UnitW-1:0]           take2_unit;
    logic [  SeqEgW-1:0]           take2_eg;
    logic                          var_take;
    logic [   UnitW-1:0]           var_unit;
    logic [  SeqEgW-1:0]           var_eg;
    logic                          buf_in_valid;
    logic [   UnitW-1:0]           buf_in_unit;
    logic [  SeqEgW-1:0]           buf_in_eg;

    for (genvar u = 0; u < NumUnits; u++) begin : g_wr_unit
      assign fix_hit[u] = wr_fix_i[u].valid && (bank_of(wr_fix_i[u].eg) == bank_t'(b));
      assign fix_long[u] = fix_hit[u] && (latency_of(u) >= 2);
      assign fix_short[u] = fix_hit[u] && (latency_of(u) == 1);
      assign req_hit[u] = wr_req_i[u].valid && (bank_of(wr_req_i[u].eg) == bank_t'(b));
      assign slot_tag[u] = wr_req_i[u].tag;
      assign var_req[u] = wr_ann_i[u].valid && !early_q[u] && !wr_fix_i[u].valid && (bank_of(
          wr_ann_i[u].eg
      ) == bank_t'(b));
      assign var_tag[u] = wr_ann_i[u].tag;
    end

    // Requests for the slot two cycles ahead
    bv_age_arb #(
        .N   (NumUnits),
        .TagW(TagW)
    ) u_req_arb (
        .req_i (req_hit),
        .tag_i (slot_tag),
        .head_i(head_tag_i),
        .gnt_o (req_win)
    );

    always_comb begin
      req_unit = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (req_win[u]) begin
          req_unit = UnitW'(u);
        end
      end
    end

    always_comb begin
      alu_hit = 1'b0;
      for (int u = 0; u < NumUnits; u++) begin
        if (resv_valid_i[u] && (latency_of(u) == 1) && (bank_of(resv_eg_i[u]) == bank_t'(b))) begin
          alu_hit = 1'b1;
        end
      end
    end

    // The buffer of N + 1 is free if it holds nothing in N and nothing was given the buffer of
    // N. An unrequested announce in this cycle may not take the buffer of N if we give away the
    // buffer of N + 1.
    assign buf_next    = wbuf_valid_q[b] ? wq_valid_q[b] : wq2_valid_q[b];
    assign long_hit    = resv_q[b][1];
    assign buf_sure    = !buf_next && !bclaim_q[b];
    assign alu_take    = alu_hit && (!long_hit || buf_sure);
    assign req_port_ok = !long_hit && !alu_hit;
    assign req_buf_ok  = (long_hit != alu_hit) && buf_sure;
    assign req_take    = (req_hit != '0) && (req_port_ok || req_buf_ok);
    assign bclaim_d    = (alu_take && long_hit) || (req_take && !req_port_ok);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pre_valid_q[b] <= 1'b0;
        pre_buf_q[b]   <= 1'b0;
        pre_unit_q[b]  <= '0;
        bclaim_q[b]    <= 1'b0;
      end else begin
        bclaim_q[b]    <= bclaim_d;
        pre_valid_q[b] <= req_take;
        pre_buf_q[b]   <= !req_port_ok;
        pre_unit_q[b]  <= req_unit;
      end
    end

    assign pre_hit = pre_valid_q[b] && wr_ann_i[pre_unit_q[b]].valid;

    // Writes of N + 1 that were reserved, at most two
    assign first_busy = (fix_hit != '0) || pre_hit;
    assign second_busy = ((fix_long != '0) && (pre_hit || (fix_short != '0))) ||
        (pre_hit && (fix_short != '0));

    // The buffer is empty next cycle unless a write lands on top of a draining or filling one
    assign second_free = !(wq_valid_q[b] && (wq2_valid_q[b] || wbuf_valid_q[b]));
    assign var_ok = !first_busy || (!second_busy && second_free && !bclaim_d);

    bv_age_arb #(
        .N   (NumUnits),
        .TagW(TagW)
    ) u_wr_arb (
        .req_i (var_req & {NumUnits{var_ok}}),
        .tag_i (var_tag),
        .head_i(head_tag_i),
        .gnt_o (var_win)
    );

    always_comb begin
      var_take = 1'b0;
      var_unit = '0;
      var_eg   = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (var_win[u]) begin
          var_take = 1'b1;
          var_unit = UnitW'(u);
          var_eg   = wr_ann_i[u].eg;
        end
      end

      take       = 1'b0;
      take_unit  = '0;
      take_eg    = '0;
      take2      = 1'b0;
      take2_unit = '0;
      take2_eg   = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (fix_long[u]) begin
          take      = 1'b1;
          take_unit = UnitW'(u);
          take_eg   = wr_fix_i[u].eg;
        end
      end
      if (pre_hit) begin
        if (take) begin
          take2      = 1'b1;
          take2_unit = pre_unit_q[b];
          take2_eg   = wr_ann_i[pre_unit_q[b]].eg;
        end else begin
          take      = 1'b1;
          take_unit = pre_unit_q[b];
          take_eg   = wr_ann_i[pre_unit_q[b]].eg;
        end
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (fix_short[u]) begin
          if (take) begin
            take2      = 1'b1;
            take2_unit = UnitW'(u);
            take2_eg   = wr_fix_i[u].eg;
          end else begin
            take      = 1'b1;
            take_unit = UnitW'(u);
            take_eg   = wr_fix_i[u].eg;
          end
        end
      end
      if (var_take) begin
        if (take) begin
          take2      = 1'b1;
          take2_unit = var_unit;
          take2_eg   = var_eg;
        end else begin
          take      = 1'b1;
          take_unit = var_unit;
          take_eg   = var_eg;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wq_valid_q[b]  <= 1'b0;
        wq_unit_q[b]   <= '0;
        wq_eg_q[b]     <= '0;
        wq2_valid_q[b] <= 1'b0;
        wq2_unit_q[b]  <= '0;
        wq2_eg_q[b]    <= '0;
      end else begin
        wq_valid_q[b]  <= take;
        wq_unit_q[b]   <= take_unit;
        wq_eg_q[b]     <= take_eg;
        wq2_valid_q[b] <= take2;
        wq2_unit_q[b]  <= take2_unit;
        wq2_eg_q[b]    <= take2_eg;
      end
    end

    // Write buffer: a held write goes to the port first, and the write that arrives meanwhile
    // takes its place, so writes to one EG reach the bank in order
    assign buf_in_valid = wbuf_valid_q[b] ? wq_valid_q[b] : wq2_valid_q[b];
    assign buf_in_unit  = wbuf_valid_q[b] ? wq_unit_q[b] : wq2_unit_q[b];
    assign buf_in_eg    = wbuf_valid_q[b] ? wq_eg_q[b] : wq2_eg_q[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wbuf_valid_q[b] <= 1'b0;
        wbuf_eg_q[b]    <= '0;
      end else begin
        wbuf_valid_q[b] <= buf_in_valid;
        if (buf_in_valid) begin
          wbuf_eg_q[b] <= buf_in_eg;
        end
      end
    end

    for (genvar j = 0; j < Lanes; j++) begin : g_wr_lane
      always_ff @(posedge clk_i) begin
        if (buf_in_valid) begin
          wbuf_data_q[b][j] <= wr_data_i[buf_in_unit][j*64+:64];
          wbuf_be_q[b][j]   <= wr_be_i[buf_in_unit][j*8+:8];
        end
      end

      assign bank_wr_data_o[j][b] = wbuf_valid_q[b] ? wbuf_data_q[b][j] :
          wr_data_i[wq_unit_q[b]][j*64+:64];
      assign bank_wr_be_o[j][b] = wbuf_valid_q[b] ? wbuf_be_q[b][j] : wr_be_i[wq_unit_q[b]][j*8+:8];
    end

    assign bank_wr_en_o[b]   = wq_valid_q[b] || wbuf_valid_q[b];
    assign bank_wr_addr_o[b] = wbuf_valid_q[b] ? word_of(wbuf_eg_q[b]) : word_of(wq_eg_q[b]);

  end

  logic [NumBanks-1:0]               bank_take;
  logic [NumBanks-1:0][   UnitW-1:0] bank_take_unit;
  logic [NumBanks-1:0]               bank_take2;
  logic [NumBanks-1:0][   UnitW-1:0] bank_take2_unit;
  logic [NumBanks-1:0]               bank_req_take;
  logic [NumBanks-1:0][NumUnits-1:0] bank_req_win;

  for (genvar b = 0; b < NumBanks; b++) begin : g_take
    assign bank_take[b]       = g_wr_bank[b].take;
    assign bank_take_unit[b]  = g_wr_bank[b].take_unit;
    assign bank_take2[b]      = g_wr_bank[b].take2;
    assign bank_take2_unit[b] = g_wr_bank[b].take2_unit;
    assign bank_alu_take[b]   = g_wr_bank[b].alu_take;
    assign bank_req_take[b]   = g_wr_bank[b].req_take;
    assign bank_req_win[b]    = g_wr_bank[b].req_win;
  end

  // Grants. A requested write is granted for the announce of the next cycle, and that announce
  // is then granted already.
  bank_t [NumUnits-1:0] ann_bank;
  bank_t [NumUnits-1:0] slot_bank;

  for (genvar u = 0; u < NumUnits; u++) begin : g_wr_gnt
    assign ann_bank[u] = bank_of(wr_ann_i[u].eg);
    assign slot_bank[u] = bank_of(wr_req_i[u].eg);
    assign wr_req_gnt_o[u] = wr_req_i[u].valid && bank_req_take[slot_bank[u]] &&
        bank_req_win[slot_bank[u]][u];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        early_q[u] <= 1'b0;
        wr_early_o[u] <= '0;
      end else begin
        early_q[u] <= wr_req_gnt_o[u];
        wr_early_o[u] <= wr_req_i[u];
        wr_early_o[u].valid <= wr_req_gnt_o[u];
      end
    end

    assign wr_gnt_o[u] = wr_ann_i[u].valid && !wr_fix_i[u].valid && (early_q[u] ||
        (bank_take[ann_bank[u]] && (bank_take_unit[ann_bank[u]] == UnitW'(u))) ||
        (bank_take2[ann_bank[u]] && (bank_take2_unit[ann_bank[u]] == UnitW'(u))));
  end

  // v0 shadow. The write cycle is not forwarded, to keep the write-data assembly of the units
  // off the mask paths of every reader. The scoreboard holds masked reads back to match.
  logic [Cfg.Vlen-1:0] v0_q;
  logic [Cfg.Vlen-1:0] v0_d;

  always_comb begin
    v0_d = v0_q;
    for (int b = 0; b < NumBanks; b++) begin
      for (int e = 0; e < V0Egs; e++) begin
        if (wq_valid_q[b] && (32'(wq_eg_q[b]) == e)) begin
          for (int k = 0; k < Dlen / 8; k++) begin
            if (wr_be_i[wq_unit_q[b]][k]) begin
              v0_d[e*Dlen+k*8+:8] = wr_data_i[wq_unit_q[b]][k*8+:8];
            end
          end
        end
        if (wq2_valid_q[b] && (32'(wq2_eg_q[b]) == e)) begin
          for (int k = 0; k < Dlen / 8; k++) begin
            if (wr_be_i[wq2_unit_q[b]][k]) begin
              v0_d[e*Dlen+k*8+:8] = wr_data_i[wq2_unit_q[b]][k*8+:8];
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
  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_bank
    a_one_fix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        g_wr_bank[b].fix_long
    ) && $onehot0(
        g_wr_bank[b].fix_short
    ));
    // A second write finds the buffer free
    a_second_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_wr_bank[b].take2 |-> g_wr_bank[b].second_free);
    // A write granted the port never meets a fixed pipeline there
    a_pre_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_wr_bank[b].pre_hit && !pre_buf_q[b] |-> (g_wr_bank[b].fix_long == '0));
    a_two_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        {(g_wr_bank[b].fix_long != '0), g_wr_bank[b].pre_hit, (g_wr_bank[b].fix_short != '0),
         g_wr_bank[b].var_take}
    ) <= 2);
  end
  for (genvar u = 0; u < NumUnits; u++) begin : g_sva_unit
    // A fixed announce follows a granted reservation of the same bank
    if (latency_of(u) >= 2) begin : g_resv_check
      a_fix_reserved :
      assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fix_i[u].valid |-> resv_q[bank_of(
          wr_fix_i[u].eg
      )][0]);
    end
    if (latency_of(u) == 0) begin : g_no_fix
      a_no_fix :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_fix_i[u].valid);
    end
    // The announce after a granted request names the bank that was granted, and a unit with a
    // granted announce in flight does not request a second slot for the same cycle
    a_early_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_early_o[u].valid && wr_ann_i[u].valid |-> (wr_ann_i[u] == wr_early_o[u]) &&
        pre_valid_q[ann_bank[u]] && (pre_unit_q[ann_bank[u]] == UnitW'(u)));
    a_early_not_fix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(early_q[u] && wr_fix_i[u].valid));
    a_req_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wr_req_i[u].valid));
    // A unit has at most one write in flight per cycle
    a_ann_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        wr_ann_i[u].valid
    ) && !$isunknown(
        wr_fix_i[u].valid
    ));
  end
  for (genvar r = 0; r < NumReq; r++) begin : g_sva_req
    a_gnt_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt_o[r/NumOperands][r%NumOperands] |-> req_flat[r].valid);
    a_eg_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_flat[r].valid |-> 32'(req_flat[r].eg) < num_egs(
        Cfg
    ));
    // A forwarded read gets a write of every byte of its EG
    a_fwd_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_q[r] |-> (wr_be_i[fwd_unit_q[r]] == '1));
  end

  // Chained reads, each granted to a younger tag in its producer's announce cycle
  logic [NumUnits-1:0] chained_read;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      chained_read[u] = 1'b0;
      for (int r = 0; r < NumReq; r++) begin
        if (rd_gnt_o[r/NumOperands][r%NumOperands] && ((wr_fix_i[u].valid &&
            (wr_fix_i[u].eg == req_flat[r].eg) && (wr_fix_i[u].tag != req_tag[r])) ||
            (wr_ann_i[u].valid && wr_gnt_o[u] && (wr_ann_i[u].eg == req_flat[r].eg) &&
             (wr_ann_i[u].tag != req_tag[r])))) begin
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
