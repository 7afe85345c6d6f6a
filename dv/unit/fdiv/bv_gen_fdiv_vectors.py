#!/usr/bin/env python3
"""Write the bv_fdiv_lane test vectors, with expected values from Berkeley SoftFloat."""
import argparse
import random
import sys
from pathlib import Path

import softfloatpy as sf

ROOT = Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv" / "unit" / "fma"))
from bv_gen_fma_vectors import F32, F64, OP, RM, random_value, run, scalar_for  # noqa: E402


def element(op, fmt, vs1, vs2):
    if op == "Sqrt":
        res, flags = run(fmt.fn("sqrt"), fmt.obj(vs2))
    elif op == "Div":
        res, flags = run(fmt.fn("div"), fmt.obj(vs2), fmt.obj(vs1))
    else:
        res, flags = run(fmt.fn("div"), fmt.obj(vs1), fmt.obj(vs2))
    return fmt.bits(res), flags


def near_quotient(rng, fmt, value):
    """A divisor close to the dividend, or a square, to reach exact and halfway cases."""
    sf.set_rounding_mode(RM[0])
    if rng.random() < 0.5:
        return value
    res, _ = run(fmt.fn("mul"), fmt.obj(value), fmt.obj(value))
    return fmt.bits(res)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "fpu" / "fdiv_vectors.txt"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=400, help="vectors per operation and width")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    lines = []
    for op in ("Div", "Rdiv", "Sqrt"):
        for sew in (32, 64):
            fmt = F32 if sew == 32 else F64
            elems = 64 // sew
            for _ in range(args.count):
                rm = rng.randrange(5)
                use_scalar = int(op == "Rdiv" or (op == "Div" and rng.random() < 0.25))
                active = rng.getrandbits(elems) if rng.random() < 0.2 else (1 << elems) - 1
                vs1 = vs2 = 0
                for e in range(elems):
                    a = random_value(rng, fmt)
                    b = random_value(rng, fmt)
                    if rng.random() < 0.1:
                        b = near_quotient(rng, fmt, a)
                    if op == "Sqrt" and rng.random() < 0.6:
                        a &= fmt.mask >> 1
                    vs2 |= a << (sew * e)
                    vs1 |= b << (sew * e)
                scalar, scalar_eff = scalar_for(rng, sew, random_value(rng, fmt))
                sf.set_rounding_mode(RM[rm])
                data = care = flags = 0
                for e in range(elems):
                    x1 = scalar_eff if use_scalar else (vs1 >> (sew * e)) & fmt.mask
                    x2 = (vs2 >> (sew * e)) & fmt.mask
                    res, eflags = element(op, fmt, x1, x2)
                    if (active >> e) & 1:
                        data |= res << (sew * e)
                        care |= fmt.mask << (sew * e)
                        flags |= eflags
                lines.append(f"{OP[op]:02x} {2 if sew == 32 else 3:x} {use_scalar:x} {rm:x} "
                             f"{scalar:016x} {vs1:016x} {vs2:016x} {active:02x} {data:016x} "
                             f"{care:016x} {flags:02x}")
    rng.shuffle(lines)
    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")
    print(f"wrote {len(lines)} vectors to {path}")


if __name__ == "__main__":
    main()
