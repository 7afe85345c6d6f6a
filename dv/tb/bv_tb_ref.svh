// Transaction-level RVV 1.0 reference model of the vector state

typedef struct {
  int              status;        // 0 committed, 1 exception
  bit [5:0]        cause;
  longint unsigned tval;
  longint unsigned tval_alt;      // also accepted: element start of a page-crossing element
  int              exc_elem;
  int              res_kind;
  longint unsigned res;
  bit              res_known;
  bit              vxsat;
  bit [4:0]        fflags;
  bit              fflags_known;
  bit              fp;
  bit              vstart_zero;
  bit              is_load;
  bit              is_store;
  bit              is_csr;
  bit              is_vset;
  int              elem_lo;
  int              elem_hi;
  int              trim_vl;
  int              done_elems;    // elements below this have been executed
  string           name;
} bv_exp_t;

class bv_ref_model;
  int unsigned        vlen;
  int unsigned        vlenb;
  byte unsigned       vr            [];
  bit                 vk            [];
  // unknown bytes that a trace may fill: FP results the model does not compute from known
  // operands. Every other unknown byte is undefined (never written since reset, or made from
  // such bytes), and a trace value for it is only the trace's own choice.
  bit                 vfill         [];
  bit                 vill;
  bit           [2:0] vsew;
  bit           [2:0] vlmul;
  bit                 vta;
  bit                 vma;
  int unsigned        vl;
  int unsigned        vstart;
  bit           [1:0] vxrm;
  bit                 vxsat;
  bit           [4:0] fflags;
  bit                 fflags_known;
  bv_tb_mem           mem;
  bv_tb_pages         pages;
  bit                 ignore_faults;
  // a read error on a unit-stride, whole-register or mask load faults too (precise outcome)
  bit                 us_err_fault;
  bit                 dry;
  bit                 sat_elem[int];
  int unsigned        dlen_bits;
  bit                 elem_unknown;
  // read error responses by physical beat address, as the AXI model will answer them
  bit           [1:0] rd_err[longint unsigned];
  int unsigned        beat_bytes = 32;

  function new(int unsigned vlen_bits, bv_tb_mem memory, bv_tb_pages page_table);
    vlen  = vlen_bits;
    vlenb = vlen / 8;
    dlen_bits = vlen / 2;
    vr    = new[32 * vlenb];
    vk    = new[32 * vlenb];
    vfill = new[32 * vlenb];
    mem   = memory;
    pages = page_table;
    reset();
  endfunction

  // State after a unit reset: register contents undefined
  function void reset();
    foreach (vk[i]) vk[i] = 0;
    foreach (vfill[i]) vfill[i] = 0;
    vill = 1;
    vsew = 0;
    vlmul = 0;
    vta = 0;
    vma = 0;
    vl = 0;
    vstart = 0;
    vxrm = 0;
    vxsat = 0;
    fflags = 0;
    fflags_known = 1;
  endfunction

  function void copy_from(bv_ref_model other);
    vr = other.vr;
    vk = other.vk;
    vfill = other.vfill;
    vill = other.vill;
    vsew = other.vsew;
    vlmul = other.vlmul;
    vta = other.vta;
    vma = other.vma;
    vl = other.vl;
    vstart = other.vstart;
    vxrm = other.vxrm;
    vxsat = other.vxsat;
    fflags = other.fflags;
    fflags_known = other.fflags_known;
  endfunction

  // Register and element access

  function void rd_elem(int vreg, int idx, int eb, output logic [63:0] v, output bit k);
    int base = vreg * vlenb + idx * eb;
    v = 0;
    k = 1;
    for (int b = 0; b < eb; b++) begin
      if (base + b >= 32 * vlenb) begin
        k = 0;
        continue;
      end
      v[8*b+:8] = vr[base+b];
      k &= vk[base+b];
    end
  endfunction

  function void wr_elem(int vreg, int idx, int eb, logic [63:0] v, bit k, bit fill = 0);
    int base = vreg * vlenb + idx * eb;
    for (int b = 0; b < eb; b++) begin
      if (base + b >= 32 * vlenb) continue;
      vr[base+b] = v[8*b+:8];
      vk[base+b] = k;
      vfill[base+b] = !k && fill;
    end
  endfunction

  function bit byte_known(int vreg, int idx, int eb, int b);
    int byte_index = vreg * vlenb + idx * eb + b;
    return byte_index < 32 * vlenb && vk[byte_index];
  endfunction

  // One byte of an element written unknown, for loads and moves that track bytes alone
  function void forget_byte(int vreg, int idx, int eb, int b);
    int byte_index = vreg * vlenb + idx * eb + b;
    if (byte_index >= 32 * vlenb) return;
    vk[byte_index] = 0;
    vfill[byte_index] = 0;
  endfunction

  function bit rd_mbit(int vreg, int i, output bit k);
    int byte_index = vreg * vlenb + i / 8;
    k = vk[byte_index];
    return vr[byte_index][i%8];
  endfunction

  // A byte of mask bits is filled from a trace only if every unknown bit in it may be
  function void wr_mbit(int vreg, int i, bit v, bit k, bit fill = 0);
    int byte_index = vreg * vlenb + i / 8;
    vr[byte_index][i%8] = v;
    if (!k) begin
      vfill[byte_index] = vk[byte_index] ? fill : vfill[byte_index] && fill;
      vk[byte_index] = 0;
    end
  endfunction

  function void set_reg(int vreg, byte unsigned bytes[], bit k = 1);
    for (int b = 0; b < vlenb; b++) begin
      vr[vreg*vlenb+b] = bytes[b];
      vk[vreg*vlenb+b] = k;
      vfill[vreg*vlenb+b] = 0;
    end
  endfunction

  // Configuration helpers

  function int sew_bits();
    return 8 << vsew;
  endfunction

  function int lmul_log2();
    return vlmul[2] ? int'(vlmul) - 8 : int'(vlmul);
  endfunction

  function int vlmax_of(int sew, int lmul_l2);
    if (lmul_l2 >= 0) return (vlen << lmul_l2) / sew;
    return (vlen >> (-lmul_l2)) / sew;
  endfunction

  static function int regs_of(int emul_l2);
    return emul_l2 <= 0 ? 1 : 1 << emul_l2;
  endfunction

  static function bit aligned(int vreg, int emul_l2);
    if (vreg + regs_of(emul_l2) > 32) return 0;
    return emul_l2 <= 0 || vreg % (1 << emul_l2) == 0;
  endfunction

  static function bit overlap(int a, int na, int b, int nb);
    return a < b + nb && b < a + na;
  endfunction

  // Wider destination may overlap a narrower source only in its highest part
  static function bit widen_ok(int vd, int dregs, int vs, int sregs, int src_l2);
    if (!overlap(vd, dregs, vs, sregs)) return 1;
    if (src_l2 < 0) return 0;
    return vs == vd + dregs - sregs;
  endfunction

  static function logic [63:0] msk(int w);
    return w >= 64 ? 64'hffff_ffff_ffff_ffff : (64'd1 << w) - 1;
  endfunction

  static function logic signed [127:0] sx(logic [63:0] v, int w);
    logic signed [127:0] t;
    t = signed'({64'd0, v} << (128 - w));
    return t >>> (128 - w);
  endfunction

  static function logic [127:0] zx(logic [63:0] v, int w);
    return {64'd0, v & msk(w)};
  endfunction

  static function bit round_inc(logic [127:0] v, int d, bit [1:0] xrm);
    bit lsb, half, rest;
    if (d <= 0) return 0;
    lsb  = v[d];
    half = v[d-1];
    rest = d >= 2 ? |(v & ((128'd1 << (d - 1)) - 1)) : 1'b0;
    case (xrm)
      2'd0: return half;
      2'd1: return half & (rest | lsb);
      2'd2: return 0;
      default: return !lsb & (half | rest);
    endcase
  endfunction

  // Rounding increment as a signed operand, so arithmetic shifts stay arithmetic
  static function logic signed [127:0] ri(bit b);
    return b ? 128'sd1 : 128'sd0;
  endfunction

  static function logic [63:0] clamp_s(logic signed [127:0] v, int w, inout bit sat);
    logic signed [127:0] hi, lo;
    hi = (128'sd1 <<< (w - 1)) - 1;
    lo = -(128'sd1 <<< (w - 1));
    if (v > hi) begin
      sat = 1;
      return 64'(hi) & msk(w);
    end
    if (v < lo) begin
      sat = 1;
      return 64'(lo) & msk(w);
    end
    return 64'(v) & msk(w);
  endfunction

  static function logic [63:0] clamp_u(logic signed [127:0] v, int w, inout bit sat);
    logic signed [127:0] hi;
    hi = (128'sd1 <<< w) - 1;
    if (v > hi) begin
      sat = 1;
      return msk(w);
    end
    if (v < 0) begin
      sat = 1;
      return 0;
    end
    return 64'(v) & msk(w);
  endfunction

  // Single-width integer element operation, OPI and OPM groups
  function bit int_elem(bit opm, bit [5:0] f6, bit vm, int sew, logic [63:0] a, logic [63:0] b,
                        logic [63:0] d, bit c, output logic [63:0] r, output bit mres,
                        inout bit sat);
    logic signed [127:0] as, bs, ds, t;
    logic [127:0] au, bu, du, u;
    int sh;
    as = sx(a, sew);
    bs = sx(b, sew);
    ds = sx(d, sew);
    au = zx(a, sew);
    bu = zx(b, sew);
    du = zx(d, sew);
    sh = int'(b & 64'(sew - 1));
    r = 0;
    mres = 0;
    if (!opm) begin
      case (f6)
        F6Add: r = 64'(au + bu);
        F6Sub: r = 64'(au - bu);
        F6Rsub: r = 64'(bu - au);
        F6Minu: r = au < bu ? a : b;
        F6Min: r = as < bs ? a : b;
        F6Maxu: r = au > bu ? a : b;
        F6Max: r = as > bs ? a : b;
        F6And: r = a & b;
        F6Or: r = a | b;
        F6Xor: r = a ^ b;
        F6Adc: r = 64'(au + bu + 128'(c));
        F6Sbc: r = 64'(au - bu - 128'(c));
        F6Madc: begin
          u = au + bu + (vm ? 128'd0 : 128'(c));
          mres = u[sew];
        end
        F6Msbc: begin
          u = au - bu - (vm ? 128'd0 : 128'(c));
          mres = u[127];
        end
        F6Merge: r = (vm || c) ? b : a;
        F6Mseq: mres = au == bu;
        F6Msne: mres = au != bu;
        F6Msltu: mres = au < bu;
        F6Mslt: mres = as < bs;
        F6Msleu: mres = au <= bu;
        F6Msle: mres = as <= bs;
        F6Msgtu: mres = au > bu;
        F6Msgt: mres = as > bs;
        F6Saddu: r = clamp_u(signed'(au + bu), sew, sat);
        F6Sadd: r = clamp_s(as + bs, sew, sat);
        F6Ssubu: r = clamp_u(signed'(au) - signed'(bu), sew, sat);
        F6Ssub: r = clamp_s(as - bs, sew, sat);
        F6Sll: r = 64'(au << sh);
        F6Srl: r = 64'(au >> sh);
        F6Sra: r = 64'(as >>> sh);
        F6Smul: begin
          t = as * bs;
          t = (t >>> (sew - 1)) + ri(round_inc(t, sew - 1, vxrm));
          r = clamp_s(t, sew, sat);
        end
        F6Ssrl: r = 64'((au >> sh) + ri(round_inc(au, sh, vxrm)));
        F6Ssra: r = 64'((as >>> sh) + ri(round_inc(as, sh, vxrm)));
        default: return 0;
      endcase
    end else begin
      case (f6)
        F6Aaddu: begin
          u = au + bu;
          r = 64'((u >> 1) + ri(round_inc(u, 1, vxrm)));
        end
        F6Aadd: begin
          t = as + bs;
          r = 64'((t >>> 1) + ri(round_inc(t, 1, vxrm)));
        end
        F6Asubu: begin
          u = au - bu;
          r = 64'((u >> 1) + ri(round_inc(u, 1, vxrm)));
        end
        F6Asub: begin
          t = as - bs;
          r = 64'((t >>> 1) + ri(round_inc(t, 1, vxrm)));
        end
        F6Divu: r = bu == 0 ? msk(sew) : 64'(au / bu);
        F6Div: begin
          if (bs == 0) r = msk(sew);
          else if (as == -(128'sd1 <<< (sew - 1)) && bs == -1) r = a;
          else r = 64'(as / bs);
        end
        F6Remu: r = bu == 0 ? a : 64'(au % bu);
        F6Rem: begin
          if (bs == 0) r = a;
          else if (as == -(128'sd1 <<< (sew - 1)) && bs == -1) r = 0;
          else r = 64'(as % bs);
        end
        F6Mulhu: r = 64'((au * bu) >> sew);
        F6Mul: r = 64'(au * bu);
        F6Mulhsu: r = 64'((as * signed'(bu)) >>> sew);
        F6Mulh: r = 64'((as * bs) >>> sew);
        F6Madd: r = 64'(bu * du + au);
        F6Nmsub: r = 64'(au - bu * du);
        F6Macc: r = 64'(bu * au + du);
        F6Nmsac: r = 64'(du - bu * au);
        default: return 0;
      endcase
    end
    r &= msk(sew);
    return 1;
  endfunction

  // Widening integer element operation; a is 2*SEW wide for the .w forms
  function bit wide_elem(bit [5:0] f6, int sew, logic [63:0] a, logic [63:0] b, logic [63:0] d,
                         output logic [63:0] r);
    int w2 = 2 * sew;
    logic signed [127:0] v;
    case (f6)
      F6Waddu: v = signed'(zx(a, sew) + zx(b, sew));
      F6Wadd: v = sx(a, sew) + sx(b, sew);
      F6Wsubu: v = signed'(zx(a, sew) - zx(b, sew));
      F6Wsub: v = sx(a, sew) - sx(b, sew);
      F6WadduW: v = signed'(zx(a, w2) + zx(b, sew));
      F6WaddW: v = sx(a, w2) + sx(b, sew);
      F6WsubuW: v = signed'(zx(a, w2) - zx(b, sew));
      F6WsubW: v = sx(a, w2) - sx(b, sew);
      F6Wmulu: v = signed'(zx(a, sew) * zx(b, sew));
      F6Wmulsu: v = sx(a, sew) * signed'(zx(b, sew));
      F6Wmul: v = sx(a, sew) * sx(b, sew);
      F6Wmaccu: v = signed'(zx(b, sew) * zx(a, sew) + zx(d, w2));
      F6Wmacc: v = sx(b, sew) * sx(a, sew) + sx(d, w2);
      F6Wmaccsu: v = sx(b, sew) * signed'(zx(a, sew)) + sx(d, w2);
      F6Wmaccus: v = signed'(zx(b, sew)) * sx(a, sew) + sx(d, w2);
      default: return 0;
    endcase
    r = 64'(v) & msk(w2);
    return 1;
  endfunction

  // Narrowing element operation: a is 2*SEW wide
  function bit narrow_elem(bit [5:0] f6, int sew, logic [63:0] a, logic [63:0] b,
                           output logic [63:0] r, inout bit sat);
    int w2 = 2 * sew;
    int sh = int'(b & 64'(w2 - 1));
    logic signed [127:0] t;
    case (f6)
      F6Nsrl:  r = 64'(zx(a, w2) >> sh) & msk(sew);
      F6Nsra:  r = 64'(sx(a, w2) >>> sh) & msk(sew);
      F6Nclipu: begin
        t = signed'((zx(a, w2) >> sh) + ri(round_inc(zx(a, w2), sh, vxrm)));
        r = clamp_u(t, sew, sat);
      end
      F6Nclip: begin
        t = (sx(a, w2) >>> sh) + ri(round_inc(sx(a, w2), sh, vxrm));
        r = clamp_s(t, sew, sat);
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // binary32 helpers used only where the exact result is representable

  static function bit f32_real(bit [31:0] x, output real r);
    bit [ 7:0] e = x[30:23];
    bit [22:0] m = x[22:0];
    bit [63:0] d;
    if (e == 8'hff) return 0;
    if (e == 0) begin
      r = real'(m) * (2.0 ** -149);
      if (x[31]) r = -r;
      return 1;
    end
    d = {x[31], 11'(int'(e) - 127 + 1023), m, 29'd0};
    r = $bitstoreal(d);
    return 1;
  endfunction

  static function bit real_f32(real r, output bit [31:0] x);
    bit [63:0] d = $realtobits(r);
    int e;
    if (r == 0.0) return 0;
    e = int'(d[62:52]) - 1023;
    if (e > 127 || e < -126) return 0;
    if (d[28:0] != 0) return 0;
    x = {d[63], 8'(e + 127), d[51:29]};
    return 1;
  endfunction

  static function bit [31:0] real_bits32(real r);
    bit [31:0] x;
    if (!real_f32(r, x)) x = 0;
    return x;
  endfunction

  static function bit exact_sum(real a, real b, output real s);
    real bb, err;
    s   = a + b;
    bb  = s - a;
    err = (a - (s - bb)) + (b - bb);
    return err == 0.0;
  endfunction

  // FP element operation for SEW 32; returns 0 when the result is not known exactly
  function bit fp_elem(bit [5:0] f6, int sew, logic [63:0] a, logic [63:0] b, logic [63:0] d,
                       output logic [63:0] r);
    real ra, rb, rd, p, s;
    bit [31:0] x;
    r = 0;
    case (f6)
      F6Fsgnj: begin
        r = a & msk(sew - 1) | (b & (64'd1 << (sew - 1)));
        return 1;
      end
      F6Fsgnjn: begin
        r = a & msk(sew - 1) | (~b & (64'd1 << (sew - 1)));
        return 1;
      end
      F6Fsgnjx: begin
        r = (a ^ (b & (64'd1 << (sew - 1)))) & msk(sew);
        return 1;
      end
      default: ;
    endcase
    if (sew != 32) return 0;
    if (!f32_real(a[31:0], ra) || !f32_real(b[31:0], rb) || !f32_real(d[31:0], rd)) return 0;
    case (f6)
      F6Fadd:   if (!exact_sum(ra, rb, s)) return 0;
      F6Fsub:   if (!exact_sum(ra, -rb, s)) return 0;
      F6Frsub:  if (!exact_sum(rb, -ra, s)) return 0;
      F6Fmul:   s = ra * rb;
      F6Fmacc:  if (!exact_sum(rb * ra, rd, s)) return 0;
      F6Fnmacc: if (!exact_sum(-(rb * ra), -rd, s)) return 0;
      F6Fmsac:  if (!exact_sum(rb * ra, -rd, s)) return 0;
      F6Fnmsac: if (!exact_sum(-(rb * ra), rd, s)) return 0;
      F6Fmadd:  if (!exact_sum(rb * rd, ra, s)) return 0;
      F6Fnmadd: if (!exact_sum(-(rb * rd), -ra, s)) return 0;
      F6Fmsub:  if (!exact_sum(rb * rd, -ra, s)) return 0;
      F6Fnmsub: if (!exact_sum(-(rb * rd), ra, s)) return 0;
      default:  return 0;
    endcase
    if (!real_f32(s, x)) return 0;
    r = {32'd0, x};
    return 1;
  endfunction

  // int16 and binary32 conversions of SEW 16. Widening is exact. Narrowing rounds with frm (RTZ
  // for the rtz forms), and a NaN or a rounded value outside the integer range is clipped with NV
  // alone, without NX.
  static function logic [63:0] cvt16_elem(bit [4:0] sub, logic [63:0] a, bit [2:0] frm,
                                          output bit [4:0] flags);
    bit is_signed = sub[0];
    bit sign = a[31];
    bit [7:0] exp = a[30:23];
    longint unsigned sig, mag, rem, half;
    bit inexact, above, tie, inc;
    int shift;
    flags = 0;

    // widening
    if (!sub[4]) begin
      bit [31:0] x;
      longint value = is_signed ? longint'($signed(a[15:0])) : longint'(a[15:0]);
      if (value == 0) return 0;
      void'(real_f32(real'(value), x));
      return {32'd0, x};
    end

    // NaN, infinities and magnitudes of 2^17 and above
    if (exp == 8'hff && a[22:0] != 0) sign = 0;
    if (exp >= 8'd144) begin
      flags = 5'h10;
      if (is_signed) return sign ? 64'h8000 : 64'h7fff;
      return sign ? 64'h0 : 64'hffff;
    end

    // the value is sig / 2^shift
    sig   = exp == 0 ? {41'd0, a[22:0]} : {40'd0, 1'b1, a[22:0]};
    shift = exp == 0 ? 149 : 150 - int'(exp);
    if (shift > 40) begin
      mag = 0;
      inexact = sig != 0;
      above = 0;
      tie = 0;
    end else begin
      mag = sig >> shift;
      rem = sig & ((64'd1 << shift) - 1);
      half = 64'd1 << (shift - 1);
      inexact = rem != 0;
      above = rem > half;
      tie = rem == half;
    end
    case (sub[2] ? 3'd1 : frm)
      3'd0: inc = above || tie && mag[0];
      3'd1: inc = 0;
      3'd2: inc = sign && inexact;
      3'd3: inc = !sign && inexact;
      default: inc = above || tie;
    endcase
    mag += 64'(inc);

    // clipping
    if (is_signed && mag > (sign ? 64'd32768 : 64'd32767)) begin
      flags = 5'h10;
      return sign ? 64'h8000 : 64'h7fff;
    end
    if (!is_signed && (sign && mag != 0 || mag > 64'd65535)) begin
      flags = 5'h10;
      return sign ? 64'h0 : 64'hffff;
    end
    flags = inexact ? 5'h01 : 5'h00;
    return sign ? 64'(16'(-mag)) : mag;
  endfunction

  // Top-level execution

  function bv_exp_t exec(bit [31:0] insn, longint unsigned rs1, longint unsigned rs2, bit [2:0] frm,
                         int stop = -1, bit dry_run = 0);
    bv_exp_t e;
    byte unsigned save_vr[];
    bit save_vk[];
    bit save_vfill[];
    bit save_vill, save_vta, save_vma, save_vxsat;
    bit [2:0] save_vsew, save_vlmul;
    int unsigned save_vl, save_vstart;
    bit [1:0] save_vxrm;
    e = '{default: 0};
    e.trim_vl = -1;
    e.res_known = 1;
    e.fflags_known = 1;
    e.exc_elem = -1;
    dry = dry_run;
    if (dry) begin
      save_vr = vr;
      save_vk = vk;
      save_vfill = vfill;
      save_vill = vill;
      save_vta = vta;
      save_vma = vma;
      save_vxsat = vxsat;
      save_vsew = vsew;
      save_vlmul = vlmul;
      save_vl = vl;
      save_vstart = vstart;
      save_vxrm = vxrm;
    end
    sat_elem.delete();
    case (insn[6:0])
      OpcV: begin
        if (insn[14:12] == F3Cfg) exec_vset(insn, rs1, rs2, e);
        else exec_opv(insn, rs1, frm, stop, e);
      end
      OpcLoadFp, OpcStoreFp: exec_mem(insn, rs1, rs2, stop, e);
      OpcSystem: exec_csr(insn, rs1, e);
      default: illegal(insn, e);
    endcase
    if (e.status == 0 && e.fflags_known && e.fp) fflags |= e.fflags;
    if (e.status == 0 && e.fp && !e.fflags_known) fflags_known = 0;
    if (e.status == 0 && e.vxsat) vxsat = 1;
    if (dry) begin
      vr = save_vr;
      vk = save_vk;
      vfill = save_vfill;
      vill = save_vill;
      vta = save_vta;
      vma = save_vma;
      vxsat = save_vxsat;
      vsew = save_vsew;
      vlmul = save_vlmul;
      vl = save_vl;
      vstart = save_vstart;
      vxrm = save_vxrm;
    end
    dry = 0;
    return e;
  endfunction

  // Saturation of the elements below k
  function bit vxsat_below(int k);
    foreach (sat_elem[i]) if (i < k && sat_elem[i]) return 1;
    return 0;
  endfunction

  function void illegal(bit [31:0] insn, inout bv_exp_t e);
    e.status = 1;
    e.cause = 6'd2;
    e.tval = {32'd0, insn};
    e.exc_elem = int'(vstart);
    e.name = "illegal";
  endfunction

  // Common end of a vector instruction: vstart and the stop point
  function void finish_elems(int lo, int hi, int stop, int fault_elem, inout bv_exp_t e);
    e.elem_lo = lo;
    e.elem_hi = hi;
    e.done_elems = hi;
    if (fault_elem >= 0) begin
      e.done_elems = fault_elem;
      vstart = fault_elem;
    end else if (stop >= 0 && stop < hi) begin
      e.done_elems = stop;
      vstart = stop;
    end else begin
      vstart = 0;
    end
  endfunction

  function void exec_vset(bit [31:0] insn, longint unsigned rs1, longint unsigned rs2,
                          inout bv_exp_t e);
    longint unsigned vt, avl;
    bit [4:0] rd = insn[11:7];
    bit [4:0] rs1f = insn[19:15];
    bit bad;
    int sew, l2;
    e.is_vset  = 1;
    e.res_kind = 3;
    e.name     = "vsetvl";
    if (insn[31] == 0) vt = {53'd0, insn[30:20]};
    else if (insn[30] == 1) vt = {54'd0, insn[29:20]};
    else vt = rs2;
    if (insn[31:30] == 2'b11) avl = {59'd0, rs1f};
    else if (rs1f != 0) avl = rs1;
    else if (rd != 0) avl = 64'hffff_ffff_ffff_ffff;
    else avl = vl;
    bad = vt[2:0] == 3'd4 || vt[5:3] > 3 || (vt >> 8) != 0;
    if (!bad) begin
      sew = 8 << vt[5:3];
      l2  = vt[2] ? int'(vt[2:0]) - 8 : int'(vt[2:0]);
      if (l2 < 0 && sew > (64 >> (-l2))) bad = 1;
    end
    if (bad) begin
      vill = 1;
      vsew = 0;
      vlmul = 0;
      vta = 0;
      vma = 0;
      vl = 0;
    end else begin
      vill  = 0;
      vsew  = vt[5:3];
      vlmul = vt[2:0];
      vta   = vt[6];
      vma   = vt[7];
      vl    = avl > longint'(vlmax_of(sew, l2)) ? vlmax_of(sew, l2) : int'(avl);
    end
    vstart = 0;
    e.res  = vl;
  endfunction

  function void exec_csr(bit [31:0] insn, longint unsigned rs1, inout bv_exp_t e);
    bit [ 2:0] f3 = insn[14:12];
    bit [11:0] num = insn[31:20];
    bit [ 4:0] rs1f = insn[19:15];
    bit [ 4:0] rd = insn[11:7];
    longint unsigned wv, old, nv;
    bit writes, reads, ro;
    e.is_csr = 1;
    e.name = "csr";
    wv = f3[2] ? {59'd0, rs1f} : rs1;
    writes = f3[1:0] == 2'd1 || rs1f != 0;
    reads = !(f3[1:0] == 2'd1 && rd == 0);
    ro = 0;
    case (num)
      CsrVstart: old = vstart;
      CsrVxsat:  old = {63'd0, vxsat};
      CsrVxrm:   old = {62'd0, vxrm};
      CsrVcsr:   old = {61'd0, vxrm, vxsat};
      CsrVl: begin
        old = vl;
        ro  = 1;
      end
      CsrVtype: begin
        old = vill ? 64'h8000_0000_0000_0000 : {56'd0, vma, vta, vsew, vlmul};
        ro  = 1;
      end
      CsrVlenb: begin
        old = vlenb;
        ro  = 1;
      end
      CsrVbuserr: begin
        old = 0;
        e.res_known = 0;
      end
      default: begin
        illegal(insn, e);
        return;
      end
    endcase
    if (writes && ro) begin
      illegal(insn, e);
      return;
    end
    case (f3[1:0])
      2'd1: nv = wv;
      2'd2: nv = old | wv;
      default: nv = old & ~wv;
    endcase
    if (writes) begin
      case (num)
        CsrVstart: vstart = int'(nv & ((64'd1 << $clog2(vlen * 2)) - 1));
        CsrVxsat:  vxsat = nv[0];
        CsrVxrm:   vxrm = nv[1:0];
        CsrVcsr: begin
          vxsat = nv[0];
          vxrm  = nv[2:1];
        end
        default:   ;
      endcase
    end
    if (reads) begin
      e.res_kind = 1;
      e.res = old;
    end
  endfunction

  // Mask bit of element i for a masked instruction: 1 active, 0 inactive, -1 unknown
  function int active(bit vm, int i);
    bit k, m;
    if (vm) return 1;
    m = rd_mbit(0, i, k);
    if (!k) return -1;
    return m ? 1 : 0;
  endfunction

  function void exec_opv(bit [31:0] insn, longint unsigned rs1, bit [2:0] frm, int stop,
                         inout bv_exp_t e);
    bit [5:0] f6 = insn[31:26];
    bit vm = insn[25];
    int vs2 = int'(insn[24:20]);
    int vs1 = int'(insn[19:15]);
    int vd = int'(insn[11:7]);
    bit [2:0] f3 = insn[14:12];
    bit opm = f3 == F3Mvv || f3 == F3Mvx;
    bit opf = f3 == F3Fvv || f3 == F3Fvf;
    bit use_scalar = f3 == F3Ivx || f3 == F3Ivi || f3 == F3Mvx || f3 == F3Fvf;
    int sew, eb, l2, vlmax;
    logic [63:0] sc;
    e.name = $sformatf("opv f6=%02o f3=%0d", f6, f3);
    if (vill) begin
      illegal(insn, e);
      return;
    end
    sew = sew_bits();
    eb = sew / 8;
    l2 = lmul_log2();
    vlmax = vlmax_of(sew, l2);
    // scalar operand
    if (f3 == F3Ivi) begin
      if (f6 inside {F6Sll, F6Srl, F6Sra, F6Ssrl, F6Ssra, F6Nsrl, F6Nsra, F6Nclipu, F6Nclip,
                     F6Slideup, F6Slidedown, F6Rgather})
        sc = {59'd0, insn[19:15]};
      else sc = {{59{insn[19]}}, insn[19:15]};
    end else if (f3 == F3Fvf && sew == 32 && rs1[63:32] != 32'hffff_ffff) begin
      sc = 64'h7fc0_0000;
    end else begin
      sc = rs1;
    end
    // whole-register move
    if (f3 == F3Ivi && f6 == F6Smul) begin
      exec_mvnr(insn, stop, e);
      return;
    end
    if (opf) begin
      e.fp = 1;
      if (sew < 32 && !(sew == 16 && f3 == F3Fvv && f6 == 6'o22 &&
                        insn[19:15] inside {5'b01010, 5'b01011, 5'b10000, 5'b10001, 5'b10110,
                                            5'b10111})) begin
        illegal(insn, e);
        return;
      end
    end
    // classes
    if (!opm && !opf && f6 inside {F6Nsrl, F6Nsra, F6Nclipu, F6Nclip}) begin
      exec_narrow(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end else if (!opm && !opf && f6 inside {F6Wredsumu, F6Wredsum}) begin
      exec_red(insn, f6, 1, vm, vs2, vs1, vd, stop, e);
    end else if (opm && f6 >= 6'o60) begin
      exec_widen(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end else if (opm && f3 == F3Mvv && f6 <= F6Redmax) begin
      exec_red(insn, f6, 0, vm, vs2, vs1, vd, stop, e);
    end else if (!opf && (opm ? f6 inside {F6Slide1up, F6Slide1down} :
                          f6 inside {F6Rgather, F6Slideup, F6Slidedown})) begin
      exec_perm(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end else if (opf && f6 inside {F6Fslide1up, F6Fslide1down} && f3 == F3Fvf) begin
      exec_perm(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end else if (opm && f6 inside {F6Wxunary0, F6Xunary0, F6Munary0, F6Compress} ||
                 opm && f6 >= F6Mandn && f6 <= F6Mxnor) begin
      exec_mask_misc(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end else if (opf && f6 == F6Fwunary0) begin
      exec_mask_misc(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end else if (opf) begin
      exec_fp(insn, f6, vm, vs2, vs1, vd, use_scalar, sc, frm, stop, e);
    end else begin
      exec_int(insn, opm, f6, vm, vs2, vs1, vd, use_scalar, sc, stop, e);
    end
  endfunction

  function bit check_regs(int vd, int d_l2, int vs2, int s2_l2, int vs1, int s1_l2, bit use_vs1,
                          bit use_vs2);
    if (!aligned(vd, d_l2)) return 0;
    if (use_vs2 && !aligned(vs2, s2_l2)) return 0;
    if (use_vs1 && !aligned(vs1, s1_l2)) return 0;
    return 1;
  endfunction

  function void exec_int(bit [31:0] insn, bit opm, bit [5:0] f6, bit vm, int vs2, int vs1, int vd,
                         bit use_scalar, logic [63:0] sc, int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    bit mask_dst = !opm && f6 inside {F6Madc, F6Msbc, F6Mseq, F6Msne, F6Msltu, F6Mslt, F6Msleu,
                                      F6Msle, F6Msgtu, F6Msgt};
    bit carry = !opm && f6 inside {F6Adc, F6Sbc, F6Merge} || !opm && f6 inside {F6Madc, F6Msbc} && !vm;
    bit uses_vd = opm && f6 inside {F6Madd, F6Nmsub, F6Macc, F6Nmsac};
    int hi = int'(vl);
    bit ok;
    if (!opm && f6 inside {F6Adc, F6Sbc} && vm) begin
      illegal(insn, e);
      return;
    end
    if (!opm && f6 == F6Merge && vm && vs2 != 0) begin
      illegal(insn, e);
      return;
    end
    if (!check_regs(
            vd, mask_dst ? 0 : l2, vs2, l2, vs1, l2, !use_scalar, !(f6 == F6Merge && vm && !opm)
        )) begin
      illegal(insn, e);
      return;
    end
    if (!vm && !mask_dst && vd == 0) begin
      illegal(insn, e);
      return;
    end
    if (mask_dst && l2 > 0) begin
      if (vd != vs2 && overlap(vd, 1, vs2, regs_of(l2))) begin
        illegal(insn, e);
        return;
      end
      if (!use_scalar && vd != vs1 && overlap(vd, 1, vs1, regs_of(l2))) begin
        illegal(insn, e);
        return;
      end
    end
    for (int i = int'(vstart); i < hi; i++) begin
      logic [63:0] a, b, d, r;
      bit ka, kb, kd, kc, c, mres, sat;
      int act;
      if (stop >= 0 && i >= stop) break;
      act = carry ? 1 : active(vm, i);
      if (act == 0) continue;
      rd_elem(vs2, i, eb, a, ka);
      if (use_scalar) begin
        b  = sc & msk(sew);
        kb = 1;
      end else rd_elem(vs1, i, eb, b, kb);
      d  = 0;
      kd = 1;
      if (uses_vd) rd_elem(vd, i, eb, d, kd);
      c  = 0;
      kc = 1;
      if (carry) c = rd_mbit(0, i, kc);
      sat = 0;
      ok  = int_elem(opm, f6, vm, sew, a, b, d, c, r, mres, sat);
      if (!ok) begin
        illegal(insn, e);
        return;
      end
      if (!opm && f6 == F6Merge && vm) ka = 1;
      if (act < 0) begin
        ka = 0;
      end
      sat_elem[i] = sat;
      e.vxsat |= sat;
      if (mask_dst) wr_mbit(vd, i, mres, ka & kb & kc);
      else wr_elem(vd, i, eb, r, ka & kb & kd & kc);
    end
    finish_elems(int'(vstart), hi, stop, -1, e);
  endfunction

  function void exec_widen(bit [31:0] insn, bit [5:0] f6, bit vm, int vs2, int vs1, int vd,
                           bit use_scalar, logic [63:0] sc, int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    bit wide_src = f6 inside {F6WadduW, F6WaddW, F6WsubuW, F6WsubW};
    bit uses_vd = f6 >= F6Wmaccu;
    int hi = int'(vl);
    if (sew == 64 || l2 == 3 || f6 == 6'o71 || (f6 == F6Wmaccus && !use_scalar)) begin
      illegal(insn, e);
      return;
    end
    if (!check_regs(
            vd, l2 + 1, vs2, wide_src ? l2 + 1 : l2, vs1, l2, !use_scalar, 1
        ) || (!vm && vd == 0) || (!wide_src && !widen_ok(
            vd, regs_of(l2 + 1), vs2, regs_of(l2), l2
        )) || (!use_scalar && !widen_ok(
            vd, regs_of(l2 + 1), vs1, regs_of(l2), l2
        ))) begin
      illegal(insn, e);
      return;
    end
    for (int i = int'(vstart); i < hi; i++) begin
      logic [63:0] a, b, d, r;
      bit ka, kb, kd;
      int act;
      if (stop >= 0 && i >= stop) break;
      act = active(vm, i);
      if (act == 0) continue;
      rd_elem(vs2, i, wide_src ? 2 * eb : eb, a, ka);
      if (use_scalar) begin
        b  = sc & msk(sew);
        kb = 1;
      end else rd_elem(vs1, i, eb, b, kb);
      d  = 0;
      kd = 1;
      if (uses_vd) rd_elem(vd, i, 2 * eb, d, kd);
      void'(wide_elem(f6, sew, a, b, d, r));
      wr_elem(vd, i, 2 * eb, r, ka & kb & kd & (act > 0));
    end
    finish_elems(int'(vstart), hi, stop, -1, e);
  endfunction

  function void exec_narrow(bit [31:0] insn, bit [5:0] f6, bit vm, int vs2, int vs1, int vd,
                            bit use_scalar, logic [63:0] sc, int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    int hi = int'(vl);
    if (sew == 64 || l2 == 3 || !check_regs(
            vd, l2, vs2, l2 + 1, vs1, l2, !use_scalar, 1
        ) || (!vm && vd == 0) || (vd != vs2 && overlap(
            vd, regs_of(l2), vs2, regs_of(l2 + 1)
        ))) begin
      illegal(insn, e);
      return;
    end
    for (int i = int'(vstart); i < hi; i++) begin
      logic [63:0] a, b, r;
      bit ka, kb, sat;
      int act;
      if (stop >= 0 && i >= stop) break;
      act = active(vm, i);
      if (act == 0) continue;
      rd_elem(vs2, i, 2 * eb, a, ka);
      if (use_scalar) begin
        b  = sc;
        kb = 1;
      end else rd_elem(vs1, i, eb, b, kb);
      sat = 0;
      void'(narrow_elem(f6, sew, a, b, r, sat));
      sat_elem[i] = sat;
      e.vxsat |= sat;
      wr_elem(vd, i, eb, r, ka & kb & (act > 0));
    end
    finish_elems(int'(vstart), hi, stop, -1, e);
  endfunction

  // Integer reductions; wide selects vwredsum(u)
  function void exec_red(bit [31:0] insn, bit [5:0] f6, bit wide, bit vm, int vs2, int vs1, int vd,
                         int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    int dw = wide ? 2 * sew : sew;
    logic [63:0] acc, v;
    bit k, kk;
    e.vstart_zero = 1;
    if (vstart != 0 || (wide && sew == 64) || !aligned(vs2, l2)) begin
      illegal(insn, e);
      return;
    end
    e.elem_lo = 0;
    e.elem_hi = int'(vl);
    if (vl == 0 || (stop >= 0 && stop < int'(vl))) begin
      e.done_elems = 0;
      vstart = stop > 0 && vl != 0 ? 0 : 0;
      return;
    end
    rd_elem(vs1, 0, dw / 8, acc, k);
    for (int i = 0; i < int'(vl); i++) begin
      logic signed [127:0] sa, sv;
      int act = active(vm, i);
      if (act == 0) continue;
      if (act < 0) k = 0;
      rd_elem(vs2, i, eb, v, kk);
      k &= kk;
      if (wide) v = f6 == F6Wredsum ? 64'(sx(v, sew)) : v;
      sa = sx(acc, dw);
      sv = sx(v, dw);
      case (f6)
        F6Redsum:  acc = acc + v;
        F6Redand:  acc = acc & v;
        F6Redor:   acc = acc | v;
        F6Redxor:  acc = acc ^ v;
        F6Redminu: acc = (acc & msk(dw)) < (v & msk(dw)) ? acc : v;
        F6Redmin:  acc = sa < sv ? acc : v;
        F6Redmaxu: acc = (acc & msk(dw)) > (v & msk(dw)) ? acc : v;
        F6Redmax:  acc = sa > sv ? acc : v;
        default:   acc = acc + v;
      endcase
      acc &= msk(dw);
    end
    wr_elem(vd, 0, dw / 8, acc, k);
    e.done_elems = int'(vl);
    vstart = 0;
  endfunction

  // Element from a snapshot of the register file taken before the instruction wrote
  function void snap_elem(byte unsigned snap[], bit snap_k[], int vreg, int idx, int eb,
                          output logic [63:0] v, inout bit k);
    int base = vreg * int'(vlenb) + idx * eb;
    v = 0;
    for (int b = 0; b < eb; b++) begin
      if (base + b >= snap.size()) begin
        k = 0;
        continue;
      end
      v[8*b+:8] = snap[base+b];
      k &= snap_k[base+b];
    end
  endfunction

  function void exec_perm(bit [31:0] insn, bit [5:0] f6, bit vm, int vs2, int vs1, int vd,
                          bit use_scalar, logic [63:0] sc, int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    int vlmax = vlmax_of(sew, l2);
    int hi = int'(vl);
    bit [2:0] f3 = insn[14:12];
    bit slide1 = (f3 == F3Mvx || f3 == F3Fvf) && f6 inside {F6Slide1up, F6Slide1down};
    bit up = f6 == F6Slideup && f3 != F3Ivv || slide1 && f6 == F6Slide1up;
    bit gather = f6 == F6Rgather || (f6 == F6Slideup && f3 == F3Ivv);
    bit ei16 = f6 == F6Slideup && f3 == F3Ivv;
    int il2 = ei16 ? l2 + 4 - int'(vsew) - 3 + 0 : l2;
    int ieb = ei16 ? 2 : eb;
    byte unsigned src_vr[];
    bit src_vk[];
    if (f3 == F3Fvf) e.fp = 1;
    if (ei16) il2 = l2 + $clog2(16) - $clog2(sew);
    if (!check_regs(
            vd, l2, vs2, l2, vs1, il2, gather && f3 == F3Ivv, 1
        ) || (!vm && vd == 0) || (ei16 && (il2 > 3 || il2 < -3)) || ((up || gather) && overlap(
            vd, regs_of(l2), vs2, regs_of(l2)
        )) || (gather && f3 == F3Ivv && overlap(
            vd, regs_of(l2), vs1, regs_of(il2)
        ))) begin
      illegal(insn, e);
      return;
    end
    if (f6 inside {F6Rgather} || ei16) e.name = "vrgather";
    // sources are read before any write
    src_vr = vr;
    src_vk = vk;
    for (int i = int'(vstart); i < hi; i++) begin
      logic [63:0] r, idx;
      bit k, ki;
      longint unsigned src;
      int act;
      if (stop >= 0 && i >= stop) break;
      act = active(vm, i);
      if (act == 0) continue;
      k = 1;
      r = 0;
      if (gather) begin
        if (f3 == F3Ivv) begin
          snap_elem(src_vr, src_vk, vs1, i, ieb, idx, k);
        end else idx = sc;
        if (idx < 64'(vlmax)) begin
          src = idx;
          snap_elem(src_vr, src_vk, vs2, int'(src), eb, r, k);
        end
      end else if (slide1) begin
        if (up && i == 0 || !up && i == hi - 1) r = sc & msk(sew);
        else begin
          src = up ? i - 1 : i + 1;
          snap_elem(src_vr, src_vk, vs2, int'(src), eb, r, k);
        end
      end else if (up) begin
        if (longint'(i) < sc) continue;
        src = i - sc;
        snap_elem(src_vr, src_vk, vs2, int'(src), eb, r, k);
      end else begin
        src = longint'(i) + sc;
        if (sc < 64'(vlmax) && src < 64'(vlmax)) begin
          snap_elem(src_vr, src_vk, vs2, int'(src), eb, r, k);
        end
      end
      wr_elem(vd, i, eb, r, k & (act > 0));
    end
    finish_elems(int'(vstart), hi, stop, -1, e);
  endfunction

  function void exec_mvnr(bit [31:0] insn, int stop, inout bv_exp_t e);
    int nr = int'(insn[19:15]) + 1;
    int vs2 = int'(insn[24:20]);
    int vd = int'(insn[11:7]);
    int eb = sew_bits() / 8;
    int evl;
    if (!(nr inside {1, 2, 4, 8}) || vd % nr != 0 || vs2 % nr != 0 || !insn[25]) begin
      illegal(insn, e);
      return;
    end
    evl = nr * int'(vlenb) / eb;
    for (int i = int'(vstart); i < evl; i++) begin
      logic [63:0] v;
      bit k;
      bit known[8];
      if (stop >= 0 && i >= stop) break;
      rd_elem(vs2, i, eb, v, k);
      for (int b = 0; b < eb; b++) known[b] = byte_known(vs2, i, eb, b);
      wr_elem(vd, i, eb, v, 1);
      for (int b = 0; b < eb; b++) if (!known[b]) forget_byte(vd, i, eb, b);
    end
    finish_elems(int'(vstart), evl, stop, -1, e);
  endfunction

  // Mask logic, vcpop, vfirst, vmsbf/sif/sof, viota, vid, compress, extensions, scalar moves
  function void exec_mask_misc(bit [31:0] insn, bit [5:0] f6, bit vm, int vs2, int vs1, int vd,
                               bit use_scalar, logic [63:0] sc, int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    int hi = int'(vl);
    bit [2:0] f3 = insn[14:12];
    bit [4:0] sub = insn[19:15];
    logic [63:0] v;
    bit k;
    // scalar moves
    if (f6 == F6Wxunary0 || f6 == F6Fwunary0) begin
      if (f3 == F3Mvv && sub == UnMvXS || f3 == F3Fvv && sub == 0) begin
        if (!vm) begin
          illegal(insn, e);
          return;
        end
        if (f3 == F3Fvv) e.fp = 1;
        rd_elem(vs2, 0, eb, v, k);
        e.res_kind = f3 == F3Fvv ? 2 : 1;
        e.res = f3 == F3Fvv ? (sew == 32 ? {32'hffff_ffff, v[31:0]} : v) : 64'(sx(v, sew));
        e.res_known = k;
        vstart = 0;
        return;
      end
      if ((f3 == F3Mvx || f3 == F3Fvf) && vs2 == 0 && vm) begin
        if (f3 == F3Fvf) e.fp = 1;
        if (int'(vstart) < hi && (stop < 0 || stop > int'(vstart)))
          wr_elem(vd, 0, eb, sc & msk(sew), 1);
        finish_elems(int'(vstart), hi > int'(vstart) ? int'(vstart) + 1 : hi, stop, -1, e);
        vstart = 0;
        return;
      end
      if (f3 == F3Mvv && (sub == UnCpop || sub == UnFirst)) begin
        int cnt = 0;
        int first = -1;
        e.vstart_zero = 1;
        if (vstart != 0) begin
          illegal(insn, e);
          return;
        end
        e.res_kind = 1;
        for (int i = 0; i < hi; i++) begin
          int act = active(vm, i);
          bit b = rd_mbit(vs2, i, k);
          if (act < 0 || !k) e.res_known = 0;
          if (act > 0 && b) begin
            cnt++;
            if (first < 0) first = i;
          end
        end
        e.res = sub == UnCpop ? longint'(cnt) : longint'(first);
        e.elem_hi = hi;
        e.done_elems = hi;
        return;
      end
      illegal(insn, e);
      return;
    end
    // extensions
    if (f6 == F6Xunary0) begin
      int f = sub inside {UnZext8, UnSext8} ? 8 : sub inside {UnZext4, UnSext4} ? 4 : 2;
      int s_l2 = l2 - $clog2(f);
      bit sgn = sub[0];
      if (!(sub inside {[UnZext8 : UnSext2]}) || sew / f < 8 || s_l2 < -3 || !check_regs(
              vd, l2, vs2, s_l2, 0, 0, 0, 1
          ) || (!vm && vd == 0) || !widen_ok(
              vd, regs_of(l2), vs2, regs_of(s_l2), s_l2
          )) begin
        illegal(insn, e);
        return;
      end
      for (int i = int'(vstart); i < hi; i++) begin
        int act;
        if (stop >= 0 && i >= stop) break;
        act = active(vm, i);
        if (act == 0) continue;
        rd_elem(vs2, i, eb / f, v, k);
        v = sgn ? 64'(sx(v, sew / f)) & msk(sew) : v;
        wr_elem(vd, i, eb, v, k & (act > 0));
      end
      finish_elems(int'(vstart), hi, stop, -1, e);
      return;
    end
    // mask logical
    if (f6 >= F6Mandn && f6 <= F6Mxnor) begin
      if (!vm) begin
        illegal(insn, e);
        return;
      end
      for (int i = int'(vstart); i < hi; i++) begin
        bit a, b, r, ka, kb;
        if (stop >= 0 && i >= stop) break;
        a = rd_mbit(vs2, i, ka);
        b = rd_mbit(vs1, i, kb);
        case (f6)
          F6Mandn: r = a & !b;
          F6Mand:  r = a & b;
          F6Mor:   r = a | b;
          F6Mxor:  r = a ^ b;
          F6Morn:  r = a | !b;
          F6Mnand: r = !(a & b);
          F6Mnor:  r = !(a | b);
          default: r = !(a ^ b);
        endcase
        wr_mbit(vd, i, r, ka & kb);
      end
      finish_elems(int'(vstart), hi, stop, -1, e);
      return;
    end
    // vcompress
    if (f6 == F6Compress) begin
      int j = 0;
      byte unsigned src_vr[] = vr;
      bit src_vk[] = vk;
      bit kall = 1;
      e.vstart_zero = 1;
      if (vstart != 0 || !vm || !check_regs(
              vd, l2, vs2, l2, vs1, 0, 1, 1
          ) || overlap(
              vd, regs_of(l2), vs2, regs_of(l2)
          ) || overlap(
              vd, regs_of(l2), vs1, 1
          )) begin
        illegal(insn, e);
        return;
      end
      e.elem_hi = hi;
      if (stop >= 0 && stop < hi) return;
      for (int i = 0; i < hi; i++) if (!src_vk[vs1*vlenb+i/8]) kall = 0;
      for (int i = 0; i < hi; i++) begin
        if (src_vr[vs1*vlenb+i/8][i%8]) begin
          v = 0;
          k = kall;
          for (int b = 0; b < eb; b++) begin
            v[8*b+:8] = src_vr[vs2*vlenb+i*eb+b];
            k &= src_vk[vs2*vlenb+i*eb+b];
          end
          wr_elem(vd, j, eb, v, k);
          j++;
        end
      end
      // an unknown selector leaves every possibly written element unknown
      if (!kall) for (int i = j; i < hi; i++) wr_elem(vd, i, eb, 0, 0);
      e.done_elems = hi;
      vstart = 0;
      return;
    end
    // VMUNARY0
    if (f6 == F6Munary0) begin
      if (sub inside {UnMsbf, UnMsif, UnMsof, UnIota}) begin
        bit seen = 0;
        int cnt = 0;
        bit kacc = 1;
        e.vstart_zero = 1;
        if (vstart != 0 || (!vm && vd == 0) || (sub == UnIota ? !aligned(
                vd, l2
            ) || overlap(
                vd, regs_of(l2), vs2, 1
            ) : vd == vs2)) begin
          illegal(insn, e);
          return;
        end
        e.elem_hi = hi;
        if (stop >= 0 && stop < hi) return;
        for (int i = 0; i < hi; i++) begin
          int act = active(vm, i);
          bit b = rd_mbit(vs2, i, k);
          if (act == 0) continue;
          if (act < 0) kacc = 0;
          if (sub == UnIota) begin
            wr_elem(vd, i, eb, cnt, kacc & (act > 0));
            kacc &= k;
            if (b) cnt++;
          end else begin
            bit r;
            kacc &= k;
            case (sub)
              UnMsbf:  r = !seen && !b;
              UnMsif:  r = !seen;
              default: r = !seen && b;
            endcase
            wr_mbit(vd, i, r, kacc & (act > 0));
            if (b) seen = 1;
          end
        end
        e.done_elems = hi;
        vstart = 0;
        return;
      end
      if (sub == UnId && vs2 == 0) begin
        if (!aligned(vd, l2) || (!vm && vd == 0)) begin
          illegal(insn, e);
          return;
        end
        for (int i = int'(vstart); i < hi; i++) begin
          int act;
          if (stop >= 0 && i >= stop) break;
          act = active(vm, i);
          if (act == 0) continue;
          wr_elem(vd, i, eb, i, act > 0);
        end
        finish_elems(int'(vstart), hi, stop, -1, e);
        return;
      end
    end
    illegal(insn, e);
  endfunction

  function void exec_fp(bit [31:0] insn, bit [5:0] f6, bit vm, int vs2, int vs1, int vd,
                        bit use_scalar, logic [63:0] sc, bit [2:0] frm, int stop, inout bv_exp_t e);
    int sew = sew_bits();
    int eb = sew / 8;
    int l2 = lmul_log2();
    int hi = int'(vl);
    bit known_op = f6 inside {F6Fadd, F6Fsub, F6Frsub, F6Fmul, F6Fmacc, F6Fnmacc, F6Fmsac,
                              F6Fnmsac, F6Fmadd, F6Fnmadd, F6Fmsub, F6Fnmsub, F6Fsgnj, F6Fsgnjn,
                              F6Fsgnjx, F6Fmerge};
    bit red = f6 inside {F6Fredusum, F6Fredosum, 6'o05, 6'o07, 6'o61, 6'o63};
    bit wide = f6 >= 6'o60 || f6 == 6'o22 && insn[19:18] == 2'b01;
    bit narrow = f6 == 6'o22 && insn[19];
    bit mask_dst = f6 inside {6'o30, 6'o31, 6'o33, 6'o34, 6'o35, 6'o37};
    bit uses_vd = f6 >= F6Fmadd && f6 <= F6Fnmsac;
    int d_l2 = wide ? l2 + 1 : l2;
    e.fp = 1;
    if (frm > 4 || (wide && sew == 64) ||
        (!red && (narrow && sew == 64 || (wide || narrow) && l2 == 3))) begin
      illegal(insn, e);
      return;
    end
    if (red) begin
      e.vstart_zero = 1;
      if (vstart != 0 || !aligned(vs2, l2)) begin
        illegal(insn, e);
        return;
      end
      e.elem_hi = hi;
      e.fflags  = 0;
      if (hi > 0 && !(stop >= 0 && stop < hi)) begin
        exec_fred(f6, vm, vs2, vs1, vd, frm, e);
        e.done_elems = hi;
      end
      e.name = "fp reduction";
      return;
    end
    if (!aligned(
            vd, mask_dst ? 0 : d_l2
        ) || !aligned(
            vs2, wide && f6 inside {6'o64, 6'o66} || narrow ? l2 + 1 : l2
        ) || (!use_scalar && !(f6 inside {6'o22, 6'o23}) && !aligned(
            vs1, l2
        )) || (!vm && !mask_dst && vd == 0)) begin
      illegal(insn, e);
      return;
    end
    if (f6 == F6Fmerge && vm && vs2 != 0) begin
      illegal(insn, e);
      return;
    end
    for (int i = int'(vstart); i < hi; i++) begin
      logic [63:0] a, b, d, r;
      bit ka, kb, kd, ok;
      int act;
      if (stop >= 0 && i >= stop) break;
      act = f6 == F6Fmerge ? 1 : active(vm, i);
      if (act == 0) continue;
      if (sew == 16) begin
        // only the int16 and binary32 conversions reach here at SEW 16
        bit [4:0] flags;
        rd_elem(vs2, i, wide ? eb : 2 * eb, a, ka);
        r = 0;
        if (act > 0 && ka) begin
          r = cvt16_elem(insn[19:15], a, frm, flags);
          e.fflags |= flags;
        end else e.fflags_known = 0;
        wr_elem(vd, i, wide ? 2 * eb : eb, r, act > 0 && ka);
        continue;
      end
      if (mask_dst || wide || f6 inside {6'o22, 6'o23, 6'o40, 6'o41}) begin
        // conversions, compares, divides and widening forms are checked only from traces
        bit operands_known = act > 0;
        rd_elem(vs2, i, narrow || f6 inside {6'o64, 6'o66} ? 2 * eb : eb, a, ka);
        operands_known &= ka;
        if (!use_scalar && !(f6 inside {6'o22, 6'o23})) begin
          rd_elem(vs1, i, eb, b, kb);
          operands_known &= kb;
        end
        if (f6 >= 6'o74) begin
          rd_elem(vd, i, 2 * eb, d, kd);
          operands_known &= kd;
        end
        e.fflags_known = 0;
        if (mask_dst) wr_mbit(vd, i, 0, 0, operands_known);
        else wr_elem(vd, i, wide ? 2 * eb : eb, 0, 0, operands_known);
        elem_unknown = 1;
        continue;
      end
      rd_elem(vs2, i, eb, a, ka);
      if (use_scalar) begin
        b  = sc & msk(sew);
        kb = 1;
      end else rd_elem(vs1, i, eb, b, kb);
      rd_elem(vd, i, eb, d, kd);
      if (!uses_vd) kd = 1;
      if (f6 == F6Fmerge) begin
        bit c, kc;
        c  = rd_mbit(0, i, kc);
        r  = (vm || c) ? b : a;
        ok = 1;
        ka = ka & (vm ? 1'b1 : kc);
        if (vm) ka = 1;
      end else if (known_op) ok = fp_elem(f6, sew, a, b, d, r);
      else ok = 0;
      if (!ok) begin
        e.fflags_known = 0;
        elem_unknown   = 1;
      end
      wr_elem(vd, i, eb, r, ok & ka & kb & kd & (act > 0), ka & kb & kd & (act > 0));
    end
    finish_elems(int'(vstart), hi, stop, -1, e);
  endfunction

  // FP reductions: tree order for the unordered sums, element order for the ordered ones
  function void exec_fred(bit [5:0] f6, bit vm, int vs2, int vs1, int vd, bit [2:0] frm,
                          inout bv_exp_t e);
    int sew = sew_bits();
    bit wide = f6 inside {6'o61, 6'o63};
    int width = wide ? 2 * sew : sew;
    logic [63:0] elems[$], scalar, v, r;
    bit active_elems[$];
    bit k, kv;
    bit [4:0] flags = 0;
    rd_elem(vs1, 0, width / 8, scalar, k);
    for (int i = 0; i < int'(vl); i++) begin
      int act = active(vm, i);
      rd_elem(vs2, i, sew / 8, v, kv);
      if (act < 0 || (act > 0 && !kv)) k = 0;
      if (wide && act > 0) v = bv_fred_ref::widen(v, flags);
      elems.push_back(v);
      active_elems.push_back(act > 0);
    end
    case (f6)
      F6Fredusum, 6'o61:
      r = bv_fred_ref::tree_sum(elems, active_elems, scalar, width, int'(dlen_bits) / width, frm,
                                flags);
      6'o05: r = bv_fred_ref::min_max_all(elems, active_elems, scalar, width, 0, flags);
      6'o07: r = bv_fred_ref::min_max_all(elems, active_elems, scalar, width, 1, flags);
      default: r = bv_fred_ref::ordered_sum(elems, active_elems, scalar, width, frm, flags);
    endcase
    wr_elem(vd, 0, width / 8, r, k);
    e.fflags = flags;
    e.fflags_known = k;
  endfunction

  // Memory instructions

  function void exec_mem(bit [31:0] insn, longint unsigned rs1, longint unsigned rs2, int stop,
                         inout bv_exp_t e);
    bit store = insn[6:0] == OpcStoreFp;
    int nf = int'(insn[31:29]) + 1;
    bit mew = insn[28];
    bit [1:0] mop = insn[27:26];
    bit vm = insn[25];
    bit [4:0] lumop = insn[24:20];
    int vs2 = int'(insn[24:20]);
    int vd = int'(insn[11:7]);
    int weew, sew, l2, d_l2, i_l2, deb, ieb, evl, emr, fault_elem;
    bit whole, maskls, fof, indexed, elem_path, elem_any;
    e.is_load = !store;
    e.is_store = store;
    e.name = store ? "vector store" : "vector load";
    case (insn[14:12])
      3'd0: weew = 8;
      3'd5: weew = 16;
      3'd6: weew = 32;
      default: weew = 64;
    endcase
    indexed = mop[0];
    whole = mop == 0 && lumop == LumWhole;
    maskls = mop == 0 && lumop == LumMask;
    fof = mop == 0 && lumop == LumFof && !store;
    if (mew || (mop == 0 && !(lumop inside {LumUnit, LumWhole, LumMask}) && !fof)) begin
      illegal(insn, e);
      return;
    end
    if (whole) begin
      if (!(nf inside {1, 2, 4, 8}) || !vm || vd % nf != 0 || (store && weew != 8)) begin
        illegal(insn, e);
        return;
      end
      deb = weew / 8;
      evl = nf * int'(vlenb) / deb;
      emr = nf;
      nf  = 1;
      vm  = 1;
    end else begin
      if (vill) begin
        illegal(insn, e);
        return;
      end
      sew = sew_bits();
      l2  = lmul_log2();
      if (maskls) begin
        if (weew != 8 || nf != 1 || !vm) begin
          illegal(insn, e);
          return;
        end
        deb = 1;
        evl = (int'(vl) + 7) / 8;
        emr = 1;
      end else if (indexed) begin
        deb  = sew / 8;
        ieb  = weew / 8;
        d_l2 = l2;
        i_l2 = l2 + $clog2(weew) - $clog2(sew);
        emr  = regs_of(d_l2);
        evl  = int'(vl);
        if (i_l2 > 3 || i_l2 < -3 || !aligned(
                vs2, i_l2
            ) || !aligned(
                vd, d_l2
            ) || nf * emr > 8 || vd + nf * emr > 32 || (!vm && vd == 0 && !store) ||
                (!store && nf > 1 && overlap(
                vd, nf * emr, vs2, regs_of(i_l2)
            )) || (!store && nf == 1 && ieb < deb && !widen_ok(
                vd, emr, vs2, regs_of(i_l2), i_l2
            )) || (!store && nf == 1 && ieb > deb && vd != vs2 && overlap(
                vd, emr, vs2, regs_of(i_l2)
            ))) begin
          illegal(insn, e);
          return;
        end
      end else begin
        deb  = weew / 8;
        d_l2 = l2 + $clog2(weew) - $clog2(sew);
        emr  = regs_of(d_l2);
        evl  = int'(vl);
        if (d_l2 > 3 || d_l2 < -3 || !aligned(
                vd, d_l2
            ) || nf * emr > 8 || vd + nf * emr > 32 || (!vm && vd == 0 && !store)) begin
          illegal(insn, e);
          return;
        end
      end
    end
    // fault pass over active elements; a strided, indexed or segment load also faults on a read
    // error. On these paths tval is exactly the first byte of the faulting part of the element,
    // while a unit-stride access may also report the element's own address.
    elem_any = !whole && !maskls && (mop != 0 || nf > 1);
    elem_path = !store && (elem_any || us_err_fault);
    fault_elem = -1;
    for (int i = int'(vstart); i < evl && fault_elem < 0; i++) begin
      int act = active(vm, i);
      if (act == 0) continue;
      for (int f = 0; f < nf; f++) begin
        longint unsigned addr = elem_addr(insn, rs1, rs2, i, f, nf, deb, ieb, vs2, indexed, mop);
        int kind = 0;
        longint unsigned fa = addr;
        for (int b = 0; b < deb; b++) begin
          if (ignore_faults) break;
          kind = pages.fault(addr + b, store);
          if (kind == 0 && elem_path &&
              rd_err.exists(pages.pa(addr + b) & ~64'(beat_bytes - 1)))
            kind = 2;
          if (kind != 0) begin
            fa = addr + b;
            break;
          end
        end
        if (kind != 0) begin
          fault_elem = i;
          e.cause = store ? (kind == 1 ? CauseStorePage : CauseStoreAccess) :
                            (kind == 1 ? CauseLoadPage : CauseLoadAccess);
          e.tval = fa;
          e.tval_alt = elem_any ? fa : addr;
          break;
        end
      end
    end
    if (fault_elem >= 0 && fof && fault_elem != 0) begin
      e.trim_vl = fault_elem;
      vl = fault_elem;
      evl = fault_elem;
      fault_elem = -1;
    end
    if (fault_elem >= 0 && stop >= 0 && stop < fault_elem) fault_elem = -1;
    if (fault_elem >= 0) begin
      e.status   = 1;
      e.exc_elem = fault_elem;
    end
    for (int i = int'(vstart); i < evl; i++) begin
      int act;
      if (fault_elem >= 0 && i >= fault_elem) break;
      if (stop >= 0 && i >= stop) break;
      act = active(vm, i);
      if (act == 0) continue;
      for (int f = 0; f < nf; f++) begin
        longint unsigned addr = elem_addr(insn, rs1, rs2, i, f, nf, deb, ieb, vs2, indexed, mop);
        int fr = vd + f * emr;
        logic [63:0] v;
        bit k;
        if (store) begin
          rd_elem(fr, i, deb, v, k);
          for (int b = 0; b < deb; b++)
          mem_wr(addr + b, v[8*b+:8], act > 0 && byte_known(fr, i, deb, b));
        end else begin
          v = 0;
          for (int b = 0; b < deb; b++) v[8*b+:8] = mem.rd(addr + b);
          wr_elem(fr, i, deb, v, act > 0);
          for (int b = 0; b < deb; b++) if (!mem.known(addr + b)) forget_byte(fr, i, deb, b);
        end
      end
    end
    finish_elems(int'(vstart), evl, stop, fault_elem, e);
  endfunction

  function longint unsigned elem_addr(bit [31:0] insn, longint unsigned base,
                                      longint unsigned stride, int i, int f, int nf, int deb,
                                      int ieb, int vs2, bit indexed, bit [1:0] mop);
    logic [63:0] off;
    bit k;
    if (indexed) begin
      rd_elem(vs2, i, ieb, off, k);
      return base + off + longint'(f * deb);
    end
    if (mop == 2'd2) return base + longint'(i) * stride + longint'(f * deb);
    return base + longint'((i * nf + f) * deb);
  endfunction

  function void mem_wr(longint unsigned addr, byte unsigned v, bit k);
    if (!dry) mem.wr(addr, v, k);
  endfunction

  // Scalar store by the core in program order
  function void scalar_store(longint unsigned addr, int size, longint unsigned data);
    for (int b = 0; b < size; b++) mem.wr(addr + b, 8'(data >> (8 * b)), 1);
  endfunction

endclass
