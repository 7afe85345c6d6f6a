// Page activity of a unit-stride access. It finds which of the two pages hold an active
// element and the first active element of each, so a page of masked-off elements is never
// translated.
module bv_lsu_mask #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input  logic [         Cfg.Vlen-1:0] v0_i,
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

  logic [ElemW-1:0] ceil_a;
  logic [ElemW-1:0] floor_b;
  logic [ElemW-1:0] start_b;
  logic [Elems-1:0] below_end;
  logic [Elems-1:0] cand_a;
  logic [Elems-1:0] cand_b;
  logic             found_a;
  logic             found_b;
  logic [ElemW-1:0] ffs_a;
  logic [ElemW-1:0] ffs_b;
  logic [ByteW-1:0] round_up;

  // Element bounds of the two pages
  assign round_up = split_i + ((ByteW'(1) << eew_i) - 1'b1);
  assign ceil_a   = ElemW'(round_up >> eew_i);
  assign floor_b  = ElemW'(split_i >> eew_i);
  assign start_b  = (vstart_i > floor_b) ? vstart_i : floor_b;

  // Active elements from each start up to evl
  always_comb begin
    for (int i = 0; i < Elems; i++) begin
      below_end[i] = (ElemW'(i) < evl_i);
      cand_a[i]    = v0_i[i] && below_end[i] && (ElemW'(i) >= vstart_i);
      cand_b[i]    = v0_i[i] && below_end[i] && (ElemW'(i) >= start_b);
    end
  end

  // First set bit of each
  always_comb begin
    found_a = 1'b0;
    found_b = 1'b0;
    ffs_a   = '0;
    ffs_b   = '0;
    for (int i = Elems - 1; i >= 0; i--) begin
      if (cand_a[i]) begin
        found_a = 1'b1;
        ffs_a   = ElemW'(i);
      end
      if (cand_b[i]) begin
        found_b = 1'b1;
        ffs_b   = ElemW'(i);
      end
    end
  end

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
      act_a_o   = found_a && (!cross_i || (ffs_a < ceil_a));
      act_b_o   = cross_i && found_b;
      first_a_o = ffs_a;
      first_b_o = ffs_b;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    // Only a queued entry has consistent inputs
    if (!empty_i && (vstart_i < evl_i)) begin
      a_b_needs_cross : assert final (!act_b_o || cross_i);
      a_first_in_body : assert final (!act_a_o || (first_a_o >= vstart_i && first_a_o < evl_i));
    end
  end
`endif

endmodule
