#!/usr/bin/env python3
"""Build and run the unit testbenches and the top-level tests under Verilator."""
import argparse
import concurrent.futures
import contextlib
import fcntl
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
             "--x-assign", "unique", "--x-initial", "unique", "-O2"]
# The top-level build is the longest step of CI, so it gets most of the cores unless
# BV_TOP_BUILD_JOBS says otherwise (on a machine shared by several builds)
TOP_BUILD_JOBS = int(os.environ.get("BV_TOP_BUILD_JOBS", max(2, (os.cpu_count() or 4) - 2)))
UNIT_BUILD_JOBS = 2
# Line and branch points of the RTL, and the cover properties. The testbench files carry no
# counters (dv/coverage/bv_cov.vlt), and the instrumented model is compiled at -O1 with its
# functions split, because at -Os the top-level model did not finish compiling in an hour.
COVERAGE = ["--coverage-line", "--coverage-user", "dv/coverage/bv_cov.vlt",
            "--output-split", "20000", "--output-split-cfuncs", "2000",
            "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0"]
CLOSING = re.compile(r"^(\d+) passed, (\d+) failed")


def use_ccache():
    """Compile the Verilated C++ through ccache, kept in build/ccache unless the caller names one.

    Every build and mutant copy then compiles the Verilator runtime library once. A model
    changed by a mutant misses the cache in full, because Verilator numbers its temporaries
    across the whole design and so changes every header and the precompiled one with them.
    """
    cache = Path(os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache")))
    cache.mkdir(parents=True, exist_ok=True)
    if shutil.which("ccache") is None:
        print("ccache not found, Verilator builds run uncached", flush=True)
        return cache
    os.environ["OBJCACHE"] = "ccache"
    os.environ["CCACHE_BASEDIR"] = str(ROOT)
    os.environ["CCACHE_NOHASHDIR"] = "true"
    # Verilator includes its precompiled header with -include, which ccache takes only with these
    os.environ["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return cache


def known_failing():
    """Test ids named in the failing-tests table of doc/known_issues.rst."""
    text = (ROOT / "doc" / "known_issues.rst").read_text()
    table = re.search(r"Failing tests\n-+\n(.*?)(?:\n[^\n]+\n-{3,}\n|\Z)", text, re.S).group(1)
    return set(re.findall(r"^   \* - ``((?:unit|top):[\w.-]+)``", table, re.MULTILINE))


@contextlib.contextmanager
def top_build_lock(cache):
    """One top-level build at a time across the tree and its mutant copies, to stay in memory."""
    with open(cache / "tb_top.lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        yield


def build(name, filelist, top, extra, cache):
    # Instrumented models get their own folders, so a plain rerun does not rebuild them in full
    base = BUILD / "cov" if extra else BUILD
    mdir = base / "unit" / name if name != "tb" else base / "tb_ci"
    log = mdir.with_suffix(".build.log")
    mdir.parent.mkdir(parents=True, exist_ok=True)
    jobs = TOP_BUILD_JOBS if name == "tb" else UNIT_BUILD_JOBS
    cmd = VERILATOR + ["--build-jobs", str(jobs), "-f", str(filelist), "--top-module", top,
                       "-Mdir", str(mdir), "-o", top] + extra
    with open(log, "w") as out, top_build_lock(cache) if name == "tb" else contextlib.nullcontext():
        start = time.monotonic()
        rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    print(f"build {top}: {time.monotonic() - start:.0f} s, exit {rc}", flush=True)
    return rc, mdir / top, log


def run(test_id, binary, args, timeout, coverage=None):
    log = BUILD / "logs" / (test_id.replace(":", "_") + ".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    if coverage is not None:
        args = args + [f"+verilator+coverage+file+{coverage / test_id.replace(':', '_')}.dat"]
    try:
        proc = subprocess.run([str(binary)] + args, cwd=ROOT, capture_output=True,
                              text=True, timeout=timeout)
        output, rc = proc.stdout + proc.stderr, proc.returncode
    except subprocess.TimeoutExpired as exc:
        output, rc = (exc.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n", -1
    log.write_text(output)
    lines = [line.strip() for line in output.splitlines() if line.strip()]
    closing = [m for m in (CLOSING.match(line) for line in lines) if m]
    ok = rc == 0 and bool(closing) and int(closing[-1].group(2)) == 0 \
        and int(closing[-1].group(1)) > 0
    return ok, log


def mnemonics(elf):
    """Instruction word to disassembly, from the seed's own ELF."""
    try:
        text = subprocess.run(["riscv64-unknown-elf-objdump", "-d", str(elf)], capture_output=True,
                              text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return {}
    words = {}
    for match in re.finditer(r"^\s*[0-9a-f]+:\s+([0-9a-f]{8})\s+(.+)$", text, re.MULTILINE):
        words.setdefault(int(match.group(1), 16), " ".join(match.group(2).split()))
    return words


def mismatch_list(results, trace_dir):
    """One line per failing replay: seed, instruction and the first mismatch with expected and seen."""
    lines = []
    tally = {}
    for test_id, ok, log in results:
        if not test_id.startswith("top:vtrace_") or ok:
            continue
        stem = test_id[len(f"top:vtrace_{trace_dir.name}_"):]
        text = log.read_text(errors="replace").splitlines() if log.exists() else []
        first = [line.split(": ", 1)[1] for line in text if line.startswith("MISMATCH 1: ")]
        first += [line.strip() for line in text if "%Error" in line or "wall-clock" in line]
        detail = first[0] if first else (text[-1] if text else "no log") + " (no mismatch line)"
        insn = re.search(r"insn 0x([0-9a-f]{8})", detail)
        name = "-"
        if insn:
            name = mnemonics(trace_dir / (stem + ".elf")).get(int(insn.group(1), 16), "?")
        tally[name.split()[0]] = tally.get(name.split()[0], 0) + 1
        lines.append(f"mismatch: {stem}: {name}: {detail}")
    if tally:
        lines.append("first mismatches by instruction: " + ", ".join(
            f"{name} {count}" for name, count in sorted(tally.items(), key=lambda kv: -kv[1])))
    return lines


def unit_jobs(selected):
    jobs = []
    for filelist in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        name = filelist.parent.name
        if selected and name not in selected:
            continue
        jobs.append((name, filelist))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", nargs="*", help="unit testbenches to run (default all)")
    parser.add_argument("--top-list", default="dv/tests/ci.list")
    parser.add_argument("--no-top", action="store_true")
    parser.add_argument("--no-unit", action="store_true")
    parser.add_argument("--only", nargs="*", help="top-level tests to run (default the whole list)")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--vtrace-dir", help="also replay every .vtrace file in this folder")
    parser.add_argument("--target", type=float, help="required match rate of the replays, percent")
    parser.add_argument("--coverage", help="build with line, branch and cover-point coverage and "
                        "write one data file per test into this folder, emptied first")
    parser.add_argument("--top-binary", help="run the top-level tests on this tb_top binary "
                        "instead of building one")
    args = parser.parse_args()

    expected_fail = known_failing()
    cache = use_ccache()
    results = []
    coverage = None
    extra = []
    if args.coverage:
        coverage = (ROOT / args.coverage).resolve()
        shutil.rmtree(coverage, ignore_errors=True)
        coverage.mkdir(parents=True)
        extra = COVERAGE

    def unit_task(job):
        name, filelist = job
        rc, binary, log = build(name, filelist, "tb_" + name, extra, cache)
        if rc != 0:
            return "unit:" + name, False, log
        ok, log = run("unit:" + name, binary, [], args.timeout, coverage)
        return "unit:" + name, ok, log

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # top-level build first, unit testbenches beside it
        top_future = None
        if not args.no_top and args.top_binary:
            binary = Path(args.top_binary).resolve()
            top_future = concurrent.futures.Future()
            top_future.set_result((0 if binary.is_file() else 1, binary,
                                   BUILD / "tb_ci.build.log"))
            print(f"top-level binary {binary}" + ("" if binary.is_file() else " not found"),
                  flush=True)
        elif not args.no_top:
            top_future = pool.submit(build, "tb", ROOT / "dv" / "tb" / "files.f", "tb_top",
                                     extra, cache)
        futures = []
        if not args.no_unit:
            futures += [pool.submit(unit_task, job) for job in unit_jobs(args.unit)]
        runs = []
        if top_future is not None:
            rc, binary, log = top_future.result()
            tests = []
            for line in (ROOT / args.top_list).read_text().splitlines():
                line = line.split("#")[0].strip()
                if line and (not args.only or line.split()[0] in args.only):
                    tests.append(line.split())
            if args.vtrace_dir:
                # the folder name keeps CI and regression logs of one seed apart
                folder = Path(args.vtrace_dir)
                # register contents are undefined after reset, so every replay starts from
                # random state, seeded by the trace's own seed
                for trace in sorted(folder.glob("*.vtrace")):
                    seed = re.sub(r"\D", "", trace.stem) or "1"
                    tests.append([f"vtrace_{folder.name}_{trace.stem}", "+TEST=vtrace",
                                  "+VTRACE=" + str(trace.resolve()), "+verilator+rand+reset+2",
                                  f"+verilator+seed+{int(seed)}"])
            if rc != 0:
                top_failed = [("top:" + t[0], False, log) for t in tests]
            else:
                top_failed = []
                # A row may run another row's test under its own name by giving +TEST=
                runs = [pool.submit(run, "top:" + t[0], binary,
                                    ([] if t[0].startswith("vtrace_")
                                     or any(a.startswith("+TEST=") for a in t[1:])
                                     else ["+TEST=" + t[0]])
                                    + t[1:], args.timeout, coverage) for t in tests]
        for future in futures:
            results.append(future.result())
        if top_future is not None:
            results += top_failed
            results += [("top:" + t[0],) + r.result() for t, r in zip(tests, runs)]

    passed = failed = known = 0
    for test_id, ok, log in results:
        if ok:
            state = "PASS" if test_id not in expected_fail else "PASS (listed as known issue)"
            passed += 1
        elif test_id in expected_fail:
            state = "FAIL, known issue"
            known += 1
        else:
            state = "FAIL"
            failed += 1
        print(f"{state:28s} {test_id}  ({log.relative_to(ROOT)})")
    print(f"known issues: {known} listed tests failed as doc/known_issues.rst says")
    if args.target is not None:
        replays = [ok for test_id, ok, _ in results if test_id.startswith("top:vtrace_")]
        rate = 100.0 * sum(replays) / max(1, len(replays))
        print(f"replay match rate: {rate:.2f}% of {len(replays)} against the target of "
              f"{args.target}%")
        for line in mismatch_list(results, Path(args.vtrace_dir)):
            print(line)
        print(f"{sum(replays)} passed, {len(replays) - sum(replays)} failed")
        return 0 if replays and rate >= args.target else 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
