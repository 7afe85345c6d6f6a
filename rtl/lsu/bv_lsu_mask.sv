// Page activity of a unit-stride access. It finds which of the two pages hold an active
// element and the first active element of each, so a page of masked-off elements is never
// translated. The active elements of v0 are registered in the cycle the scoreboard clears the
// mask and searched in the next one. The first set bit is found as a one-hot vector from a
// log-step prefix OR, and its index bits are OR trees over that vector, so the depth grows with
// log2 of VLEN.
module bv_lsu_mask #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input  logic                         clk_i,
    input  logic [         Cfg.Vlen-1:0] v0_i,
    input  logic                         sample_i,   // v0 is final for this entry
    input  logic                         use_i,      // the outputs are taken in this cycle
    input  logic                         masked_i,
    input  logic                         empty_i,
    input  logic                         cross_i,
    input  logic [                  1:0] eew_i,
    input  logic [bv_lsu_pkg::ElemW-1:0] vstart_i,
    input  logic [bv_lsu_pkg::ElemW-1:0] evl_i,
    input  logic [bv_lsu_pkg::ByteW-1:0] split_i,
    output logic                         act_a_o,
    output logic                         act_b_o,
    output logic [bv_lsu_pkg::ElemW-1:0] first_a_o,
    output logic [bv_lsu_pkg::ElemW-1:0] first_b_o
);

  localparam int unsigned Elems = Cfg.Vlen;
  localparam int unsigned ElemW = bv_lsu_pkg::ElemW;
  localparam int unsigned ByteW = bv_lsu_pkg::ByteW;
  localparam int unsigned IndexW = $clog2(Elems);

  logic [ElemW-1:0] ceil_a;
  logic [ElemW-1:0] floor_b;
  logic [ElemW-1:0] start_b;
  logic [ByteW-1:0] round_up;
  logic [Elems-1:0] in_body;
  logic [Elems-1:0] below_ceil_a;
  logic [Elems-1:0] from_floor_b;
  logic [Elems-1:0] cand_q;
  logic [Elems-1:0] cand_a;
  logic [Elems-1:0] cand_b;
  logic [Elems-1:0] lowest_a;
  logic [Elems-1:0] lowest_b;
  logic             found_a;
  logic             found_b;
  logic             found_a_first_page;
  logic [ElemW-1:0] ffs_a;
  logic [ElemW-1:0] ffs_b;

  // Lowest set bit as a one-hot vector
  function automatic logic [Elems-1:0] lowest_one(logic [Elems-1:0] bits);
    logic [Elems-1:0] prefix;
    prefix = bits;
    for (int step = 1; step < Elems; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    return bits & ~(prefix << 1);
  endfunction

  // Elements whose index has bit b set
  function automatic logic [Elems-1:0] index_bit_mask(int b);
    logic [Elems-1:0] mask;
    for (int i = 0; i < Elems; i++) begin
      mask[i] = ((i >> b) & 1) != 0;
    end
    return mask;
  endfunction

  // Element bounds of the two pages
  assign round_up = split_i + ((ByteW'(1) << eew_i) - 1'b1);
  assign ceil_a   = ElemW'(round_up >> eew_i);
  assign floor_b  = ElemW'(split_i >> eew_i);
  assign start_b  = (vstart_i > floor_b) ? vstart_i : floor_b;

  // Active elements from each start up to evl
  always_comb begin
    for (int i = 0; i < Elems; i++) begin
      in_body[i]      = (ElemW'(i) >= vstart_i) && (ElemW'(i) < evl_i);
      below_ceil_a[i] = (ElemW'(i) < ceil_a);
      from_floor_b[i] = (ElemW'(i) >= floor_b);
    end
  end

  // Active elements, sampled with v0 and searched a cycle later for the same entry
  always_ff @(posedge clk_i) begin
    if (sample_i) begin
      cand_q <= v0_i & in_body;
    end
  end

  assign cand_a   = cand_q;
  assign cand_b   = cand_a & from_floor_b;

  // First set bit of each
  assign lowest_a = lowest_one(cand_a);
  assign lowest_b = lowest_one(cand_b);
  for (genvar b = 0; b < ElemW; b++) begin : g_index
    if (b < IndexW) begin : g_or
      localparam logic [Elems-1:0] WithBit = index_bit_mask(b);
      assign ffs_a[b] = |(lowest_a & WithBit);
      assign ffs_b[b] = |(lowest_b & WithBit);
    end else begin : g_zero
      assign ffs_a[b] = 1'b0;
      assign ffs_b[b] = 1'b0;
    end
  end
  assign found_a = |cand_a;
  assign found_b = |cand_b;

  // The first active element sits in the first page exactly when an active element is below
  // the first element that reaches the second page
  assign found_a_first_page = |(cand_a & below_ceil_a);

  always_comb begin
    if (empty_i) begin
      act_a_o   = 1'b0;
      act_b_o   = 1'b0;
      first_a_o = vstart_i;
      first_b_o = start_b;
    end else if (!masked_i) begin
      act_a_o   = 1'b1;
      act_b_o   = cross_i;
      first_a_o = vstart_i;
      first_b_o = start_b;
    end else begin
      act_a_o   = cross_i ? found_a_first_page : found_a;
      act_b_o   = cross_i && found_b;
      first_a_o = ffs_a;
      first_b_o = ffs_b;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    // Only a queued entry whose mask was sampled has consistent inputs
    if (use_i && !empty_i && (vstart_i < evl_i)) begin
      a_b_needs_cross : assert final (!act_b_o || cross_i);
      a_first_in_body : assert final (!act_a_o || (first_a_o >= vstart_i && first_a_o < evl_i));
      a_one_lowest_a : assert final ($onehot0(lowest_a) && ((lowest_a != '0) == found_a));
      a_one_lowest_b : assert final ($onehot0(lowest_b) && ((lowest_b != '0) == found_b));
    end
  end
`endif

endmodule
