#!/usr/bin/env python3
"""Write the bv_fred_add and bv_fred_widen test vectors, with expected values from Berkeley SoftFloat."""
import argparse
import random
from pathlib import Path

import softfloatpy as sf

ROOT = Path(__file__).resolve().parents[3]

# bv_fred_op_e encodings
OP = {"Add": 0, "Min": 1, "Max": 2}
KIND_ADD = 0
KIND_WIDEN = 1

RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
      sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]


class Fmt:
    def __init__(self, width):
        self.width = width
        self.exp_w = 8 if width == 32 else 11
        self.man_w = width - 1 - self.exp_w
        self.prec = self.man_w + 1
        self.emax = (1 << self.exp_w) - 1
        self.bias = (1 << (self.exp_w - 1)) - 1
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
        return (bits >> (self.width - 1), (bits >> self.man_w) & self.emax,
                bits & ((1 << self.man_w) - 1))

    def is_nan(self, bits):
        _, exp, man = self.fields(bits)
        return exp == self.emax and man != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.man_w - 1)) & 1


F32 = Fmt(32)
F64 = Fmt(64)


def special_values(fmt):
    top = 1 << (fmt.man_w - 1)
    full = (1 << fmt.man_w) - 1
    vals = []
    for sign in (0, 1):
        vals += [fmt.pack(sign, 0, 0), fmt.pack(sign, fmt.emax, 0), fmt.pack(sign, fmt.emax, top),
                 fmt.pack(sign, fmt.emax, 1), fmt.pack(sign, 1, 0), fmt.pack(sign, fmt.emax - 1, full),
                 fmt.pack(sign, 0, 1), fmt.pack(sign, 0, full), fmt.pack(sign, 0, top),
                 fmt.pack(sign, fmt.bias, 0)]
    return vals


def random_value(rng, fmt):
    choice = rng.random()
    sign = rng.getrandbits(1)
    man = rng.getrandbits(fmt.man_w)
    if choice < 0.1:
        return rng.choice(special_values(fmt))
    if choice < 0.2:
        return fmt.pack(sign, 0, man)
    if choice < 0.3:
        return fmt.pack(sign, rng.choice([1, 2, fmt.emax - 2, fmt.emax - 1]), man)
    if choice < 0.75:
        return fmt.pack(sign, fmt.bias + rng.randint(-20, 20), man)
    return fmt.pack(sign, rng.randint(1, fmt.emax - 1), man)


def related_pair(rng, fmt):
    """Operand pairs that reach the hard cases of the alignment, cancellation and rounding."""
    sign = rng.getrandbits(1)
    man = rng.getrandbits(fmt.man_w)
    exp = rng.randint(1, fmt.emax - 1)
    a = fmt.pack(sign, exp, man)
    kind = rng.randrange(7)
    if kind == 0:
        # Near cancellation: exponents equal or one apart, significands close
        exp_b = min(fmt.emax - 1, max(1, exp + rng.randint(-1, 1)))
        man_b = (man + rng.randint(-4, 4)) % (1 << fmt.man_w)
        b = fmt.pack(sign ^ 1, exp_b, man_b)
    elif kind == 1:
        # Exact cancellation
        b = a ^ (1 << (fmt.width - 1))
    elif kind == 2:
        # Overflow: both near the largest finite value with one sign
        a = fmt.pack(sign, fmt.emax - 1, man)
        b = fmt.pack(sign, fmt.emax - 1 - rng.randint(0, 2), rng.getrandbits(fmt.man_w))
    elif kind == 3:
        # Subnormal and tiny operands, sums that cross into the normal range
        a = fmt.pack(sign, rng.randint(0, 1), man)
        b = fmt.pack(rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(fmt.man_w))
    elif kind == 4:
        # Alignment distances around the precision, where every bit becomes sticky
        dist = fmt.prec + rng.randint(-3, 3)
        exp_b = exp - dist
        if exp_b < 1:
            exp, exp_b = dist + 1, 1
            a = fmt.pack(sign, exp, man)
        b = fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.man_w) & rng.choice(
            [0, 1, (1 << fmt.man_w) - 1, rng.getrandbits(fmt.man_w)]))
    elif kind == 5:
        # Halfway and near-halfway cases: b sits at the guard place of a
        exp = min(fmt.emax - 1, max(exp, fmt.man_w + 2))
        a = fmt.pack(sign, exp, man)
        b = fmt.pack(rng.getrandbits(1), exp - fmt.man_w - 1 + rng.randint(0, 2),
                     rng.choice([0, 1, (1 << fmt.man_w) - 1]))
    else:
        # Short distances with long carries
        exp_b = max(1, exp - rng.randint(0, 3))
        b = fmt.pack(sign, exp_b, (1 << fmt.man_w) - 1 - rng.randint(0, 3))
        a = fmt.pack(sign, exp, (1 << fmt.man_w) - 1 - rng.randint(0, 3))
    if rng.getrandbits(1):
        a, b = b, a
    return a, b


def run(fn, *args):
    sf.set_exception_flags(0)
    res = fn(*args)
    return res, int(sf.get_exception_flags()) & 0x1F


def element(op, fmt, a, b, rm):
    """One element: (result bits, fflags). min and max follow vfmin and vfmax."""
    if op == "Add":
        sf.set_rounding_mode(RM[rm])
        res, flags = run(fmt.fn("add"), fmt.obj(a), fmt.obj(b))
        return fmt.bits(res), flags
    flags = 16 if (fmt.is_snan(a) or fmt.is_snan(b)) else 0
    nan_a, nan_b = fmt.is_nan(a), fmt.is_nan(b)
    if nan_a and nan_b:
        return fmt.canon, flags
    if nan_a:
        return b, flags
    if nan_b:
        return a, flags
    sign_bit = 1 << (fmt.width - 1)
    lt, _ = run(fmt.fn("lt_quiet"), fmt.obj(a), fmt.obj(b))
    eq, _ = run(fmt.fn("eq"), fmt.obj(a), fmt.obj(b))
    a_first = lt or (eq and (a & sign_bit) != 0)
    if op == "Min":
        return (a if a_first else b), flags
    return (b if a_first else a), flags


class Writer:
    def __init__(self):
        self.lines = []

    def add(self, kind, op, dbl, rm, a, b, res, flags):
        self.lines.append(f"{kind:x} {op:x} {dbl:x} {rm:x} {a:016x} {b:016x} {res:016x} {flags:02x}")


def emit(out, op, dbl, rm, pairs):
    """pairs: one binary64 pair, or two binary32 pairs (low element first)."""
    if dbl:
        (a, b), = pairs
        res, flags = element(op, F64, a, b, rm)
        out.add(KIND_ADD, OP[op], 1, rm, a, b, res, flags)
        return
    a = b = res = flags = 0
    for e, (x, y) in enumerate(pairs):
        r, f = element(op, F32, x, y, rm)
        a |= x << (32 * e)
        b |= y << (32 * e)
        res |= r << (32 * e)
        flags |= f
    out.add(KIND_ADD, OP[op], 0, rm, a, b, res, flags)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "fpu" / "fred_vectors.txt"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=600,
                        help="random pairs per operation, format and rounding mode")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    out = Writer()

    for op in OP:
        for dbl, fmt in ((1, F64), (0, F32)):
            specials = special_values(fmt)
            cross = [(x, y) for x in specials for y in specials]
            for rm in range(5):
                # Every pair of special values, in every rounding mode
                if dbl:
                    for pair in cross:
                        emit(out, op, dbl, rm, [pair])
                else:
                    for i in range(0, len(cross), 2):
                        emit(out, op, dbl, rm, cross[i:i + 2])
                for _ in range(args.count):
                    pairs = []
                    for _ in range(1 if dbl else 2):
                        if rng.random() < 0.5:
                            pairs.append(related_pair(rng, fmt))
                        else:
                            pairs.append((random_value(rng, fmt), random_value(rng, fmt)))
                    emit(out, op, dbl, rm, pairs)

    # Widening: every special value, every subnormal exponent and random values
    singles = special_values(F32) + [F32.pack(s, 0, 1 << k) | (rng.getrandbits(k) if k else 0)
                                     for s in (0, 1) for k in range(F32.man_w)]
    singles += [random_value(rng, F32) for _ in range(args.count)]
    for value in singles:
        res, flags = run(sf.f32_to_f64, F32.obj(value))
        out.add(KIND_WIDEN, 0, 0, 0, value, 0, F64.bits(res), flags)

    rng.shuffle(out.lines)
    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(out.lines) + "\n")
    print(f"wrote {len(out.lines)} vectors to {path}")


if __name__ == "__main__":
    main()
