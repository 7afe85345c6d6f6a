// binary32 and binary64 addition, fmin, fmax and widening for the FP reduction model

localparam bit [4:0] FflagNv = 5'h10;
localparam bit [4:0] FflagOf = 5'h04;
localparam bit [4:0] FflagNx = 5'h01;

class bv_fred_ref;

  // Format fields

  static function int man_bits(int width);
    return width == 32 ? 23 : 52;
  endfunction

  static function int exp_max(int width);
    return width == 32 ? 255 : 2047;
  endfunction

  static function logic [63:0] canonical_nan(int width);
    return width == 32 ? 64'h7fc0_0000 : 64'h7ff8_0000_0000_0000;
  endfunction

  static function bit sign_of(logic [63:0] x, int width);
    return x[width-1];
  endfunction

  static function int exp_of(logic [63:0] x, int width);
    return int'((x >> man_bits(width)) & 64'(exp_max(width)));
  endfunction

  static function logic [63:0] man_of(logic [63:0] x, int width);
    return x & ((64'd1 << man_bits(width)) - 1);
  endfunction

  static function bit is_nan(logic [63:0] x, int width);
    return exp_of(x, width) == exp_max(width) && man_of(x, width) != 0;
  endfunction

  static function bit is_snan(logic [63:0] x, int width);
    return is_nan(x, width) && !x[man_bits(width)-1];
  endfunction

  static function bit is_inf(logic [63:0] x, int width);
    return exp_of(x, width) == exp_max(width) && man_of(x, width) == 0;
  endfunction

  static function bit is_zero(logic [63:0] x, int width);
    return exp_of(x, width) == 0 && man_of(x, width) == 0;
  endfunction

  static function logic [63:0] pack(bit sign, int exponent, logic [63:0] man, int width);
    return (64'(sign) << (width - 1)) | (64'(exponent) << man_bits(width)) | man;
  endfunction

  // Rounded a + b in mode rm, RISC-V NaN rules
  static function logic [63:0] add(logic [63:0] a, logic [63:0] b, int width, bit [2:0] rm,
                                   inout bit [4:0] flags);
    int m = man_bits(width);
    int ea, eb, shift, lead, rexp, diff;
    bit sa, sb, rsign, inc;
    logic [127:0] siga, sigb, sum, kept, rest, half;
    if (is_nan(a, width) || is_nan(b, width)) begin
      if (is_snan(a, width) || is_snan(b, width)) flags |= FflagNv;
      return canonical_nan(width);
    end
    sa = sign_of(a, width);
    sb = sign_of(b, width);
    if (is_inf(a, width) && is_inf(b, width) && sa != sb) begin
      flags |= FflagNv;
      return canonical_nan(width);
    end
    if (is_inf(a, width)) return a;
    if (is_inf(b, width)) return b;
    if (is_zero(a, width) && is_zero(b, width))
      return pack(sa == sb ? sa : rm == 3'd2, 0, 0, width);
    if (is_zero(b, width)) return a;
    if (is_zero(a, width)) return b;

    // a takes the larger exponent
    if (exp_of(b, width) > exp_of(a, width)) begin
      logic [63:0] t = a;
      a  = b;
      b  = t;
      sa = sign_of(a, width);
      sb = sign_of(b, width);
    end
    ea   = exp_of(a, width) == 0 ? 1 : exp_of(a, width);
    eb   = exp_of(b, width) == 0 ? 1 : exp_of(b, width);
    siga = 128'(man_of(a, width)) | (exp_of(a, width) != 0 ? 128'd1 << m : 128'd0);
    sigb = 128'(man_of(b, width)) | (exp_of(b, width) != 0 ? 128'd1 << m : 128'd0);

    // an operand far below the rounding point only leaves a sticky bit
    diff = ea - eb;
    if (diff > m + 3) begin
      diff = m + 3;
      sigb = 1;
    end
    siga = siga << diff;
    if (sa == sb) begin
      sum   = siga + sigb;
      rsign = sa;
    end else if (siga >= sigb) begin
      sum   = siga - sigb;
      rsign = sa;
    end else begin
      sum   = sigb - siga;
      rsign = sb;
    end
    if (sum == 0) return pack(rm == 3'd2, 0, 0, width);

    // scale: sum * 2^(ea - diff - bias - m)
    lead = 0;
    for (int i = 127; i >= 0; i--)
    if (sum[i]) begin
      lead = i;
      break;
    end
    rexp = lead + (ea - diff) - m;
    if (rexp < 1) begin
      // tiny results of an addition are exact
      sum = sum << ((ea - diff) - 1);
      return pack(rsign, 0, sum[63:0], width);
    end
    shift = lead - m;
    if (shift <= 0) begin
      sum = sum << (-shift);
      return pack(rsign, rexp, sum[63:0] & ((64'd1 << m) - 1), width);
    end

    // round to m + 1 bits
    kept = sum >> shift;
    rest = sum & ((128'd1 << shift) - 1);
    half = 128'd1 << (shift - 1);
    case (rm)
      3'd0: inc = rest > half || (rest == half && kept[0]);
      3'd1: inc = 0;
      3'd2: inc = rest != 0 && rsign;
      3'd3: inc = rest != 0 && !rsign;
      default: inc = rest >= half;
    endcase
    if (rest != 0) flags |= FflagNx;
    kept = kept + 128'(inc);
    if (kept >> (m + 1) != 0) begin
      kept = kept >> 1;
      rexp++;
    end
    if (rexp >= exp_max(width)) begin
      flags |= FflagOf | FflagNx;
      // to infinity unless the mode rounds toward zero for this sign
      if (rm == 3'd1 || (rm == 3'd2 && !rsign) || (rm == 3'd3 && rsign))
        return pack(rsign, exp_max(width) - 1, (64'd1 << m) - 1, width);
      return pack(rsign, exp_max(width), 0, width);
    end
    return pack(rsign, rexp, kept[63:0] & ((64'd1 << m) - 1), width);
  endfunction

  // fmin and fmax: a NaN operand is ignored and -0.0 orders below +0.0
  static function logic [63:0] min_max(logic [63:0] a, logic [63:0] b, int width, bit is_max,
                                       inout bit [4:0] flags);
    bit a_low;
    if (is_snan(a, width) || is_snan(b, width)) flags |= FflagNv;
    if (is_nan(a, width) && is_nan(b, width)) return canonical_nan(width);
    if (is_nan(a, width)) return b;
    if (is_nan(b, width)) return a;
    if (sign_of(a, width) != sign_of(b, width)) a_low = sign_of(a, width);
    else if (sign_of(a, width))
      a_low = (a & ((64'd1 << (width - 1)) - 1)) >= (b & ((64'd1 << (width - 1)) - 1));
    else a_low = a <= b;
    return a_low != is_max ? a : b;
  endfunction

  // binary32 to binary64, exact for numbers
  static function logic [63:0] widen(logic [63:0] a, inout bit [4:0] flags);
    int e = exp_of(a, 32);
    logic [63:0] man = man_of(a, 32);
    if (is_nan(a, 32)) begin
      if (is_snan(a, 32)) flags |= FflagNv;
      return canonical_nan(64);
    end
    if (is_inf(a, 32)) return pack(a[31], 2047, 0, 64);
    if (is_zero(a, 32)) return pack(a[31], 0, 0, 64);
    if (e == 0) begin
      // subnormal: normalize into the wider exponent range
      e = 1;
      while (!man[23]) begin
        man = man << 1;
        e--;
      end
      man[23] = 0;
    end
    return pack(a[31], e - 127 + 1023, man << 29, 64);
  endfunction

  // Sum in the tree order of the architecture document: EG-wise accumulation, then the butterfly
  static function logic [63:0] tree_sum(logic [63:0] elems[$], bit active[$], logic [63:0] scalar,
                                        int width, int per_eg, bit [2:0] rm, inout bit [4:0] flags);
    logic [63:0] identity = rm == 3'd2 ? 64'd0 : 64'd1 << (width - 1);
    logic [63:0] acc[$];
    int count;
    bit any = 0;
    foreach (active[i]) any |= active[i];
    if (!any) return scalar;
    foreach (elems[i]) if (!active[i]) elems[i] = identity;
    while (elems.size() % per_eg != 0) elems.push_back(identity);
    count = elems.size();
    for (int i = 0; i < per_eg; i++) acc.push_back(elems[i]);
    for (int base = per_eg; base < count; base += per_eg)
    for (int i = 0; i < per_eg; i++) acc[i] = add(acc[i], elems[base+i], width, rm, flags);
    for (int h = per_eg / 2; h >= 1; h = h / 2)
    for (int i = 0; i < h; i++) acc[i] = add(acc[i], acc[i+h], width, rm, flags);
    return add(scalar, acc[0], width, rm, flags);
  endfunction

  // Sum in element order, starting from the scalar
  static function logic [63:0] ordered_sum(logic [63:0] elems[$], bit active[$],
                                           logic [63:0] scalar, int width, bit [2:0] rm,
                                           inout bit [4:0] flags);
    logic [63:0] total = scalar;
    foreach (elems[i]) if (active[i]) total = add(total, elems[i], width, rm, flags);
    return total;
  endfunction

  static function logic [63:0] min_max_all(logic [63:0] elems[$], bit active[$],
                                           logic [63:0] scalar, int width, bit is_max,
                                           inout bit [4:0] flags);
    logic [63:0] total = scalar;
    foreach (elems[i]) if (active[i]) total = min_max(total, elems[i], width, is_max, flags);
    return total;
  endfunction
endclass
