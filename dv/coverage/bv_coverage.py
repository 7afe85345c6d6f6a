#!/usr/bin/env python3
"""Merge the coverage data of make test and check it against the coverage targets."""
import argparse
import csv
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "bv_cov_exclusions.tsv"
COVER_FILE = "dv/coverage/bv_cov_points.sv"
TARGET = 90.0
# Pattern of an exclusion that takes every point inside an `ifndef SYNTHESIS block
SIMULATION_ONLY = "`ifndef SYNTHESIS"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)")


def read_points(path):
    points = []
    for text in path.read_text(errors="replace").splitlines()[1:]:
        match = POINT.match(text)
        if not match:
            sys.exit(f"coverage: unparsed line in {path}: {text[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    lines = ["# SystemC::Coverage-3"]
    for fields, count in points:
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        lines.append(f"C '{key}' {count}")
    path.write_text("\n".join(lines) + "\n")


def relative(name):
    path = (ROOT / name).resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else name


def simulation_only(lines):
    """Line numbers inside `ifndef SYNTHESIS blocks: assertions and the state that feeds them."""
    inside, depth, numbers = False, 0, set()
    for number, text in enumerate(lines, 1):
        word = text.strip()
        if inside:
            numbers.add(number)
            if word.startswith("`if"):
                depth += 1
            elif word.startswith("`endif") or (word.startswith("`else") and depth == 0):
                if depth == 0:
                    inside = False
                else:
                    depth -= 1 if word.startswith("`endif") else 0
        elif word.startswith("`ifndef SYNTHESIS"):
            inside, depth = True, 0
    return numbers


def read_exclusions():
    rows = []
    with open(EXCLUSIONS) as handle:
        for row in csv.DictReader((line for line in handle if not line.startswith("#")),
                                  delimiter="\t"):
            if not row.get("reason", "").strip():
                sys.exit(f"coverage: exclusion without a reason: {row}")
            rows.append(dict(row, pattern=re.compile(row["match"]), used=0))
    return rows


def listed_issues():
    """Coverage shortfalls named in the coverage table of doc/known_issues.rst."""
    text = (ROOT / "doc" / "known_issues.rst").read_text()
    table = re.search(r"Coverage shortfalls\n-+\n(.*?)(?:\n[^\n]+\n-{3,}\n|\Z)", text, re.S)
    if table is None:
        return set()
    return set(re.findall(r"^   \* - ``((?:coverage|cover):[\w.-]+)``", table.group(1),
                          re.MULTILINE))


def plan_rows():
    """Cover-point rows of the test plan and the cover properties that each one names."""
    text = (ROOT / "doc" / "verification.rst").read_text()
    table = re.search(r"Cover points\n-+\n(.*?)(?:\n[^\n]+\n-{3,}\n|\Z)", text, re.S)
    if table is None:
        sys.exit("coverage: no Cover points table in doc/verification.rst")
    rows = {}
    found = re.findall(r"^   \* - (.+)\n     - (.+)\n     - (.+)$", table.group(1), re.MULTILINE)
    if len(found) != len(re.findall(r"^   \* - ", table.group(1), re.MULTILINE)):
        sys.exit("coverage: a row of the Cover points table spans more than one line per cell")
    for name, _, names in found[1:]:
        rows[name.replace("``", "")] = re.findall(r"``(c_\w+?)\*?``", names)
    if not rows:
        sys.exit("coverage: the Cover points table of doc/verification.rst has no rows")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of per-test coverage files")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    data = sorted(Path(args.data).glob("*.dat"))
    if not data:
        sys.exit(f"coverage: no coverage data in {args.data}; make test writes it")
    print(f"coverage: {len(data)} data files from make test")

    # Merge with verilator_coverage, then keep rtl/ and fold the instances of each module
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                   check=True)
    exclusions = read_exclusions()
    sources = {}
    design = {}
    covers = {}
    excluded = 0
    for fields, count in read_points(merged):
        name = relative(fields["f"])
        kind = fields.get("t", "")
        # Cover properties of the cover module and of the RTL's assertion sections
        if kind == "user" and (name == COVER_FILE or name.startswith("rtl/")):
            covers[fields["o"]] = covers.get(fields["o"], 0) + count
            continue
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if name not in sources:
            lines = (ROOT / name).read_text().splitlines()
            sources[name] = (lines, simulation_only(lines))
        lines, guarded = sources[name]
        number = int(fields["l"])
        rule = next((row for row in exclusions if fnmatch.fnmatch(name, row["file"]) and (
            number in guarded if row["match"] == SIMULATION_ONLY
            else row["pattern"].search(lines[number - 1]))), None)
        if rule is not None:
            rule["used"] += 1
            excluded += 1
            continue
        fields = {key: value for key, value in fields.items() if key != "h"}
        fields["f"] = name
        fields["page"] = f"v_{kind}/{Path(name).stem}"
        key = tuple(fields.items())
        design[key] = design.get(key, 0) + count
    write_points(out / "rtl.dat", [(dict(key), count) for key, count in design.items()])

    # Figures from verilator_coverage's own summary, annotated sources for the misses
    report = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                             "--annotate-min", "1", str(out / "rtl.dat")],
                            capture_output=True, text=True, check=True).stdout
    (out / "summary.txt").write_text(report)
    figures = {m.group(1): (float(m.group(2)), int(m.group(3)), int(m.group(4)))
               for m in map(SUMMARY.match, report.splitlines()) if m}
    known = listed_issues()
    failed = []
    print(f"coverage: {excluded} points excluded by {len(exclusions)} rules in "
          f"{EXCLUSIONS.relative_to(ROOT)}")
    for row in exclusions:
        if row["used"] == 0:
            print(f"coverage: exclusion matches no point: {row['file']} {row['match']}")
            failed.append(f"exclusion {row['file']} {row['match']}")
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][2] == 0:
            print(f"coverage: no {kind} figure in the verilator_coverage summary")
            failed.append(kind)
            continue
        percent, hit, total = figures[kind]
        state = "met"
        if percent < TARGET:
            state = "under target, known issue" if f"coverage:{kind}" in known else "FAIL"
            if state == "FAIL":
                failed.append(kind)
        print(f"coverage: {kind} {percent:.1f}% ({hit} of {total}) against {TARGET:.0f}%: "
              f"{state}")

    # Per-file figures, lowest first
    per_file = {}
    for key, count in design.items():
        fields = dict(key)
        entry = per_file.setdefault(fields["f"], {"line": [0, 0], "branch": [0, 0]})
        entry[fields["t"]][0] += count > 0
        entry[fields["t"]][1] += 1
    with open(out / "files.txt", "w") as handle:
        for name, entry in sorted(per_file.items(), key=lambda kv: -sum(
                total - hit for hit, total in kv[1].values())):
            handle.write(f"{name}  line {entry['line'][0]}/{entry['line'][1]}  "
                         f"branch {entry['branch'][0]}/{entry['branch'][1]}\n")
    print(f"coverage: per-file figures, most points missed first, in {out / 'files.txt'}, "
          f"annotated sources in "
          f"{out / 'annotated'}")

    # Cover points: every property hit, every plan row with at least one property
    if not covers:
        print(f"coverage: no cover points from {COVER_FILE}")
        failed.append("cover points")
    rows = plan_rows()
    named = set()
    for row, prefixes in rows.items():
        props = [name for name in covers if any(name.startswith(p) for p in prefixes)]
        named.update(props)
        tag = "cover:" + re.sub(r"\W+", "_", row.lower()).strip("_")
        if not props:
            state = "known issue" if tag in known else "FAIL"
            print(f"coverage: plan row {row!r} has no cover property: {state}")
            if state == "FAIL":
                failed.append(tag)
    for name in sorted(set(covers) - named):
        print(f"coverage: cover property {name} belongs to no plan row")
        failed.append(name)
    hit = sum(1 for count in covers.values() if count > 0)
    print(f"coverage: cover points {hit} of {len(covers)} hit")
    for name, count in sorted(covers.items()):
        if count == 0:
            state = "known issue" if f"cover:{name}" in known else "FAIL"
            print(f"coverage: cover point {name} never hit: {state}")
            if state == "FAIL":
                failed.append(name)
    if failed:
        print("coverage: FAIL (" + ", ".join(failed) + ")")
        return 1
    print("coverage: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
