#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text(errors="replace")
    if not text.strip():
        raise ReportError(f"{path} is empty")
    return text


def signoff_figures(text, path):
    figures = {"corners": {}}
    for line in text.splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"corner (\S+) setup_ps (-?[0-9.]+) hold_ps (-?[0-9.]+)", line)
        if match:
            figures["corners"][match[1]] = (float(match[2]), float(match[3]))
            continue
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if match:
            figures["nets"], figures["unrouted"] = int(match[1]), int(match[2])
            continue
        match = re.fullmatch(r"cells (\d+) area_um2 ([0-9.]+)", line)
        if match:
            figures["cells"], figures["area"] = int(match[1]), float(match[2])
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            raise ReportError(f"{path}: no slack for corner {corner}")
    for key in ("nets", "cells"):
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


def route_violations(metrics_path, log_path):
    try:
        metrics = json.loads(read(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics_path}: {error}")
    if not isinstance(metrics.get("detailedroute__route__drc_errors"), int):
        raise ReportError(f"{metrics_path}: no detailedroute__route__drc_errors")
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", read(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the detailed router")

    # the metric and the router's last iteration must agree
    if int(counts[-1]) != metrics["detailedroute__route__drc_errors"]:
        raise ReportError(f"{log_path}: last iteration left {counts[-1]} violations, "
                          f"{metrics_path} gives {metrics['detailedroute__route__drc_errors']}")
    return int(counts[-1])


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py RUN_FOLDER UNIT")
        return 2
    run, unit = Path(sys.argv[1]), sys.argv[2]
    reports = run / "reports" / "asap7" / unit / "base"
    logs = run / "logs" / "asap7" / unit / "base"
    results = run / "results" / "asap7" / unit / "base"

    try:
        for name in ("6_final.v", "6_final.odb"):
            if not (results / name).is_file():
                raise ReportError(f"{results / name} is missing")
        read(logs / "6_report.log")
        signoff_path = reports / "6_signoff.rpt"
        figures = signoff_figures(read(signoff_path), signoff_path)
        violations = route_violations(logs / "5_2_route.json", logs / "5_2_route.log")
        wall = re.fullmatch(r"wall_s (\d+) exit (\d+)\s*", read(run / "wall.txt"))
        if not wall:
            raise ReportError(f"{run / 'wall.txt'}: cannot parse")
    except ReportError as error:
        print(f"pnr_report: {unit}: {error}")
        return 2

    failures = []
    routed = figures["unrouted"] == 0
    print(f"{unit}: every net routed: {'yes' if routed else 'no'} "
          f"({figures['unrouted']} of {figures['nets']} unrouted)")
    if not routed:
        failures.append("unrouted nets")
    print(f"{unit}: router DRC violations: {violations}")
    if violations:
        failures.append("DRC violations")
    for corner in CORNERS:
        setup, hold = figures["corners"][corner]
        print(f"{unit}: {corner} worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
        if setup < 0:
            failures.append(f"setup at {corner}")
        if hold < 0:
            failures.append(f"hold at {corner}")
    print(f"{unit}: {figures['cells']} cells, {figures['area']:.1f} um2")
    print(f"{unit}: flow wall time {int(wall[1]) / 60:.1f} min")

    if failures:
        print(f"{unit}: FAIL ({', '.join(failures)})")
        return 1
    print(f"{unit}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
