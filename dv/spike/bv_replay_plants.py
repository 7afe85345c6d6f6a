#!/usr/bin/env python3
"""Deliberate test bugs planted in copies of replay traces, each of which the replay must report."""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import bv_run_tests  # noqa: E402

# Deliberate test bugs. Each row changes one record of a copy of a trace, and the replay must
# print a mismatch for it. The traces themselves are never changed.
#
#   test bug        record     site                                           change
#   vreg element    V          first integer OPIVV/OPIVX/OPIVI result, vl > 0  byte 0 inverted
#   scalar result   R x        first vmv.x.s, vcpop.m or vfirst.m result       bit 0 inverted
#   vxsat write     C vxsat    first vxsat write of a fixed-point instruction  value inverted
#   fflags write    C fflags   first fflags write of an FP instruction         lowest clear flag set
PLANTS = ("vreg element", "scalar result", "vxsat write", "fflags write")


def sites(lines):
    """First line index of each plant's site in one trace, with what the report must say."""
    found = {}
    insn = None
    vl = 0
    for number, line in enumerate(lines):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "I":
            insn = int(fields[1], 16)
            continue
        if insn is None:
            continue
        opcode, funct3 = insn & 0x7F, (insn >> 12) & 7
        funct6 = insn >> 26
        if fields[:2] in (["C", "vl"], ["R", "vl"]):
            vl = int(fields[2], 16)
        if fields[0] == "V" and "vreg element" not in found and opcode == 0x57 \
                and funct3 in (0, 3, 4) and funct6 < 0x10 and vl:
            old = fields[2]
            new = old[:-2] + f"{int(old[-2:], 16) ^ 0xFF:02x}"
            found["vreg element"] = (number, f"V {fields[1]} {new}",
                                     f"differs from the trace on v{fields[1]} after insn 0x{insn:08x}")
        elif fields[:2] == ["R", "x"] and "scalar result" not in found and opcode == 0x57 and funct3 == 2:
            value = int(fields[2], 16) ^ 1
            found["scalar result"] = (number, f"R x {value:016x}",
                                      f"scalar result expected 0x{value:x} (trace)")
        elif fields[:2] == ["C", "vxsat"] and "vxsat write" not in found and opcode == 0x57:
            value = int(fields[2], 16) ^ 1
            found["vxsat write"] = (number, f"C vxsat {value:x}",
                                    f"vxsat 0x{value ^ 1:x} differs from the trace 0x{value:x} after insn 0x{insn:08x}")
        elif fields[:2] == ["C", "fflags"] and "fflags write" not in found and opcode == 0x57 \
                and funct3 in (1, 5) and int(fields[2], 16) != 0x1F:
            old = int(fields[2], 16)
            value = old | (~old & (old + 1))
            found["fflags write"] = (number, f"C fflags {value:x}",
                                     f"completion report of insn 0x{insn:08x}: accrued fflags expected 0x{value:x} (trace)")
    return found


def run(binary, trace):
    proc = subprocess.run([str(binary), "+TEST=vtrace", f"+VTRACE={trace}"], cwd=ROOT,
                          capture_output=True, text=True, timeout=600)
    return proc.returncode, proc.stdout + proc.stderr


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--traces", type=pathlib.Path, required=True, help="folder of .vtrace files")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "spike" / "plants")
    parser.add_argument("--binary", type=pathlib.Path, help="testbench already built (default: build it)")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    binary = args.binary
    if binary is None:
        rc, binary, log = bv_run_tests.build("tb", ROOT / "dv" / "tb" / "files.f", "tb_top", [])
        if rc:
            sys.exit(f"testbench build failed, see {log}")

    # each plant goes into the first trace that holds its site
    chosen = {}
    for trace in sorted(args.traces.glob("*.vtrace"), key=lambda p: int(re.sub(r"\D", "", p.stem) or 0)):
        lines = trace.read_text().splitlines()
        for name, site in sites(lines).items():
            chosen.setdefault(name, (trace, lines, site))
        if len(chosen) == len(PLANTS):
            break

    failed = 0
    controls = {}
    for name in PLANTS:
        if name not in chosen:
            print(f"FAIL {name}: no trace in {args.traces} holds a site for it")
            failed += 1
            continue
        trace, lines, (number, record, expect) = chosen[name]
        if trace not in controls:
            code, text = run(binary, trace)
            controls[trace] = code == 0 and re.search(r"^\d+ passed, 0 failed", text, re.M) is not None
        copy = args.out / f"{trace.stem}_{name.replace(' ', '_')}.vtrace"
        planted = list(lines)
        planted[number] = record
        copy.write_text("\n".join(planted) + "\n")
        code, text = run(binary, copy)
        (copy.with_suffix(".log")).write_text(text)
        reported = code != 0 and any(expect in line for line in text.splitlines()
                                     if line.startswith("MISMATCH"))
        failed += not reported
        state = "reported" if reported else "NOT REPORTED"
        print(f"{'PASS' if reported else 'FAIL'} {name}: {trace.name} line {number + 1} "
              f"'{lines[number][:40]}' planted as '{record[:40]}', {state} ({copy.with_suffix('.log').name})")
    for trace, clean in controls.items():
        print(f"{'PASS' if clean else 'FAIL'} unchanged {trace.name} {'matches' if clean else 'does not match'}")
        failed += not clean
    print(f"{len(PLANTS) + len(controls) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
