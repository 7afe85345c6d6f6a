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

endclass
