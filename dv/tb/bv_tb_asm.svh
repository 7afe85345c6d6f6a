// RVV 1.0 instruction encodings used by the tests

// Major opcodes and minor groups
localparam bit [6:0] OpcV = 7'h57;
localparam bit [6:0] OpcLoadFp = 7'h07;
localparam bit [6:0] OpcStoreFp = 7'h27;
localparam bit [6:0] OpcSystem = 7'h73;

localparam bit [2:0] F3Ivv = 3'd0;
localparam bit [2:0] F3Fvv = 3'd1;
localparam bit [2:0] F3Mvv = 3'd2;
localparam bit [2:0] F3Ivi = 3'd3;
localparam bit [2:0] F3Ivx = 3'd4;
localparam bit [2:0] F3Fvf = 3'd5;
localparam bit [2:0] F3Mvx = 3'd6;
localparam bit [2:0] F3Cfg = 3'd7;

// OPI funct6
localparam bit [5:0] F6Add = 6'o00;
localparam bit [5:0] F6Sub = 6'o02;
localparam bit [5:0] F6Rsub = 6'o03;
localparam bit [5:0] F6Minu = 6'o04;
localparam bit [5:0] F6Min = 6'o05;
localparam bit [5:0] F6Maxu = 6'o06;
localparam bit [5:0] F6Max = 6'o07;
localparam bit [5:0] F6And = 6'o11;
localparam bit [5:0] F6Or = 6'o12;
localparam bit [5:0] F6Xor = 6'o13;
localparam bit [5:0] F6Rgather = 6'o14;
localparam bit [5:0] F6Slideup = 6'o16;  // also vrgatherei16 in OPIVV
localparam bit [5:0] F6Slidedown = 6'o17;
localparam bit [5:0] F6Adc = 6'o20;
localparam bit [5:0] F6Madc = 6'o21;
localparam bit [5:0] F6Sbc = 6'o22;
localparam bit [5:0] F6Msbc = 6'o23;
localparam bit [5:0] F6Merge = 6'o27;
localparam bit [5:0] F6Mseq = 6'o30;
localparam bit [5:0] F6Msne = 6'o31;
localparam bit [5:0] F6Msltu = 6'o32;
localparam bit [5:0] F6Mslt = 6'o33;
localparam bit [5:0] F6Msleu = 6'o34;
localparam bit [5:0] F6Msle = 6'o35;
localparam bit [5:0] F6Msgtu = 6'o36;
localparam bit [5:0] F6Msgt = 6'o37;
localparam bit [5:0] F6Saddu = 6'o40;
localparam bit [5:0] F6Sadd = 6'o41;
localparam bit [5:0] F6Ssubu = 6'o42;
localparam bit [5:0] F6Ssub = 6'o43;
localparam bit [5:0] F6Sll = 6'o45;
localparam bit [5:0] F6Smul = 6'o47;  // also vmv<nr>r in OPIVI
localparam bit [5:0] F6Srl = 6'o50;
localparam bit [5:0] F6Sra = 6'o51;
localparam bit [5:0] F6Ssrl = 6'o52;
localparam bit [5:0] F6Ssra = 6'o53;
localparam bit [5:0] F6Nsrl = 6'o54;
localparam bit [5:0] F6Nsra = 6'o55;
localparam bit [5:0] F6Nclipu = 6'o56;
localparam bit [5:0] F6Nclip = 6'o57;
localparam bit [5:0] F6Wredsumu = 6'o60;
localparam bit [5:0] F6Wredsum = 6'o61;

// OPM funct6
localparam bit [5:0] F6Redsum = 6'o00;
localparam bit [5:0] F6Redand = 6'o01;
localparam bit [5:0] F6Redor = 6'o02;
localparam bit [5:0] F6Redxor = 6'o03;
localparam bit [5:0] F6Redminu = 6'o04;
localparam bit [5:0] F6Redmin = 6'o05;
localparam bit [5:0] F6Redmaxu = 6'o06;
localparam bit [5:0] F6Redmax = 6'o07;
localparam bit [5:0] F6Aaddu = 6'o10;
localparam bit [5:0] F6Aadd = 6'o11;
localparam bit [5:0] F6Asubu = 6'o12;
localparam bit [5:0] F6Asub = 6'o13;
localparam bit [5:0] F6Slide1up = 6'o16;
localparam bit [5:0] F6Slide1down = 6'o17;
localparam bit [5:0] F6Wxunary0 = 6'o20;
localparam bit [5:0] F6Xunary0 = 6'o22;
localparam bit [5:0] F6Munary0 = 6'o24;
localparam bit [5:0] F6Compress = 6'o27;
localparam bit [5:0] F6Mandn = 6'o30;
localparam bit [5:0] F6Mand = 6'o31;
localparam bit [5:0] F6Mor = 6'o32;
localparam bit [5:0] F6Mxor = 6'o33;
localparam bit [5:0] F6Morn = 6'o34;
localparam bit [5:0] F6Mnand = 6'o35;
localparam bit [5:0] F6Mnor = 6'o36;
localparam bit [5:0] F6Mxnor = 6'o37;
localparam bit [5:0] F6Divu = 6'o40;
localparam bit [5:0] F6Div = 6'o41;
localparam bit [5:0] F6Remu = 6'o42;
localparam bit [5:0] F6Rem = 6'o43;
localparam bit [5:0] F6Mulhu = 6'o44;
localparam bit [5:0] F6Mul = 6'o45;
localparam bit [5:0] F6Mulhsu = 6'o46;
localparam bit [5:0] F6Mulh = 6'o47;
localparam bit [5:0] F6Madd = 6'o51;
localparam bit [5:0] F6Nmsub = 6'o53;
localparam bit [5:0] F6Macc = 6'o55;
localparam bit [5:0] F6Nmsac = 6'o57;
localparam bit [5:0] F6Waddu = 6'o60;
localparam bit [5:0] F6Wadd = 6'o61;
localparam bit [5:0] F6Wsubu = 6'o62;
localparam bit [5:0] F6Wsub = 6'o63;
localparam bit [5:0] F6WadduW = 6'o64;
localparam bit [5:0] F6WaddW = 6'o65;
localparam bit [5:0] F6WsubuW = 6'o66;
localparam bit [5:0] F6WsubW = 6'o67;
localparam bit [5:0] F6Wmulu = 6'o70;
localparam bit [5:0] F6Wmulsu = 6'o72;
localparam bit [5:0] F6Wmul = 6'o73;
localparam bit [5:0] F6Wmaccu = 6'o74;
localparam bit [5:0] F6Wmacc = 6'o75;
localparam bit [5:0] F6Wmaccus = 6'o76;
localparam bit [5:0] F6Wmaccsu = 6'o77;

// OPF funct6
localparam bit [5:0] F6Fadd = 6'o00;
localparam bit [5:0] F6Fredusum = 6'o01;
localparam bit [5:0] F6Fsub = 6'o02;
localparam bit [5:0] F6Fredosum = 6'o03;
localparam bit [5:0] F6Fsgnj = 6'o10;
localparam bit [5:0] F6Fsgnjn = 6'o11;
localparam bit [5:0] F6Fsgnjx = 6'o12;
localparam bit [5:0] F6Fslide1up = 6'o16;
localparam bit [5:0] F6Fslide1down = 6'o17;
localparam bit [5:0] F6Fwunary0 = 6'o20;
localparam bit [5:0] F6Fmerge = 6'o27;
localparam bit [5:0] F6Fdiv = 6'o40;
localparam bit [5:0] F6Fmul = 6'o44;
localparam bit [5:0] F6Frsub = 6'o47;
localparam bit [5:0] F6Fmadd = 6'o50;
localparam bit [5:0] F6Fnmadd = 6'o51;
localparam bit [5:0] F6Fmsub = 6'o52;
localparam bit [5:0] F6Fnmsub = 6'o53;
localparam bit [5:0] F6Fmacc = 6'o54;
localparam bit [5:0] F6Fnmacc = 6'o55;
localparam bit [5:0] F6Fmsac = 6'o56;
localparam bit [5:0] F6Fnmsac = 6'o57;

// Unary sub-opcodes in the vs1 field
localparam bit [4:0] UnMvXS = 5'o00;
localparam bit [4:0] UnCpop = 5'o20;
localparam bit [4:0] UnFirst = 5'o21;
localparam bit [4:0] UnZext8 = 5'd2;
localparam bit [4:0] UnSext8 = 5'd3;
localparam bit [4:0] UnZext4 = 5'd4;
localparam bit [4:0] UnSext4 = 5'd5;
localparam bit [4:0] UnZext2 = 5'd6;
localparam bit [4:0] UnSext2 = 5'd7;
localparam bit [4:0] UnMsbf = 5'd1;
localparam bit [4:0] UnMsof = 5'd2;
localparam bit [4:0] UnMsif = 5'd3;
localparam bit [4:0] UnIota = 5'd16;
localparam bit [4:0] UnId = 5'd17;

// Lumop values
localparam bit [4:0] LumUnit = 5'h00;
localparam bit [4:0] LumWhole = 5'h08;
localparam bit [4:0] LumMask = 5'h0b;
localparam bit [4:0] LumFof = 5'h10;

class bv_asm;

  static function bit [31:0] opv(bit [5:0] f6, bit vm, bit [4:0] vs2, bit [4:0] v1, bit [2:0] f3,
                                 bit [4:0] vd);
    return {f6, vm, vs2, v1, f3, vd, OpcV};
  endfunction

  static function bit [10:0] vtypei(int sew, int lmul_log2, bit ta = 0, bit ma = 0);
    bit [2:0] vsew;
    bit [2:0] vlmul;
    vsew  = 3'($clog2(sew / 8));
    vlmul = 3'(lmul_log2);
    return {3'b000, ma, ta, vsew, vlmul};
  endfunction

  // vsetvli rd, rs1, vtype: rd and rs1 register numbers matter for the x0 cases
  static function bit [31:0] vsetvli(bit [4:0] rd, bit [4:0] rs1, bit [10:0] vt);
    return {1'b0, vt, rs1, F3Cfg, rd, OpcV};
  endfunction

  static function bit [31:0] vsetivli(bit [4:0] rd, bit [4:0] uimm, bit [9:0] vt);
    return {2'b11, vt, uimm, F3Cfg, rd, OpcV};
  endfunction

  static function bit [31:0] vsetvl(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return {7'b1000000, rs2, rs1, F3Cfg, rd, OpcV};
  endfunction

  static function bit [2:0] width_of(int eew);
    case (eew)
      8: return 3'd0;
      16: return 3'd5;
      32: return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  // Loads and stores: mop 0 unit, 1 indexed unordered, 2 strided, 3 indexed ordered
  static function bit [31:0] vmem(bit store, int eew, bit [4:0] vd, bit [1:0] mop, bit [4:0] field,
                                  bit vm = 1, int nf = 0);
    return {3'(nf), 1'b0, mop, vm, field, 5'd10, width_of(eew), vd, store ? OpcStoreFp : OpcLoadFp};
  endfunction

  static function bit [31:0] vle(int eew, bit [4:0] vd, bit vm = 1, int nf = 0);
    return vmem(0, eew, vd, 2'd0, LumUnit, vm, nf);
  endfunction

  static function bit [31:0] vse(int eew, bit [4:0] vs3, bit vm = 1, int nf = 0);
    return vmem(1, eew, vs3, 2'd0, LumUnit, vm, nf);
  endfunction

  static function bit [31:0] vleff(int eew, bit [4:0] vd, bit vm = 1);
    return vmem(0, eew, vd, 2'd0, LumFof, vm);
  endfunction

  static function bit [31:0] vlse(int eew, bit [4:0] vd, bit vm = 1, int nf = 0);
    return vmem(0, eew, vd, 2'd2, 5'd11, vm, nf);
  endfunction

  static function bit [31:0] vsse(int eew, bit [4:0] vs3, bit vm = 1, int nf = 0);
    return vmem(1, eew, vs3, 2'd2, 5'd11, vm, nf);
  endfunction

  static function bit [31:0] vlx(int ieew, bit [4:0] vd, bit [4:0] vs2, bit vm = 1, bit ordered = 0,
                                 int nf = 0);
    return vmem(0, ieew, vd, ordered ? 2'd3 : 2'd1, vs2, vm, nf);
  endfunction

  static function bit [31:0] vsx(int ieew, bit [4:0] vs3, bit [4:0] vs2, bit vm = 1,
                                 bit ordered = 0, int nf = 0);
    return vmem(1, ieew, vs3, ordered ? 2'd3 : 2'd1, vs2, vm, nf);
  endfunction

  static function bit [31:0] vlr(int nregs, bit [4:0] vd, int eew = 8);
    return vmem(0, eew, vd, 2'd0, LumWhole, 1, nregs - 1);
  endfunction

  static function bit [31:0] vsr(int nregs, bit [4:0] vs3);
    return vmem(1, 8, vs3, 2'd0, LumWhole, 1, nregs - 1);
  endfunction

  static function bit [31:0] vlm(bit [4:0] vd);
    return vmem(0, 8, vd, 2'd0, LumMask);
  endfunction

  static function bit [31:0] vsm(bit [4:0] vs3);
    return vmem(1, 8, vs3, 2'd0, LumMask);
  endfunction

  // CSR forms: f3 1 rw, 2 rs, 3 rc, 5 rwi, 6 rsi, 7 rci
  static function bit [31:0] csr(bit [2:0] f3, bit [11:0] num, bit [4:0] rd, bit [4:0] rs1);
    return {num, rs1, f3, rd, OpcSystem};
  endfunction

  static function bit [31:0] csrr(bit [11:0] num, bit [4:0] rd = 5'd10);
    return csr(3'd2, num, rd, 5'd0);
  endfunction

  static function bit [31:0] csrw(bit [11:0] num, bit [4:0] rs1 = 5'd5);
    return csr(3'd1, num, 5'd0, rs1);
  endfunction

  static function bit [31:0] csrwi(bit [11:0] num, bit [4:0] uimm);
    return csr(3'd5, num, 5'd0, uimm);
  endfunction

  // Disassembly for the stall and mismatch reports
  static function string opi_name(bit [5:0] f6, bit [2:0] f3, bit vm, bit [4:0] vs2);
    case (f6)
      6'o00: return "vadd";
      6'o02: return "vsub";
      6'o03: return "vrsub";
      6'o04: return "vminu";
      6'o05: return "vmin";
      6'o06: return "vmaxu";
      6'o07: return "vmax";
      6'o11: return "vand";
      6'o12: return "vor";
      6'o13: return "vxor";
      6'o14: return "vrgather";
      6'o16: return f3 == F3Ivv ? "vrgatherei16" : "vslideup";
      6'o17: return "vslidedown";
      6'o20: return "vadc";
      6'o21: return "vmadc";
      6'o22: return "vsbc";
      6'o23: return "vmsbc";
      6'o27: return vm && vs2 == 0 ? "vmv.v" : "vmerge";
      6'o30: return "vmseq";
      6'o31: return "vmsne";
      6'o32: return "vmsltu";
      6'o33: return "vmslt";
      6'o34: return "vmsleu";
      6'o35: return "vmsle";
      6'o36: return "vmsgtu";
      6'o37: return "vmsgt";
      6'o40: return "vsaddu";
      6'o41: return "vsadd";
      6'o42: return "vssubu";
      6'o43: return "vssub";
      6'o45: return "vsll";
      6'o47: return f3 == F3Ivi ? "vmvr" : "vsmul";
      6'o50: return "vsrl";
      6'o51: return "vsra";
      6'o52: return "vssrl";
      6'o53: return "vssra";
      6'o54: return "vnsrl";
      6'o55: return "vnsra";
      6'o56: return "vnclipu";
      6'o57: return "vnclip";
      6'o60: return "vwredsumu";
      6'o61: return "vwredsum";
      default: return $sformatf("opi%02o", f6);
    endcase
  endfunction

  static function string opm_name(bit [5:0] f6, bit [2:0] f3, bit [4:0] vs1);
    string red[8] = '{"vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin",
                      "vredmaxu", "vredmax"};
    string mlog[8] = '{"vmandn", "vmand", "vmor", "vmxor", "vmorn", "vmnand", "vmnor", "vmxnor"};
    string muldiv[8] = '{"vdivu", "vdiv", "vremu", "vrem", "vmulhu", "vmul", "vmulhsu", "vmulh"};
    string wide[16] = '{"vwaddu", "vwadd", "vwsubu", "vwsub", "vwaddu.w", "vwadd.w", "vwsubu.w",
                        "vwsub.w", "vwmulu", "opm71", "vwmulsu", "vwmul", "vwmaccu", "vwmacc",
                        "vwmaccus", "vwmaccsu"};
    if (f6 < 6'o10 && f3 == F3Mvv) return red[f6[2:0]];
    if (f6 >= 6'o30 && f6 < 6'o40) return mlog[f6[2:0]];
    if (f6 >= 6'o40 && f6 < 6'o50) return muldiv[f6[2:0]];
    if (f6 >= 6'o60) return wide[f6[3:0]];
    case (f6)
      6'o10: return "vaaddu";
      6'o11: return "vaadd";
      6'o12: return "vasubu";
      6'o13: return "vasub";
      6'o16: return "vslide1up";
      6'o17: return "vslide1down";
      6'o20: begin
        if (f3 == F3Mvx) return "vmv.s.x";
        case (vs1)
          UnMvXS: return "vmv.x.s";
          UnCpop: return "vcpop.m";
          UnFirst: return "vfirst.m";
          default: return "vwxunary0";
        endcase
      end
      6'o22: begin
        case (vs1)
          UnZext8: return "vzext.vf8";
          UnSext8: return "vsext.vf8";
          UnZext4: return "vzext.vf4";
          UnSext4: return "vsext.vf4";
          UnZext2: return "vzext.vf2";
          UnSext2: return "vsext.vf2";
          default: return "vxunary0";
        endcase
      end
      6'o24: begin
        case (vs1)
          UnMsbf: return "vmsbf.m";
          UnMsof: return "vmsof.m";
          UnMsif: return "vmsif.m";
          UnIota: return "viota.m";
          UnId: return "vid.v";
          default: return "vmunary0";
        endcase
      end
      6'o27: return "vcompress";
      6'o51: return "vmadd";
      6'o53: return "vnmsub";
      6'o55: return "vmacc";
      6'o57: return "vnmsac";
      default: return $sformatf("opm%02o", f6);
    endcase
  endfunction

  static function string opf_name(bit [5:0] f6, bit [2:0] f3);
    string fma[8] = '{"vfmadd", "vfnmadd", "vfmsub", "vfnmsub", "vfmacc", "vfnmacc", "vfmsac",
                      "vfnmsac"};
    string wide[16] = '{"vfwadd", "vfwredusum", "vfwsub", "vfwredosum", "vfwadd.w", "opf65",
                        "vfwsub.w", "opf67", "vfwmul", "opf71", "opf72", "opf73", "vfwmacc",
                        "vfwnmacc", "vfwmsac", "vfwnmsac"};
    if (f6 >= 6'o50 && f6 < 6'o60) return fma[f6[2:0]];
    if (f6 >= 6'o60) return wide[f6[3:0]];
    case (f6)
      6'o00: return "vfadd";
      6'o01: return "vfredusum";
      6'o02: return "vfsub";
      6'o03: return "vfredosum";
      6'o04: return "vfmin";
      6'o05: return "vfredmin";
      6'o06: return "vfmax";
      6'o07: return "vfredmax";
      6'o10: return "vfsgnj";
      6'o11: return "vfsgnjn";
      6'o12: return "vfsgnjx";
      6'o16: return "vfslide1up";
      6'o17: return "vfslide1down";
      6'o20: return f3 == F3Fvf ? "vfmv.s.f" : "vfmv.f.s";
      6'o22: return "vfunary0";
      6'o23: return "vfunary1";
      6'o27: return "vfmerge";
      6'o30: return "vmfeq";
      6'o31: return "vmfle";
      6'o33: return "vmflt";
      6'o34: return "vmfne";
      6'o35: return "vmfgt";
      6'o37: return "vmfge";
      6'o40: return "vfdiv";
      6'o41: return "vfrdiv";
      6'o44: return "vfmul";
      6'o47: return "vfrsub";
      default: return $sformatf("opf%02o", f6);
    endcase
  endfunction

  static function string csr_name(bit [11:0] num);
    case (num)
      12'h008: return "vstart";
      12'h009: return "vxsat";
      12'h00a: return "vxrm";
      12'h00f: return "vcsr";
      12'hc20: return "vl";
      12'hc21: return "vtype";
      12'hc22: return "vlenb";
      12'h5c0: return "vbuserr";
      default: return $sformatf("0x%03h", num);
    endcase
  endfunction

  static function string vtype_text(bit [10:0] vt);
    string lm[8] = '{"m1", "m2", "m4", "m8", "m?", "mf8", "mf4", "mf2"};
    return $sformatf("e%0d,%s,%s,%s", 8 << vt[5:3], lm[vt[2:0]], vt[6] ? "ta" : "tu",
                     vt[7] ? "ma" : "mu");
  endfunction

  static function string dis(bit [31:0] insn);
    bit [5:0] f6 = insn[31:26];
    bit vm = insn[25];
    bit [4:0] vs2 = insn[24:20];
    bit [4:0] vs1 = insn[19:15];
    bit [2:0] f3 = insn[14:12];
    bit [4:0] vd = insn[11:7];
    string mask = vm ? "" : ", v0.t";
    string name;
    string sfx;
    int eew;
    case (insn[6:0])
      OpcV: begin
        if (f3 == F3Cfg) begin
          if (!insn[31])
            return $sformatf("vsetvli x%0d, x%0d, %s", vd, vs1, vtype_text(insn[30:20]));
          if (insn[31:30] == 2'b11)
            return $sformatf("vsetivli x%0d, %0d, %s", vd, vs1, vtype_text({1'b0, insn[29:20]}));
          return $sformatf("vsetvl x%0d, x%0d, x%0d", vd, vs1, vs2);
        end
        case (f3)
          F3Ivv, F3Ivx, F3Ivi: name = opi_name(f6, f3, vm, vs2);
          F3Mvv, F3Mvx: name = opm_name(f6, f3, vs1);
          default: name = opf_name(f6, f3);
        endcase
        case (f3)
          F3Ivv, F3Fvv: sfx = $sformatf(".vv v%0d, v%0d, v%0d", vd, vs2, vs1);
          F3Mvv: sfx = f6 >= 6'o30 && f6 < 6'o40 ? $sformatf(".mm v%0d, v%0d, v%0d", vd, vs2, vs1)
              : $sformatf(".vv v%0d, v%0d, v%0d", vd, vs2, vs1);
          F3Ivi: sfx = $sformatf(".vi v%0d, v%0d, %0d", vd, vs2, $signed(vs1));
          F3Fvf: sfx = $sformatf(".vf v%0d, v%0d, f%0d", vd, vs2, vs1);
          default: sfx = $sformatf(".vx v%0d, v%0d, x%0d", vd, vs2, vs1);
        endcase
        // names that carry their own form
        for (int i = 0; i < name.len(); i++)
        if (name[i] == ".") begin
          sfx = $sformatf(" v%0d, v%0d", vd, vs2);
          break;
        end
        return {name, sfx, mask};
      end
      OpcLoadFp, OpcStoreFp: begin
        bit store = insn[6:0] == OpcStoreFp;
        string kind = store ? "vs" : "vl";
        int nf = int'(insn[31:29]) + 1;
        string seg = nf > 1 ? $sformatf("seg%0d", nf) : "";
        case (f3)
          3'd0: eew = 8;
          3'd5: eew = 16;
          3'd6: eew = 32;
          default: eew = 64;
        endcase
        case (insn[27:26])
          2'd0: begin
            if (vs2 == LumWhole)
              return store ? $sformatf("vs%0dr.v v%0d, (x10)", nf, vd) :
                  $sformatf("vl%0dre%0d.v v%0d, (x10)", nf, eew, vd);
            if (vs2 == LumMask) return $sformatf("%sm.v v%0d, (x10)", kind, vd);
            if (vs2 == LumFof && !store)
              return $sformatf("vl%se%0dff.v v%0d, (x10)%s", seg, eew, vd, mask);
            return $sformatf("%s%se%0d.v v%0d, (x10)%s", kind, seg, eew, vd, mask);
          end
          2'd2: return $sformatf("%ss%se%0d.v v%0d, (x10), x11%s", kind, seg, eew, vd, mask);
          default:
          return $sformatf("%s%sx%sei%0d.v v%0d, (x10), v%0d%s", kind, insn[27:26] == 2'd3 ? "o" :
                               "u", seg, eew, vd, vs2, mask);
        endcase
      end
      OpcSystem: begin
        string ops[8] = '{"csr?", "csrrw", "csrrs", "csrrc", "csr?", "csrrwi", "csrrsi", "csrrci"};
        return $sformatf("%s x%0d, %s, %s%0d", ops[f3], vd, csr_name(insn[31:20]),
                         f3[2] ? "" : "x", vs1);
      end
      default: return "not a vector instruction";
    endcase
  endfunction

endclass
