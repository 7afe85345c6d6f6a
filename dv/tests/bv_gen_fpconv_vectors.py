#!/usr/bin/env python3
"""Write the FP conversion and NaN-boxing vectors of the top-level tests, with SoftFloat results."""
import argparse
import random
import struct
from pathlib import Path

import softfloatpy as sf

ROOT = Path(__file__).resolve().parents[2]
VLEN = 512
VLENB = VLEN // 8
NV, NX = 0x10, 0x01
OPFVV, OPFVF = 1, 5
VFUNARY0 = 0o22
VRFUNARY0 = 0o20
FRM_NAMES = ("rne", "rtz", "rdn", "rup", "rmm")

# vs1 field of each VFUNARY0 conversion, and whether it widens (else it narrows) and is signed
CONVERSIONS = {
    "vfwcvt.f.xu.v": (0b01010, True, False),
    "vfwcvt.f.x.v": (0b01011, True, True),
    "vfncvt.xu.f.w": (0b10000, False, False),
    "vfncvt.x.f.w": (0b10001, False, True),
    "vfncvt.rtz.xu.f.w": (0b10110, False, False),
    "vfncvt.rtz.x.f.w": (0b10111, False, True),
}

# VFUNARY0 forms that need a 16-bit float at SEW 16 (Zvfh), with the register shape
ZVFH_FORMS = {
    "vfcvt.xu.f.v": (0b00000, "single"), "vfcvt.x.f.v": (0b00001, "single"),
    "vfcvt.f.xu.v": (0b00010, "single"), "vfcvt.f.x.v": (0b00011, "single"),
    "vfcvt.rtz.xu.f.v": (0b00110, "single"), "vfcvt.rtz.x.f.v": (0b00111, "single"),
    "vfwcvt.xu.f.v": (0b01000, "wide"), "vfwcvt.x.f.v": (0b01001, "wide"),
    "vfwcvt.f.f.v": (0b01100, "wide"), "vfwcvt.rtz.xu.f.v": (0b01110, "wide"),
    "vfwcvt.rtz.x.f.v": (0b01111, "wide"), "vfncvt.f.xu.w": (0b10010, "narrow"),
    "vfncvt.f.x.w": (0b10011, "narrow"), "vfncvt.f.f.w": (0b10100, "narrow"),
    "vfncvt.rod.f.f.w": (0b10101, "narrow"),
}


def opv(f6, vm, vs2, vs1, f3, vd):
    return f6 << 26 | vm << 25 | vs2 << 20 | vs1 << 15 | f3 << 12 | vd << 7 | 0x57


def f32_bits(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def f64_bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def sf_float(bits, width):
    cls = sf.Float32 if width == 32 else sf.Float64
    return cls.from_bytes(bits.to_bytes(width // 8, "big"))


def sf_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def run(fn, *args):
    sf.set_exception_flags(0)
    result = fn(*args)
    return result, int(sf.get_exception_flags())


def int_to_float(value, sew, signed):
    """SEW-bit integer to the float of twice its width."""
    if signed and value >> (sew - 1):
        value -= 1 << sew
    name = f"{'i' if signed else 'ui'}32_to_f{2 * sew}"
    cls = sf.Int32 if signed else sf.UInt32
    result, flags = run(getattr(sf, name), cls.from_int(value))
    return sf_bits(result), flags


def float_to_int(bits, sew, signed, frm):
    """Float of twice SEW to a SEW-bit integer.

    At SEW 16 the value is rounded to 32 bits and then clipped, and a clipped result raises NV
    alone, as in Spike and the RISC-V rule for results not representable in the destination.
    """
    name = f"f{2 * sew}_to_{'i' if signed else 'ui'}32"
    result, flags = run(getattr(sf, name), sf_float(bits, 2 * sew), sf.RoundingMode(frm), True)
    n = int(result.to_int())
    if sew == 16:
        low, high = (-(1 << 15), (1 << 15) - 1) if signed else (0, (1 << 16) - 1)
        if n > high:
            n, flags = high, NV
        elif n < low:
            n, flags = low, NV
    return n & ((1 << sew) - 1), flags


class Regs:
    """Register images of one case: byte 0 of each register first."""

    def __init__(self):
        self.image = {}

    def fill(self, rng, first, count):
        for vreg in range(first, first + count):
            self.image[vreg] = bytearray(rng.getrandbits(8) for _ in range(VLENB))

    def get(self, vreg, index, eb):
        offset = index * eb
        reg, at = vreg + offset // VLENB, offset % VLENB
        return int.from_bytes(self.image[reg][at:at + eb], "little")

    def put(self, vreg, index, eb, value):
        offset = index * eb
        reg, at = vreg + offset // VLENB, offset % VLENB
        self.image[reg][at:at + eb] = value.to_bytes(eb, "little")

    def copy(self):
        other = Regs()
        other.image = {vreg: bytearray(data) for vreg, data in self.image.items()}
        return other


def vlmax(sew, l2):
    return (VLEN << l2) // sew if l2 >= 0 else (VLEN >> -l2) // sew


def regs_of(l2):
    return 1 << max(l2, 0)


class Case:
    def __init__(self, group, label, sew, l2, vl, vm=1, frm=0, vstart=0, ta=0, ma=0):
        self.group, self.label = group, label
        self.sew, self.l2, self.vl, self.vm = sew, l2, vl, vm
        self.frm, self.vstart, self.ta, self.ma = frm, vstart, ta, ma
        self.insn, self.rs1, self.trap, self.flags = 0, 0, 0, 0
        self.vd, self.dregs, self.deb = 0, 1, sew // 8
        self.before, self.after = Regs(), None

    def active(self, i):
        return self.vm or (self.before.image[0][i // 8] >> (i % 8)) & 1

    def body(self):
        return [i for i in range(self.vstart, self.vl) if self.active(i)]

    def text(self):
        head = (f"case {self.group} {self.label} {self.sew} {self.l2} {self.vl} {self.vm} {self.ta} "
                f"{self.ma} {self.frm} {self.vstart} {self.insn:08x} {self.rs1:016x} {self.trap} "
                f"{self.flags:02x} {self.vd} {self.dregs} {self.deb}")
        lines = [head]
        lines += [f"src {vreg} {data.hex()}" for vreg, data in sorted(self.before.image.items())]
        after = self.after or self.before
        lines += [f"res {vreg} {after.image[vreg].hex()}"
                  for vreg in range(self.vd, self.vd + self.dregs)]
        return "\n".join(lines)


def mask_bytes(rng, style):
    if style == "sparse":
        return bytearray(rng.getrandbits(8) & rng.getrandbits(8) for _ in range(VLENB))
    return bytearray(rng.getrandbits(8) for _ in range(VLENB))


# Source values

def int_edges(sew):
    top = 1 << sew
    return [0, 1, 2, 3, top - 1, top // 2 - 1, top // 2, top // 2 + 1, top // 2 - 2, 0xFF, 0x100,
            top - 2, 0x5555 & (top - 1), 0xAAAA & (top - 1), 1 << (sew - 2)]


def float_specials(width):
    exp_w = 8 if width == 32 else 11
    man_w = width - 1 - exp_w
    inf = ((1 << exp_w) - 1) << man_w
    sign = 1 << (width - 1)
    return [0, sign, inf, sign | inf, inf | 1 << (man_w - 1), inf | 1, sign | inf | 1 << (man_w - 1) | 5,
            1, sign | 1, inf - 1, sign | (inf - 1)]


def rounding_probes(sew):
    """Ties, quarters and values just inside and outside the integer range of SEW bits."""
    half, full = float(1 << (sew - 1)), float(1 << sew)
    values = [0.5, -0.5, 1.5, -1.5, 2.5, -2.5, 0.25, -0.25, 0.75, -0.75, 2.75, -2.75, 255.5,
              -255.5, half - 1.5, half - 0.5, -half + 0.5, -half - 0.5, -half - 0.25, full - 1.5,
              full - 0.5, full - 0.75, -0.0, 0.0, 1.0e5 if sew == 16 else 1.0e10,
              -1.0e5 if sew == 16 else -1.0e10, half - 0.25, -half + 0.75, 3.0, -3.0]
    to_bits = f32_bits if sew == 16 else f64_bits
    return float_specials(2 * sew)[2:6] + [to_bits(v) for v in values]


def float_source(rng, sew):
    """A float of twice SEW, mostly near the integer range of SEW bits."""
    to_bits = f32_bits if sew == 16 else f64_bits
    pick = rng.randrange(100)
    if pick < 8:
        return rng.choice(float_specials(2 * sew))
    if pick < 40:
        edge = rng.choice([0, 1, -1, (1 << (sew - 1)) - 1, -(1 << (sew - 1)), (1 << sew) - 1, 255])
        return to_bits(edge + rng.choice([-1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0]))
    if pick < 65:
        return to_bits(rng.randint(-(1 << sew), 1 << sew) + rng.choice([0.5, 0.25, 0.75]))
    scale = float(1 << (sew + 1))
    return to_bits(rng.uniform(-scale, scale) * 2.0 ** -rng.randrange(0, sew + 4))


def int_source(rng, sew):
    if rng.randrange(3) == 0:
        return rng.choice(int_edges(sew))
    return rng.getrandbits(rng.randint(1, sew))


# Case builders

def conversion(rng, group, label, sew, l2, vl, vm=1, frm=0, vstart=0, overlap=False,
               values=None, mask_style="random", regs=None):
    code, wide, signed = CONVERSIONS[label]
    case = Case(group, label, sew, l2, vl, vm, frm, vstart, rng.getrandbits(1), rng.getrandbits(1))
    src_l2 = l2 if wide else l2 + 1
    dst_l2 = l2 + 1 if wide else l2
    src_eb = sew // 8 if wide else sew // 4
    case.deb = sew // 4 if wide else sew // 8
    case.dregs = regs_of(dst_l2)
    if overlap and wide:
        # highest part of the destination group
        vd, vs2 = 8, 8 + regs_of(dst_l2) - regs_of(src_l2)
    elif overlap:
        # lowest part of the source group
        vd, vs2 = 8, 8
    else:
        vd, vs2 = regs or rng.choice([(16, 8), (24, 8), (8, 24), (16, 24)])
    case.vd = vd
    case.before.fill(rng, vd, regs_of(dst_l2))
    case.before.fill(rng, vs2, regs_of(src_l2))
    if not vm:
        case.before.image[0] = mask_bytes(rng, mask_style)
    count = regs_of(src_l2) * VLENB // src_eb
    for i in range(count):
        if values is not None and i < len(values):
            value = values[i]
        else:
            value = int_source(rng, sew) if wide else float_source(rng, sew)
        case.before.put(vs2, i, src_eb, value)
    case.insn = opv(VFUNARY0, vm, vs2, code, OPFVV, vd)
    case.after = case.before.copy()
    for i in case.body():
        a = case.before.get(vs2, i, src_eb)
        if wide:
            result, flags = int_to_float(a, sew, signed)
        else:
            result, flags = float_to_int(a, sew, signed, 1 if "rtz" in label else frm)
        case.after.put(vd, i, case.deb, result)
        case.flags |= flags
    return case


def reserved(rng, label, sew, l2, frm=0, code=None, shape=None, f6=VFUNARY0):
    """An instruction that must trap as illegal and leave its destination as it was."""
    if code is None and label in ZVFH_FORMS:
        code, shape = ZVFH_FORMS[label]
    elif code is None:
        code, wide, _ = CONVERSIONS[label]
        shape = "wide" if wide else "narrow"
    case = Case("trap", label, sew, l2, max(1, vlmax(sew, l2) - 3), 1, frm)
    case.trap = 1
    src_l2 = l2 + 1 if shape == "narrow" else l2
    dst_l2 = l2 + 1 if shape == "wide" else l2
    case.vd, vs2 = (8, 16) if shape == "narrow" and l2 == 3 else (16, 8)
    case.dregs = min(8, regs_of(dst_l2))
    case.deb = sew // 8 * (2 if shape == "wide" else 1)
    case.before.fill(rng, case.vd, case.dregs)
    case.before.fill(rng, vs2, min(8, regs_of(src_l2)))
    if shape == "scalar":
        case.rs1 = 0xFFFFFFFF_00000000 | f32_bits(1.5)
        case.insn = opv(f6, 1, 0, code, OPFVF, case.vd)
    else:
        case.insn = opv(f6, 1, vs2, code, OPFVV, case.vd)
    return case


def nanbox(rng, label, rs1, sew=32, l2=0, vm=1, vl=None):
    """A .vf form or vfmv.s.f with the scalar rs1 as it comes from the f register."""
    case = Case("nanbox", label, sew, l2, vl if vl is not None else vlmax(sew, l2), vm)
    case.rs1 = rs1
    if sew == 32 and rs1 >> 32 != 0xFFFFFFFF:
        scalar = 0x7FC00000
    else:
        scalar = rs1 & ((1 << sew) - 1)
    eb = sew // 8
    wide = label == "vfwadd.vf"
    case.deb = 2 * eb if wide else eb
    case.dregs = regs_of(l2 + 1) if wide else regs_of(l2)
    case.vd, vs2 = 16, 8
    case.before.fill(rng, case.vd, case.dregs)
    case.before.fill(rng, vs2, regs_of(l2))
    if not vm or label == "vfmerge.vfm":
        case.before.image[0] = mask_bytes(rng, "random")
    count = regs_of(l2) * VLENB // eb
    for i in range(count):
        if rng.randrange(2):
            value = rng.randint(-16, 16) * 0.5
        else:
            value = rng.uniform(-100.0, 100.0)
        case.before.put(vs2, i, eb, f32_bits(value) if sew == 32 else f64_bits(value))
    f6, use_vs2 = {"vfmv.s.f": (VRFUNARY0, False), "vfslide1up.vf": (0o16, True),
                   "vfslide1down.vf": (0o17, True), "vfmv.v.f": (0o27, False),
                   "vfmerge.vfm": (0o27, True), "vfadd.vf": (0o00, True),
                   "vfwadd.vf": (0o60, True)}[label]
    vm_bit = 0 if label == "vfmerge.vfm" else vm
    case.vm = vm_bit
    case.insn = opv(f6, vm_bit, vs2 if use_vs2 else 0, 10, OPFVF, case.vd)
    before, after = case.before, case.before.copy()
    case.after = after
    vl = case.vl
    if label == "vfmv.s.f":
        if vl > 0:
            after.put(case.vd, 0, eb, scalar)
        return case
    for i in range(vl):
        if label == "vfmerge.vfm":
            take = (before.image[0][i // 8] >> (i % 8)) & 1
            after.put(case.vd, i, eb, scalar if take else before.get(vs2, i, eb))
            continue
        if not case.active(i):
            continue
        if label == "vfslide1up.vf":
            value = scalar if i == 0 else before.get(vs2, i - 1, eb)
        elif label == "vfslide1down.vf":
            value = scalar if i == vl - 1 else before.get(vs2, i + 1, eb)
        elif label == "vfmv.v.f":
            value = scalar
        elif label == "vfadd.vf":
            add = sf.f32_add if sew == 32 else sf.f64_add
            sf.set_rounding_mode(sf.RoundingMode(0))
            result, flags = run(add, sf_float(before.get(vs2, i, eb), sew), sf_float(scalar, sew))
            value = sf_bits(result)
            case.flags |= flags
        else:
            sf.set_rounding_mode(sf.RoundingMode(0))
            a, flags_a = run(sf.f32_to_f64, sf_float(before.get(vs2, i, eb), 32))
            b, flags_b = run(sf.f32_to_f64, sf_float(scalar, 32))
            result, flags = run(sf.f64_add, a, b)
            value = sf_bits(result)
            case.flags |= flags | flags_a | flags_b
        after.put(case.vd, i, case.deb, value)
    return case


def conversion_cases(rng, sew, group):
    cases = []
    l2s = [0, 1, 2, -1, -2, 0, 1, 0, 2, -1] if sew == 16 else [0, 1, 2, -1, 0, 1]
    for label, (_, wide, signed) in CONVERSIONS.items():
        for n, l2 in enumerate(l2s):
            top = vlmax(sew, l2)
            vl = [top, rng.randint(1, top), top - 1 if top > 1 else 1,
                  rng.choice([v for v in range(1, top + 1) if v % 8] or [top])][n % 4]
            vstart = [0, 0, 3, 0, 0, 7, 0, 1, 0, 0][n] if vl > 1 else 0
            vm = int(n % 3 != 1)
            overlap = n % 6 == 5 and l2 >= 0
            cases.append(conversion(rng, group, label, sew, l2, vl, vm, (n + len(cases)) % 5,
                                    min(vstart, vl - 1), overlap,
                                    mask_style="sparse" if n == 7 else "random"))
        if wide:
            # every edge value, once unmasked and once masked
            edges = int_edges(sew)
            cases.append(conversion(rng, group, label, sew, 0, len(edges), values=edges))
            cases.append(conversion(rng, group, label, sew, 1, vlmax(sew, 1), 0, 2,
                                    values=edges * 4))
        else:
            # the same ties and range ends under every rounding mode
            probes = rounding_probes(sew)
            probe_l2 = 1 if sew == 16 else 2
            frms = range(5) if "rtz" not in label else (0, 3)
            for frm in frms:
                cases.append(conversion(rng, group, label, sew, probe_l2, len(probes), 1, frm,
                                        values=probes))
            cases.append(conversion(rng, group, label, sew, probe_l2, vlmax(sew, probe_l2), 0, 4,
                                    values=probes * 2))
        # nothing written: vstart at vl, and vl 0
        cases.append(conversion(rng, group, label, sew, 0, 5, 1, 0, vstart=5))
        cases.append(conversion(rng, group, label, sew, 0, 0))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "dv" / "tests" / "cases" / "bv_fpconv_vectors.txt"))
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = []

    # int16 0, 1, 2, 3, -1 to binary32 at vl 16, and 255.5 to 256 with NX under RNE
    cases.append(conversion(rng, "cvt16", "vfwcvt.f.x.v", 16, 0, 16,
                            values=[0, 1, 2, 3, 0xFFFF] + list(range(4, 15)), regs=(16, 8)))
    whole = [f32_bits(255.5)] + [f32_bits(float(n)) for n in range(1, 16)]
    cases.append(conversion(rng, "cvt16", "vfncvt.xu.f.w", 16, 0, 16, values=whole, regs=(16, 8)))
    cases.append(conversion(rng, "cvt16", "vfncvt.x.f.w", 16, 0, 16, values=whole, regs=(16, 8)))
    cases += conversion_cases(rng, 16, "cvt16")
    cases += conversion_cases(rng, 32, "cvt32")

    # forms that need Zvfh at SEW 16 and every FP conversion at SEW 8
    for label in ZVFH_FORMS:
        cases.append(reserved(rng, label, 16, rng.choice([0, 1])))
    for label in CONVERSIONS:
        cases.append(reserved(rng, label, 8, rng.choice([-1, 0, 1])))
    for label in ("vfwcvt.f.f.v", "vfncvt.f.f.w", "vfcvt.f.x.v"):
        cases.append(reserved(rng, label, 8, 0))
    cases.append(reserved(rng, "vfadd.vv", 16, 0, code=9, shape="single", f6=0o00))
    cases.append(reserved(rng, "vfwadd.vv", 16, 0, code=9, shape="wide", f6=0o60))
    cases.append(reserved(rng, "vfmv.s.f", 16, 0, code=10, shape="scalar", f6=VRFUNARY0))
    # the six at SEW 16 with a reserved frm, and widening from LMUL 8
    for n, label in enumerate(CONVERSIONS):
        cases.append(reserved(rng, label, 16, 0, frm=5 + n % 3))
    cases.append(reserved(rng, "vfwcvt.f.x.v", 16, 3))
    cases.append(reserved(rng, "vfncvt.x.f.w", 16, 3))

    # NaN-boxing of the scalar at SEW 32, and no boxing at SEW 64
    for rs1 in (0x00000000_40000000, 0xFFFFFFFE_40000000, 0xFFFFFFFF_40000000):
        for label in ("vfmv.s.f", "vfslide1up.vf", "vfslide1down.vf", "vfmv.v.f", "vfmerge.vfm",
                      "vfadd.vf", "vfwadd.vf"):
            cases.append(nanbox(rng, label, rs1))
    for label in ("vfslide1up.vf", "vfslide1down.vf", "vfadd.vf"):
        cases.append(nanbox(rng, label, 0x7FFFFFFF_40000000, l2=1, vm=0, vl=rng.randint(2, 31)))
    for label in ("vfmv.s.f", "vfslide1down.vf", "vfmv.v.f"):
        cases.append(nanbox(rng, label, 0x00000000_40000000, sew=64, vl=rng.randint(1, 8)))

    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    head = ("# Generated by dv/tests/bv_gen_fpconv_vectors.py (make fpconv-vectors), do not edit.\n"
            "# case group label sew lmul_log2 vl vm ta ma frm vstart insn rs1 trap fflags vd"
            " vd_regs vd_eew_bytes, then the registers loaded before it (src) and the destination"
            " group after it (res), byte 0 first\n")
    path.write_text(head + "\n".join(case.text() for case in cases) + "\n")
    counts = {}
    for case in cases:
        counts[case.group] = counts.get(case.group, 0) + 1
    print(f"wrote {len(cases)} cases to {path} ({', '.join(f'{g} {n}' for g, n in counts.items())})")


if __name__ == "__main__":
    main()
