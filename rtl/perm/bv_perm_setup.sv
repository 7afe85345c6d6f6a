// Per-instruction values of the permute sequencer, decoded from the uop before it takes a context
module bv_perm_setup
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg   = BvDefaultCfg,
    parameter type     uop_t = bv_uop_t
) (
    // The uop carries fields of every unit
    // verilator lint_off UNUSEDSIGNAL
    input  uop_t                      uop_i,
    // verilator lint_on UNUSEDSIGNAL
    output bv_perm_kind_e             kind_o,
    output logic          [ LogW-1:0] elem_log_o,
    output logic          [ElemW-1:0] vlmax_o,
    output logic          [ElemW-1:0] offset_o,
    output logic          [  StepW:0] group_egs_o,
    output logic          [StepW-1:0] first_o,
    output logic          [StepW-1:0] last_o,
    output logic          [StepW-1:0] sub_last_o,
    output logic          [      1:0] index_steps_o,
    output logic                      empty_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenLog2 = $clog2(Dlen);
  localparam int unsigned EprLog2 = $clog2(bv_pkg::egs_per_reg(Cfg));
  localparam int unsigned VlenBytesLog2 = $clog2(Cfg.Vlen / 8);

  logic [31:0] start;
  logic [31:0] copy_elems;
  logic [ 2:0] nreg_log;
  logic [63:0] raw_offset;

  always_comb begin
    case (uop_i.op.perm)
      PrmMvXS, PrmFmvFS: kind_o = KindToScalar;
      PrmMvSX, PrmFmvSF: kind_o = KindFromScalar;
      PrmSlideup, PrmSlidedown, PrmSlide1up, PrmSlide1down: kind_o = KindSlide;
      PrmMvNr: kind_o = KindCopy;
      PrmRedsum, PrmRedand, PrmRedor, PrmRedxor, PrmRedminu, PrmRedmin, PrmRedmaxu, PrmRedmax,
      PrmWredsumu, PrmWredsum:
      kind_o = KindReduce;
      PrmFredusum, PrmFredosum, PrmFredmin, PrmFredmax, PrmFwredusum, PrmFwredosum:
      kind_o = KindFred;
      PrmRgather, PrmRgatherei16: kind_o = KindGather;
      PrmRgatherVx: kind_o = KindGatherScalar;
      PrmCompress: kind_o = KindCompress;
      default: kind_o = KindIllegal;
    endcase

    elem_log_o = LogW'(DlenLog2 - 3) - LogW'(uop_i.sew);

    // VLMAX and the register group in EGs
    if (uop_i.lmul[2]) begin
      vlmax_o     = ElemW'((32'd1 << (VlenBytesLog2 - 32'(uop_i.sew))) >> (4 - uop_i.lmul[1:0]));
      group_egs_o = (StepW + 1)'(1);
    end else begin
      vlmax_o     = ElemW'((32'd1 << (VlenBytesLog2 - 32'(uop_i.sew))) << uop_i.lmul[1:0]);
      group_egs_o = (StepW + 1)'(32'd1 << (EprLog2 + 32'(uop_i.lmul[1:0])));
    end

    // Slide amount, clipped so that only small values travel on
    raw_offset = ((uop_i.op.perm == PrmSlide1up) || (uop_i.op.perm == PrmSlide1down)) ? 64'd1
        : uop_i.scalar;
    offset_o = (raw_offset >= 64'(vlmax_o)) ? vlmax_o : ElemW'(raw_offset);

    start = 32'(uop_i.vstart);
    if ((uop_i.op.perm == PrmSlideup) && (32'(offset_o) > start)) begin
      start = 32'(offset_o);
    end
    nreg_log = (uop_i.scalar[2:0] == 3'd7) ? 3'd3
        : (uop_i.scalar[2:0] == 3'd3) ? 3'd2 : (uop_i.scalar[2:0] == 3'd1) ? 3'd1 : 3'd0;
    copy_elems = 32'd1 << (VlenBytesLog2 - 32'(uop_i.sew) + 32'(nreg_log));

    first_o = StepW'(start >> elem_log_o);
    last_o = StepW'((32'(uop_i.vl) - 1) >> elem_log_o);
    empty_o = (uop_i.vl == '0) || (uop_i.vstart >= uop_i.vl);
    // At SEW 8 one destination EG takes its 16-bit indices from two EGs, unless VLMAX ends early
    index_steps_o = ((uop_i.op.perm == PrmRgatherei16) && (uop_i.sew == 2'd0)
        && (32'(vlmax_o) > Dlen / 16)) ? 2'd2 : 2'd1;
    sub_last_o = '0;

    case (kind_o)
      KindToScalar: begin
        first_o = '0;
        last_o  = '0;
        empty_o = 1'b0;
      end
      KindFromScalar: begin
        first_o = '0;
        last_o  = '0;
        empty_o = (uop_i.vl == '0) || (uop_i.vstart != '0);
      end
      KindSlide: begin
        if ((uop_i.op.perm == PrmSlideup) && (raw_offset >= 64'(uop_i.vl))) begin
          empty_o = 1'b1;
        end
      end
      KindCopy: begin
        last_o  = StepW'((32'd1 << (EprLog2 + 32'(nreg_log))) - 1);
        empty_o = start >= copy_elems;
      end
      KindReduce, KindFred: begin
        first_o = '0;
      end
      KindGather: begin
        sub_last_o = StepW'(32'(index_steps_o) + 32'(group_egs_o) - 1);
      end
      KindGatherScalar: begin
        sub_last_o = '0;
      end
      KindCompress: begin
        first_o = '0;
        last_o  = last_o + 1'b1;
      end
      default: begin
        empty_o = 1'b1;
      end
    endcase
  end

endmodule
