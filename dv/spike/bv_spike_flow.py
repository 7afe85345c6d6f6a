#!/usr/bin/env python3
# Seeded RVV programs through gcc and Spike into .vtrace replay files
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

import bv_spike_gen
import bv_vtrace

HERE = pathlib.Path(__file__).resolve().parent
CC = "riscv64-unknown-elf-gcc"
CFLAGS = ["-march=rv64gcv", "-mabi=lp64d", "-mcmodel=medany", "-O2", "--specs=picolibc.specs",
          "-nostartfiles", "-Wl,--no-warn-rwx-segments", f"-T{HERE / 'bv_link.ld'}"]
ISA = "--isa=rv64gcv_zvl512b"


def spike_path():
    found = os.environ.get("SPIKE") or shutil.which("spike")
    if not found:
        sys.exit("spike not found: set SPIKE or put it on PATH")
    return found


def read_seeds(path):
    seeds = []
    for line in open(path):
        line = line.split("#")[0].strip()
        if "-" in line:
            first, last = line.split("-")
            seeds += range(int(first), int(last) + 1)
        elif line:
            seeds.append(int(line))
    return seeds


def step_gen(stem, seed, args):
    stem.with_suffix(".c").write_text(bv_spike_gen.generate(seed, args.classes, args.blocks))


def step_build(stem, seed, args):
    subprocess.run([CC, *CFLAGS, str(HERE / "bv_crt0.S"), str(stem.with_suffix(".c")), "-o",
                    str(stem.with_suffix(".elf"))], check=True, capture_output=True, text=True)


def step_run(stem, seed, args):
    with open(stem.with_suffix(".log"), "w") as log:
        result = subprocess.run([args.spike, ISA, "--log-commits", str(stem.with_suffix(".elf"))],
                                stdout=subprocess.DEVNULL, stderr=log, timeout=120)
    if result.returncode:
        raise RuntimeError(f"spike exit {result.returncode} (100 + mcause means a trap)")


def step_trace(stem, seed, args):
    with open(stem.with_suffix(".vtrace"), "w") as out:
        out.write(f"# seed {seed} classes {','.join(args.classes)}\n")
        counts = bv_vtrace.convert(stem.with_suffix(".elf"), stem.with_suffix(".log"), out)
    bad = bv_vtrace.check(stem.with_suffix(".vtrace"))
    if bad:
        raise RuntimeError(f"malformed records at lines {bad[:5]}")
    if not args.keep:
        stem.with_suffix(".log").unlink()
    return counts


STEPS = {"gen": [step_gen], "build": [step_build], "run": [step_run], "trace": [step_trace],
         "all": [step_gen, step_build, step_run, step_trace]}


def one_seed(seed, args):
    stem = args.out / f"seed_{seed}"
    start = time.time()
    try:
        for step in STEPS[args.command]:
            counts = step(stem, seed, args)
    except Exception as error:  # reported per seed, the batch goes on
        detail = getattr(error, "stderr", "") or ""
        return seed, f"FAIL {error} {detail.strip()[:400]}", time.time() - start
    return seed, counts, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=STEPS)
    parser.add_argument("--seeds", type=pathlib.Path, help="seed list file: one seed or first-last range a line")
    parser.add_argument("--seed", type=int, action="append", default=[])
    parser.add_argument("--classes", default=",".join(bv_spike_gen.CLASSES))
    parser.add_argument("--blocks", type=int, default=16)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep the Spike commit logs")
    args = parser.parse_args()
    args.classes = args.classes.split(",")
    unknown = set(args.classes) - set(bv_spike_gen.CLASSES)
    if unknown:
        parser.error(f"unknown classes {sorted(unknown)}")
    args.spike = spike_path() if args.command in ("run", "all") else None
    seeds = (read_seeds(args.seeds) if args.seeds else []) + args.seed
    args.out.mkdir(parents=True, exist_ok=True)

    start = time.time()
    failed = 0
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        for seed, result, seconds in pool.map(one_seed, seeds, [args] * len(seeds)):
            if isinstance(result, str):
                failed += 1
                print(f"seed {seed}: {result}")
            elif result:
                tainted = f", {result['tainted']} reads of a tree-order value" if result["tainted"] else ""
                print(f"seed {seed}: {result['I']} vector, {result['S']} scalar stores, "
                      f"{result['T']} tree-order{tainted}, {seconds:.2f} s")
    print(f"{len(seeds)} seeds in {time.time() - start:.1f} s")
    print(f"{len(seeds) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
