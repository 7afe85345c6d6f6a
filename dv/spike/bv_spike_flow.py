#!/usr/bin/env python3
# Seeded RVV programs through gcc and Spike into .vtrace replay files
import argparse
import concurrent.futures
import hashlib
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


def read_seeds(path, classes):
    """(seed, classes) pairs from lines of a seed or first-last range, then an optional class list."""
    seeds = []
    for line in open(path):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        first, _, last = fields[0].partition("-")
        drawn = fields[1].split(",") if len(fields) > 1 else classes
        seeds += [(seed, drawn) for seed in range(int(first), int(last or first) + 1)]
    return seeds


def step_gen(stem, seed, classes, args):
    stem.with_suffix(".c").write_text(bv_spike_gen.generate(seed, classes, args.blocks))


def step_build(stem, seed, classes, args):
    subprocess.run([CC, *CFLAGS, str(HERE / "bv_crt0.S"), str(stem.with_suffix(".c")), "-o",
                    str(stem.with_suffix(".elf"))], check=True, capture_output=True, text=True)


def step_run(stem, seed, classes, args):
    with open(stem.with_suffix(".log"), "w") as log:
        result = subprocess.run([args.spike, ISA, "--log-commits", str(stem.with_suffix(".elf"))],
                                stdout=subprocess.DEVNULL, stderr=log, timeout=120)
    if result.returncode:
        raise RuntimeError(f"spike exit {result.returncode} (100 + mcause means a trap)")


def step_trace(stem, seed, classes, args):
    # written aside and renamed, so a trace that exists is complete
    partial = stem.with_suffix(".partial")
    with open(partial, "w") as out:
        out.write(header(seed, classes, args))
        counts = bv_vtrace.convert(stem.with_suffix(".elf"), stem.with_suffix(".log"), out)
    bad = bv_vtrace.check(partial)
    if bad:
        raise RuntimeError(f"malformed records at lines {bad[:5]}")
    partial.rename(stem.with_suffix(".vtrace"))
    if not args.keep:
        stem.with_suffix(".log").unlink()
    return counts


STEPS = {"gen": [step_gen], "build": [step_build], "run": [step_run], "trace": [step_trace],
         "all": [step_gen, step_build, step_run, step_trace]}


def flow_digest():
    """Digest of everything a trace is made from besides its seed and classes."""
    digest = hashlib.sha1(" ".join([CC, *CFLAGS, ISA]).encode())
    for name in ("bv_spike_gen.py", "bv_vtrace.py", "bv_fred_tree.py", "bv_crt0.S", "bv_link.ld"):
        digest.update((HERE / name).read_bytes())
    return digest.hexdigest()[:12]


def header(seed, classes, args):
    return f"# seed {seed} classes {','.join(classes)} flow {args.digest}\n"


def up_to_date(stem, seed, classes, args):
    """A trace made by this flow from the same seed and classes is kept."""
    trace = stem.with_suffix(".vtrace")
    if args.command != "all" or args.fresh or not trace.exists():
        return False
    with open(trace) as head:
        return head.readline() == header(seed, classes, args)


def one_seed(job, args):
    seed, classes = job
    stem = args.out / f"seed_{seed}"
    start = time.time()
    if up_to_date(stem, seed, classes, args):
        return seed, None, 0.0
    if args.command == "all":
        stem.with_suffix(".vtrace").unlink(missing_ok=True)
    try:
        for step in STEPS[args.command]:
            counts = step(stem, seed, classes, args)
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
    parser.add_argument("--fresh", action="store_true", help="also rebuild traces that are up to date")
    args = parser.parse_args()
    args.classes = args.classes.split(",")
    seeds = (read_seeds(args.seeds, args.classes) if args.seeds else []) + [(s, args.classes) for s in args.seed]
    unknown = {name for _, classes in seeds for name in classes} - set(bv_spike_gen.CLASSES)
    if unknown:
        parser.error(f"unknown classes {sorted(unknown)}")
    args.spike = spike_path() if args.command in ("run", "all") else None
    args.out.mkdir(parents=True, exist_ok=True)
    args.digest = flow_digest()

    # the replay runs every trace in the folder, so traces of seeds no longer listed go
    listed = {f"seed_{seed}.vtrace" for seed, _ in seeds}
    for trace in args.out.glob("seed_*.vtrace"):
        if trace.name not in listed:
            trace.unlink()

    start = time.time()
    failed = reused = 0
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        for seed, result, seconds in pool.map(one_seed, seeds, [args] * len(seeds)):
            if isinstance(result, str):
                failed += 1
                print(f"seed {seed}: {result}")
            elif result is None:
                reused += 1
            elif result:
                tainted = f", {result['tainted']} reads of a tree-order value" if result["tainted"] else ""
                print(f"seed {seed}: {result['I']} vector, {result['S']} scalar stores, "
                      f"{result['T']} tree-order{tainted}, {seconds:.2f} s")
    print(f"{len(seeds)} seeds in {time.time() - start:.1f} s, {reused} traces up to date and kept")
    print(f"{len(seeds) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
