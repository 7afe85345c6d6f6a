// Integer ALU datapath of one 64-bit lane
//
// The lane has one stage. Operands are prepared first: the scalar is broadcast at SEW and narrow
// operands are extended to the working width. One partitioned adder then serves add, subtract,
// carry, compare, min/max, averaging and saturating ops, and the shared rounding shifter serves
// every right shift, including vssrl/vssra, vnsrl/vnsra and vnclip(u). The result is registered.
// The operation is decoded a cycle early from the step the sequencer will issue next, so the
// stage starts from registered controls and a registered scalar.
module bv_alu_lane #(
    parameter type ctl_t  = bv_pkg::bv_lane_ctl_t,
    parameter type opnd_t = bv_pkg::bv_lane_opnd_t,
    parameter type res_t  = bv_pkg::bv_lane_res_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  ctl_t  ctl_i,
    input  ctl_t  ctl_next_i,
    input  opnd_t opnd_i,
    output res_t  res_o
);

  import bv_pkg::*;
  import bv_simd_pkg::*;

  localparam logic [1:0] VxrmRdn = 2'd2;

  // Result groups of the final select
  typedef enum logic [3:0] {
    ResSum,
    ResLogic,
    ResShiftLeft,
    ResShiftRight,
    ResNarrow,
    ResMinMax,
    ResMerge,
    ResMove,
    ResExtend,
    ResAverage,
    ResSaturate,
    ResMask
  } res_sel_e;

  // Controls of one step, decoded in the cycle before it issues
  typedef struct packed {
    bv_alu_op_e op;
    logic [1:0] sew;
    logic [1:0] wsize;
    logic [1:0] ext_size;
    logic       widening;
    logic       narrowing;
    logic       sign_ext;
    logic       subtract;
    logic       reverse;
    logic       carry_from_v0;
    logic       signed_op;
    logic       use_scalar;
    logic       vs2_wide;
    logic       shift_saturate;
    logic [1:0] shift_vxrm;
    logic [1:0] vxrm;
    res_sel_e   res_sel;
  } dec_t;

  dec_t             dec_q;
  word_t            scalar_q;
  bv_alu_op_e       op;
  logic       [1:0] sew;
  logic       [1:0] wsize;
  logic             widening;
  logic             narrowing;
  logic             sign_ext;
  logic             subtract;
  logic             reverse;
  logic             carry_from_v0;
  logic             signed_op;
  res_sel_e         res_sel;

  word_t            scalar_word;
  word_t            src1;
  word_t            opa;
  word_t            opb;
  word_t            add_a;
  word_t            add_b;
  elem_bits_t       add_cin;
  word_t            sum;
  elem_bits_t       cout;
  elem_bits_t       elems;

  elem_bits_t       top_a;
  elem_bits_t       top_b;
  elem_bits_t       top_sum;
  elem_bits_t       overflow;
  elem_bits_t       less_unsigned;
  elem_bits_t       less_signed;
  elem_bits_t       equal;
  elem_bits_t       compare;

  elem_bits_t       pick_a;
  word_t            minmax;
  word_t            logic_res;
  word_t            shift_left;

  logic             shift_signed;
  logic             shift_saturate;
  logic       [1:0] shift_vxrm;
  word_t            shift_right;
  logic             clip_sat;

  elem_bits_t       avg_top;
  elem_bits_t       avg_round;
  word_t            avg_half;
  word_t            average;
  elem_bits_t       unused_avg_cout;

  elem_bits_t       sat_elem;
  word_t            sat_value;
  word_t            sat_spread;
  word_t            saturated;

  word_t            data_next;
  elem_bits_t       mask_next;
  logic             vxsat_next;

  logic             valid_q;
  word_t            data_q;
  elem_bits_t       mask_q;
  logic             vxsat_q;
  logic             unused_ctl;

  // Element i of the packed source at src_size moves to element i at dst_size
  function automatic word_t extend_packed(word_t src, logic [1:0] src_size, logic [1:0] dst_size,
                                          logic sign);
    word_t out;
    logic [3:0] sizes;
    sizes = {dst_size, src_size};
    out   = src;
    unique case (sizes)
      4'b01_00: begin
        for (int i = 0; i < 4; i++) out[i*16+:16] = {{8{sign & src[i*8+7]}}, src[i*8+:8]};
      end
      4'b10_00: begin
        for (int i = 0; i < 2; i++) out[i*32+:32] = {{24{sign & src[i*8+7]}}, src[i*8+:8]};
      end
      4'b10_01: begin
        for (int i = 0; i < 2; i++) out[i*32+:32] = {{16{sign & src[i*16+15]}}, src[i*16+:16]};
      end
      4'b11_00: out = {{56{sign & src[7]}}, src[7:0]};
      4'b11_01: out = {{48{sign & src[15]}}, src[15:0]};
      4'b11_10: out = {{32{sign & src[31]}}, src[31:0]};
      default:  out = src;
    endcase
    return out;
  endfunction

  function automatic word_t shift_left_simd(word_t value, word_t amount, logic [1:0] size);
    word_t out;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e*8+:8] = value[e*8+:8] << amount[e*8+:3];
      2'd1: for (int e = 0; e < 4; e++) out[e*16+:16] = value[e*16+:16] << amount[e*16+:4];
      2'd2: for (int e = 0; e < 2; e++) out[e*32+:32] = value[e*32+:32] << amount[e*32+:5];
      default: out = value << amount[5:0];
    endcase
    return out;
  endfunction

  // Most negative element where the bit is set, most positive where it is clear
  function automatic word_t signed_limit(elem_bits_t negative, logic [1:0] size);
    word_t out;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e*8+:8] = {negative[e], {7{~negative[e]}}};
      2'd1: for (int e = 0; e < 4; e++) out[e*16+:16] = {negative[e], {15{~negative[e]}}};
      2'd2: for (int e = 0; e < 2; e++) out[e*32+:32] = {negative[e], {31{~negative[e]}}};
      default: out = {negative[0], {63{~negative[0]}}};
    endcase
    return out;
  endfunction

  // Drop bit 0 of every element and shift in its extra top bit
  function automatic word_t halve_elems(word_t value, elem_bits_t top, logic [1:0] size);
    word_t out;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e*8+:8] = {top[e], value[e*8+1+:7]};
      2'd1: for (int e = 0; e < 4; e++) out[e*16+:16] = {top[e], value[e*16+1+:15]};
      2'd2: for (int e = 0; e < 2; e++) out[e*32+:32] = {top[e], value[e*32+1+:31]};
      default: out = {top[0], value[63:1]};
    endcase
    return out;
  endfunction

  function automatic elem_bits_t low_bits(word_t value, logic [1:0] size, int unsigned bit_pos);
    elem_bits_t out;
    out = '0;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e] = value[e*8+bit_pos];
      2'd1: for (int e = 0; e < 4; e++) out[e] = value[e*16+bit_pos];
      2'd2: for (int e = 0; e < 2; e++) out[e] = value[e*32+bit_pos];
      default: out[0] = value[bit_pos];
    endcase
    return out;
  endfunction

  // Decode, from the operation and shape fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dec_t decode(ctl_t ctl);
    dec_t d;
    d            = '0;
    d.op         = ctl.op.alu;
    d.sew        = ctl.sew;
    d.use_scalar = ctl.use_scalar;
    d.vs2_wide   = ctl.vs2_wide;
    d.vxrm       = ctl.vxrm;
    d.res_sel    = ResSum;
    unique case (d.op)
      AluAdd:                d.res_sel = ResSum;
      AluSub:                d.subtract = 1'b1;
      AluRsub: begin
        d.subtract = 1'b1;
        d.reverse  = 1'b1;
      end
      AluAnd, AluOr, AluXor: d.res_sel = ResLogic;
      AluSll:                d.res_sel = ResShiftLeft;
      AluSrl:                d.res_sel = ResShiftRight;
      AluSra: begin
        d.res_sel   = ResShiftRight;
        d.signed_op = 1'b1;
      end
      AluMinu, AluMaxu: begin
        d.res_sel  = ResMinMax;
        d.subtract = 1'b1;
      end
      AluMin, AluMax: begin
        d.res_sel   = ResMinMax;
        d.subtract  = 1'b1;
        d.signed_op = 1'b1;
      end
      AluMerge:              d.res_sel = ResMerge;
      AluMv:                 d.res_sel = ResMove;
      AluAdc:                d.carry_from_v0 = 1'b1;
      AluSbc: begin
        d.subtract      = 1'b1;
        d.carry_from_v0 = 1'b1;
      end
      AluMadc: begin
        d.res_sel       = ResMask;
        d.carry_from_v0 = 1'b1;
      end
      AluMsbc: begin
        d.res_sel       = ResMask;
        d.subtract      = 1'b1;
        d.carry_from_v0 = 1'b1;
      end
      AluMseq, AluMsne, AluMsltu, AluMsleu, AluMsgtu: begin
        d.res_sel  = ResMask;
        d.subtract = 1'b1;
      end
      AluMslt, AluMsle, AluMsgt: begin
        d.res_sel  = ResMask;
        d.subtract = 1'b1;
      end
      AluZext:               d.res_sel = ResExtend;
      AluSext: begin
        d.res_sel  = ResExtend;
        d.sign_ext = 1'b1;
      end
      AluWaddu:              d.widening = 1'b1;
      AluWadd: begin
        d.widening = 1'b1;
        d.sign_ext = 1'b1;
      end
      AluWsubu: begin
        d.widening = 1'b1;
        d.subtract = 1'b1;
      end
      AluWsub: begin
        d.widening = 1'b1;
        d.subtract = 1'b1;
        d.sign_ext = 1'b1;
      end
      AluNsrl: begin
        d.res_sel   = ResNarrow;
        d.narrowing = 1'b1;
      end
      AluNsra, AluNclip: begin
        d.res_sel   = ResNarrow;
        d.narrowing = 1'b1;
        d.signed_op = 1'b1;
      end
      AluNclipu: begin
        d.res_sel   = ResNarrow;
        d.narrowing = 1'b1;
      end
      AluAaddu:              d.res_sel = ResAverage;
      AluAadd: begin
        d.res_sel   = ResAverage;
        d.signed_op = 1'b1;
      end
      AluAsubu: begin
        d.res_sel  = ResAverage;
        d.subtract = 1'b1;
      end
      AluAsub: begin
        d.res_sel   = ResAverage;
        d.subtract  = 1'b1;
        d.signed_op = 1'b1;
      end
      AluSaddu:              d.res_sel = ResSaturate;
      AluSadd: begin
        d.res_sel   = ResSaturate;
        d.signed_op = 1'b1;
      end
      AluSsubu: begin
        d.res_sel  = ResSaturate;
        d.subtract = 1'b1;
      end
      AluSsub: begin
        d.res_sel   = ResSaturate;
        d.subtract  = 1'b1;
        d.signed_op = 1'b1;
      end
      AluSsrl:               d.res_sel = ResShiftRight;
      AluSsra: begin
        d.res_sel   = ResShiftRight;
        d.signed_op = 1'b1;
      end
      default:               d.res_sel = ResSum;
    endcase

    // Working element size: 2 * SEW for widening and narrowing ops
    d.wsize          = ctl.sew + {1'b0, d.widening | d.narrowing};
    d.ext_size       = ctl.sew - ctl.ext;
    d.shift_saturate = (d.op == AluNclip) || (d.op == AluNclipu);
    d.shift_vxrm     = (d.op inside {AluSsrl, AluSsra, AluNclip, AluNclipu}) ? ctl.vxrm : VxrmRdn;
    return d;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
    end else begin
      dec_q <= decode(ctl_next_i);
    end
  end

  always_ff @(posedge clk_i) begin
    scalar_q <= broadcast(ctl_next_i.scalar, ctl_next_i.sew);
  end

  assign op            = dec_q.op;
  assign sew           = dec_q.sew;
  assign wsize         = dec_q.wsize;
  assign widening      = dec_q.widening;
  assign narrowing     = dec_q.narrowing;
  assign sign_ext      = dec_q.sign_ext;
  assign subtract      = dec_q.subtract;
  assign reverse       = dec_q.reverse;
  assign carry_from_v0 = dec_q.carry_from_v0;
  assign signed_op     = dec_q.signed_op;
  assign res_sel       = dec_q.res_sel;
  assign elems         = elem_mask(wsize);

  // Operand preparation
  assign scalar_word   = scalar_q;
  assign src1          = dec_q.use_scalar ? scalar_word : opnd_i.vs1;

  always_comb begin
    opb = src1;
    if (widening) begin
      opb = extend_packed(src1, sew, wsize, sign_ext);
    end else if (narrowing) begin
      opb = extend_packed(src1, sew, wsize, 1'b0);
    end

    opa = opnd_i.vs2;
    if (widening && !dec_q.vs2_wide) begin
      opa = extend_packed(opnd_i.vs2, sew, wsize, sign_ext);
    end else if (res_sel == ResExtend) begin
      opa = extend_packed(opnd_i.vs2, dec_q.ext_size, sew, sign_ext);
    end
  end

  // Partitioned add and subtract
  always_comb begin
    add_a   = reverse ? opb : opa;
    add_b   = reverse ? opa : opb;
    add_cin = '0;
    if (subtract) begin
      add_b   = ~add_b;
      add_cin = carry_from_v0 ? ~opnd_i.v0 : '1;
    end else if (carry_from_v0) begin
      add_cin = opnd_i.v0;
    end
  end

  bv_simd_add u_add (
      .a_i   (add_a),
      .b_i   (add_b),
      .cin_i (add_cin),
      .size_i(wsize),
      .sum_o (sum),
      .cout_o(cout)
  );

  // Element flags
  assign top_a         = top_bits(add_a, wsize);
  assign top_b         = top_bits(add_b, wsize);
  assign top_sum       = top_bits(sum, wsize);
  assign overflow      = (top_a ~^ top_b) & (top_sum ^ top_a);
  assign less_unsigned = ~cout;
  assign less_signed   = top_sum ^ overflow;
  assign equal         = zero_elems(opa ^ opb, wsize);

  always_comb begin
    unique case (op)
      AluMseq:  compare = equal;
      AluMsne:  compare = ~equal;
      AluMsltu: compare = less_unsigned;
      AluMslt:  compare = less_signed;
      AluMsleu: compare = less_unsigned | equal;
      AluMsle:  compare = less_signed | equal;
      AluMsgtu: compare = ~(less_unsigned | equal);
      AluMsgt:  compare = ~(less_signed | equal);
      AluMadc:  compare = cout;
      AluMsbc:  compare = ~cout;
      default:  compare = '0;
    endcase
  end

  // Min and max
  always_comb begin
    unique case (op)
      AluMinu: pick_a = less_unsigned;
      AluMin:  pick_a = less_signed;
      AluMaxu: pick_a = ~less_unsigned;
      default: pick_a = ~less_signed;
    endcase
  end

  assign minmax = (expand_bits(pick_a, wsize) & opa) | (~expand_bits(pick_a, wsize) & opb);

  // Logic and left shift
  always_comb begin
    unique case (op)
      AluAnd:  logic_res = opa & opb;
      AluOr:   logic_res = opa | opb;
      default: logic_res = opa ^ opb;
    endcase
  end

  assign shift_left     = shift_left_simd(opa, opb, wsize);

  // Right shifts, rounding shifts and clips
  assign shift_signed   = signed_op;
  assign shift_saturate = dec_q.shift_saturate;
  assign shift_vxrm     = dec_q.shift_vxrm;

  bv_fxp_round #(
      .Width(LaneW)
  ) u_round (
      .value_i   (opa),
      .shamt_i   (opb),
      .size_i    (wsize),
      .vxrm_i    (shift_vxrm),
      .signed_i  (shift_signed),
      .narrow_i  (narrowing),
      .saturate_i(shift_saturate),
      .active_i  (opnd_i.active),
      .data_o    (shift_right),
      .sat_o     (clip_sat)
  );

  // Averaging: the sum is one bit wider than the element, then halved and rounded.
  // The extra top bit is the sign (or the carry) of the widened sum.
  assign avg_top = (signed_op ? top_a ^ top_b : {MaxElems{subtract}}) ^ cout;

  always_comb begin
    elem_bits_t bit0;
    elem_bits_t bit1;
    bit0 = low_bits(sum, wsize, 0);
    bit1 = low_bits(sum, wsize, 1);
    unique case (dec_q.vxrm)
      2'd0: avg_round = bit0;
      2'd1: avg_round = bit0 & bit1;
      2'd2: avg_round = '0;
      default: avg_round = bit0 & ~bit1;
    endcase
  end

  assign avg_half = halve_elems(sum, avg_top, wsize);

  bv_simd_add u_round_add (
      .a_i   (avg_half),
      .b_i   ('0),
      .cin_i (avg_round),
      .size_i(wsize),
      .sum_o (average),
      .cout_o(unused_avg_cout)
  );

  // Saturating add and subtract
  always_comb begin
    if (signed_op) begin
      sat_elem  = overflow;
      sat_value = signed_limit(top_a, wsize);
    end else begin
      sat_elem  = subtract ? ~cout : cout;
      sat_value = subtract ? '0 : '1;
    end
  end

  assign sat_spread = expand_bits(sat_elem, wsize);
  assign saturated  = (sat_spread & sat_value) | (~sat_spread & sum);

  // Result select
  always_comb begin
    data_next  = sum;
    mask_next  = '0;
    vxsat_next = 1'b0;
    unique case (res_sel)
      ResLogic: data_next = logic_res;
      ResShiftLeft: data_next = shift_left;
      ResShiftRight: data_next = shift_right;
      ResNarrow: begin
        data_next  = {2{shift_right[31:0]}};
        vxsat_next = clip_sat;
      end
      ResMinMax: data_next = minmax;
      ResMerge:
      data_next = (expand_bits(opnd_i.v0, wsize) & opb) | (~expand_bits(opnd_i.v0, wsize) & opa);
      ResMove: data_next = opb;
      ResExtend: data_next = opa;
      ResAverage: data_next = average;
      ResSaturate: begin
        data_next  = saturated;
        vxsat_next = |(sat_elem & opnd_i.active & elems);
      end
      ResMask: begin
        data_next = '0;
        mask_next = compare & elems;
      end
      default: data_next = sum;
    endcase
  end

  // Result register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= ctl_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_i.valid) begin
      data_q  <= data_next;
      mask_q  <= mask_next;
      vxsat_q <= vxsat_next;
    end
  end

  always_comb begin
    res_o        = '0;
    res_o.valid  = valid_q;
    res_o.data   = data_q;
    res_o.mask   = mask_q;
    res_o.vxsat  = vxsat_q;
    res_o.fflags = '0;
  end

  assign unused_ctl = ^{
    ctl_i.tag,
    ctl_i.narrow_hi,
    ctl_i.frm,
    ctl_i.scalar,
    ctl_next_i.valid,
    ctl_next_i.tag,
    ctl_next_i.dst_wide,
    ctl_next_i.narrow_hi,
    ctl_next_i.frm,
    opnd_i.vd
  };

`ifndef SYNTHESIS
  logic ctl_known;
  assign ctl_known = !$isunknown({ctl_i.op, ctl_i.sew, ctl_i.use_scalar});

  a_sew_widening :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.valid && (widening || narrowing) |-> ctl_i.sew != 2'd3);
  a_wide_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.valid |-> ctl_i.dst_wide == widening);
  a_ext_factor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.valid && res_sel == ResExtend |-> ctl_i.ext != 2'd0 && ctl_i.ext <= ctl_i.sew);
  a_known_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |-> ctl_known);
  // The step that issues is the one decoded a cycle ahead
  a_decoded_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |-> dec_q == decode(ctl_i));
  a_scalar_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.valid && dec_q.use_scalar |-> scalar_q == broadcast(
      ctl_i.scalar, ctl_i.sew
  ));
  a_result_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |=> res_o.valid);
  a_no_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_o.valid |-> res_o.fflags == '0);
`endif

endmodule
