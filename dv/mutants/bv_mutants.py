#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv and run them against their tests."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"),
    (" < ", " <= "), (" > ", " >= "), (" + ", " - "), (" - ", " + "), (" & ", " | "),
    (" | ", " & "), (" ^ ", " & "), ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("~", ""),
    ("!", ""), (">>", "<<"), ("<<", ">>"),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|cnt|count|ptr|kill|abort|gnt|req|head|tail|"
                     r"full|empty|busy|done|stall|ok)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|a_\w+:|input|output|logic|localparam|parameter|"
                  r"typedef|import|module|endmodule|end|begin|else\s*begin|\)|\(|.*\$)")


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_assert = False
    for number, text in enumerate(lines, 1):
        if "`ifndef SYNTHESIS" in text:
            in_assert = True
        if in_assert:
            if "`endif" in text:
                in_assert = False
            continue
        if not text.strip() or SKIP.match(text) or "<=" not in text and "=" not in text \
                and "if" not in text:
            continue
        # the right-hand side only, so a nonblocking assignment is never changed
        code = text.split("//")[0]
        rhs = code.split("<=", 1)[1] if re.match(r"^\s*[\w.\[\]]+\s*<=", code) else code
        for old, new in OPERATORS:
            if old in rhs:
                yield number, text, old, new
                break


def draw(args):
    """Append rows drawn with shuf from the given unit files; rows already drawn stay."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = []
    for spec in args.files:
        rel, test = spec.split("=")
        for number, text, old, new in candidate_lines(ROOT / rel):
            if (rel, str(number)) in taken:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pool.append("\t".join([rel, str(number), kind, old, new, test]))
    shuffled = subprocess.run(["shuf", "--random-source=" + str(ROOT / "dv" / "mutants" /
                                                                 "bv_mutants.py")],
                              input="\n".join(pool), capture_output=True, text=True,
                              check=True).stdout.splitlines()
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    if args.kind:
        want = {"control": 0, "data": 0}
        want[args.kind] = args.count
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for entry in shuffled:
        rel, number, kind, old, new, test = entry.split("\t")
        if want[kind] == 0:
            continue
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1].strip()
        head, sep, rhs = text.partition("<=") if re.match(r"^[\w.\[\]]+\s*<=", text) \
            else ("", "", text)
        rows.append({"id": f"M{next_id:02d}", "file": rel, "line": number, "kind": kind,
                     "old": text, "new": head + sep + rhs.replace(old, new, 1), "test": test})
        want[kind] -= 1
        next_id += 1
    write_table(rows)


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_one(row):
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "doc", "build/fpu"):
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, work / folder)
    target = work / row["file"]
    lines = target.read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved: take the nearest line with the same text
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not places:
            return "line gone"
        index = min(places, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("\n".join(lines) + "\n")
    kind, name = row["test"].split(":")
    cmd = [sys.executable, "dv/bv_run_tests.py"]
    if kind == "unit":
        cmd += ["--no-top", "--unit", name]
        build_log = work / "build" / "unit" / (name + ".build.log")
    else:
        cmd += ["--no-unit", "--only", name]
        build_log = work / "build" / "tb_ci.build.log"
    # the copy compiles through the cache of this tree, which holds the Verilator runtime objects
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True, env=env)
    (work / "result.log").write_text(proc.stdout + proc.stderr)
    if not build_log.exists() or "%Error" in build_log.read_text():
        return "build error"
    return "killed" if proc.returncode != 0 else "survived"


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    held = [row for row in rows if any(row["file"].startswith(d) for d in args.hold or [])
            or row["id"] in (args.hold_ids or [])]
    for row in held:
        print(f"{row['id']}  held back        {row['file']}:{row['line']}  "
              "see doc/known_issues.rst")
    rows = [row for row in rows if row not in held]
    waived = set(args.waive or [])
    survivors = 0
    # Rows on the top-level testbench go last, so the build of make test takes the build lock first
    order = sorted(rows, key=lambda row: row["test"].startswith("top:"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = dict(zip((row["id"] for row in order), pool.map(run_one, order)))
    outcomes = [done[row["id"]] for row in rows]
    for row, outcome in zip(rows, outcomes):
        if outcome == "survived" and row["id"] in waived:
            outcome = "survived, waived"
        elif outcome != "killed":
            survivors += 1
        print(f"{row['id']}  {outcome:18s} {row['file']}:{row['line']}  {row['test']}")
    waived_count = sum(1 for row, outcome in zip(rows, outcomes)
                       if outcome == "survived" and row["id"] in waived)
    killed = len(rows) - survivors - waived_count
    print(f"mutants: {killed} killed, {waived_count} waived as equivalent, {len(held)} held back")
    print(f"{killed + waived_count} passed, {survivors} failed")
    return 0 if survivors == 0 and rows else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--kind", choices=["control", "data"])
    p_draw.add_argument("files", nargs="+", help="rtl/file.sv=unit:test")
    p_run = sub.add_parser("run")
    p_run.add_argument("--ids", nargs="*")
    p_run.add_argument("--waive", nargs="*")
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--hold", nargs="*", help="RTL folders whose rows wait for their unit")
    p_run.add_argument("--hold-ids", nargs="*", help="rows that wait for a new test")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
