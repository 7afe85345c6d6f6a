// SEW-partitioned multiplier datapath of one 64-bit lane, three stages
//
// One radix-4 Booth array serves eight 8x8, four 16x16, two 32x32 or one 64x64 product per
// cycle. An element of n bits gets n/2+1 Booth digits, and its product lives in its own 2n-bit
// field of a 128-bit product word, with carries into the next field dropped. Stage 1 forms the
// partial products and reduces them to two rows, stage 2 adds the addend or the vsmul rounding
// row, and stage 3 does the partitioned carry-propagate add, the result select and the vsmul
// saturation through the shared rounding extract. The cuts follow the rule of the study of
// packed-SIMD functional unit synthesis (section 3.2.3): fewest live bits within the stage budget.
module bv_mul_lane #(
    parameter type ctl_t  = bv_pkg::bv_lane_ctl_t,
    parameter type opnd_t = bv_pkg::bv_lane_opnd_t,
    parameter type res_t  = bv_pkg::bv_lane_res_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  ctl_t  ctl_i,
    input  opnd_t opnd_i,
    output res_t  res_o
);

  import bv_pkg::*;

  localparam int unsigned LaneW = 64;
  localparam int unsigned ProdW = 2 * LaneW;
  localparam int unsigned MaxElems = 8;
  localparam int unsigned MaxDigits = LaneW / 2 + 1;
  localparam int unsigned TreeRows = MaxDigits + 1;
  localparam int unsigned Chunks = 8;
  localparam int unsigned ChunkW = ProdW / Chunks;
  localparam int unsigned SpreadW = ProdW + Chunks - 1;

  typedef logic [LaneW-1:0] word_t;
  typedef logic [ProdW-1:0] prod_t;
  typedef logic [MaxElems-1:0] elem_bits_t;

  // Part of the product word that forms the result
  typedef enum logic [1:0] {
    SelLow,
    SelHigh,
    SelWide,
    SelRound
  } res_sel_e;

  typedef struct packed {
    logic [1:0] sew;
    logic [1:0] vxrm;
    res_sel_e   sel;
    elem_bits_t active;
  } stage_ctl_t;

  bv_mdu_op_e               op;
  logic                     signed_a;
  logic                     signed_b;
  logic                     negate;
  logic                     from_vd;
  logic                     add_vd;
  logic                     add_vs2;
  res_sel_e                 res_sel;
  word_t                    scalar_word;
  word_t                    mul_a;
  word_t                    mul_b;
  word_t                    addend;
  prod_t                    pp_rows      [TreeRows];
  prod_t                    kill;
  prod_t                    tree_sum;
  prod_t                    tree_carry;

  // Stage 1 to 2 registers
  logic                     valid1_q;
  stage_ctl_t               ctl1_q;
  prod_t                    sum1_q;
  logic       [  ProdW-1:1] carry1_q;
  word_t                    addend1_q;

  prod_t                    kill2;
  prod_t                    add_row;
  prod_t                    rows2        [       3];
  prod_t                    sum2;
  prod_t                    carry2;

  // Stage 2 to 3 registers
  logic                     valid2_q;
  stage_ctl_t               ctl2_q;
  prod_t                    sum2_q;
  logic       [  ProdW-1:1] carry2_q;

  prod_t                    carry_full;
  logic       [SpreadW-1:0] spread_sum;
  logic       [SpreadW-1:0] spread_carry;
  logic       [SpreadW-1:0] spread_total;
  prod_t                    product;
  prod_t                    rounded;
  logic                     round_sat;
  word_t                    prod_low;
  word_t                    prod_high;
  word_t                    data3;

  // Output registers
  logic                     valid3_q;
  word_t                    data3_q;
  logic                     vxsat3_q;
  logic                     unused_ctl;

  // Booth digits of one element: n/2 + 1 for an n-bit element
  function automatic int unsigned booth_digits(int unsigned size);
    return (4 << size) + 1;
  endfunction

  // Columns that start a product field take no carry from below
  function automatic prod_t field_starts(logic [1:0] size);
    prod_t out;
    for (int k = 0; k < ProdW; k++) begin
      out[k] = (k != 0) && ((k & ((16 << size) - 1)) == 0);
    end
    return out;
  endfunction

  // Decode
  assign op = ctl_i.op.mdu;

  always_comb begin
    signed_a = 1'b1;
    signed_b = 1'b1;
    negate   = 1'b0;
    from_vd  = 1'b0;
    add_vd   = 1'b0;
    add_vs2  = 1'b0;
    res_sel  = SelLow;
    unique case (op)
      MduMulh: res_sel = SelHigh;
      MduMulhu: begin
        res_sel  = SelHigh;
        signed_a = 1'b0;
        signed_b = 1'b0;
      end
      MduMulhsu: begin
        res_sel  = SelHigh;
        signed_b = 1'b0;
      end
      MduWmul: res_sel = SelWide;
      MduWmulu: begin
        res_sel  = SelWide;
        signed_a = 1'b0;
        signed_b = 1'b0;
      end
      MduWmulsu: begin
        res_sel  = SelWide;
        signed_b = 1'b0;
      end
      MduMacc: add_vd = 1'b1;
      MduNmsac: begin
        add_vd = 1'b1;
        negate = 1'b1;
      end
      MduMadd: begin
        from_vd = 1'b1;
        add_vs2 = 1'b1;
      end
      MduNmsub: begin
        from_vd = 1'b1;
        add_vs2 = 1'b1;
        negate  = 1'b1;
      end
      MduWmaccu: begin
        res_sel  = SelWide;
        add_vd   = 1'b1;
        signed_a = 1'b0;
        signed_b = 1'b0;
      end
      MduWmacc: begin
        res_sel = SelWide;
        add_vd  = 1'b1;
      end
      MduWmaccsu: begin
        res_sel  = SelWide;
        add_vd   = 1'b1;
        signed_a = 1'b0;
      end
      MduWmaccus: begin
        res_sel  = SelWide;
        add_vd   = 1'b1;
        signed_b = 1'b0;
      end
      MduSmul: res_sel = SelRound;
      default: res_sel = SelLow;
    endcase
  end

  // Operands: vs1 (or the scalar) is Booth-recoded, vs2 or vd is the multiplicand
  assign scalar_word = bv_simd_pkg::broadcast(ctl_i.scalar, ctl_i.sew);
  assign mul_b = ctl_i.use_scalar ? scalar_word : opnd_i.vs1;
  assign mul_a = from_vd ? opnd_i.vd : opnd_i.vs2;
  assign addend = add_vd ? opnd_i.vd : (add_vs2 ? opnd_i.vs2 : '0);

  // Booth partial products for each element size
  for (genvar s = 0; s < 4; s++) begin : g_booth
    localparam int unsigned ElemW = 8 << s;
    localparam int unsigned FieldW = 2 * ElemW;
    localparam int unsigned Elems = LaneW / ElemW;
    localparam int unsigned Digits = booth_digits(s);

    prod_t rows [Digits];
    prod_t negs;

    always_comb begin
      negs = '0;
      for (int j = 0; j < Digits; j++) rows[j] = '0;
      for (int e = 0; e < Elems; e++) begin
        logic [  ElemW:0] a_ext;
        logic [ElemW+2:0] b_ext;
        a_ext = {signed_a & mul_a[e*ElemW+ElemW-1], mul_a[e*ElemW+:ElemW]};
        b_ext = {{2{signed_b & mul_b[e*ElemW+ElemW-1]}}, mul_b[e*ElemW+:ElemW], 1'b0};
        for (int j = 0; j < Digits; j++) begin
          logic [2:0] triple;
          logic one;
          logic two;
          logic neg;
          logic [ElemW+1:0] magnitude;
          logic [ElemW+1:0] pp;
          logic [FieldW-1:0] placed;
          triple = b_ext[2*j+:3];
          one = triple[1] ^ triple[0];
          two = (triple == 3'b100) || (triple == 3'b011);
          neg = (triple[2] ^ negate) & (one | two);
          magnitude = one ? {a_ext[ElemW], a_ext} : (two ? {a_ext, 1'b0} : '0);
          pp = neg ? ~magnitude : magnitude;
          placed = {{(ElemW - 2) {pp[ElemW+1]}}, pp} << (2 * j);
          rows[j][e*FieldW+:FieldW] = placed;
          negs[e*FieldW+2*j] = neg;
        end
      end
    end
  end

  // Rows of the selected size; the last row holds the +1 of every negated digit
  always_comb begin
    for (int j = 0; j < TreeRows; j++) pp_rows[j] = '0;
    unique case (ctl_i.sew)
      2'd0: begin
        for (int j = 0; j < booth_digits(0); j++) pp_rows[j] = g_booth[0].rows[j];
        pp_rows[TreeRows-1] = g_booth[0].negs;
      end
      2'd1: begin
        for (int j = 0; j < booth_digits(1); j++) pp_rows[j] = g_booth[1].rows[j];
        pp_rows[TreeRows-1] = g_booth[1].negs;
      end
      2'd2: begin
        for (int j = 0; j < booth_digits(2); j++) pp_rows[j] = g_booth[2].rows[j];
        pp_rows[TreeRows-1] = g_booth[2].negs;
      end
      default: begin
        for (int j = 0; j < booth_digits(3); j++) pp_rows[j] = g_booth[3].rows[j];
        pp_rows[TreeRows-1] = g_booth[3].negs;
      end
    endcase
  end

  assign kill = field_starts(ctl_i.sew);

  bv_csa_tree #(
      .Rows (TreeRows),
      .Width(ProdW)
  ) u_tree (
      .rows_i (pp_rows),
      .kill_i (kill),
      .sum_o  (tree_sum),
      .carry_o(tree_carry)
  );

  // Cut 1: 250 live bits in the two tree rows, the 64-bit addend, valid and 14 control bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= ctl_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_i.valid) begin
      ctl1_q.sew    <= ctl_i.sew;
      ctl1_q.vxrm   <= ctl_i.vxrm;
      ctl1_q.sel    <= res_sel;
      ctl1_q.active <= opnd_i.active;
      sum1_q        <= tree_sum;
      carry1_q      <= tree_carry[ProdW-1:1];
      addend1_q     <= addend;
    end
  end

  // Addend or rounding row. A widening addend is already laid out like the product fields.
  always_comb begin
    add_row = '0;
    unique case (ctl1_q.sel)
      SelWide: add_row[LaneW-1:0] = addend1_q;
      SelRound: begin
        // rnu and rne add half an LSB here; rdn and rod add nothing
        if (!ctl1_q.vxrm[1]) begin
          unique case (ctl1_q.sew)
            2'd0: for (int e = 0; e < 8; e++) add_row[e*16+6] = 1'b1;
            2'd1: for (int e = 0; e < 4; e++) add_row[e*32+14] = 1'b1;
            2'd2: for (int e = 0; e < 2; e++) add_row[e*64+30] = 1'b1;
            default: add_row[62] = 1'b1;
          endcase
        end
      end
      default: begin
        unique case (ctl1_q.sew)
          2'd0: for (int e = 0; e < 8; e++) add_row[e*16+:8] = addend1_q[e*8+:8];
          2'd1: for (int e = 0; e < 4; e++) add_row[e*32+:16] = addend1_q[e*16+:16];
          2'd2: for (int e = 0; e < 2; e++) add_row[e*64+:32] = addend1_q[e*32+:32];
          default: add_row[63:0] = addend1_q;
        endcase
      end
    endcase
  end

  assign kill2 = field_starts(ctl1_q.sew);
  assign rows2[0] = sum1_q;
  assign rows2[1] = {carry1_q, 1'b0};
  assign rows2[2] = add_row;

  bv_csa_tree #(
      .Rows (3),
      .Width(ProdW)
  ) u_tree_addend (
      .rows_i (rows2),
      .kill_i (kill2),
      .sum_o  (sum2),
      .carry_o(carry2)
  );

  // Cut 2: 255 live bits in the two rows, valid and 14 control bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      ctl2_q   <= ctl1_q;
      sum2_q   <= sum2;
      carry2_q <= carry2[ProdW-1:1];
    end
  end

  // Partitioned carry-propagate add: a spare bit between 16-bit chunks kills or passes the carry
  assign carry_full = {carry2_q, 1'b0};

  always_comb begin
    spread_sum   = '0;
    spread_carry = '0;
    for (int c = 0; c < Chunks; c++) begin
      spread_sum[c*(ChunkW+1)+:ChunkW]   = sum2_q[c*ChunkW+:ChunkW];
      spread_carry[c*(ChunkW+1)+:ChunkW] = carry_full[c*ChunkW+:ChunkW];
      if (c < Chunks - 1) begin
        spread_sum[c*(ChunkW+1)+ChunkW] = ((c + 1) & ((1 << ctl2_q.sew) - 1)) != 0;
      end
    end
  end

  assign spread_total = spread_sum + spread_carry;

  always_comb begin
    for (int c = 0; c < Chunks; c++) begin
      product[c*ChunkW+:ChunkW] = spread_total[c*(ChunkW+1)+:ChunkW];
    end
  end

  // vsmul: shift by SEW-1, tie and jam corrections, saturation of -1 * -1
  bv_fxp_round #(
      .Width     (ProdW),
      .PreRounded(1'b1),
      .MinSize   (1)
  ) u_round (
      .value_i   (product),
      .shamt_i   ('0),
      .size_i    ({1'b0, ctl2_q.sew} + 3'd1),
      .vxrm_i    (ctl2_q.vxrm),
      .signed_i  (1'b1),
      .narrow_i  (1'b1),
      .saturate_i(1'b1),
      .active_i  ({{(ProdW / 8 - MaxElems) {1'b0}}, ctl2_q.active}),
      .data_o    (rounded),
      .sat_o     (round_sat)
  );

  // Low and high halves of every product field
  always_comb begin
    unique case (ctl2_q.sew)
      2'd0: begin
        for (int e = 0; e < 8; e++) begin
          prod_low[e*8+:8]  = product[e*16+:8];
          prod_high[e*8+:8] = product[e*16+8+:8];
        end
      end
      2'd1: begin
        for (int e = 0; e < 4; e++) begin
          prod_low[e*16+:16]  = product[e*32+:16];
          prod_high[e*16+:16] = product[e*32+16+:16];
        end
      end
      2'd2: begin
        for (int e = 0; e < 2; e++) begin
          prod_low[e*32+:32]  = product[e*64+:32];
          prod_high[e*32+:32] = product[e*64+32+:32];
        end
      end
      default: begin
        prod_low  = product[63:0];
        prod_high = product[127:64];
      end
    endcase
  end

  // Result select
  always_comb begin
    unique case (ctl2_q.sel)
      SelLow:   data3 = prod_low;
      SelHigh:  data3 = prod_high;
      SelRound: data3 = rounded[LaneW-1:0];
      default:  data3 = product[LaneW-1:0];
    endcase
  end

  // Cut 3, the result register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      data3_q  <= data3;
      vxsat3_q <= (ctl2_q.sel == SelRound) && round_sat;
    end
  end

  always_comb begin
    res_o        = '0;
    res_o.valid  = valid3_q;
    res_o.data   = data3_q;
    res_o.mask   = '0;
    res_o.vxsat  = vxsat3_q;
    res_o.fflags = '0;
  end

  assign unused_ctl = ^{ctl_i.tag, ctl_i.dst_wide, ctl_i.vs2_wide, ctl_i.narrow_hi, ctl_i.ext,
                        ctl_i.frm, opnd_i.v0, rounded[ProdW-1:LaneW], tree_carry[0], carry2[0]};

`ifndef SYNTHESIS
  logic ctl_known;
  assign ctl_known = !$isunknown({ctl_i.op, ctl_i.sew, ctl_i.use_scalar});

  a_no_divide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.valid |-> !(op inside {MduDivu, MduDiv, MduRemu, MduRem}));
  a_wide_sew :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.valid && res_sel == SelWide |-> ctl_i.sew != 2'd3);
  a_known_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |-> ctl_known);
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |-> ##3 res_o.valid);
  a_tree_carry_lsb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |-> !tree_carry[0]);
`endif

endmodule
