// OP-V arithmetic table: funct3, funct6 and the unary selector to unit, op and operand shape
module bv_decode_opv
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
(
    input logic [31:12] insn_i,
    output bv_opv_dec_t dec_o
);

  // Operand forms
  localparam logic [2:0] FormV = 3'b001;
  localparam logic [2:0] FormX = 3'b010;  // .vx or .vf
  localparam logic [2:0] FormI = 3'b100;
  localparam logic [2:0] FormVX = FormV | FormX;
  localparam logic [2:0] FormVXI = FormV | FormX | FormI;
  localparam logic [2:0] FormXI = FormX | FormI;

  // funct3 categories
  localparam logic [2:0] F3Ivv = 3'b000;
  localparam logic [2:0] F3Fvv = 3'b001;
  localparam logic [2:0] F3Mvv = 3'b010;
  localparam logic [2:0] F3Ivi = 3'b011;
  localparam logic [2:0] F3Ivx = 3'b100;
  localparam logic [2:0] F3Fvf = 3'b101;
  localparam logic [2:0] F3Mvx = 3'b110;

  logic           [5:0] funct6;
  logic           [2:0] funct3;
  logic           [4:0] vs1_field;
  logic           [4:0] vs2_field;
  logic                 vm;
  logic           [2:0] form;
  bv_scalar_src_e       scalar_src;
  logic                 int_class;
  logic                 mul_class;
  logic                 fp_class;

  assign funct6 = insn_i[31:26];
  assign vm = insn_i[25];
  assign vs2_field = insn_i[24:20];
  assign vs1_field = insn_i[19:15];
  assign funct3 = insn_i[14:12];

  assign int_class = (funct3 == F3Ivv) || (funct3 == F3Ivx) || (funct3 == F3Ivi);
  assign mul_class = (funct3 == F3Mvv) || (funct3 == F3Mvx);
  assign fp_class = (funct3 == F3Fvv) || (funct3 == F3Fvf);

  always_comb begin
    unique case (funct3)
      F3Ivv, F3Fvv, F3Mvv: form = FormV;
      F3Ivi: form = FormI;
      default: form = FormX;
    endcase
    unique case (funct3)
      F3Ivx, F3Mvx: scalar_src = ScX;
      F3Fvf: scalar_src = ScF;
      F3Ivi: scalar_src = ScSimm;
      default: scalar_src = ScNone;
    endcase
  end

  // Element-wise op with vs2 and vs1 or a scalar
  function automatic bv_opv_dec_t shape(bv_unit_e unit, logic [6:0] op, logic [2:0] forms,
                                        logic [2:0] insn_form, bv_scalar_src_e src);
    bv_opv_dec_t d;
    d = '0;
    d.unit = unit;
    d.op = op;
    d.reserved = ((forms & insn_form) == '0);
    d.vd_kind = OpdVec;
    d.vs2_kind = OpdVec;
    d.vs1_kind = (insn_form == FormV) ? OpdVec : OpdNone;
    d.scalar_src = (insn_form == FormV) ? ScNone : src;
    return d;
  endfunction

  function automatic bv_opv_dec_t widen(bv_opv_dec_t d_in, logic wide_vs2);
    bv_opv_dec_t d;
    d = d_in;
    d.dst_wide = 1'b1;
    d.vd_eew = 3'sd1;
    d.vs2_wide = wide_vs2;
    d.vs2_eew = wide_vs2 ? 3'sd1 : 3'sd0;
    return d;
  endfunction

  function automatic bv_opv_dec_t narrow(bv_opv_dec_t d_in);
    bv_opv_dec_t d;
    d = d_in;
    d.vs2_wide = 1'b1;
    d.vs2_eew = 3'sd1;
    return d;
  endfunction

  function automatic bv_opv_dec_t mask_dst(bv_opv_dec_t d_in);
    bv_opv_dec_t d;
    d = d_in;
    d.vd_kind = OpdMask;
    d.use_vd = 1'b1;
    return d;
  endfunction

  function automatic bv_opv_dec_t reduce(bv_opv_dec_t d_in, logic wide);
    bv_opv_dec_t d;
    d = d_in;
    d.vd_kind = OpdElem;
    d.vs1_kind = OpdElem;
    d.vd_eew = wide ? 3'sd1 : 3'sd0;
    d.vs1_eew = d.vd_eew;
    d.dst_wide = wide;
    d.reduction = 1'b1;
    d.vstart_zero = 1'b1;
    return d;
  endfunction

  function automatic bv_opv_dec_t fp(bv_opv_dec_t d_in, bv_fp_rule_e rule);
    bv_opv_dec_t d;
    d = d_in;
    d.fp_rule = rule;
    return d;
  endfunction

  // Integer table
  function automatic bv_opv_dec_t dec_int(logic [5:0] f6, logic [2:0] fm, bv_scalar_src_e src,
                                          logic vm_bit, logic [4:0] vs2);
    bv_opv_dec_t d;
    d = '0;
    d.reserved = 1'b1;
    unique case (f6)
      6'b000000: d = shape(UnitAlu, 7'(AluAdd), FormVXI, fm, src);
      6'b000010: d = shape(UnitAlu, 7'(AluSub), FormVX, fm, src);
      6'b000011: d = shape(UnitAlu, 7'(AluRsub), FormXI, fm, src);
      6'b000100: d = shape(UnitAlu, 7'(AluMinu), FormVX, fm, src);
      6'b000101: d = shape(UnitAlu, 7'(AluMin), FormVX, fm, src);
      6'b000110: d = shape(UnitAlu, 7'(AluMaxu), FormVX, fm, src);
      6'b000111: d = shape(UnitAlu, 7'(AluMax), FormVX, fm, src);
      6'b001001: d = shape(UnitAlu, 7'(AluAnd), FormVXI, fm, src);
      6'b001010: d = shape(UnitAlu, 7'(AluOr), FormVXI, fm, src);
      6'b001011: d = shape(UnitAlu, 7'(AluXor), FormVXI, fm, src);
      6'b001100: begin
        d = shape(UnitPerm, (fm == FormV) ? 7'(PrmRgather) : 7'(PrmRgatherVx), FormVXI, fm, src);
        d.no_ovl_vs1 = 1'b1;
        d.no_ovl_vs2 = 1'b1;
        d.long_op = 1'b1;
        if (fm == FormI) begin
          d.scalar_src = ScUimm;
        end
      end
      6'b001110: begin
        if (fm == FormV) begin
          d = shape(UnitPerm, 7'(PrmRgatherei16), FormV, fm, src);
          d.ei16 = 1'b1;
          d.no_ovl_vs1 = 1'b1;
          d.long_op = 1'b1;
        end else begin
          d = shape(UnitPerm, 7'(PrmSlideup), FormXI, fm, src);
          d.scalar_src = (fm == FormI) ? ScUimm : ScX;
        end
        d.no_ovl_vs2 = 1'b1;
      end
      6'b001111: begin
        d = shape(UnitPerm, 7'(PrmSlidedown), FormXI, fm, src);
        if (fm == FormI) begin
          d.scalar_src = ScUimm;
        end
      end
      6'b010000: begin
        d = shape(UnitAlu, 7'(AluAdc), FormVXI, fm, src);
        d.vm_zero = 1'b1;
      end
      6'b010001: d = mask_dst(shape(UnitAlu, 7'(AluMadc), FormVXI, fm, src));
      6'b010010: begin
        d = shape(UnitAlu, 7'(AluSbc), FormVX, fm, src);
        d.vm_zero = 1'b1;
      end
      6'b010011: d = mask_dst(shape(UnitAlu, 7'(AluMsbc), FormVX, fm, src));
      6'b010111: begin
        if (vm_bit) begin
          d = shape(UnitAlu, 7'(AluMv), FormVXI, fm, src);
          d.vs2_kind = OpdNone;
          d.reserved = (vs2 != '0);
        end else begin
          d = shape(UnitAlu, 7'(AluMerge), FormVXI, fm, src);
        end
      end
      6'b011000: d = mask_dst(shape(UnitAlu, 7'(AluMseq), FormVXI, fm, src));
      6'b011001: d = mask_dst(shape(UnitAlu, 7'(AluMsne), FormVXI, fm, src));
      6'b011010: d = mask_dst(shape(UnitAlu, 7'(AluMsltu), FormVX, fm, src));
      6'b011011: d = mask_dst(shape(UnitAlu, 7'(AluMslt), FormVX, fm, src));
      6'b011100: d = mask_dst(shape(UnitAlu, 7'(AluMsleu), FormVXI, fm, src));
      6'b011101: d = mask_dst(shape(UnitAlu, 7'(AluMsle), FormVXI, fm, src));
      6'b011110: d = mask_dst(shape(UnitAlu, 7'(AluMsgtu), FormXI, fm, src));
      6'b011111: d = mask_dst(shape(UnitAlu, 7'(AluMsgt), FormXI, fm, src));
      6'b100000: d = shape(UnitAlu, 7'(AluSaddu), FormVXI, fm, src);
      6'b100001: d = shape(UnitAlu, 7'(AluSadd), FormVXI, fm, src);
      6'b100010: d = shape(UnitAlu, 7'(AluSsubu), FormVX, fm, src);
      6'b100011: d = shape(UnitAlu, 7'(AluSsub), FormVX, fm, src);
      6'b100101: begin
        d = shape(UnitAlu, 7'(AluSll), FormVXI, fm, src);
        if (fm == FormI) begin
          d.scalar_src = ScUimm;
        end
      end
      6'b100111: begin
        if (fm == FormI) begin
          // vmv<nr>r.v, simm5 holds nr - 1
          d = shape(UnitPerm, 7'(PrmMvNr), FormI, fm, src);
          d.scalar_src = ScNone;
          d.nr_move = 1'b1;
          d.vm_one = 1'b1;
        end else begin
          d = shape(UnitMdu, 7'(MduSmul), FormVX, fm, src);
        end
      end
      6'b101000, 6'b101001, 6'b101010, 6'b101011: begin
        unique case (f6[1:0])
          2'b00:   d = shape(UnitAlu, 7'(AluSrl), FormVXI, fm, src);
          2'b01:   d = shape(UnitAlu, 7'(AluSra), FormVXI, fm, src);
          2'b10:   d = shape(UnitAlu, 7'(AluSsrl), FormVXI, fm, src);
          default: d = shape(UnitAlu, 7'(AluSsra), FormVXI, fm, src);
        endcase
        if (fm == FormI) begin
          d.scalar_src = ScUimm;
        end
      end
      6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        unique case (f6[1:0])
          2'b00:   d = narrow(shape(UnitAlu, 7'(AluNsrl), FormVXI, fm, src));
          2'b01:   d = narrow(shape(UnitAlu, 7'(AluNsra), FormVXI, fm, src));
          2'b10:   d = narrow(shape(UnitAlu, 7'(AluNclipu), FormVXI, fm, src));
          default: d = narrow(shape(UnitAlu, 7'(AluNclip), FormVXI, fm, src));
        endcase
        if (fm == FormI) begin
          d.scalar_src = ScUimm;
        end
      end
      6'b110000: d = reduce(shape(UnitPerm, 7'(PrmWredsumu), FormV, fm, src), 1'b1);
      6'b110001: d = reduce(shape(UnitPerm, 7'(PrmWredsum), FormV, fm, src), 1'b1);
      default:   d.reserved = 1'b1;
    endcase
    return d;
  endfunction

  // OPM table: reductions, integer multiply and divide, mask ops, scalar moves
  function automatic bv_opv_dec_t dec_mul(logic [5:0] f6, logic [2:0] fm, bv_scalar_src_e src,
                                          logic [4:0] vs1, logic [4:0] vs2);
    bv_opv_dec_t d;
    d = '0;
    d.reserved = 1'b1;
    unique case (f6)
      6'b000000: d = reduce(shape(UnitPerm, 7'(PrmRedsum), FormV, fm, src), 1'b0);
      6'b000001: d = reduce(shape(UnitPerm, 7'(PrmRedand), FormV, fm, src), 1'b0);
      6'b000010: d = reduce(shape(UnitPerm, 7'(PrmRedor), FormV, fm, src), 1'b0);
      6'b000011: d = reduce(shape(UnitPerm, 7'(PrmRedxor), FormV, fm, src), 1'b0);
      6'b000100: d = reduce(shape(UnitPerm, 7'(PrmRedminu), FormV, fm, src), 1'b0);
      6'b000101: d = reduce(shape(UnitPerm, 7'(PrmRedmin), FormV, fm, src), 1'b0);
      6'b000110: d = reduce(shape(UnitPerm, 7'(PrmRedmaxu), FormV, fm, src), 1'b0);
      6'b000111: d = reduce(shape(UnitPerm, 7'(PrmRedmax), FormV, fm, src), 1'b0);
      6'b001000: d = shape(UnitAlu, 7'(AluAaddu), FormVX, fm, src);
      6'b001001: d = shape(UnitAlu, 7'(AluAadd), FormVX, fm, src);
      6'b001010: d = shape(UnitAlu, 7'(AluAsubu), FormVX, fm, src);
      6'b001011: d = shape(UnitAlu, 7'(AluAsub), FormVX, fm, src);
      6'b001110: begin
        d = shape(UnitPerm, 7'(PrmSlide1up), FormX, fm, src);
        d.no_ovl_vs2 = 1'b1;
      end
      6'b001111: d = shape(UnitPerm, 7'(PrmSlide1down), FormX, fm, src);
      6'b010000: begin
        if (fm == FormV) begin
          unique case (vs1)
            5'b00000: begin
              d = shape(UnitPerm, 7'(PrmMvXS), FormV, fm, src);
              d.vs2_kind = OpdElem;
              d.returns_scalar = 1'b1;
            end
            5'b10000: begin
              d = shape(UnitMask, 7'(MskCpop), FormV, fm, src);
              d.vs2_kind = OpdMask;
              d.returns_scalar = 1'b1;
              d.vstart_zero = 1'b1;
            end
            5'b10001: begin
              d = shape(UnitMask, 7'(MskFirst), FormV, fm, src);
              d.vs2_kind = OpdMask;
              d.returns_scalar = 1'b1;
              d.vstart_zero = 1'b1;
            end
            default: d.reserved = 1'b1;
          endcase
          d.vd_kind  = OpdNone;
          d.vs1_kind = OpdNone;
          d.vm_one   = (vs1 == 5'b00000);
        end else begin
          d = shape(UnitPerm, 7'(PrmMvSX), FormX, fm, src);
          d.vd_kind = OpdElem;
          d.vs2_kind = OpdNone;
          d.vm_one = 1'b1;
          d.reserved = (vs2 != '0);
        end
      end
      6'b010010: begin
        d = shape(UnitAlu, vs1[0] ? 7'(AluSext) : 7'(AluZext), FormV, fm, src);
        d.vs1_kind = OpdNone;
        unique case (vs1[4:1])
          4'b0001: d.ext = 2'd3;
          4'b0010: d.ext = 2'd2;
          4'b0011: d.ext = 2'd1;
          default: d.reserved = 1'b1;
        endcase
        d.vs2_eew = -$signed({1'b0, d.ext});
      end
      6'b010100: begin
        if (fm == FormV) begin
          unique case (vs1)
            5'b00001: d = mask_dst(shape(UnitMask, 7'(MskSbf), FormV, fm, src));
            5'b00010: d = mask_dst(shape(UnitMask, 7'(MskSof), FormV, fm, src));
            5'b00011: d = mask_dst(shape(UnitMask, 7'(MskSif), FormV, fm, src));
            5'b10000: d = shape(UnitMask, 7'(MskIota), FormV, fm, src);
            5'b10001: d = shape(UnitMask, 7'(MskId), FormV, fm, src);
            default:  d.reserved = 1'b1;
          endcase
          d.vs1_kind = OpdNone;
          if (vs1 == 5'b10001) begin
            d.vs2_kind = OpdNone;
            d.reserved = (vs2 != '0);
          end else begin
            d.vs2_kind = OpdMask;
            d.no_ovl_vs2 = 1'b1;
            d.vstart_zero = 1'b1;
          end
        end
      end
      6'b010111: begin
        d = shape(UnitPerm, 7'(PrmCompress), FormV, fm, src);
        d.vs1_kind = OpdMask;
        d.vm_one = 1'b1;
        d.no_ovl_vs1 = 1'b1;
        d.no_ovl_vs2 = 1'b1;
        d.vstart_zero = 1'b1;
      end
      6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110, 6'b011111: begin
        unique case (f6[2:0])
          3'b000:  d = shape(UnitMask, 7'(MskAndn), FormV, fm, src);
          3'b001:  d = shape(UnitMask, 7'(MskAnd), FormV, fm, src);
          3'b010:  d = shape(UnitMask, 7'(MskOr), FormV, fm, src);
          3'b011:  d = shape(UnitMask, 7'(MskXor), FormV, fm, src);
          3'b100:  d = shape(UnitMask, 7'(MskOrn), FormV, fm, src);
          3'b101:  d = shape(UnitMask, 7'(MskNand), FormV, fm, src);
          3'b110:  d = shape(UnitMask, 7'(MskNor), FormV, fm, src);
          default: d = shape(UnitMask, 7'(MskXnor), FormV, fm, src);
        endcase
        d = mask_dst(d);
        d.vs1_kind = OpdMask;
        d.vs2_kind = OpdMask;
        d.vm_one = 1'b1;
      end
      6'b100000, 6'b100001, 6'b100010, 6'b100011: begin
        unique case (f6[1:0])
          2'b00:   d = shape(UnitMdu, 7'(MduDivu), FormVX, fm, src);
          2'b01:   d = shape(UnitMdu, 7'(MduDiv), FormVX, fm, src);
          2'b10:   d = shape(UnitMdu, 7'(MduRemu), FormVX, fm, src);
          default: d = shape(UnitMdu, 7'(MduRem), FormVX, fm, src);
        endcase
        d.long_op = 1'b1;
      end
      6'b100100: d = shape(UnitMdu, 7'(MduMulhu), FormVX, fm, src);
      6'b100101: d = shape(UnitMdu, 7'(MduMul), FormVX, fm, src);
      6'b100110: d = shape(UnitMdu, 7'(MduMulhsu), FormVX, fm, src);
      6'b100111: d = shape(UnitMdu, 7'(MduMulh), FormVX, fm, src);
      6'b101001: begin
        d = shape(UnitMdu, 7'(MduMadd), FormVX, fm, src);
        d.use_vd = 1'b1;
      end
      6'b101011: begin
        d = shape(UnitMdu, 7'(MduNmsub), FormVX, fm, src);
        d.use_vd = 1'b1;
      end
      6'b101101: begin
        d = shape(UnitMdu, 7'(MduMacc), FormVX, fm, src);
        d.use_vd = 1'b1;
      end
      6'b101111: begin
        d = shape(UnitMdu, 7'(MduNmsac), FormVX, fm, src);
        d.use_vd = 1'b1;
      end
      6'b110000: d = widen(shape(UnitAlu, 7'(AluWaddu), FormVX, fm, src), 1'b0);
      6'b110001: d = widen(shape(UnitAlu, 7'(AluWadd), FormVX, fm, src), 1'b0);
      6'b110010: d = widen(shape(UnitAlu, 7'(AluWsubu), FormVX, fm, src), 1'b0);
      6'b110011: d = widen(shape(UnitAlu, 7'(AluWsub), FormVX, fm, src), 1'b0);
      6'b110100: d = widen(shape(UnitAlu, 7'(AluWaddu), FormVX, fm, src), 1'b1);
      6'b110101: d = widen(shape(UnitAlu, 7'(AluWadd), FormVX, fm, src), 1'b1);
      6'b110110: d = widen(shape(UnitAlu, 7'(AluWsubu), FormVX, fm, src), 1'b1);
      6'b110111: d = widen(shape(UnitAlu, 7'(AluWsub), FormVX, fm, src), 1'b1);
      6'b111000: d = widen(shape(UnitMdu, 7'(MduWmulu), FormVX, fm, src), 1'b0);
      6'b111010: d = widen(shape(UnitMdu, 7'(MduWmulsu), FormVX, fm, src), 1'b0);
      6'b111011: d = widen(shape(UnitMdu, 7'(MduWmul), FormVX, fm, src), 1'b0);
      6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
        unique case (f6[1:0])
          2'b00:   d = widen(shape(UnitMdu, 7'(MduWmaccu), FormVX, fm, src), 1'b0);
          2'b01:   d = widen(shape(UnitMdu, 7'(MduWmacc), FormVX, fm, src), 1'b0);
          2'b10:   d = widen(shape(UnitMdu, 7'(MduWmaccus), FormX, fm, src), 1'b0);
          default: d = widen(shape(UnitMdu, 7'(MduWmaccsu), FormVX, fm, src), 1'b0);
        endcase
        d.use_vd = 1'b1;
      end
      default:   d.reserved = 1'b1;
    endcase
    return d;
  endfunction

  // FP conversions, VFUNARY0
  function automatic bv_opv_dec_t dec_fcvt(logic [2:0] fm, bv_scalar_src_e src, logic [4:0] sel);
    bv_opv_dec_t       d;
    logic        [6:0] op;
    bv_fp_rule_e       rule;
    logic              bad;
    bad = 1'b0;
    unique case (sel[2:0])
      3'b000:  op = 7'(FpuCvtXuF);
      3'b001:  op = 7'(FpuCvtXF);
      3'b010:  op = 7'(FpuCvtFXu);
      3'b011:  op = 7'(FpuCvtFX);
      3'b100:  op = 7'(FpuCvtFF);
      3'b101:  op = 7'(FpuCvtRodFF);
      3'b110:  op = 7'(FpuCvtRtzXuF);
      default: op = 7'(FpuCvtRtzXF);
    endcase
    d = shape(UnitFpu, op, FormV, fm, src);
    d.vs1_kind = OpdNone;
    unique case (sel[4:3])
      2'b00: begin
        rule = FpAny;
        bad  = (sel[2:1] == 2'b10);
      end
      2'b01: begin
        d = widen(d, 1'b0);
        rule = ((sel[2:0] == 3'b010) || (sel[2:0] == 3'b011)) ? FpIntHalf : FpWide;
        bad = (sel[2:0] == 3'b101);
      end
      2'b10: begin
        d = narrow(d);
        rule = ((sel[2:0] == 3'b000) || (sel[2:0] == 3'b001) || (sel[2:1] == 2'b11)) ?
            FpIntHalf : FpWide;
      end
      default: begin
        rule = FpAny;
        bad  = 1'b1;
      end
    endcase
    d.fp_rule  = rule;
    d.reserved = d.reserved || bad;
    return d;
  endfunction

  // FP table
  function automatic bv_opv_dec_t dec_fp(logic [5:0] f6, logic [2:0] fm, bv_scalar_src_e src,
                                         logic vm_bit, logic [4:0] vs1, logic [4:0] vs2);
    bv_opv_dec_t d;
    d = '0;
    d.reserved = 1'b1;
    unique case (f6)
      6'b000000: d = shape(UnitFpu, 7'(FpuAdd), FormVX, fm, src);
      6'b000001: d = reduce(shape(UnitPerm, 7'(PrmFredusum), FormV, fm, src), 1'b0);
      6'b000010: d = shape(UnitFpu, 7'(FpuSub), FormVX, fm, src);
      6'b000011: begin
        d = reduce(shape(UnitPerm, 7'(PrmFredosum), FormV, fm, src), 1'b0);
        d.long_op = 1'b1;
      end
      6'b000100: d = shape(UnitFpu, 7'(FpuMin), FormVX, fm, src);
      6'b000101: d = reduce(shape(UnitPerm, 7'(PrmFredmin), FormV, fm, src), 1'b0);
      6'b000110: d = shape(UnitFpu, 7'(FpuMax), FormVX, fm, src);
      6'b000111: d = reduce(shape(UnitPerm, 7'(PrmFredmax), FormV, fm, src), 1'b0);
      6'b001000: d = shape(UnitFpu, 7'(FpuSgnj), FormVX, fm, src);
      6'b001001: d = shape(UnitFpu, 7'(FpuSgnjn), FormVX, fm, src);
      6'b001010: d = shape(UnitFpu, 7'(FpuSgnjx), FormVX, fm, src);
      6'b001110: begin
        d = shape(UnitPerm, 7'(PrmSlide1up), FormX, fm, src);
        d.no_ovl_vs2 = 1'b1;
      end
      6'b001111: d = shape(UnitPerm, 7'(PrmSlide1down), FormX, fm, src);
      6'b010000: begin
        if (fm == FormV) begin
          d = shape(UnitPerm, 7'(PrmFmvFS), FormV, fm, src);
          d.vd_kind = OpdNone;
          d.vs1_kind = OpdNone;
          d.vs2_kind = OpdElem;
          d.returns_scalar = 1'b1;
          d.reserved = (vs1 != '0);
        end else begin
          d = shape(UnitPerm, 7'(PrmFmvSF), FormX, fm, src);
          d.vd_kind = OpdElem;
          d.vs2_kind = OpdNone;
          d.reserved = (vs2 != '0);
        end
        d.vm_one = 1'b1;
      end
      6'b010010: begin
        if (fm == FormV) begin
          d = dec_fcvt(fm, src, vs1);
        end
      end
      6'b010011: begin
        if (fm == FormV) begin
          unique case (vs1)
            5'b00000: begin
              d = shape(UnitFpu, 7'(FpuSqrt), FormV, fm, src);
              d.long_op = 1'b1;
            end
            5'b00100: d = shape(UnitFpu, 7'(FpuRsqrt7), FormV, fm, src);
            5'b00101: d = shape(UnitFpu, 7'(FpuRec7), FormV, fm, src);
            5'b10000: d = shape(UnitFpu, 7'(FpuClass), FormV, fm, src);
            default:  d.reserved = 1'b1;
          endcase
          d.vs1_kind = OpdNone;
        end
      end
      6'b010111: begin
        if (vm_bit) begin
          d = shape(UnitFpu, 7'(FpuMv), FormX, fm, src);
          d.vs2_kind = OpdNone;
          d.reserved = d.reserved || (vs2 != '0);
        end else begin
          d = shape(UnitFpu, 7'(FpuMerge), FormX, fm, src);
        end
      end
      6'b011000: d = mask_dst(shape(UnitFpu, 7'(FpuMfeq), FormVX, fm, src));
      6'b011001: d = mask_dst(shape(UnitFpu, 7'(FpuMfle), FormVX, fm, src));
      6'b011011: d = mask_dst(shape(UnitFpu, 7'(FpuMflt), FormVX, fm, src));
      6'b011100: d = mask_dst(shape(UnitFpu, 7'(FpuMfne), FormVX, fm, src));
      6'b011101: d = mask_dst(shape(UnitFpu, 7'(FpuMfgt), FormX, fm, src));
      6'b011111: d = mask_dst(shape(UnitFpu, 7'(FpuMfge), FormX, fm, src));
      6'b100000: begin
        d = shape(UnitFpu, 7'(FpuDiv), FormVX, fm, src);
        d.long_op = 1'b1;
      end
      6'b100001: begin
        d = shape(UnitFpu, 7'(FpuRdiv), FormX, fm, src);
        d.long_op = 1'b1;
      end
      6'b100100: d = shape(UnitFpu, 7'(FpuMul), FormVX, fm, src);
      6'b100111: d = shape(UnitFpu, 7'(FpuRsub), FormX, fm, src);
      6'b101000, 6'b101001, 6'b101010, 6'b101011, 6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        unique case (f6[2:0])
          3'b000:  d = shape(UnitFpu, 7'(FpuMadd), FormVX, fm, src);
          3'b001:  d = shape(UnitFpu, 7'(FpuNmadd), FormVX, fm, src);
          3'b010:  d = shape(UnitFpu, 7'(FpuMsub), FormVX, fm, src);
          3'b011:  d = shape(UnitFpu, 7'(FpuNmsub), FormVX, fm, src);
          3'b100:  d = shape(UnitFpu, 7'(FpuMacc), FormVX, fm, src);
          3'b101:  d = shape(UnitFpu, 7'(FpuNmacc), FormVX, fm, src);
          3'b110:  d = shape(UnitFpu, 7'(FpuMsac), FormVX, fm, src);
          default: d = shape(UnitFpu, 7'(FpuNmsac), FormVX, fm, src);
        endcase
        d.use_vd = 1'b1;
      end
      6'b110000: d = widen(shape(UnitFpu, 7'(FpuAdd), FormVX, fm, src), 1'b0);
      6'b110001: d = reduce(shape(UnitPerm, 7'(PrmFwredusum), FormV, fm, src), 1'b1);
      6'b110010: d = widen(shape(UnitFpu, 7'(FpuSub), FormVX, fm, src), 1'b0);
      6'b110011: begin
        d = reduce(shape(UnitPerm, 7'(PrmFwredosum), FormV, fm, src), 1'b1);
        d.long_op = 1'b1;
      end
      6'b110100: d = widen(shape(UnitFpu, 7'(FpuAdd), FormVX, fm, src), 1'b1);
      6'b110110: d = widen(shape(UnitFpu, 7'(FpuSub), FormVX, fm, src), 1'b1);
      6'b111000: d = widen(shape(UnitFpu, 7'(FpuMul), FormVX, fm, src), 1'b0);
      6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
        unique case (f6[1:0])
          2'b00:   d = widen(shape(UnitFpu, 7'(FpuMacc), FormVX, fm, src), 1'b0);
          2'b01:   d = widen(shape(UnitFpu, 7'(FpuNmacc), FormVX, fm, src), 1'b0);
          2'b10:   d = widen(shape(UnitFpu, 7'(FpuMsac), FormVX, fm, src), 1'b0);
          default: d = widen(shape(UnitFpu, 7'(FpuNmsac), FormVX, fm, src), 1'b0);
        endcase
        d.use_vd = 1'b1;
      end
      default:   d.reserved = 1'b1;
    endcase
    if (d.fp_rule == FpNo) begin
      d.fp_rule = d.dst_wide || d.vs2_wide ? FpWide : FpAny;
    end
    d.fp_reduction = d.reduction;
    return d;
  endfunction

  always_comb begin
    if (int_class) begin
      dec_o = dec_int(funct6, form, scalar_src, vm, vs2_field);
    end else if (mul_class) begin
      dec_o = dec_mul(funct6, form, scalar_src, vs1_field, vs2_field);
    end else if (fp_class) begin
      dec_o = dec_fp(funct6, form, scalar_src, vm, vs1_field, vs2_field);
    end else begin
      dec_o = '0;
      dec_o.reserved = 1'b1;
    end
  end

endmodule
