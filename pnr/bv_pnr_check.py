#!/usr/bin/env python3
"""Cells, area, DRC and slack of each laid-out piece, read from the OpenROAD flow's reports."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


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
    return slack


def check(work, piece):
    logs = work / "logs" / "asap7" / piece / "base"
    reports = work / "reports" / "asap7" / piece / "base"

    # Detailed routing: the flow stops on an unrouted net, so a route report means all are routed
    route_file = logs / "5_2_route.json"
    drc = value(metrics(route_file), "detailedroute__route__drc_errors", route_file.name)
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        raise Missing(f"missing report {drc_file}")
    drc = max(drc, drc_file.read_text().count("violation type"))

    final_file = logs / "6_report.json"
    final = metrics(final_file)
    cells = value(final, "finish__design__instance__count__stdcell", final_file.name)
    area = value(final, "finish__design__instance__area", final_file.name)
    slack = corner_slack(reports / "6_corner_slack.rpt")

    failed = [f"{drc} DRC"] if drc else []
    failed += [f"{check} at {corner}" for (corner, check), ps in slack.items() if ps < 0]
    row = [f"{cells:d}", f"{area:.0f}"]
    row += [f"{slack[(corner, check)]:.1f}" for check in CHECKS for corner in CORNERS]
    row += [str(drc), "FAILED " + ", ".join(failed) if failed else "passed"]
    return row, not failed


def main():
    work, pieces = Path(sys.argv[1]), sys.argv[2:]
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
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
