// Rounding right shift and saturating extract of packed fixed-point elements
//
// This is the shift and extract end of the extend, arithmetic, shift and extract chain in the
// study of packed-SIMD functional unit synthesis (section 3.2.1). One partitioned log shifter
// moves every element right by its own amount, guard and sticky bits come from a per-bit compare
// against the amount, and one partitioned incrementer rounds under vxrm. The result is then
// optionally narrowed to half width with saturation. With PreRounded set the shift is fixed at
// half the element width minus one and the caller has already added the rnu/rne half, so only
// the tie and jam corrections remain (vsmul).
module bv_fxp_round #(
    parameter int unsigned Width = 64,
    parameter bit PreRounded = 1'b0,
    parameter int unsigned MinSize = 0,
    localparam int unsigned NumSizes = $clog2(Width / 8) + 1,
    localparam int unsigned SizeW = $clog2(NumSizes),
    localparam int unsigned MaxElems = Width / 8
) (
    input  logic [   Width-1:0] value_i,
    input  logic [   Width-1:0] shamt_i,     // per element, low bits of its own slot
    input  logic [   SizeW-1:0] size_i,      // log2 of element bytes
    input  logic [         1:0] vxrm_i,
    input  logic                signed_i,
    input  logic                narrow_i,    // half-width result, packed in the low half
    input  logic                saturate_i,  // clip the narrowed result, else truncate
    input  logic [MaxElems-1:0] active_i,
    output logic [   Width-1:0] data_o,
    output logic                sat_o
);

  localparam int unsigned LogW = $clog2(Width);
  localparam int unsigned PosW = LogW + 1;

  typedef enum logic [1:0] {
    RoundNearestUp   = 2'd0,
    RoundNearestEven = 2'd1,
    RoundDown        = 2'd2,
    RoundOdd         = 2'd3
  } vxrm_e;

  logic [Width-1:0] rounded;
  logic [Width-1:0] size_data[NumSizes];
  logic [NumSizes-1:0] size_sat;

  if (PreRounded) begin : g_fixed
    logic [Width-1:0] size_rounded  [NumSizes];
    logic             unused_inputs;

    for (genvar s = 0; s < NumSizes; s++) begin : g_size
      localparam int unsigned ElemW = 8 << s;
      localparam int unsigned Elems = Width / ElemW;
      localparam int unsigned FixedShift = ElemW / 2 - 1;

      if (s < MinSize) begin : g_absent
        assign size_rounded[s] = '0;
      end else begin : g_present
        for (genvar e = 0; e < Elems; e++) begin : g_elem
          logic [ElemW-1:0] value;
          logic [ElemW-1:0] shifted;
          logic             low_zero;

          // The caller added the half for rnu and rne, so an exact tie shows as zero low bits
          assign value = value_i[e*ElemW+:ElemW];
          assign shifted = signed_i ? ElemW'($signed(value) >>> FixedShift) : value >> FixedShift;
          assign low_zero = (value[FixedShift-1:0] == '0);

          always_comb begin
            size_rounded[s][e*ElemW+:ElemW] = shifted;
            unique case (vxrm_e'(vxrm_i))
              RoundNearestEven: size_rounded[s][e*ElemW] = shifted[0] & ~low_zero;
              RoundOdd: size_rounded[s][e*ElemW] = shifted[0] | ~low_zero;
              default: size_rounded[s][e*ElemW] = shifted[0];
            endcase
          end
        end
      end
    end

    assign rounded = size_rounded[size_i];
    assign unused_inputs = ^{shamt_i, active_i};
  end else begin : g_variable
    logic [   Width-1:0][LogW-1:0] amount;
    logic [   Width-1:0][PosW-1:0] position;
    logic [   Width-1:0][PosW-1:0] elem_width;
    logic [   Width-1:0]           fill;
    logic [   Width-1:0]           shifted;
    logic [   Width-1:0]           guard_bits;
    logic [   Width-1:0]           sticky_bits;
    logic [MaxElems-1:0]           guard;
    logic [MaxElems-1:0]           sticky;
    logic [MaxElems-1:0]           lsb;
    logic [MaxElems-1:0]           round_up;
    logic [MaxElems-1:0]           unused_cout;

    // Per bit: the amount, position and width of the element that holds it
    for (genvar j = 0; j < Width; j++) begin : g_bit
      always_comb begin
        amount[j]     = '0;
        position[j]   = '0;
        elem_width[j] = '0;
        fill[j]       = 1'b0;
        for (int s = MinSize; s < NumSizes; s++) begin
          if (size_i == SizeW'(s)) begin
            for (int k = 0; k < s + 3; k++) begin
              amount[j][k] = shamt_i[(j&~((8<<s)-1))+k];
            end
            position[j]   = PosW'(j & ((8 << s) - 1));
            elem_width[j] = PosW'(8 << s);
            fill[j]       = signed_i & value_i[(j&~((8<<s)-1))+(8<<s)-1];
          end
        end
      end

      // Guard is bit amount-1 of the element and sticky covers the bits below it
      assign guard_bits[j] = value_i[j] && (amount[j] != '0) &&
          (position[j] + PosW'(1) == PosW'(amount[j]));
      assign sticky_bits[j] = value_i[j] && (position[j] + PosW'(1) < PosW'(amount[j]));
    end

    // Log shifter: a bit whose source lies past the element top takes the fill
    always_comb begin
      logic [  Width-1:0] level;
      logic [2*Width-1:0] padded;
      level = value_i;
      for (int k = 0; k < LogW; k++) begin
        padded = {{Width{1'b0}}, level};
        for (int j = 0; j < Width; j++) begin
          if (amount[j][k]) begin
            level[j] = (position[j] + PosW'(1 << k) < elem_width[j]) ? padded[j+(1<<k)] : fill[j];
          end
        end
      end
      shifted = level;
    end

    // Guard, sticky and LSB of every element
    for (genvar s = 0; s < NumSizes; s++) begin : g_reduce
      localparam int unsigned ElemW = 8 << s;
      localparam int unsigned Elems = Width / ElemW;
      logic [MaxElems-1:0] size_guard;
      logic [MaxElems-1:0] size_sticky;
      logic [MaxElems-1:0] size_lsb;
      for (genvar e = 0; e < MaxElems; e++) begin : g_elem
        if (e < Elems) begin : g_used
          assign size_guard[e]  = |guard_bits[e*ElemW+:ElemW];
          assign size_sticky[e] = |sticky_bits[e*ElemW+:ElemW];
          assign size_lsb[e]    = shifted[e*ElemW];
        end else begin : g_unused
          assign size_guard[e]  = 1'b0;
          assign size_sticky[e] = 1'b0;
          assign size_lsb[e]    = 1'b0;
        end
      end
    end

    always_comb begin
      guard  = '0;
      sticky = '0;
      lsb    = '0;
      unique case (size_i)
        2'd0: begin
          guard  = g_reduce[0].size_guard;
          sticky = g_reduce[0].size_sticky;
          lsb    = g_reduce[0].size_lsb;
        end
        2'd1: begin
          guard  = g_reduce[1].size_guard;
          sticky = g_reduce[1].size_sticky;
          lsb    = g_reduce[1].size_lsb;
        end
        2'd2: begin
          guard  = g_reduce[2].size_guard;
          sticky = g_reduce[2].size_sticky;
          lsb    = g_reduce[2].size_lsb;
        end
        default: begin
          guard  = g_reduce[3].size_guard;
          sticky = g_reduce[3].size_sticky;
          lsb    = g_reduce[3].size_lsb;
        end
      endcase
    end

    always_comb begin
      unique case (vxrm_e'(vxrm_i))
        RoundNearestUp: round_up = guard;
        RoundNearestEven: round_up = guard & (sticky | lsb);
        RoundDown: round_up = '0;
        default: round_up = ~lsb & (guard | sticky);
      endcase
    end

    bv_simd_add u_increment (
        .a_i   (shifted),
        .b_i   ('0),
        .cin_i (round_up),
        .size_i(size_i),
        .sum_o (rounded),
        .cout_o(unused_cout)
    );

`ifndef SYNTHESIS
    initial begin
      a_lane_width : assert (Width == 64);
    end
`endif
  end

  // Saturating extract
  for (genvar s = 0; s < NumSizes; s++) begin : g_size
    localparam int unsigned ElemW = 8 << s;
    localparam int unsigned HalfW = ElemW / 2;
    localparam int unsigned Elems = Width / ElemW;

    if (s < MinSize) begin : g_absent
      assign size_data[s] = '0;
      assign size_sat[s]  = 1'b0;
    end else begin : g_present
      logic [Width/2-1:0] packed_half;
      logic [  Elems-1:0] sat;

      for (genvar e = 0; e < Elems; e++) begin : g_elem
        logic [ElemW-1:0] value;
        logic             clip_high;
        logic             clip_low;
        logic [HalfW-1:0] narrow;

        assign value = rounded[e*ElemW+:ElemW];
        assign clip_high = signed_i ? (~value[ElemW-1] && (value[ElemW-2:HalfW-1] != '0))
                                    : (value[ElemW-1:HalfW] != '0);
        assign clip_low = signed_i && value[ElemW-1] && (value[ElemW-2:HalfW-1] != '1);

        always_comb begin
          narrow = value[HalfW-1:0];
          if (saturate_i && clip_high) begin
            narrow = signed_i ? {1'b0, {(HalfW - 1) {1'b1}}} : '1;
          end else if (saturate_i && clip_low) begin
            narrow = {1'b1, {(HalfW - 1) {1'b0}}};
          end
        end

        assign sat[e] = narrow_i && saturate_i && (clip_high || clip_low) && active_i[e];
        assign packed_half[e*HalfW+:HalfW] = narrow;
      end

      assign size_data[s] = narrow_i ? {{(Width / 2) {1'b0}}, packed_half} : rounded;
      assign size_sat[s]  = |sat;
    end
  end

  assign data_o = size_data[size_i];
  assign sat_o  = size_sat[size_i];

`ifndef SYNTHESIS
  always_comb begin
    a_sat_needs_clip : assert final (!sat_o || (narrow_i && saturate_i));
  end
`endif

endmodule
