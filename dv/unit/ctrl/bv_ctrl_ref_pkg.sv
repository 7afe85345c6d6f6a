// Reference decode model for the issue/commit testbench, written from the RVV 1.0 encodings
package bv_ctrl_ref_pkg;

  import bv_pkg::*;

  // Instruction properties
  localparam int unsigned PWide = 1 << 0;  // vd EEW 2*SEW
  localparam int unsigned PWideVs2 = 1 << 1;  // vs2 EEW 2*SEW
  localparam int unsigned PMaskDst = 1 << 2;
  localparam int unsigned PMaskVs1 = 1 << 3;
  localparam int unsigned PMaskVs2 = 1 << 4;
  localparam int unsigned PRed = 1 << 5;  // vd and vs1 are element 0
  localparam int unsigned PFp = 1 << 6;  // SEW 32 or 64
  localparam int unsigned PFpWide = 1 << 7;  // SEW 32
  localparam int unsigned PFpHalf = 1 << 8;  // SEW 16 or 32
  localparam int unsigned PExt2 = 1 << 9;
  localparam int unsigned PExt4 = 1 << 10;
  localparam int unsigned PExt8 = 1 << 11;
  localparam int unsigned PNoOvl1 = 1 << 12;
  localparam int unsigned PNoOvl2 = 1 << 13;
  localparam int unsigned PVsZero = 1 << 14;  // needs vstart 0
  localparam int unsigned PXDst = 1 << 15;  // scalar destination
  localparam int unsigned PEDst = 1 << 16;  // element 0 destination
  localparam int unsigned PNoVs1 = 1 << 17;
  localparam int unsigned PNoVs2 = 1 << 18;
  localparam int unsigned PEi16 = 1 << 19;
  localparam int unsigned PNr = 1 << 20;
  localparam int unsigned PLong = 1 << 21;
  localparam int unsigned PScalarRet = 1 << 22;
  localparam int unsigned PElemVs2 = 1 << 23;  // vs2 is element 0
  localparam int unsigned PUseVd = 1 << 24;
  localparam int unsigned PUimm = 1 << 25;  // .vi immediate is unsigned

  typedef struct {
    string       name;
    logic [31:0] match;
    logic [31:0] mask;
    bv_unit_e    unit;
    int          op;
    int unsigned props;
  } insn_def_t;

  insn_def_t defs[$];

  localparam logic [31:0] MaskF6F3 = 32'hfc00_707f;
  localparam logic [31:0] MaskVs1 = 32'h000f_8000;
  localparam logic [31:0] MaskVs2 = 32'h01f0_0000;
  localparam logic [31:0] MaskVm = 32'h0200_0000;

  function automatic void add(string name, logic [5:0] f6, logic [2:0] f3, logic [31:0] extra_mask,
                              logic [31:0] extra_match, bv_unit_e unit, logic [6:0] op,
                              int unsigned props);
    insn_def_t d;
    d.name = name;
    d.match = {f6, 11'd0, f3, 5'd0, 7'h57} | extra_match;
    d.mask = MaskF6F3 | extra_mask;
    d.unit = unit;
    d.op = op;
    d.props = props;
    defs.push_back(d);
  endfunction

  // OPIVV/OPIVX/OPIVI forms named by the letters in forms
  function automatic void opi(string name, logic [5:0] f6, string forms, bv_unit_e unit,
                              logic [6:0] op, int unsigned props, bit uimm = 0);
    for (int i = 0; i < forms.len(); i++) begin
      unique case (forms[i])
        "V": add({name, ".vv"}, f6, 3'b000, 0, 0, unit, op, props);
        "X": add({name, ".vx"}, f6, 3'b100, 0, 0, unit, op, props);
        default: add({name, ".vi"}, f6, 3'b011, 0, 0, unit, op, props | (uimm ? PUimm : 0));
      endcase
    end
  endfunction

  function automatic void opm(string name, logic [5:0] f6, string forms, bv_unit_e unit,
                              logic [6:0] op, int unsigned props);
    for (int i = 0; i < forms.len(); i++) begin
      if (forms[i] == "V") add({name, ".vv"}, f6, 3'b010, 0, 0, unit, op, props);
      else add({name, ".vx"}, f6, 3'b110, 0, 0, unit, op, props);
    end
  endfunction

  function automatic void opf(string name, logic [5:0] f6, string forms, bv_unit_e unit,
                              logic [6:0] op, int unsigned props);
    for (int i = 0; i < forms.len(); i++) begin
      if (forms[i] == "V") add({name, ".vv"}, f6, 3'b001, 0, 0, unit, op, props | PFp);
      else add({name, ".vf"}, f6, 3'b101, 0, 0, unit, op, props | PFp);
    end
  endfunction

  // Unary form selected by the vs1 field
  function automatic void unary(string name, logic [5:0] f6, logic [2:0] f3, logic [4:0] sel,
                                bv_unit_e unit, logic [6:0] op, int unsigned props);
    add(name, f6, f3, MaskVs1, {12'd0, sel, 15'd0}, unit, op, props | PNoVs1);
  endfunction

  function automatic void build();
    defs.delete();
    // Integer
    opi("vadd", 6'o00, "VXI", UnitAlu, AluAdd, 0);
    opi("vsub", 6'o02, "VX", UnitAlu, AluSub, 0);
    opi("vrsub", 6'o03, "XI", UnitAlu, AluRsub, 0);
    opi("vminu", 6'o04, "VX", UnitAlu, AluMinu, 0);
    opi("vmin", 6'o05, "VX", UnitAlu, AluMin, 0);
    opi("vmaxu", 6'o06, "VX", UnitAlu, AluMaxu, 0);
    opi("vmax", 6'o07, "VX", UnitAlu, AluMax, 0);
    opi("vand", 6'o11, "VXI", UnitAlu, AluAnd, 0);
    opi("vor", 6'o12, "VXI", UnitAlu, AluOr, 0);
    opi("vxor", 6'o13, "VXI", UnitAlu, AluXor, 0);
    add("vrgather.vv", 6'o14, 3'b000, 0, 0, UnitPerm, PrmRgather, PNoOvl1 | PNoOvl2 | PLong);
    add("vrgather.vx", 6'o14, 3'b100, 0, 0, UnitPerm, PrmRgatherVx, PNoOvl2 | PLong);
    add("vrgather.vi", 6'o14, 3'b011, 0, 0, UnitPerm, PrmRgatherVx, PNoOvl2 | PLong | PUimm);
    add("vrgatherei16.vv", 6'o16, 3'b000, 0, 0, UnitPerm, PrmRgatherei16,
        PEi16 | PNoOvl1 | PNoOvl2 | PLong);
    opi("vslideup", 6'o16, "XI", UnitPerm, PrmSlideup, PNoOvl2, 1);
    opi("vslidedown", 6'o17, "XI", UnitPerm, PrmSlidedown, 0, 1);
    // Carry ops: only the v0 form of vadc/vsbc exists
    add("vadc.vvm", 6'o20, 3'b000, MaskVm, 0, UnitAlu, AluAdc, 0);
    add("vadc.vxm", 6'o20, 3'b100, MaskVm, 0, UnitAlu, AluAdc, 0);
    add("vadc.vim", 6'o20, 3'b011, MaskVm, 0, UnitAlu, AluAdc, 0);
    opi("vmadc", 6'o21, "VXI", UnitAlu, AluMadc, PMaskDst | PUseVd);
    add("vsbc.vvm", 6'o22, 3'b000, MaskVm, 0, UnitAlu, AluSbc, 0);
    add("vsbc.vxm", 6'o22, 3'b100, MaskVm, 0, UnitAlu, AluSbc, 0);
    opi("vmsbc", 6'o23, "VX", UnitAlu, AluMsbc, PMaskDst | PUseVd);
    add("vmerge.vvm", 6'o27, 3'b000, MaskVm, 0, UnitAlu, AluMerge, 0);
    add("vmerge.vxm", 6'o27, 3'b100, MaskVm, 0, UnitAlu, AluMerge, 0);
    add("vmerge.vim", 6'o27, 3'b011, MaskVm, 0, UnitAlu, AluMerge, 0);
    add("vmv.v.v", 6'o27, 3'b000, MaskVm | MaskVs2, MaskVm, UnitAlu, AluMv, PNoVs2);
    add("vmv.v.x", 6'o27, 3'b100, MaskVm | MaskVs2, MaskVm, UnitAlu, AluMv, PNoVs2);
    add("vmv.v.i", 6'o27, 3'b011, MaskVm | MaskVs2, MaskVm, UnitAlu, AluMv, PNoVs2);
    opi("vmseq", 6'o30, "VXI", UnitAlu, AluMseq, PMaskDst | PUseVd);
    opi("vmsne", 6'o31, "VXI", UnitAlu, AluMsne, PMaskDst | PUseVd);
    opi("vmsltu", 6'o32, "VX", UnitAlu, AluMsltu, PMaskDst | PUseVd);
    opi("vmslt", 6'o33, "VX", UnitAlu, AluMslt, PMaskDst | PUseVd);
    opi("vmsleu", 6'o34, "VXI", UnitAlu, AluMsleu, PMaskDst | PUseVd);
    opi("vmsle", 6'o35, "VXI", UnitAlu, AluMsle, PMaskDst | PUseVd);
    opi("vmsgtu", 6'o36, "XI", UnitAlu, AluMsgtu, PMaskDst | PUseVd);
    opi("vmsgt", 6'o37, "XI", UnitAlu, AluMsgt, PMaskDst | PUseVd);
    opi("vsaddu", 6'o40, "VXI", UnitAlu, AluSaddu, 0);
    opi("vsadd", 6'o41, "VXI", UnitAlu, AluSadd, 0);
    opi("vssubu", 6'o42, "VX", UnitAlu, AluSsubu, 0);
    opi("vssub", 6'o43, "VX", UnitAlu, AluSsub, 0);
    opi("vsll", 6'o45, "VXI", UnitAlu, AluSll, 0, 1);
    opi("vsmul", 6'o47, "VX", UnitMdu, MduSmul, 0);
    add("vmv<nr>r.v", 6'o47, 3'b011, MaskVm, MaskVm, UnitPerm, PrmMvNr, PNr);
    opi("vsrl", 6'o50, "VXI", UnitAlu, AluSrl, 0, 1);
    opi("vsra", 6'o51, "VXI", UnitAlu, AluSra, 0, 1);
    opi("vssrl", 6'o52, "VXI", UnitAlu, AluSsrl, 0, 1);
    opi("vssra", 6'o53, "VXI", UnitAlu, AluSsra, 0, 1);
    opi("vnsrl", 6'o54, "VXI", UnitAlu, AluNsrl, PWideVs2, 1);
    opi("vnsra", 6'o55, "VXI", UnitAlu, AluNsra, PWideVs2, 1);
    opi("vnclipu", 6'o56, "VXI", UnitAlu, AluNclipu, PWideVs2, 1);
    opi("vnclip", 6'o57, "VXI", UnitAlu, AluNclip, PWideVs2, 1);
    add("vwredsumu.vs", 6'o60, 3'b000, 0, 0, UnitPerm, PrmWredsumu, PRed | PWide | PVsZero);
    add("vwredsum.vs", 6'o61, 3'b000, 0, 0, UnitPerm, PrmWredsum, PRed | PWide | PVsZero);

    // OPM
    opm("vredsum", 6'o00, "V", UnitPerm, PrmRedsum, PRed | PVsZero);
    opm("vredand", 6'o01, "V", UnitPerm, PrmRedand, PRed | PVsZero);
    opm("vredor", 6'o02, "V", UnitPerm, PrmRedor, PRed | PVsZero);
    opm("vredxor", 6'o03, "V", UnitPerm, PrmRedxor, PRed | PVsZero);
    opm("vredminu", 6'o04, "V", UnitPerm, PrmRedminu, PRed | PVsZero);
    opm("vredmin", 6'o05, "V", UnitPerm, PrmRedmin, PRed | PVsZero);
    opm("vredmaxu", 6'o06, "V", UnitPerm, PrmRedmaxu, PRed | PVsZero);
    opm("vredmax", 6'o07, "V", UnitPerm, PrmRedmax, PRed | PVsZero);
    opm("vaaddu", 6'o10, "VX", UnitAlu, AluAaddu, 0);
    opm("vaadd", 6'o11, "VX", UnitAlu, AluAadd, 0);
    opm("vasubu", 6'o12, "VX", UnitAlu, AluAsubu, 0);
    opm("vasub", 6'o13, "VX", UnitAlu, AluAsub, 0);
    opm("vslide1up", 6'o16, "X", UnitPerm, PrmSlide1up, PNoOvl2);
    opm("vslide1down", 6'o17, "X", UnitPerm, PrmSlide1down, 0);
    add("vmv.x.s", 6'o20, 3'b010, MaskVs1 | MaskVm, MaskVm, UnitPerm, PrmMvXS,
        PXDst | PNoVs1 | PElemVs2 | PScalarRet);
    unary("vcpop.m", 6'o20, 3'b010, 5'b10000, UnitMask, MskCpop,
          PXDst | PMaskVs2 | PVsZero | PScalarRet);
    unary("vfirst.m", 6'o20, 3'b010, 5'b10001, UnitMask, MskFirst,
          PXDst | PMaskVs2 | PVsZero | PScalarRet);
    add("vmv.s.x", 6'o20, 3'b110, MaskVs2 | MaskVm, MaskVm, UnitPerm, PrmMvSX, PEDst | PNoVs2);
    unary("vzext.vf8", 6'o22, 3'b010, 5'b00010, UnitAlu, AluZext, PExt8);
    unary("vsext.vf8", 6'o22, 3'b010, 5'b00011, UnitAlu, AluSext, PExt8);
    unary("vzext.vf4", 6'o22, 3'b010, 5'b00100, UnitAlu, AluZext, PExt4);
    unary("vsext.vf4", 6'o22, 3'b010, 5'b00101, UnitAlu, AluSext, PExt4);
    unary("vzext.vf2", 6'o22, 3'b010, 5'b00110, UnitAlu, AluZext, PExt2);
    unary("vsext.vf2", 6'o22, 3'b010, 5'b00111, UnitAlu, AluSext, PExt2);
    unary("vmsbf.m", 6'o24, 3'b010, 5'b00001, UnitMask, MskSbf,
          PMaskDst | PMaskVs2 | PNoOvl2 | PVsZero | PUseVd);
    unary("vmsof.m", 6'o24, 3'b010, 5'b00010, UnitMask, MskSof,
          PMaskDst | PMaskVs2 | PNoOvl2 | PVsZero | PUseVd);
    unary("vmsif.m", 6'o24, 3'b010, 5'b00011, UnitMask, MskSif,
          PMaskDst | PMaskVs2 | PNoOvl2 | PVsZero | PUseVd);
    unary("viota.m", 6'o24, 3'b010, 5'b10000, UnitMask, MskIota, PMaskVs2 | PNoOvl2 | PVsZero);
    add("vid.v", 6'o24, 3'b010, MaskVs1 | MaskVs2, {12'd0, 5'b10001, 15'd0}, UnitMask, MskId,
        PNoVs1 | PNoVs2);
    add("vcompress.vm", 6'o27, 3'b010, MaskVm, MaskVm, UnitPerm, PrmCompress,
        PMaskVs1 | PNoOvl1 | PNoOvl2 | PVsZero);
    add("vmandn.mm", 6'o30, 3'b010, MaskVm, MaskVm, UnitMask, MskAndn,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmand.mm", 6'o31, 3'b010, MaskVm, MaskVm, UnitMask, MskAnd,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmor.mm", 6'o32, 3'b010, MaskVm, MaskVm, UnitMask, MskOr,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmxor.mm", 6'o33, 3'b010, MaskVm, MaskVm, UnitMask, MskXor,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmorn.mm", 6'o34, 3'b010, MaskVm, MaskVm, UnitMask, MskOrn,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmnand.mm", 6'o35, 3'b010, MaskVm, MaskVm, UnitMask, MskNand,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmnor.mm", 6'o36, 3'b010, MaskVm, MaskVm, UnitMask, MskNor,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    add("vmxnor.mm", 6'o37, 3'b010, MaskVm, MaskVm, UnitMask, MskXnor,
        PMaskDst | PMaskVs1 | PMaskVs2 | PUseVd);
    opm("vdivu", 6'o40, "VX", UnitMdu, MduDivu, PLong);
    opm("vdiv", 6'o41, "VX", UnitMdu, MduDiv, PLong);
    opm("vremu", 6'o42, "VX", UnitMdu, MduRemu, PLong);
    opm("vrem", 6'o43, "VX", UnitMdu, MduRem, PLong);
    opm("vmulhu", 6'o44, "VX", UnitMdu, MduMulhu, 0);
    opm("vmul", 6'o45, "VX", UnitMdu, MduMul, 0);
    opm("vmulhsu", 6'o46, "VX", UnitMdu, MduMulhsu, 0);
    opm("vmulh", 6'o47, "VX", UnitMdu, MduMulh, 0);
    opm("vmadd", 6'o51, "VX", UnitMdu, MduMadd, PUseVd);
    opm("vnmsub", 6'o53, "VX", UnitMdu, MduNmsub, PUseVd);
    opm("vmacc", 6'o55, "VX", UnitMdu, MduMacc, PUseVd);
    opm("vnmsac", 6'o57, "VX", UnitMdu, MduNmsac, PUseVd);
    opm("vwaddu", 6'o60, "VX", UnitAlu, AluWaddu, PWide);
    opm("vwadd", 6'o61, "VX", UnitAlu, AluWadd, PWide);
    opm("vwsubu", 6'o62, "VX", UnitAlu, AluWsubu, PWide);
    opm("vwsub", 6'o63, "VX", UnitAlu, AluWsub, PWide);
    opm("vwaddu.w", 6'o64, "VX", UnitAlu, AluWaddu, PWide | PWideVs2);
    opm("vwadd.w", 6'o65, "VX", UnitAlu, AluWadd, PWide | PWideVs2);
    opm("vwsubu.w", 6'o66, "VX", UnitAlu, AluWsubu, PWide | PWideVs2);
    opm("vwsub.w", 6'o67, "VX", UnitAlu, AluWsub, PWide | PWideVs2);
    opm("vwmulu", 6'o70, "VX", UnitMdu, MduWmulu, PWide);
    opm("vwmulsu", 6'o72, "VX", UnitMdu, MduWmulsu, PWide);
    opm("vwmul", 6'o73, "VX", UnitMdu, MduWmul, PWide);
    opm("vwmaccu", 6'o74, "VX", UnitMdu, MduWmaccu, PWide | PUseVd);
    opm("vwmacc", 6'o75, "VX", UnitMdu, MduWmacc, PWide | PUseVd);
    opm("vwmaccus", 6'o76, "X", UnitMdu, MduWmaccus, PWide | PUseVd);
    opm("vwmaccsu", 6'o77, "VX", UnitMdu, MduWmaccsu, PWide | PUseVd);

    // OPF
    opf("vfadd", 6'o00, "VF", UnitFpu, FpuAdd, 0);
    add("vfredusum.vs", 6'o01, 3'b001, 0, 0, UnitPerm, PrmFredusum, PRed | PVsZero | PFp);
    opf("vfsub", 6'o02, "VF", UnitFpu, FpuSub, 0);
    add("vfredosum.vs", 6'o03, 3'b001, 0, 0, UnitPerm, PrmFredosum, PRed | PVsZero | PFp | PLong);
    opf("vfmin", 6'o04, "VF", UnitFpu, FpuMin, 0);
    add("vfredmin.vs", 6'o05, 3'b001, 0, 0, UnitPerm, PrmFredmin, PRed | PVsZero | PFp);
    opf("vfmax", 6'o06, "VF", UnitFpu, FpuMax, 0);
    add("vfredmax.vs", 6'o07, 3'b001, 0, 0, UnitPerm, PrmFredmax, PRed | PVsZero | PFp);
    opf("vfsgnj", 6'o10, "VF", UnitFpu, FpuSgnj, 0);
    opf("vfsgnjn", 6'o11, "VF", UnitFpu, FpuSgnjn, 0);
    opf("vfsgnjx", 6'o12, "VF", UnitFpu, FpuSgnjx, 0);
    opf("vfslide1up", 6'o16, "F", UnitPerm, PrmSlide1up, PNoOvl2);
    opf("vfslide1down", 6'o17, "F", UnitPerm, PrmSlide1down, 0);
    add("vfmv.f.s", 6'o20, 3'b001, MaskVs1 | MaskVm, MaskVm, UnitPerm, PrmFmvFS,
        PXDst | PNoVs1 | PElemVs2 | PScalarRet | PFp);
    add("vfmv.s.f", 6'o20, 3'b101, MaskVs2 | MaskVm, MaskVm, UnitPerm, PrmFmvSF,
        PEDst | PNoVs2 | PFp);
    unary("vfcvt.xu.f.v", 6'o22, 3'b001, 5'b00000, UnitFpu, FpuCvtXuF, PFp);
    unary("vfcvt.x.f.v", 6'o22, 3'b001, 5'b00001, UnitFpu, FpuCvtXF, PFp);
    unary("vfcvt.f.xu.v", 6'o22, 3'b001, 5'b00010, UnitFpu, FpuCvtFXu, PFp);
    unary("vfcvt.f.x.v", 6'o22, 3'b001, 5'b00011, UnitFpu, FpuCvtFX, PFp);
    unary("vfcvt.rtz.xu.f.v", 6'o22, 3'b001, 5'b00110, UnitFpu, FpuCvtRtzXuF, PFp);
    unary("vfcvt.rtz.x.f.v", 6'o22, 3'b001, 5'b00111, UnitFpu, FpuCvtRtzXF, PFp);
    unary("vfwcvt.xu.f.v", 6'o22, 3'b001, 5'b01000, UnitFpu, FpuCvtXuF, PWide | PFpWide);
    unary("vfwcvt.x.f.v", 6'o22, 3'b001, 5'b01001, UnitFpu, FpuCvtXF, PWide | PFpWide);
    unary("vfwcvt.f.xu.v", 6'o22, 3'b001, 5'b01010, UnitFpu, FpuCvtFXu, PWide | PFpHalf);
    unary("vfwcvt.f.x.v", 6'o22, 3'b001, 5'b01011, UnitFpu, FpuCvtFX, PWide | PFpHalf);
    unary("vfwcvt.f.f.v", 6'o22, 3'b001, 5'b01100, UnitFpu, FpuCvtFF, PWide | PFpWide);
    unary("vfwcvt.rtz.xu.f.v", 6'o22, 3'b001, 5'b01110, UnitFpu, FpuCvtRtzXuF, PWide | PFpWide);
    unary("vfwcvt.rtz.x.f.v", 6'o22, 3'b001, 5'b01111, UnitFpu, FpuCvtRtzXF, PWide | PFpWide);
    unary("vfncvt.xu.f.w", 6'o22, 3'b001, 5'b10000, UnitFpu, FpuCvtXuF, PWideVs2 | PFpHalf);
    unary("vfncvt.x.f.w", 6'o22, 3'b001, 5'b10001, UnitFpu, FpuCvtXF, PWideVs2 | PFpHalf);
    unary("vfncvt.f.xu.w", 6'o22, 3'b001, 5'b10010, UnitFpu, FpuCvtFXu, PWideVs2 | PFpWide);
    unary("vfncvt.f.x.w", 6'o22, 3'b001, 5'b10011, UnitFpu, FpuCvtFX, PWideVs2 | PFpWide);
    unary("vfncvt.f.f.w", 6'o22, 3'b001, 5'b10100, UnitFpu, FpuCvtFF, PWideVs2 | PFpWide);
    unary("vfncvt.rod.f.f.w", 6'o22, 3'b001, 5'b10101, UnitFpu, FpuCvtRodFF, PWideVs2 | PFpWide);
    unary("vfncvt.rtz.xu.f.w", 6'o22, 3'b001, 5'b10110, UnitFpu, FpuCvtRtzXuF, PWideVs2 | PFpHalf);
    unary("vfncvt.rtz.x.f.w", 6'o22, 3'b001, 5'b10111, UnitFpu, FpuCvtRtzXF, PWideVs2 | PFpHalf);
    unary("vfsqrt.v", 6'o23, 3'b001, 5'b00000, UnitFpu, FpuSqrt, PFp | PLong);
    unary("vfrsqrt7.v", 6'o23, 3'b001, 5'b00100, UnitFpu, FpuRsqrt7, PFp);
    unary("vfrec7.v", 6'o23, 3'b001, 5'b00101, UnitFpu, FpuRec7, PFp);
    unary("vfclass.v", 6'o23, 3'b001, 5'b10000, UnitFpu, FpuClass, PFp);
    add("vfmerge.vfm", 6'o27, 3'b101, MaskVm, 0, UnitFpu, FpuMerge, PFp);
    add("vfmv.v.f", 6'o27, 3'b101, MaskVm | MaskVs2, MaskVm, UnitFpu, FpuMv, PFp | PNoVs2);
    opf("vmfeq", 6'o30, "VF", UnitFpu, FpuMfeq, PMaskDst | PUseVd);
    opf("vmfle", 6'o31, "VF", UnitFpu, FpuMfle, PMaskDst | PUseVd);
    opf("vmflt", 6'o33, "VF", UnitFpu, FpuMflt, PMaskDst | PUseVd);
    opf("vmfne", 6'o34, "VF", UnitFpu, FpuMfne, PMaskDst | PUseVd);
    opf("vmfgt", 6'o35, "F", UnitFpu, FpuMfgt, PMaskDst | PUseVd);
    opf("vmfge", 6'o37, "F", UnitFpu, FpuMfge, PMaskDst | PUseVd);
    opf("vfdiv", 6'o40, "VF", UnitFpu, FpuDiv, PLong);
    opf("vfrdiv", 6'o41, "F", UnitFpu, FpuRdiv, PLong);
    opf("vfmul", 6'o44, "VF", UnitFpu, FpuMul, 0);
    opf("vfrsub", 6'o47, "F", UnitFpu, FpuRsub, 0);
    opf("vfmadd", 6'o50, "VF", UnitFpu, FpuMadd, PUseVd);
    opf("vfnmadd", 6'o51, "VF", UnitFpu, FpuNmadd, PUseVd);
    opf("vfmsub", 6'o52, "VF", UnitFpu, FpuMsub, PUseVd);
    opf("vfnmsub", 6'o53, "VF", UnitFpu, FpuNmsub, PUseVd);
    opf("vfmacc", 6'o54, "VF", UnitFpu, FpuMacc, PUseVd);
    opf("vfnmacc", 6'o55, "VF", UnitFpu, FpuNmacc, PUseVd);
    opf("vfmsac", 6'o56, "VF", UnitFpu, FpuMsac, PUseVd);
    opf("vfnmsac", 6'o57, "VF", UnitFpu, FpuNmsac, PUseVd);
    opf("vfwadd", 6'o60, "VF", UnitFpu, FpuAdd, PWide | PFpWide);
    add("vfwredusum.vs", 6'o61, 3'b001, 0, 0, UnitPerm, PrmFwredusum,
        PRed | PWide | PVsZero | PFpWide);
    opf("vfwsub", 6'o62, "VF", UnitFpu, FpuSub, PWide | PFpWide);
    add("vfwredosum.vs", 6'o63, 3'b001, 0, 0, UnitPerm, PrmFwredosum,
        PRed | PWide | PVsZero | PFpWide | PLong);
    opf("vfwadd.w", 6'o64, "VF", UnitFpu, FpuAdd, PWide | PWideVs2 | PFpWide);
    opf("vfwsub.w", 6'o66, "VF", UnitFpu, FpuSub, PWide | PWideVs2 | PFpWide);
    opf("vfwmul", 6'o70, "VF", UnitFpu, FpuMul, PWide | PFpWide);
    opf("vfwmacc", 6'o74, "VF", UnitFpu, FpuMacc, PWide | PFpWide | PUseVd);
    opf("vfwnmacc", 6'o75, "VF", UnitFpu, FpuNmacc, PWide | PFpWide | PUseVd);
    opf("vfwmsac", 6'o76, "VF", UnitFpu, FpuMsac, PWide | PFpWide | PUseVd);
    opf("vfwnmsac", 6'o77, "VF", UnitFpu, FpuNmsac, PWide | PFpWide | PUseVd);
  endfunction

  // Expected decode of one instruction
  typedef struct {
    bit       illegal;
    bv_unit_e unit;
    int       op;
    bit       vstart_zero;
    bit       long_op;
    bit       returns_scalar;
    bit       fof;
    bit       is_cfg;
    bit       is_csr;
    string    name;
  } expect_t;

  // Architectural vector state as the model sees it
  typedef struct {
    bit [2:0]  vsew;
    bit [2:0]  vlmul;
    bit        vta;
    bit        vma;
    bit        vill;
    int        vl;
    int        vstart;
    bit [1:0]  vxrm;
    bit        vxsat;
    bit [63:0] syndrome;
  } state_t;

  function automatic real lmul_of(bit [2:0] vlmul);
    unique case (vlmul)
      3'b000:  return 1.0;
      3'b001:  return 2.0;
      3'b010:  return 4.0;
      3'b011:  return 8.0;
      3'b101:  return 0.125;
      3'b110:  return 0.25;
      3'b111:  return 0.5;
      default: return 0.0;
    endcase
  endfunction

  // Registers covered by a group of emul registers starting at base
  function automatic bit [31:0] group(int base, real emul);
    int n;
    bit [31:0] m;
    n = (emul < 1.0) ? 1 : int'(emul);
    m = '0;
    for (int i = 0; i < n; i++) begin
      if (base + i < 32) m[base+i] = 1'b1;
    end
    return m;
  endfunction

  function automatic bit emul_ok(real emul);
    return (emul >= 0.125) && (emul <= 8.0);
  endfunction

  function automatic bit aligned(int base, real emul);
    int n;
    n = (emul < 1.0) ? 1 : int'(emul);
    return (base % n) == 0;
  endfunction

  // Overlap of a destination group with a source group per RVV 1.0 section 5.2
  function automatic bit overlap_ok(int vd, real d_emul, int d_eew, int vs, real s_emul, int s_eew);
    bit [31:0] dm;
    bit [31:0] sm;
    bit [31:0] both;
    int nd;
    int ns;
    dm   = group(vd, d_emul);
    sm   = group(vs, s_emul);
    both = dm & sm;
    nd   = $countones(dm);
    ns   = $countones(sm);
    if (both == 0 || d_eew == s_eew) return 1;
    if (d_eew < s_eew) return (both & ~group(vs, real'(nd))) == 0;
    if (s_emul < 1.0) return 0;
    // highest-numbered part of the destination
    return (both & ~(group(vd + nd - ns, real'(ns)))) == 0;
  endfunction

  function automatic expect_t decode(logic [31:0] insn, state_t st, logic [2:0] frm);
    expect_t e;
    int sew;
    real lmul;
    int vd;
    int vs1;
    int vs2;
    bit vm;
    logic [6:0] opcode;
    logic [2:0] f3;
    e = '{illegal: 1, unit: UnitNone, op: 0, name: "none", default: 0};
    sew = 8 << st.vsew;
    lmul = lmul_of(st.vlmul);
    vd = insn[11:7];
    vs1 = insn[19:15];
    vs2 = insn[24:20];
    vm = insn[25];
    opcode = insn[6:0];
    f3 = insn[14:12];

    if (opcode == 7'h57 && f3 == 3'b111) begin
      e.is_cfg = 1;
      e.name = "vset";
      e.illegal = (insn[31:30] == 2'b10) && (insn[29:25] != 0);
      return e;
    end

    if (opcode == 7'h73 && f3 != 3'b000 && f3 != 3'b100) begin
      int addr;
      bit wr;
      e.is_csr = 1;
      e.name = "csr";
      addr = insn[31:20];
      wr = (f3[1:0] == 2'b01) || (vs1 != 0);
      e.illegal = 0;
      if (!(addr inside {'h008, 'h009, 'h00a, 'h00f, 'hc20, 'hc21, 'hc22, 'h5c0})) e.illegal = 1;
      if ((addr inside {'hc20, 'hc21, 'hc22}) && wr) e.illegal = 1;
      return e;
    end

    if ((opcode == 7'h07 || opcode == 7'h27) && (f3 inside {3'b000, 3'b101, 3'b110, 3'b111})) begin
      int weew;
      int nf;
      int mop;
      int lumop;
      bit store;
      real demul;
      real iemul;
      int fields;
      bit [31:0] dm;
      store = (opcode == 7'h27);
      weew = (f3 == 3'b000) ? 8 : (f3 == 3'b101) ? 16 : (f3 == 3'b110) ? 32 : 64;
      nf = insn[31:29] + 1;
      mop = insn[27:26];
      lumop = insn[24:20];
      e.unit = UnitLsu;
      e.name = store ? "vs" : "vl";
      e.illegal = insn[28];
      if (mop == 0 && lumop == 5'b01000) begin
        e.illegal |= !vm || !(nf inside {1, 2, 4, 8}) || (vd % nf != 0) || (store && f3 != 0);
        return e;
      end
      if (st.vill) e.illegal = 1;
      if (mop == 0 && lumop == 5'b01011) begin
        e.illegal |= !vm || nf != 1 || f3 != 0;
        return e;
      end
      if (mop == 0 && !(lumop == 0 || (lumop == 5'b10000 && !store))) e.illegal = 1;
      e.fof = (mop == 0) && (lumop == 5'b10000) && !store;
      e.long_op = (mop != 0) || (nf > 1);
      demul = (mop[0] ? real'(sew) : real'(weew)) / real'(sew) * lmul;
      iemul = real'(weew) / real'(sew) * lmul;
      if (!emul_ok(demul) || !aligned(vd, demul)) e.illegal = 1;
      fields = nf * ((demul < 1.0) ? 1 : int'(demul));
      if (fields > 8 || vd + fields > 32) e.illegal = 1;
      if (mop[0]) begin
        if (!emul_ok(iemul) || !aligned(vs2, iemul)) e.illegal = 1;
        if (!store) begin
          dm = group(vd, real'(fields));
          if (nf > 1) begin
            if ((dm & group(vs2, iemul)) != 0) e.illegal = 1;
          end else if (!overlap_ok(vd, demul, sew, vs2, iemul, weew)) begin
            e.illegal = 1;
          end
        end
      end
      if (!store && !vm && vd == 0) e.illegal = 1;
      if (e.fof && !e.illegal) e.fof = 1;
      else e.fof = 0;
      return e;
    end

    if (opcode != 7'h57) return e;

    // OP-V table
    foreach (defs[i]) begin
      if ((insn & defs[i].mask) == defs[i].match) begin
        insn_def_t d;
        real d_emul;
        real s2_emul;
        real s1_emul;
        int d_eew;
        int s2_eew;
        int s1_eew;
        int p;
        d = defs[i];
        p = d.props;
        e.name = d.name;
        e.unit = d.unit;
        e.op = d.op;
        e.illegal = 0;
        e.vstart_zero = (p & PVsZero) != 0;
        e.long_op = (p & PLong) != 0;
        e.returns_scalar = (p & PScalarRet) != 0;
        if (p & PNr) begin
          int nr;
          nr = vs1 + 1;
          e.illegal = !(nr inside {1, 2, 4, 8}) || (vd % nr != 0) || (vs2 % nr != 0);
          return e;
        end
        if (st.vill) e.illegal = 1;
        // Widths
        d_eew = (p & PWide) ? 2 * sew : sew;
        s2_eew = (p & PWideVs2) ? 2 * sew : (p & PExt2) ? sew / 2 : (p & PExt4) ? sew / 4 :
            (p & PExt8) ? sew / 8 : sew;
        s1_eew = (p & PEi16) ? 16 : (p & PRed) ? d_eew : sew;
        d_emul = real'(d_eew) / real'(sew) * lmul;
        s2_emul = real'(s2_eew) / real'(sew) * lmul;
        s1_emul = real'(s1_eew) / real'(sew) * lmul;
        if (d_eew > 64 || s2_eew > 64 || s2_eew < 8) e.illegal = 1;
        // FP
        if (p & PFp) begin
          if (sew < 32) e.illegal = 1;
        end
        if (p & PFpWide) begin
          if (sew != 32) e.illegal = 1;
        end
        if (p & PFpHalf) begin
          if (sew != 16 && sew != 32) e.illegal = 1;
        end
        if ((p & (PFp | PFpWide | PFpHalf)) && frm > 4) e.illegal = 1;
        // Groups
        if (p & PRed) begin
          if (!emul_ok(s2_emul) || !aligned(vs2, s2_emul)) e.illegal = 1;
        end else begin
          bit has_vd;
          bit has_vs2;
          bit has_vs1;
          has_vd  = !(p & (PXDst | PEDst | PMaskDst));
          has_vs2 = !(p & (PNoVs2 | PMaskVs2 | PElemVs2));
          has_vs1 = !(p & (PNoVs1 | PMaskVs1)) && (insn[14:12] inside {3'b000, 3'b001, 3'b010});
          if (has_vd && (!emul_ok(d_emul) || !aligned(vd, d_emul))) e.illegal = 1;
          if (has_vs2 && (!emul_ok(s2_emul) || !aligned(vs2, s2_emul))) e.illegal = 1;
          if (has_vs1 && (!emul_ok(s1_emul) || !aligned(vs1, s1_emul))) e.illegal = 1;
          // Masked destination holding v0
          if (!vm && has_vd && vd == 0) e.illegal = 1;
          if (!vm && (p & PMaskDst) && (p & PNoOvl2) && vd == 0) e.illegal = 1;
          // Explicit no-overlap
          if ((p & PNoOvl2) && !(p & PNoVs2)) begin
            real de;
            de = (p & PMaskDst) ? 1.0 : d_emul;
            if ((group(vd, de) & group(vs2, (p & PMaskVs2) ? 1.0 : s2_emul)) != 0) e.illegal = 1;
          end
          if ((p & PNoOvl1) && has_vs1 || (p & PNoOvl1) && (p & PMaskVs1)) begin
            if ((group(vd, d_emul) & group(vs1, (p & PMaskVs1) ? 1.0 : s1_emul)) != 0)
              e.illegal = 1;
          end
          // General overlap rule, mask operands at EEW 1
          if (!(p & (PXDst | PEDst))) begin
            real de;
            int  dw;
            de = (p & PMaskDst) ? 1.0 : d_emul;
            dw = (p & PMaskDst) ? 1 : d_eew;
            if (has_vs2 && !overlap_ok(vd, de, dw, vs2, s2_emul, s2_eew)) e.illegal = 1;
            if ((p & PMaskVs2) && !overlap_ok(vd, de, dw, vs2, 0.125, 1)) e.illegal = 1;
            if (has_vs1 && !overlap_ok(vd, de, dw, vs1, s1_emul, s1_eew)) e.illegal = 1;
            if ((p & PMaskVs1) && !overlap_ok(vd, de, dw, vs1, 0.125, 1)) e.illegal = 1;
          end
        end
        if (e.vstart_zero && st.vstart != 0) e.illegal = 1;
        return e;
      end
    end
    return e;
  endfunction

  // vset* result: new state and vl
  function automatic void vset(logic [31:0] insn, logic [63:0] rs1, logic [63:0] rs2, int vlen,
                               inout state_t st);
    logic [63:0] vt;
    logic [63:0] avl;
    int rd;
    int rs1f;
    real vlmax;
    bit bad;
    rd   = insn[11:7];
    rs1f = insn[19:15];
    if (!insn[31]) vt = 64'(insn[30:20]);
    else if (insn[30]) vt = 64'(insn[29:20]);
    else vt = rs2;
    avl = insn[31:30] == 2'b11 ? 64'(rs1f) : rs1;
    bad = (vt[63:8] != 0) || (vt[5:3] > 3) || (vt[2:0] == 3'b100);
    if (!bad) begin
      vlmax = real'(vlen) / real'(8 << vt[5:3]) * lmul_of(vt[2:0]);
      if (real'(8 << vt[5:3]) > 64.0 * (lmul_of(vt[2:0]) < 1.0 ? lmul_of(vt[2:0]) : 1.0)) bad = 1;
    end
    st.vstart = 0;
    if (bad) begin
      st.vill = 1;
      st.vsew = 0;
      st.vlmul = 0;
      st.vta = 0;
      st.vma = 0;
      st.vl = 0;
      return;
    end
    st.vill  = 0;
    st.vsew  = vt[5:3];
    st.vlmul = vt[2:0];
    st.vta   = vt[6];
    st.vma   = vt[7];
    if (insn[31:30] != 2'b11 && rs1f == 0) begin
      if (rd != 0) st.vl = int'(vlmax);
      else if (real'(st.vl) > vlmax) st.vl = int'(vlmax);
    end else if (avl > 64'(int'(vlmax))) begin
      st.vl = int'(vlmax);
    end else begin
      st.vl = int'(avl);
    end
  endfunction

  // CSR instruction: returns the old value and updates the state
  function automatic logic [63:0] csr(logic [31:0] insn, logic [63:0] rs1, int vlen,
                                      inout state_t st);
    logic [63:0] old;
    logic [63:0] src;
    logic [63:0] nv;
    int addr;
    bit wr;
    addr = insn[31:20];
    src  = insn[14] ? 64'(insn[19:15]) : rs1;
    wr   = (insn[13:12] == 2'b01) || (insn[19:15] != 0);
    unique case (addr)
      'h008:   old = st.vstart;
      'h009:   old = st.vxsat;
      'h00a:   old = st.vxrm;
      'h00f:   old = {st.vxrm, st.vxsat};
      'hc20:   old = st.vl;
      'hc21:   old = st.vill ? 64'h8000_0000_0000_0000 : {st.vma, st.vta, st.vsew, st.vlmul};
      'hc22:   old = 64'(vlen / 8);
      default: old = st.syndrome;
    endcase
    unique case (insn[13:12])
      2'b10:   nv = old | src;
      2'b11:   nv = old & ~src;
      default: nv = src;
    endcase
    if (wr) begin
      unique case (addr)
        'h008:   st.vstart = int'(nv % 64'(vlen));
        'h009:   st.vxsat = nv[0];
        'h00a:   st.vxrm = nv[1:0];
        'h00f: begin
          st.vxsat = nv[0];
          st.vxrm  = nv[2:1];
        end
        'h5c0:   st.syndrome = 0;
        default: ;
      endcase
    end
    return old;
  endfunction


  // Expected micro-op fields of a legal instruction
  function automatic bv_uop_t expect_uop(logic [31:0] insn, logic [63:0] rs1, logic [63:0] rs2,
                                         state_t st, int vlen);
    bv_uop_t u;
    int egs;
    int sew;
    real lmul;
    int vd;
    int vs1;
    int vs2;
    bit vm;
    logic [2:0] f3;
    egs = vlen / (vlen >= 512 ? 256 : vlen);
    u = '0;
    sew = 8 << st.vsew;
    lmul = lmul_of(st.vlmul);
    vd = insn[11:7];
    vs1 = insn[19:15];
    vs2 = insn[24:20];
    vm = insn[25];
    f3 = insn[14:12];
    u.vd = 5'(vd);
    u.vs1 = 5'(vs1);
    u.vs2 = 5'(vs2);
    u.vm = vm;
    u.use_v0 = !vm;
    u.scalar2 = rs2;
    if (insn[6:0] == 7'h07 || insn[6:0] == 7'h27) begin
      int  weew;
      int  nf;
      int  regs;
      real demul;
      real iemul;
      weew = (f3 == 3'b000) ? 8 : (f3 == 3'b101) ? 16 : (f3 == 3'b110) ? 32 : 64;
      nf = insn[31:29] + 1;
      u.mem.store = (insn[6:0] == 7'h27);
      u.mem.mop = bv_mop_e'(insn[27:26]);
      u.mem.nf = insn[31:29];
      u.mem.eew = 2'($clog2(weew) - 3);
      u.use_scalar = 1;
      u.scalar = rs1;
      u.use_vd = u.mem.store;
      u.use_v0 = !vm;
      demul = (insn[26] ? real'(sew) : real'(weew)) / real'(sew) * lmul;
      iemul = real'(weew) / real'(sew) * lmul;
      u.vl = 10'(st.vl);
      if (insn[27:26] == 0 && vs2 == 5'b01000) begin
        u.mem.umop = UmopWhole;
        regs = nf;
        u.vl = 10'(nf * vlen / weew);
      end else if (insn[27:26] == 0 && vs2 == 5'b01011) begin
        u.mem.umop = UmopMask;
        regs = 1;
        u.vl = 10'((st.vl + 7) / 8);
      end else begin
        u.mem.umop = (insn[27:26] == 0 && vs2 == 5'b10000) ? UmopFof : UmopNormal;
        regs = nf * ((demul < 1.0) ? 1 : int'(demul));
      end
      u.rng_vd = '{lo: 7'(vd * egs), cnt: 6'(regs * egs)};
      if (insn[26]) begin
        u.use_vs2 = 1;
        u.rng_vs2 = '{lo: 7'(vs2 * egs), cnt: 6'($countones(group(vs2, iemul)) * egs)};
      end
      return u;
    end
    foreach (defs[i]) begin
      if ((insn & defs[i].mask) == defs[i].match) begin
        int p;
        int d_eew;
        int s2_eew;
        int s1_eew;
        int nd;
        int n2;
        int n1;
        bit vx;
        p = defs[i].props;
        vx = (f3 inside {3'b011, 3'b100, 3'b101, 3'b110});
        d_eew = (p & PWide) ? 2 * sew : sew;
        s2_eew = (p & PWideVs2) ? 2 * sew : (p & PExt2) ? sew / 2 : (p & PExt4) ? sew / 4 :
            (p & PExt8) ? sew / 8 : sew;
        s1_eew = (p & PEi16) ? 16 : sew;
        nd = $countones(group(vd, real'(d_eew) / real'(sew) * lmul));
        n2 = $countones(group(vs2, real'(s2_eew) / real'(sew) * lmul));
        n1 = $countones(group(vs1, real'(s1_eew) / real'(sew) * lmul));
        if (p & (PEDst | PRed | PMaskDst)) nd = 1;
        if (p & (PMaskVs2 | PElemVs2)) n2 = 1;
        if (p & (PMaskVs1 | PRed)) n1 = 1;
        if (p & PNr) begin
          nd = vs1 + 1;
          n2 = vs1 + 1;
        end
        if (!(p & PXDst)) u.rng_vd = '{lo: 7'(vd * egs), cnt: 6'(nd * egs)};
        if (!(p & PNoVs2)) begin
          u.use_vs2 = 1;
          u.rng_vs2 = '{lo: 7'(vs2 * egs), cnt: 6'(n2 * egs)};
        end
        if (!(p & PNoVs1) && !vx) begin
          u.use_vs1 = 1;
          u.rng_vs1 = '{lo: 7'(vs1 * egs), cnt: 6'(n1 * egs)};
        end
        u.use_vd = (p & PUseVd) != 0;
        u.dst_wide = (p & PWide) != 0;
        u.vs2_wide = (p & PWideVs2) != 0;
        u.ext = (p & PExt2) ? 2'd1 : (p & PExt4) ? 2'd2 : (p & PExt8) ? 2'd3 : 2'd0;
        u.dst_mask = (p & PMaskDst) != 0;
        u.src_mask = (p & (PMaskVs1 | PMaskVs2)) != 0;
        u.use_scalar = vx && !(p & PNr);
        if (f3 == 3'b011) begin
          u.scalar = (p & PUimm) ? 64'(vs1) : {{59{insn[19]}}, insn[19:15]};
        end else if ((f3 == 3'b101) && (sew == 32) && (rs1[63:32] != 32'hffff_ffff)) begin
          // Not NaN-boxed: the canonical NaN, boxed
          u.scalar = 64'hffff_ffff_7fc0_0000;
        end else begin
          u.scalar = rs1;
        end
        return u;
      end
    end
    return u;
  endfunction

endpackage
