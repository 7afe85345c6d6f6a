#!/usr/bin/env python3
"""Append vfrec7/vfrsqrt7 vectors for bv_fma_lane, with expected values taken from Spike."""
import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from bv_gen_fma_vectors import F32, F64, OP, Writer, random_value  # noqa: E402

LINKER = """OUTPUT_ARCH("riscv")
ENTRY(_start)
SECTIONS {
  . = 0x80000000;
  .text.init : { *(.text.init) }
  .tohost : { *(.tohost) }
  .data : { *(.data) }
}
"""

HEADER = """  .section .text.init
  .globl _start
_start:
  li t0, 0x6600
  csrs mstatus, t0
"""

FOOTER = """1: li t0, 1
  la t1, tohost
  sd t0, 0(t1)
  j 1b
  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .align 6
  .globl fromhost
fromhost: .dword 0
"""


def run_spike(spike, elements):
    """elements: list of (insn, sew, rm, bits); returns [(result, fflags)] in order."""
    code = [HEADER]
    data = ["  .data", "  .align 3", "inputs:"]
    for index, (insn, sew, rm, bits) in enumerate(elements):
        code += [f"  csrwi frm, {rm}", "  csrwi fflags, 0", "  li t1, 1",
                 f"  vsetvli t2, t1, e{sew}, m1, ta, ma", f"  la a0, inputs + {8 * index}",
                 f"  vle{sew}.v v8, (a0)", f"  {insn} v16, v8", "  csrr t3, fflags"]
        data.append(f"  .dword 0x{bits:016x}")
    with tempfile.TemporaryDirectory() as tmp:
        work = Path(tmp)
        (work / "link.ld").write_text(LINKER)
        (work / "est.S").write_text("\n".join(code) + "\n" + FOOTER + "\n".join(data) + "\n")
        subprocess.run(["riscv64-unknown-elf-gcc", "-march=rv64gcv", "-mabi=lp64d", "-nostdlib",
                        "-nostartfiles", "-Wl,--no-warn-rwx-segments", "-T",
                        str(work / "link.ld"), str(work / "est.S"), "-o",
                        str(work / "est.elf")], check=True)
        log = subprocess.run([spike, "--isa=rv64gcv_zicsr_zvl512b", "-l", "--log-commits",
                              str(work / "est.elf")], capture_output=True, text=True,
                             timeout=300, check=True)
    text = log.stdout + log.stderr
    results = []
    pending = None
    for line in text.splitlines():
        vreg = re.search(r" v16\s+0x([0-9a-f]+)", line)
        if vreg and re.search(r" e(32|64) m1 l1 ", line):
            pending = int(vreg.group(1), 16)
            continue
        xreg = re.search(r"\) x28 0x([0-9a-f]+)", line)
        if xreg and pending is not None:
            results.append((pending, int(xreg.group(1), 16)))
            pending = None
    if len(results) != len(elements):
        sys.exit(f"expected {len(elements)} estimate results from Spike, found {len(results)}")
    return [(value & ((1 << sew) - 1), flags)
            for (value, flags), (_, sew, _, _) in zip(results, elements)]


def default_spike():
    """The spike binary installed next to this Python, else the one on PATH."""
    local = Path(sys.executable).parent / "spike"
    return str(local) if local.exists() else "spike"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "fpu" / "fma_vectors.txt"))
    parser.add_argument("--spike", default=default_spike())
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--count", type=int, default=150, help="lane words per op and width")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    words = []
    elements = []
    for op, insn in (("Rec7", "vfrec7.v"), ("Rsqrt7", "vfrsqrt7.v")):
        for sew in (32, 64):
            fmt = F32 if sew == 32 else F64
            for _ in range(args.count):
                rm = rng.randrange(5)
                values = []
                for _ in range(64 // sew):
                    value = random_value(rng, fmt)
                    if rng.random() < 0.2:
                        # Small subnormals reach the reciprocal overflow case
                        value = fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(rng.randint(1, 4)))
                    values.append(value)
                    elements.append((insn, sew, rm, value))
                active = (1 << len(values)) - 1
                if rng.random() < 0.2:
                    active = rng.getrandbits(len(values))
                words.append((op, sew, rm, values, active))
    results = iter(run_spike(args.spike, elements))
    out = Writer()
    for op, sew, rm, values, active in words:
        vs2 = data = care = flags = 0
        for e, value in enumerate(values):
            res, eflags = next(results)
            vs2 |= value << (sew * e)
            if (active >> e) & 1:
                data |= res << (sew * e)
                care |= ((1 << sew) - 1) << (sew * e)
                flags |= eflags
        out.add(op, 2 if sew == 32 else 3, 0, 0, 0, rm, 0, rng.getrandbits(64), vs2,
                rng.getrandbits(64), active, 0, data, care, 0, 0, flags)
    path = Path(args.out)
    with path.open("a") as handle:
        handle.write("\n".join(out.lines) + "\n")
    print(f"appended {len(out.lines)} estimate vectors to {path}")


if __name__ == "__main__":
    main()
