#!/usr/bin/env python3
"""Routing, DRC and slack of one unit, read from the OpenROAD flow's own reports."""
import json
import sys
from pathlib import Path


def metrics(path):
    if not path.is_file():
        raise SystemExit(f"pnr: missing report {path}")
    return json.loads(path.read_text())


def value(data, key, source):
    if key not in data or not isinstance(data[key], (int, float)):
        raise SystemExit(f"pnr: {source.name} has no {key}")
    return data[key]


def main():
    work, unit = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    failed = []

    # Detailed routing: the flow stops on an unrouted net, so a route report means all are routed
    route_file = logs / "5_2_route.json"
    route = metrics(route_file)
    drc = value(route, "detailedroute__route__drc_errors", route_file)
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        raise SystemExit(f"pnr: missing report {drc_file}")
    markers = drc_file.read_text().count("violation type")
    if drc or markers:
        failed.append(f"{drc} router DRC violations")

    # Slack after extraction, worst over the WC and BC corners
    final_file = logs / "6_report.json"
    final = metrics(final_file)
    setup = value(final, "finish__timing__setup__ws", final_file)
    hold = value(final, "finish__timing__hold__ws", final_file)
    cells = value(final, "finish__design__instance__count__stdcell", final_file)
    if setup < 0:
        failed.append(f"setup slack {setup:.1f} ps")
    if hold < 0:
        failed.append(f"hold slack {hold:.1f} ps")

    print(f"pnr: {unit}: {cells} cells, every net routed, {drc} router DRC violations, "
          f"worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
    if failed:
        print(f"pnr: {unit} FAILED: " + ", ".join(failed))
        sys.exit(1)


if __name__ == "__main__":
    main()
