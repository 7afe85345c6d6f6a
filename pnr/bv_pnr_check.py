#!/usr/bin/env python3
"""Checks of make pnr: the flow's reports of each piece, and the per-piece part of its bench."""
import fnmatch
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "pnr" / "bv_gl_pieces.tsv"


class Missing(Exception):
    pass


# Reports of one laid-out piece

def metrics(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    return json.loads(path.read_text())


def value(data, key, source):
    if key not in data or not isinstance(data[key], (int, float)):
        raise Missing(f"{source} has no {key}")
    return data[key]


def corner_slack(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    slack = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (setup|hold) (-?[0-9.]+(?:e[-+]?[0-9]+)?)", line.strip())
        if not match:
            raise Missing(f"{path.name}: unparsed line '{line}'")
        slack[(match[1], match[2])] = float(match[3])
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Missing(f"{path.name} has no {check} slack at {corner}")
            # OpenSTA gives about 1e30 when no path is constrained
            if abs(slack[(corner, check)]) > 1e6:
                raise Missing(f"{path.name}: no timed {check} path at {corner}")
    return slack


def drc_count(path):
    """Violations in the detailed router's report, empty when it converged."""
    if not path.is_file():
        raise Missing(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise Missing(f"{path.name}: unparsed line '{line}'")
    return count


def check(work, piece):
    logs = work / "logs" / "asap7" / piece / "base"
    reports = work / "reports" / "asap7" / piece / "base"
    results = work / "results" / "asap7" / piece / "base"

    # The route step ends in an error on any unrouted net, so its report means every net is routed
    route_file = logs / "5_2_route.json"
    drc = value(metrics(route_file), "detailedroute__route__drc_errors", route_file.name)
    drc = max(drc, drc_count(reports / "5_route_drc.rpt"))

    # The final report writes the SPEF only when it extracts, and otherwise times on estimates
    final_file = logs / "6_report.json"
    final = metrics(final_file)
    if not (results / "6_final.spef").is_file():
        raise Missing(f"no extracted parasitics ({results / '6_final.spef'})")
    cells = value(final, "finish__design__instance__count__stdcell", final_file.name)
    area = value(final, "finish__design__instance__area__stdcell", final_file.name)
    slack = corner_slack(reports / "6_corner_slack.rpt")

    failed = [f"{drc} DRC"] if drc else []
    failed += [f"{check} at {corner}" for (corner, check), ps in slack.items() if ps < 0]
    row = [f"{cells:d}", f"{area:.0f}"]
    row += [f"{slack[(corner, check)]:.1f}" for check in CHECKS for corner in CORNERS]
    row += [str(drc), "FAILED " + ", ".join(failed) if failed else "passed"]
    return row, not failed


def reports(work, pieces):
    header = ["piece", "cells", "area(um2)", "setup WC", "setup BC", "hold WC", "hold BC", "DRC", ""]
    print("pnr: " + " ".join(f"{h:>10}" for h in header))
    passed = True
    for piece in pieces:
        try:
            row, ok = check(work, piece)
        except Missing as error:
            row, ok = ["FAILED", str(error)], False
        passed &= ok
        print("pnr: " + " ".join(f"{v:>10}" for v in [piece] + row))
    return passed


# Per-piece part of pnr/bv_gl_tb.v

def netlist_ports(path, piece):
    """Direction and width of every port of the piece in a gate-level netlist."""
    if not path.is_file():
        raise Missing(f"missing netlist {path}")
    module = re.search(rf"^module {piece}\b(.*?)^endmodule", path.read_text(), re.S | re.M)
    if not module:
        raise Missing(f"{path} has no module {piece}")
    ports = {}
    declaration = r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);"
    for direction, msb, lsb, names in re.findall(declaration, module[1], re.M):
        for name in names.split(","):
            ports[name.strip()] = (direction, abs(int(msb or 0) - int(lsb or 0)) + 1)
    return ports


def module_of(piece):
    """Module of a piece, and the slang arguments of its configuration."""
    if piece.endswith("_reduced"):
        return piece.removesuffix("_reduced"), ["-G", "Cfg=bv_pkg::BvReducedCfg"]
    return piece, []


def rtl_types(piece):
    """Port types of the piece's RTL and the named types they use, from slang's AST."""
    module, params = module_of(piece)
    with tempfile.NamedTemporaryFile(suffix=".json") as dump:
        subprocess.run(["slang", "-q", "-f", "rtl/bv_vpu.f", "--top", module, *params,
                        "--ast-json", dump.name, "--ast-json-detailed-types"], cwd=ROOT,
                       check=True)
        design = json.load(open(dump.name))["design"]["members"]
    names = {}
    for unit in design:
        for package in unit.get("members", []):
            if package.get("kind") == "Package":
                for member in package["members"]:
                    key = f"{package['name']}::{member['name']}"
                    # An enum's alias and the enum itself share a name
                    if member["kind"].endswith("Type") or key not in names:
                        names[key] = member
    top = next(m for m in design if m.get("kind") == "Instance" and m["name"] == module)
    members = top["body"]["members"]
    names.update({f"{module}.{m['name']}": m for m in members})
    return {m["name"]: m["type"] for m in members if m["kind"] == "Port"}, names


def resolve(kind, names):
    while True:
        if isinstance(kind, str):
            kind = names[kind.split(" ", 1)[1]]
        elif kind["kind"] in ("TypeParameter", "TypeAlias"):
            kind = kind.get("target", kind.get("type"))
        else:
            return kind


def type_width(kind, names):
    kind = resolve(kind, names)
    if kind["kind"] == "ScalarType":
        return 1
    if kind["kind"] == "EnumType":
        return type_width(kind["baseType"], names)
    if kind["kind"] == "PackedArrayType":
        msb, lsb = map(int, kind["range"].strip("[]").split(":"))
        return (abs(msb - lsb) + 1) * type_width(kind["elementType"], names)
    sizes = [type_width(m["type"], names) for m in kind["members"]]
    return sum(sizes) if kind["kind"] == "PackedStructType" else max(sizes)


def field_bits(kind, path, names):
    """(lsb, width) of a field in every element of a packed array of structs, or of the whole."""
    kind = resolve(kind, names)
    if not path:
        return [(0, type_width(kind, names))]
    if kind["kind"] == "PackedArrayType":
        msb, lsb = map(int, kind["range"].strip("[]").split(":"))
        step = type_width(kind["elementType"], names)
        inner = field_bits(kind["elementType"], path, names)
        return [(i * step + low, size) for i in range(abs(msb - lsb) + 1) for low, size in inner]
    member = next((m for m in kind.get("members", []) if m["name"] == path[0]), None)
    if member is None:
        raise Missing(f"no field {path[0]}")
    inner = field_bits(member["type"], path[1:], names)
    return [(member["bitOffset"] + low, size) for low, size in inner]


def piece_row(piece):
    for line in TABLE.read_text().splitlines()[1:]:
        columns = line.split("\t")
        if columns[0] == piece:
            if len(columns) != 4:
                raise Missing(f"{TABLE.name}: row of {piece} does not have four columns")
            return [[] if c.strip() == "-" else c.split() for c in columns[1:]]
    raise Missing(f"{piece} has no row in {TABLE.name}")


def select(items, direction, ports, types, names):
    """Port and bit ranges of each table item: a glob on port names and an optional field path."""
    for item in items:
        pattern, *path = item.split(".")
        found = [p for p, (d, _) in ports.items()
                 if d == direction and fnmatch.fnmatchcase(p, pattern)]
        if not found:
            raise Missing(f"{item} matches no {direction} of the netlist")
        for port in found:
            try:
                yield port, field_bits(types[port], path, names)
            except Missing as error:
                raise Missing(f"{item}: {error}") from None


def bench(piece, netlist, out):
    module = module_of(piece)[0]
    ports = netlist_ports(netlist, module)
    types, names = rtl_types(piece)
    for port in set(ports) | set(types):
        if port not in types or port not in ports or \
                type_width(types[port], names) != ports[port][1]:
            raise Missing(f"{netlist.name}: port {port} differs from the RTL of {module}")
    zero, one, control = piece_row(piece)

    # Inputs: X but for the listed bits, clock and reset from the bench
    bits = {p: ["x"] * w for p, (d, w) in ports.items() if d == "input"}
    for items, level in ((zero, "0"), (one, "1")):
        for port, ranges in select(items, "input", ports, types, names):
            for low, size in ranges:
                bits[port][low:low + size] = [level] * size
    lines = []
    for port, (direction, width) in ports.items():
        if port in ("clk_i", "rst_ni"):
            continue
        value = ""
        if direction == "input":
            runs = re.findall(r"((.)\2*)", "".join(reversed(bits[port])))
            value = " = {" + ", ".join(f"{{{len(r)}{{1'b{r[0]}}}}}" for r, _ in runs) + "}"
        lines.append(f"wire [{width - 1}:0] {port}{value};")
    lines.append(f"{module} dut (")
    bench_nets = {"clk_i": "clk", "rst_ni": "rst_n"}
    lines.append(",\n".join(f"  .{p}({bench_nets.get(p, p)})" for p in ports))
    lines.append(");")

    # One check per table item, naming it when any of its bits is unknown
    lines.append(f"localparam [8*32-1:0] Piece = \"{piece}\";")
    lines.append(f"localparam integer Controls = {len(control)};")
    lines.append("task check_control;\n  begin")
    for item in control:
        selected = [f"{port}[{low + size - 1}:{low}]" for port, ranges in
                    select([item], "output", ports, types, names) for low, size in ranges]
        lines.append(f"    if (^{{{', '.join(selected)}}} === 1'bx) report_unknown(\"{item}\");")
    lines.append("  end\nendtask")
    outputs = [p for p, (d, _) in ports.items() if d == "output"]
    width = sum(ports[p][1] for p in outputs)
    lines.append(f"wire [{width - 1}:0] all_outputs = {{{', '.join(outputs)}}};")
    out.write_text("\n".join(lines) + "\n")


def main():
    try:
        if sys.argv[1:2] == ["bench"] and len(sys.argv) == 5:
            bench(sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4]))
            sys.exit(0)
        if sys.argv[1:2] == ["reports"] and len(sys.argv) > 3:
            sys.exit(0 if reports(Path(sys.argv[2]), sys.argv[3:]) else 1)
    except Missing as error:
        print(f"pnr: FAILED {error}")
        sys.exit(1)
    sys.exit("usage: bv_pnr_check.py reports <work> <piece>... | bench <piece> <netlist> <out.vh>")


if __name__ == "__main__":
    main()
