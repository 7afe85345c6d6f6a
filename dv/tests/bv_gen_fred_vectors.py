#!/usr/bin/env python3
"""Write the FP reduction vectors of top:fred and top:dr9, with expected values from SoftFloat."""
import argparse
import random
import sys
from pathlib import Path

import softfloatpy as sf

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "spike"))
import bv_fred_tree as tree  # noqa: E402

VLEN = tree.VLEN
VLENB = VLEN // 8
CANON = {32: 0x7FC00000, 64: 0x7FF8000000000000}
EXP_W = {32: 8, 64: 11}
NV = 0x10

# funct6 of each instruction, as written in the vector file
OPS = {"fredusum": 0o01, "fredosum": 0o03, "fredmin": 0o05, "fredmax": 0o07,
       "fwredusum": 0o61, "fwredosum": 0o63}


def fields(width):
    man_w = width - 1 - EXP_W[width]
    return man_w, (1 << EXP_W[width]) - 1


def is_nan(bits, width):
    man_w, exp_max = fields(width)
    return (bits >> man_w) & exp_max == exp_max and bits & ((1 << man_w) - 1) != 0


def is_snan(bits, width):
    man_w, _ = fields(width)
    return is_nan(bits, width) and not (bits >> (man_w - 1)) & 1


def is_zero(bits, width):
    return bits & ((1 << (width - 1)) - 1) == 0


def fp_obj(bits, width):
    cls = sf.Float32 if width == 32 else sf.Float64
    return cls.from_bytes(bits.to_bytes(width // 8, "big"))


def less(a, b, width):
    compare = sf.f32_lt_quiet if width == 32 else sf.f64_lt_quiet
    return compare(fp_obj(a, width), fp_obj(b, width))


def min_max(a, b, width, is_max):
    """RISC-V fmin and fmax: a NaN operand is ignored, -0.0 orders below +0.0."""
    flags = NV if is_snan(a, width) or is_snan(b, width) else 0
    if is_nan(a, width) and is_nan(b, width):
        return CANON[width], flags
    if is_nan(a, width):
        return b, flags
    if is_nan(b, width):
        return a, flags
    if is_zero(a, width) and is_zero(b, width):
        sign = 1 << (width - 1)
        return ((a & b) if is_max else (a | b)) & sign, flags
    a_first = less(b, a, width) if is_max else less(a, b, width)
    return (a if a_first else b), flags


def reduce_min_max(elems, active, scalar, width, is_max):
    """Scalar then the active elements; the result is the same in any order."""
    total, flags = scalar, 0
    for value, on in zip(elems, active):
        if on:
            total, step = min_max(total, value, width, is_max)
            flags |= step
    return total, flags


class Values:
    """Element values of one width: ordinary, edge and NaN operands."""

    def __init__(self, rng, width):
        self.rng = rng
        self.width = width
        self.man_w, self.exp_max = fields(width)
        self.bias = self.exp_max >> 1

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_w) | man

    def normal(self, center, spread):
        exp = min(self.exp_max - 1, max(1, center + self.rng.randint(-spread, spread)))
        return self.pack(self.rng.getrandbits(1), exp, self.rng.getrandbits(self.man_w))

    def edge(self):
        rng, top = self.rng, self.exp_max
        sign = rng.getrandbits(1)
        choice = rng.randrange(9)
        if choice == 0:
            return self.pack(sign, 0, 0)
        if choice == 1:
            return self.pack(sign, top, 0)
        if choice == 2:
            return self.pack(sign, 0, rng.getrandbits(self.man_w) | 1)
        if choice == 3:
            return self.pack(sign, 0, 1)
        if choice == 4:
            return self.pack(sign, top - 1, (1 << self.man_w) - 1 - rng.randrange(4))
        if choice == 5:
            return self.pack(sign, 1, rng.randrange(4))
        if choice == 6:
            return self.pack(sign, top - 1 - rng.randrange(2), rng.getrandbits(self.man_w))
        if choice == 7:
            return self.pack(sign, self.bias + 24, 0)
        return self.pack(sign, self.bias, 0)

    def nan(self):
        quiet = self.rng.getrandbits(1)
        payload = self.rng.getrandbits(self.man_w - 1) | (0 if quiet else 1)
        return self.pack(self.rng.getrandbits(1), self.exp_max, (quiet << (self.man_w - 1)) | payload)

    def element(self, kind, center):
        roll = self.rng.randrange(100)
        if kind == "nan" and roll < 6:
            return self.nan()
        if kind in ("edge", "nan") and roll < 25:
            return self.edge()
        if kind == "cancel" and roll < 50:
            return self.pack(self.rng.getrandbits(1), center, 0)
        return self.normal(center, {"cancel": 3, "intr": 6}.get(kind, 20))


def vlmax(sew, l2):
    return (VLEN << l2) // sew if l2 >= 0 else (VLEN >> -l2) // sew


def make_case(rng, op, sew, l2, vl, vm, frm, kind, vstart=0, scalar=None, no_active=False):
    wide = op.startswith("fw")
    width = 2 * sew if wide else sew
    regs = 1 << max(l2, 0)
    src = Values(rng, sew)
    dst = Values(rng, width)
    center = src.bias + rng.randint(-30, 30)
    count = regs * VLENB // (sew // 8)
    elems = [src.element(kind, center) for _ in range(count)]
    mask = bytes(rng.getrandbits(8) for _ in range(VLENB))
    if no_active:
        mask = bytes(VLENB)
    elif kind != "intr" and rng.randrange(8) == 0:
        # mostly inactive: one or no active element
        mask = bytearray(VLENB)
        if rng.getrandbits(1) and vl:
            pick = rng.randrange(vl)
            mask[pick // 8] |= 1 << (pick % 8)
        mask = bytes(mask)
    if scalar is None:
        scalar = dst.element(kind, center + (dst.bias - src.bias))
    active = [vm or (mask[i // 8] >> (i % 8)) & 1 for i in range(vl)]

    vs2 = b"".join(e.to_bytes(sew // 8, "little") for e in elems)
    vs1 = scalar.to_bytes(width // 8, "little") + bytes(rng.getrandbits(8)
                                                        for _ in range(VLENB - width // 8))
    expected, flags = "-", 0
    if vl and not vstart:
        if op in ("fredmin", "fredmax"):
            bits, flags = reduce_min_max(elems[:vl], active, scalar, width, op == "fredmax")
        elif op in ("fredosum", "fwredosum"):
            bits, flags, _ = tree.reduce(vs2, vs1, mask, vm, sew, vl, frm, wide, order="element")
        else:
            bits, flags, _ = tree.reduce(vs2, vs1, mask, vm, sew, vl, frm, wide)
        expected = f"{bits:0{width // 4}x}"
    return " ".join([op, str(sew), str(l2), str(vl), str(vm), str(frm), str(vstart), kind,
                     expected, f"{flags:02x}", vs1.hex(), mask.hex(), vs2.hex()])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "dv" / "tests" / "cases" / "bv_fred_vectors.txt"))
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = []
    for op in OPS:
        sews = [32] if op.startswith("fw") else [32, 64]
        for sew in sews:
            for n in range(12):
                l2 = rng.choice([l for l in (-1, 0, 1, 2, 3) if vlmax(sew, l) >= 1
                                 and sew <= 64 * 2.0 ** min(l, 0)])
                top = vlmax(sew, l2)
                vl = [top, 1, rng.randint(1, top), rng.randint(top // 2, top)][n % 4]
                vm = n % 3 != 2
                frm = (n + len(lines)) % 5
                kind = ["plain", "cancel", "edge", "nan"][(n // 2) % 4]
                lines.append(make_case(rng, op, sew, l2, vl, int(vm), frm, kind))
        # no active element: vs1[0] is copied unchanged with no flags, NaNs included
        width = 64 if op.startswith("fw") else sews[0]
        for scalar in (CANON[width] | 1, CANON[width] ^ (1 << (fields(width)[0] - 1)) | 1):
            lines.append(make_case(rng, op, sews[0], 1, rng.randint(1, vlmax(sews[0], 1)), 0,
                                   rng.randrange(5), "nan", scalar=scalar, no_active=True))
        # vl 0 writes nothing; a nonzero vstart is an illegal instruction
        lines.append(make_case(rng, op, sews[-1], 0, 0, 1, rng.randrange(5), "plain"))
        lines.append(make_case(rng, op, sews[0], 1, vlmax(sews[0], 1), 1, 0, "plain",
                               vstart=rng.randint(1, 9)))

    # LMUL 8 ordered reductions for the interrupt test
    for n in range(6):
        op, sew = [("fredosum", 32), ("fredosum", 64), ("fwredosum", 32)][n % 3]
        lines.append(make_case(rng, op, sew, 3, vlmax(sew, 3), int(n < 3), n % 5, "intr"))

    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    head = ("# Generated by dv/tests/bv_gen_fred_vectors.py (make fred-vectors), do not edit.\n"
            "# op sew lmul_log2 vl vm frm vstart kind expected fflags vs1 v0 vs2"
            " (register images, byte 0 first)\n")
    path.write_text(head + "\n".join(lines) + "\n")
    print(f"wrote {len(lines)} vectors to {path}")


if __name__ == "__main__":
    main()
