// Write slots, reservations and the write buffer of one bank.
// Fixed-latency pipelines reserve their write cycle at issue and always get it. A variable writer
// asks for its slot in N - 1 from a register, announces in N and writes in N + 1, and is given
// either the port or, behind a reserved write, the one-entry write buffer. The buffer drains into
// the port ahead of any arriving write, which takes its place, so the writes of one word reach the
// bank in the order they were placed.
module bv_vrf_wslot
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg        = BvDefaultCfg,
    parameter  type         wr_ann_t   = bv_vrf_wr_ann_t,
    parameter  int unsigned AluLatency = 1,
    parameter  int unsigned MduLatency = 3,
    parameter  int unsigned FpuLatency = 5,
    localparam int unsigned Dlen       = dlen(Cfg),
    localparam int unsigned Words      = num_egs(Cfg) / NumBanks,
    localparam int unsigned AddrW      = $clog2(Words),
    localparam int unsigned TagW       = tag_w(Cfg),
    localparam int unsigned EgW        = SeqEgW
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic    [    TagW-1:0]             head_tag_i,
    // Fixed announces of this bank, with their full flags
    input  wr_ann_t [NumUnits-1:0]             fix_i,
    input  logic    [NumUnits-1:0]             fix_hit_i,
    input  logic    [NumUnits-1:0]             fix_full_i,
    // Slot requests of this bank, and every unit's announce
    input  wr_ann_t [NumUnits-1:0]             req_i,
    input  logic    [NumUnits-1:0]             req_hit_i,
    input  wr_ann_t [NumUnits-1:0]             ann_i,
    output logic                               req_take_o,
    output logic    [NumUnits-1:0]             req_win_o,
    output logic                               pre_valid_o,
    output logic    [NumUnits-1:0]             pre_unit_o,
    // Reservations of this bank
    input  logic    [NumUnits-1:0]             resv_hit_i,
    output logic    [NumUnits-1:0]             resv_gnt_o,
    // Data and byte enables of every unit, in the write cycle
    input  logic    [NumUnits-1:0][  Dlen-1:0] wr_data_i,
    input  logic    [NumUnits-1:0][Dlen/8-1:0] wr_be_i,
    // Writes of this cycle (first and second) and the parked entry
    output logic                               first_valid_o,
    output logic    [     EgW-1:0]             first_eg_o,
    output logic    [    TagW-1:0]             first_tag_o,
    output logic                               first_full_o,
    output logic    [    Dlen-1:0]             first_data_o,
    output logic    [  Dlen/8-1:0]             first_be_o,
    output logic                               second_valid_o,
    output logic    [     EgW-1:0]             second_eg_o,
    output logic                               second_full_o,
    output logic    [    Dlen-1:0]             second_data_o,
    output logic    [  Dlen/8-1:0]             second_be_o,
    output logic                               buf_valid_o,
    output logic    [     EgW-1:0]             buf_eg_o,
    output logic    [    TagW-1:0]             buf_tag_o,
    output logic    [    Dlen-1:0]             buf_data_o,
    output logic    [  Dlen/8-1:0]             buf_be_o,
    // Bank write port
    output logic                               bank_wr_en_o,
    output logic    [   AddrW-1:0]             bank_wr_addr_o,
    output logic    [    Dlen-1:0]             bank_wr_data_o,
    output logic    [  Dlen/8-1:0]             bank_wr_be_o
);

  localparam int unsigned MaxLatency = 8;
  localparam int unsigned UnitW = $clog2(NumUnits);

  function automatic int unsigned latency_of(int unsigned u);
    case (u)
      int'(UnitAlu): return AluLatency;
      int'(UnitMdu): return MduLatency;
      int'(UnitFpu): return FpuLatency;
      default: return 0;
    endcase
  endfunction

  typedef struct packed {
    logic             valid;
    logic [UnitW-1:0] unit;
    logic [EgW-1:0]   eg;
    logic [TagW-1:0]  tag;
    logic             full;
  } slot_t;

  logic  [  NumUnits-1:0]           fix_long;
  logic  [  NumUnits-1:0]           fix_short;
  logic  [  NumUnits-1:0][TagW-1:0] req_tag;
  logic  [     UnitW-1:0]           req_unit;
  logic                             alu_hit;
  logic                             long_hit;
  logic                             buf_next;
  logic                             buf_sure;
  logic                             alu_take;
  logic                             req_port_ok;
  logic                             req_take_alu;
  logic                             req_take_none;
  logic                             req_take;
  logic                             bclaim_d;
  logic                             bclaim_q;
  logic                             pre_valid_q;
  logic                             pre_buf_q;
  logic                             pre_full_q;
  logic  [     UnitW-1:0]           pre_unit_q;
  logic                             pre_hit;
  slot_t                            take;
  slot_t                            take2;
  slot_t                            first_q;
  slot_t                            second_q;
  // The buffer keeps no full flag, because a parked write is never served by write-through
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                            buf_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             buf_valid_q;
  logic  [       EgW-1:0]           buf_eg_q;
  logic  [      TagW-1:0]           buf_tag_q;
  logic  [      Dlen-1:0]           buf_data_q;
  logic  [    Dlen/8-1:0]           buf_be_q;
  logic  [MaxLatency-1:0]           resv_q;
  logic  [MaxLatency-1:0]           resv_d;

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit
    assign fix_long[u]  = fix_hit_i[u] && (latency_of(u) >= 2);
    assign fix_short[u] = fix_hit_i[u] && (latency_of(u) == 1);
    assign req_tag[u]   = req_i[u].tag[TagW-1:0];
  end

  // Reservations: bit i holds the write cycle i + 1 ahead. The one-stage pipeline reserves a
  // cycle before its announce, beside the variable writers.
  always_comb begin
    resv_d  = resv_q >> 1;
    alu_hit = 1'b0;
    for (int u = 0; u < NumUnits; u++) begin
      resv_gnt_o[u] = 1'b0;
      if (resv_hit_i[u] && (latency_of(u) == 1)) begin
        alu_hit = 1'b1;
        resv_gnt_o[u] = alu_take;
      end
      if (resv_hit_i[u] && (latency_of(u) >= 2)) begin
        resv_gnt_o[u] = !resv_q[latency_of(u)-1];
        if (resv_gnt_o[u]) begin
          resv_d[latency_of(u)-2] = 1'b1;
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

  // Slot requests for the write two cycles ahead, oldest tag first
  bv_age_arb #(
      .N   (NumUnits),
      .TagW(TagW)
  ) u_req_arb (
      .req_i (req_hit_i),
      .tag_i (req_tag),
      .head_i(head_tag_i),
      .gnt_o (req_win_o)
  );

  always_comb begin
    req_unit = '0;
    for (int u = 0; u < NumUnits; u++) begin
      if (req_win_o[u]) begin
        req_unit = UnitW'(u);
      end
    end
  end

  // The ALU's reservation goes first and then the oldest request. The first of them takes the
  // port unless a longer pipeline holds it, and the second takes the buffer only when the buffer
  // is sure to be empty in N + 1: nothing held in N and nothing given the buffer of N.
  assign buf_next    = buf_valid_q ? first_q.valid : second_q.valid;
  assign long_hit    = resv_q[1];
  assign buf_sure    = !buf_next && !bclaim_q;
  assign alu_take    = alu_hit && (!long_hit || buf_sure);
  assign req_port_ok = !long_hit && !alu_hit;
  assign bclaim_d    = (alu_take && long_hit) || (req_take && !req_port_ok);

  // The ALU's reservation arrives late, so it picks between the outcomes formed without it. With
  // it the request can only take the buffer, and without it the port or the buffer.
  assign req_take_alu = !long_hit && buf_sure;
  assign req_take_none = !long_hit || buf_sure;
  assign req_take = (req_hit_i != '0) && (alu_hit ? req_take_alu : req_take_none);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bclaim_q    <= 1'b0;
      pre_valid_q <= 1'b0;
      pre_buf_q   <= 1'b0;
      pre_full_q  <= 1'b0;
      pre_unit_q  <= '0;
    end else begin
      bclaim_q    <= bclaim_d;
      pre_valid_q <= req_take;
      pre_buf_q   <= !req_port_ok;
      pre_full_q  <= req_i[req_unit].full;
      pre_unit_q  <= req_unit;
    end
  end

  assign req_take_o  = req_take;
  assign pre_valid_o = pre_valid_q;
  for (genvar u = 0; u < NumUnits; u++) begin : g_pre_unit
    assign pre_unit_o[u] = (pre_unit_q == UnitW'(u));
  end

  // A granted writer withdraws its announce only when it is killed
  assign pre_hit = pre_valid_q && ann_i[pre_unit_q].valid;

  // Writes of N + 1, at most two: the longer pipeline, the granted request, the one-stage one
  always_comb begin
    take  = '0;
    take2 = '0;
    for (int u = 0; u < NumUnits; u++) begin
      if (fix_long[u]) begin
        take = '{
            valid: 1'b1,
            unit: UnitW'(u),
            eg: fix_i[u].eg,
            tag: fix_i[u].tag[TagW-1:0],
            full: fix_full_i[u]
        };
      end
    end
    if (pre_hit) begin
      if (take.valid) begin
        take2 = '{
            valid: 1'b1,
            unit: pre_unit_q,
            eg: ann_i[pre_unit_q].eg,
            tag: ann_i[pre_unit_q].tag[TagW-1:0],
            full: pre_full_q
        };
      end else begin
        take = '{
            valid: 1'b1,
            unit: pre_unit_q,
            eg: ann_i[pre_unit_q].eg,
            tag: ann_i[pre_unit_q].tag[TagW-1:0],
            full: pre_full_q
        };
      end
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (fix_short[u]) begin
        if (take.valid) begin
          take2 = '{
              valid: 1'b1,
              unit: UnitW'(u),
              eg: fix_i[u].eg,
              tag: fix_i[u].tag[TagW-1:0],
              full: fix_full_i[u]
          };
        end else begin
          take = '{
              valid: 1'b1,
              unit: UnitW'(u),
              eg: fix_i[u].eg,
              tag: fix_i[u].tag[TagW-1:0],
              full: fix_full_i[u]
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      first_q  <= take;
      second_q <= take2;
    end
  end

  // Write buffer: a held write goes to the port first and the first arriving write parks in its
  // place, otherwise the second arriving write parks
  assign buf_in = buf_valid_q ? first_q : second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
      buf_eg_q    <= '0;
      buf_tag_q   <= '0;
    end else begin
      buf_valid_q <= buf_in.valid;
      if (buf_in.valid) begin
        buf_eg_q  <= buf_in.eg;
        buf_tag_q <= buf_in.tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_in.valid) begin
      buf_data_q <= wr_data_i[buf_in.unit];
      buf_be_q   <= wr_be_i[buf_in.unit];
    end
  end

  // Writes of this cycle and the parked entry, for the read merge, the write-through and v0
  assign first_valid_o  = first_q.valid;
  assign first_eg_o     = first_q.eg;
  assign first_tag_o    = first_q.tag;
  assign first_full_o   = first_q.full;
  assign first_data_o   = wr_data_i[first_q.unit];
  assign first_be_o     = wr_be_i[first_q.unit];
  assign second_valid_o = second_q.valid;
  assign second_eg_o    = second_q.eg;
  assign second_full_o  = second_q.full;
  assign second_data_o  = wr_data_i[second_q.unit];
  assign second_be_o    = wr_be_i[second_q.unit];
  assign buf_valid_o    = buf_valid_q;
  assign buf_eg_o       = buf_eg_q;
  assign buf_tag_o      = buf_tag_q;
  assign buf_data_o     = buf_data_q;
  assign buf_be_o       = buf_be_q;

  // Bank port
  assign bank_wr_en_o   = first_q.valid || buf_valid_q;
  assign bank_wr_addr_o = buf_valid_q ? AddrW'(buf_eg_q >> 2) : AddrW'(first_q.eg >> 2);
  assign bank_wr_data_o = buf_valid_q ? buf_data_q : first_data_o;
  assign bank_wr_be_o   = buf_valid_q ? buf_be_q : first_be_o;

`ifndef SYNTHESIS
  logic second_free;

  // The buffer is empty in the next cycle unless a write lands on a draining or filling one
  assign second_free = !(first_q.valid && (second_q.valid || buf_valid_q));

  a_one_fix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      fix_long
  ) && $onehot0(
      fix_short
  ));
  a_second_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take2.valid |-> second_free);
  // A request granted the port never meets a longer pipeline there
  a_pre_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pre_hit && !pre_buf_q |-> (fix_long == '0));
  a_two_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {(fix_long != '0), pre_hit, (fix_short != '0)}
  ) <= 2);
  // A longer pipeline's announce follows its granted reservation
  a_fix_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fix_long != '0) |-> resv_q[0]);
  a_no_second_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_q.valid |-> first_q.valid);
  // A whole write writes every byte, or none when its tag was killed
  a_first_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_q.valid && first_q.full |-> (first_be_o == '1) || (first_be_o == '0));
  a_second_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_q.valid && second_q.full |-> (second_be_o == '1) || (second_be_o == '0));
`endif

endmodule
