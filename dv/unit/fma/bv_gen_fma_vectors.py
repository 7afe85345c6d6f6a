#!/usr/bin/env python3
"""Write the bv_fma_lane test vectors, with expected values from Berkeley SoftFloat."""
import argparse
import random
from pathlib import Path

import softfloatpy as sf

ROOT = Path(__file__).resolve().parents[3]

# bv_fpu_op_e encodings
OPS = ["Add", "Sub", "Rsub", "Mul", "Macc", "Nmacc", "Msac", "Nmsac", "Madd", "Nmadd", "Msub",
       "Nmsub", "Div", "Rdiv", "Sqrt", "Rec7", "Rsqrt7", "Min", "Max", "Sgnj", "Sgnjn", "Sgnjx",
       "Mfeq", "Mfne", "Mflt", "Mfle", "Mfgt", "Mfge", "Class", "Merge", "Mv", "CvtXuF", "CvtXF",
       "CvtRtzXuF", "CvtRtzXF", "CvtFXu", "CvtFX", "CvtFF", "CvtRodFF"]
OP = {name: code for code, name in enumerate(OPS)}

RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
      sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

FMA_OPS = ["Add", "Sub", "Rsub", "Mul", "Macc", "Nmacc", "Msac", "Nmsac", "Madd", "Nmadd",
           "Msub", "Nmsub"]
SIDE_OPS = ["Min", "Max", "Sgnj", "Sgnjn", "Sgnjx", "Mfeq", "Mfne", "Mflt", "Mfle", "Mfgt",
            "Mfge", "Class", "Merge", "Mv"]
CVT_OPS = ["CvtXuF", "CvtXF", "CvtRtzXuF", "CvtRtzXF", "CvtFXu", "CvtFX", "CvtFF", "CvtRodFF"]


class Fmt:
    def __init__(self, width):
        self.width = width
        self.exp_w = 8 if width == 32 else 11
        self.man_w = width - 1 - self.exp_w
        self.mask = (1 << width) - 1
        self.cls = sf.Float32 if width == 32 else sf.Float64
        self.prefix = "f32" if width == 32 else "f64"
        self.canon = 0x7FC00000 if width == 32 else 0x7FF8000000000000

    def obj(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def bits(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def fn(self, name):
        return getattr(sf, f"{self.prefix}_{name}")

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_w) | man

    def fields(self, bits):
        return (bits >> (self.width - 1), (bits >> self.man_w) & ((1 << self.exp_w) - 1),
                bits & ((1 << self.man_w) - 1))

    def is_nan(self, bits):
        _, exp, man = self.fields(bits)
        return exp == (1 << self.exp_w) - 1 and man != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.man_w - 1)) & 1


F32 = Fmt(32)
F64 = Fmt(64)


def special_values(fmt):
    emax = (1 << fmt.exp_w) - 1
    top = 1 << (fmt.man_w - 1)
    vals = []
    for sign in (0, 1):
        vals += [fmt.pack(sign, 0, 0), fmt.pack(sign, emax, 0), fmt.pack(sign, emax, top),
                 fmt.pack(sign, emax, 1), fmt.pack(sign, 1, 0), fmt.pack(sign, emax - 1, top * 2 - 1),
                 fmt.pack(sign, 0, 1), fmt.pack(sign, 0, top * 2 - 1), fmt.pack(sign, 0, top),
                 fmt.pack(sign, (1 << (fmt.exp_w - 1)) - 1, 0)]
    return vals


def random_value(rng, fmt):
    emax = (1 << fmt.exp_w) - 1
    bias = (1 << (fmt.exp_w - 1)) - 1
    choice = rng.random()
    sign = rng.getrandbits(1)
    man = rng.getrandbits(fmt.man_w)
    if choice < 0.12:
        return rng.choice(special_values(fmt))
    if choice < 0.22:
        return fmt.pack(sign, 0, man)
    if choice < 0.32:
        return fmt.pack(sign, rng.choice([1, 2, emax - 2, emax - 1]), man)
    if choice < 0.75:
        return fmt.pack(sign, bias + rng.randint(-20, 20), man)
    return fmt.pack(sign, rng.randint(1, emax - 1), man)


def near_tiny_product(rng, fmt):
    """Two normal operands whose product lies near the smallest normal."""
    bias = (1 << (fmt.exp_w - 1)) - 1
    target = 1 + rng.randint(-fmt.man_w - 2, 2)
    emax = (1 << fmt.exp_w) - 1
    exp_a = rng.randint(max(1, target + bias - (emax - 1)), target + bias - 1)
    exp_b = target - exp_a + bias
    a = fmt.pack(rng.getrandbits(1), exp_a, rng.getrandbits(fmt.man_w))
    if rng.random() < 0.3:
        b = fmt.pack(rng.getrandbits(1), exp_b, (1 << fmt.man_w) - 1 - rng.randint(0, 3))
    else:
        b = fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.man_w))
    return a, b


def flags_now():
    return int(sf.get_exception_flags())


def rv_flags(raw):
    # softfloat: inexact 1, underflow 2, overflow 4, infinite 8, invalid 16; same as fflags
    return raw & 0x1F


def run(fn, *args):
    sf.set_exception_flags(0)
    res = fn(*args)
    return res, rv_flags(flags_now())


def neg(fmt, bits):
    return bits ^ (1 << (fmt.width - 1))


def widen(bits32):
    """binary32 to binary64 as the widening operations read it."""
    res, flags = run(sf.f32_to_f64, F32.obj(bits32))
    return F64.bits(res), flags


def fma_model(op, fmt, vs1, vs2, vd, pre_flags=0):
    """One element of a multiply-add class operation; operands already in fmt."""
    obj = fmt.obj
    if op in ("Add", "Sub", "Rsub", "Mul"):
        name = {"Add": "add", "Sub": "sub", "Rsub": "sub", "Mul": "mul"}[op]
        x, y = (vs1, vs2) if op == "Rsub" else (vs2, vs1)
        res, flags = run(fmt.fn(name), obj(x), obj(y))
    else:
        if op in ("Macc", "Nmacc", "Msac", "Nmsac"):
            a, b, c = vs1, vs2, vd
        else:
            a, b, c = vs1, vd, vs2
        if op in ("Nmacc", "Nmsac", "Nmadd", "Nmsub"):
            a = neg(fmt, a)
        if op in ("Nmacc", "Msac", "Nmadd", "Msub"):
            c = neg(fmt, c)
        res, flags = run(fmt.fn("mul_add"), obj(a), obj(b), obj(c))
    return fmt.bits(res), flags | pre_flags


def classify(fmt, bits):
    sign, exp, man = fmt.fields(bits)
    emax = (1 << fmt.exp_w) - 1
    if exp == emax:
        if man == 0:
            return 1 << 7 if not sign else 1 << 0
        return 1 << 8 if fmt.is_snan(bits) else 1 << 9
    if exp == 0:
        if man == 0:
            return 1 << 3 if sign else 1 << 4
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def side_model(op, fmt, vs1, vs2, v0):
    """Returns (data, mask bit, flags) for the single-cycle operations."""
    sign_bit = 1 << (fmt.width - 1)
    if op in ("Min", "Max"):
        nan1, nan2 = fmt.is_nan(vs1), fmt.is_nan(vs2)
        flags = 16 if (fmt.is_snan(vs1) or fmt.is_snan(vs2)) else 0
        if nan1 and nan2:
            return fmt.canon, 0, flags
        if nan1:
            return vs2, 0, flags
        if nan2:
            return vs1, 0, flags
        lt, _ = run(fmt.fn("lt_quiet"), fmt.obj(vs2), fmt.obj(vs1))
        eq, _ = run(fmt.fn("eq"), fmt.obj(vs2), fmt.obj(vs1))
        vs2_first = lt or (eq and (vs2 & sign_bit) != 0)
        if op == "Min":
            return (vs2 if vs2_first else vs1), 0, flags
        return (vs1 if vs2_first else vs2), 0, flags
    if op == "Sgnj":
        return (vs2 & ~sign_bit) | (vs1 & sign_bit), 0, 0
    if op == "Sgnjn":
        return (vs2 & ~sign_bit) | (~vs1 & sign_bit), 0, 0
    if op == "Sgnjx":
        return vs2 ^ (vs1 & sign_bit), 0, 0
    if op.startswith("Mf"):
        a, b = fmt.obj(vs2), fmt.obj(vs1)
        fn = {"Mfeq": ("eq", a, b), "Mfne": ("eq", a, b), "Mflt": ("lt", a, b),
              "Mfle": ("le", a, b), "Mfgt": ("lt", b, a), "Mfge": ("le", b, a)}[op]
        res, flags = run(fmt.fn(fn[0]), fn[1], fn[2])
        bit = int(bool(res))
        if op == "Mfne":
            bit ^= 1
        return 0, bit, flags
    if op == "Class":
        return classify(fmt, vs2), 0, 0
    if op == "Merge":
        return (vs1 if v0 else vs2), 0, 0
    if op == "Mv":
        return vs1, 0, 0
    raise ValueError(op)


INT_FNS = {
    # (source float width, destination int width, signed)
    (32, 32, False): "f32_to_ui32", (32, 32, True): "f32_to_i32",
    (32, 64, False): "f32_to_ui64", (32, 64, True): "f32_to_i64",
    (64, 32, False): "f64_to_ui32", (64, 32, True): "f64_to_i32",
    (64, 64, False): "f64_to_ui64", (64, 64, True): "f64_to_i64",
}
FLOAT_FNS = {
    (32, 32, False): ("ui32_to_f32", sf.UInt32), (32, 32, True): ("i32_to_f32", sf.Int32),
    (32, 64, False): ("ui32_to_f64", sf.UInt32), (32, 64, True): ("i32_to_f64", sf.Int32),
    (64, 32, False): ("ui64_to_f32", sf.UInt64), (64, 32, True): ("i64_to_f32", sf.Int64),
    (64, 64, False): ("ui64_to_f64", sf.UInt64), (64, 64, True): ("i64_to_f64", sf.Int64),
}


def cvt_model(op, src_w, dst_w, value, rm):
    """Conversion of one element; returns (bits, flags)."""
    if op in ("CvtXuF", "CvtXF", "CvtRtzXuF", "CvtRtzXF"):
        signed = op in ("CvtXF", "CvtRtzXF")
        mode = RM[1] if "Rtz" in op else RM[rm]
        fmt = F32 if src_w == 32 else F64
        res, flags = run(getattr(sf, INT_FNS[(src_w, dst_w, signed)]), fmt.obj(value), mode, True)
        return int(res.to_int()) & ((1 << dst_w) - 1), flags
    if op in ("CvtFXu", "CvtFX"):
        signed = op == "CvtFX"
        name, cls = FLOAT_FNS[(src_w, dst_w, signed)]
        ival = value
        if signed and value >> (src_w - 1):
            ival = value - (1 << src_w)
        sf.set_rounding_mode(RM[rm])
        res, flags = run(getattr(sf, name), cls.from_int(ival))
        return (F32 if dst_w == 32 else F64).bits(res), flags
    src = F32 if src_w == 32 else F64
    dst = F32 if dst_w == 32 else F64
    name = f"{src.prefix}_to_{dst.prefix}"
    if op == "CvtRodFF":
        # Round to odd: truncate, then set the LSB of an inexact finite result
        sf.set_rounding_mode(RM[1])
        res, flags = run(getattr(sf, name), src.obj(value))
        bits = dst.bits(res)
        _, exp, _ = dst.fields(bits)
        if flags & 1 and exp != (1 << dst.exp_w) - 1:
            bits |= 1
        return bits, flags
    sf.set_rounding_mode(RM[rm])
    res, flags = run(getattr(sf, name), src.obj(value))
    return dst.bits(res), flags


def cvt16_model(op, value, rm):
    """int16 to binary32, or binary32 to int16 with the RISC-V saturation rule."""
    if op in ("CvtFXu", "CvtFX"):
        # Every int16 is exact in binary32, so the 32-bit integer conversion gives the result
        signed = op == "CvtFX"
        ival = value - (1 << 16) if signed and value >> 15 else value
        name, cls = FLOAT_FNS[(32, 32, signed)]
        sf.set_rounding_mode(RM[rm])
        res, flags = run(getattr(sf, name), cls.from_int(ival))
        return F32.bits(res), flags
    signed = op in ("CvtXF", "CvtRtzXF")
    mode = RM[1] if "Rtz" in op else RM[rm]
    res, flags = run(getattr(sf, INT_FNS[(32, 32, signed)]), F32.obj(value), mode, True)
    ival = int(res.to_int())
    if signed and ival >= 1 << 31:
        ival -= 1 << 32
    # Out of the int16 range: NV alone, and the bound on the side of the value (NaN counts as
    # positive), as for the 32-bit conversions
    low, high = (-(1 << 15), (1 << 15) - 1) if signed else (0, (1 << 16) - 1)
    if ival > high:
        return high & 0xFFFF, 16
    if ival < low:
        return low & 0xFFFF, 16
    return ival & 0xFFFF, flags


CVT16_EDGES = [0x477FFF80, 0x477FFF00, 0x477FFF7F, 0x47000000, 0x46FFFE00, 0x46FFFF00,
               0x46FFFE01, 0xC7000000, 0xC7000080, 0xC7000100, 0xC7000001, 0x437F8000,
               0xBF000000, 0xBF400000, 0xBE800000, 0x3F000000, 0x3FC00000]


def gen_cvt16(rng, out, op, count):
    """SEW 16: two int16 to binary32 conversions, or two binary32 to int16, per lane word."""
    widen_op = op in ("CvtFXu", "CvtFX")
    for _ in range(count):
        rm = rng.randrange(5)
        active = rng.getrandbits(2) if rng.random() < 0.3 else 3
        values = []
        for _ in range(2):
            if widen_op:
                values.append(random_int(rng, 16))
            elif rng.random() < 0.15:
                values.append(rng.choice(CVT16_EDGES) ^ (rng.getrandbits(1) << 31))
            else:
                values.append(cvt_source(rng, op, 32, 16, rm))
        if widen_op:
            vs2 = values[0] | (values[1] << 16) | (rng.getrandbits(32) << 32)
        else:
            vs2 = values[0] | (values[1] << 32)
        data = care = flags = 0
        for e in range(2):
            res, eflags = cvt16_model(op, values[e], rm)
            if (active >> e) & 1:
                shift = 32 * e if widen_op else 16 * e
                width = 32 if widen_op else 16
                data |= res << shift
                care |= ((1 << width) - 1) << shift
                flags |= eflags
        out.add(op, 1, int(widen_op), int(not widen_op), 0, rm, 0, rng.getrandbits(64), vs2,
                rng.getrandbits(64), active, 0, data, care, 0, 0, flags)


def random_int(rng, width):
    choice = rng.random()
    if choice < 0.2:
        return rng.choice([0, 1, (1 << width) - 1, 1 << (width - 1), (1 << (width - 1)) - 1])
    if choice < 0.5:
        return rng.getrandbits(rng.randint(1, width))
    return rng.getrandbits(width)


def cvt_source(rng, op, src_w, dst_w, rm):
    if op in ("CvtFXu", "CvtFX"):
        return random_int(rng, src_w)
    fmt = F32 if src_w == 32 else F64
    if op.startswith("CvtX") or op.startswith("CvtRtz"):
        # Mostly values near the integer range of the destination
        if rng.random() < 0.6:
            bias = (1 << (fmt.exp_w - 1)) - 1
            exp = bias + rng.randint(-3, dst_w + 1)
            return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.man_w))
    return random_value(rng, fmt)


class Writer:
    def __init__(self):
        self.lines = []

    def add(self, op, sew, dst_wide, vs2_wide, use_scalar, frm, scalar, vs1, vs2, vd, active,
            v0, data, care, mask, mask_care, flags):
        self.lines.append(
            f"{OP[op]:02x} {sew:x} {dst_wide:x} {vs2_wide:x} {use_scalar:x} {frm:x} "
            f"{scalar:016x} {vs1:016x} {vs2:016x} {vd:016x} {active:02x} {v0:02x} "
            f"{data:016x} {care:016x} {mask:02x} {mask_care:02x} {flags:02x}")


def scalar_for(rng, sew, value):
    """A .vf scalar as decode hands it on: at SEW 32 NaN-boxed, or the boxed canonical NaN."""
    if sew == 64:
        return value, value
    if rng.random() < 0.9:
        return (0xFFFFFFFF << 32) | value, value
    return (0xFFFFFFFF << 32) | F32.canon, F32.canon


def gen_single_width(rng, out, op, sew, count):
    fmt = F32 if sew == 32 else F64
    elems = 64 // sew
    emask = fmt.mask
    for _ in range(count):
        rm = rng.randrange(5)
        use_scalar = int(op in ("Merge", "Mv") or op in ("Mfgt", "Mfge", "Rsub") or
                         rng.random() < 0.25)
        active = rng.getrandbits(elems) if rng.random() < 0.2 else (1 << elems) - 1
        v0 = rng.getrandbits(elems)
        words = {"vs1": 0, "vs2": 0, "vd": 0}
        for name in words:
            for e in range(elems):
                words[name] |= random_value(rng, fmt) << (sew * e)
        # Products at the underflow threshold, and cancellation against the addend
        if op in FMA_OPS and rng.random() < 0.15:
            for e in range(elems):
                a, b = near_tiny_product(rng, fmt)
                for name, value in (("vs1", a), ("vs2", b) if op not in ("Madd", "Nmadd", "Msub",
                                                                       "Nmsub") else ("vd", b)):
                    words[name] &= ~(emask << (sew * e))
                    words[name] |= value << (sew * e)
        elif op in FMA_OPS and rng.random() < 0.3:
            for e in range(elems):
                a = (words["vs1"] >> (sew * e)) & emask
                b = (words["vs2"] >> (sew * e)) & emask
                if rng.random() < 0.3:
                    # Short significands give exact products, so c = -a*b cancels to zero
                    a &= ~((1 << (fmt.man_w - 4)) - 1)
                    b &= ~((1 << (fmt.man_w - 4)) - 1)
                    for name, value in (("vs1", a), ("vs2", b)):
                        words[name] &= ~(emask << (sew * e))
                        words[name] |= value << (sew * e)
                sf.set_rounding_mode(RM[rng.randrange(5)])
                prod, _ = run(fmt.fn("mul"), fmt.obj(a), fmt.obj(b))
                c = fmt.bits(prod) ^ (1 << (sew - 1))
                c = (c + rng.randint(-3, 3)) & emask
                target = "vd" if op in ("Macc", "Nmacc", "Msac", "Nmsac") else "vs2"
                if op in ("Add", "Sub", "Rsub", "Mul"):
                    target = "vs1"
                words[target] &= ~(emask << (sew * e))
                words[target] |= c << (sew * e)
        scalar_val = random_value(rng, fmt)
        scalar, scalar_eff = scalar_for(rng, sew, scalar_val)
        sf.set_rounding_mode(RM[rm])
        data = care = mask = mask_care = flags = 0
        for e in range(elems):
            vs1 = scalar_eff if use_scalar else (words["vs1"] >> (sew * e)) & emask
            vs2 = (words["vs2"] >> (sew * e)) & emask
            vd = (words["vd"] >> (sew * e)) & emask
            if op in FMA_OPS:
                res, eflags = fma_model(op, fmt, vs1, vs2, vd)
                bit = 0
            else:
                res, bit, eflags = side_model(op, fmt, vs1, vs2, (v0 >> e) & 1)
            if (active >> e) & 1:
                flags |= eflags
                if op.startswith("Mf"):
                    mask |= bit << e
                    mask_care |= 1 << e
                else:
                    data |= res << (sew * e)
                    care |= emask << (sew * e)
        out.add(op, 2 if sew == 32 else 3, 0, 0, use_scalar, rm, scalar, words["vs1"],
                words["vs2"], words["vd"], active, v0, data, care, mask, mask_care, flags)


def gen_widening(rng, out, op, count):
    for _ in range(count):
        rm = rng.randrange(5)
        use_scalar = int(rng.random() < 0.3)
        vs2_wide = int(op in ("Add", "Sub") and rng.random() < 0.5)
        active = 1 if rng.random() < 0.9 else 0
        vs1 = random_value(rng, F32) | (rng.getrandbits(32) << 32)
        vs2 = random_value(rng, F64) if vs2_wide else \
            random_value(rng, F32) | (rng.getrandbits(32) << 32)
        vd = random_value(rng, F64)
        scalar, scalar_eff = scalar_for(rng, 32, random_value(rng, F32))
        pre = 0
        x1, f1 = widen(scalar_eff if use_scalar else vs1 & 0xFFFFFFFF)
        if vs2_wide:
            x2, f2 = vs2, 0
        else:
            x2, f2 = widen(vs2 & 0xFFFFFFFF)
        if op in ("Add", "Sub", "Mul") or op.endswith("acc") or op.endswith("sac"):
            pre = f1 | f2
        sf.set_rounding_mode(RM[rm])
        res, flags = fma_model(op, F64, x1, x2, vd, pre)
        out.add(op, 2, 1, vs2_wide, use_scalar, rm, scalar, vs1, vs2, vd, active, 0,
                res if active else 0, F64.mask if active else 0, 0, 0, flags if active else 0)


def gen_cvt(rng, out, op, count):
    for _ in range(count):
        rm = rng.randrange(5)
        kind = rng.choice(["s32", "s64", "widen", "narrow"])
        if op in ("CvtFF", "CvtRodFF"):
            kind = "widen" if (op == "CvtFF" and rng.random() < 0.4) else "narrow"
        src_w, dst_w = {"s32": (32, 32), "s64": (64, 64), "widen": (32, 64),
                        "narrow": (64, 32)}[kind]
        elems = 2 if kind == "s32" else 1
        active = rng.getrandbits(elems) if rng.random() < 0.2 else (1 << elems) - 1
        vs2 = 0
        for e in range(elems):
            vs2 |= cvt_source(rng, op, src_w, dst_w, rm) << (32 * e)
        if kind == "widen":
            vs2 |= rng.getrandbits(32) << 32
        data = care = flags = 0
        for e in range(elems):
            src = (vs2 >> (32 * e)) & ((1 << src_w) - 1)
            res, eflags = cvt_model(op, src_w, dst_w, src, rm)
            if (active >> e) & 1:
                shift = 32 * e
                data |= res << shift
                care |= ((1 << dst_w) - 1) << shift
                flags |= eflags
        sew = 3 if kind == "s64" else 2
        out.add(op, sew, int(kind == "widen"), int(kind == "narrow"), 0, rm, 0,
                rng.getrandbits(64), vs2, rng.getrandbits(64), active, 0, data, care, 0, 0,
                flags)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "fpu" / "fma_vectors.txt"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300, help="vectors per operation and form")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    out = Writer()
    for op in FMA_OPS:
        for sew in (32, 64):
            gen_single_width(rng, out, op, sew, args.count)
    for op in ("Add", "Sub", "Mul", "Macc", "Nmacc", "Msac", "Nmsac"):
        gen_widening(rng, out, op, args.count)
    for op in SIDE_OPS:
        for sew in (32, 64):
            gen_single_width(rng, out, op, sew, args.count // 2)
    for op in CVT_OPS:
        gen_cvt(rng, out, op, args.count)
    for op in ("CvtXuF", "CvtXF", "CvtRtzXuF", "CvtRtzXF", "CvtFXu", "CvtFX"):
        gen_cvt16(rng, out, op, args.count)
    rng.shuffle(out.lines)
    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(out.lines) + "\n")
    print(f"wrote {len(out.lines)} vectors to {path}")


if __name__ == "__main__":
    main()
