#!/usr/bin/env python3
"""Fail unless every unit of make pnr routed cleanly and met timing at both corners."""

import json
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")


def metrics(path):
    if not path.is_file():
        raise FileNotFoundError(f"{path} is missing")
    return json.loads(path.read_text())


def corner_slack(path):
    if not path.is_file():
        raise FileNotFoundError(f"{path} is missing")
    slack = {}
    for line in path.read_text().splitlines():
        corner, kind, value = line.split()
        slack[(corner, kind)] = float(value)
    return slack


def check_unit(work, unit):
    name = f"hum_{unit}"
    logs = work / "logs" / PLATFORM / name / VARIANT
    reports = work / "reports" / PLATFORM / name / VARIANT
    route = metrics(logs / "5_2_route.json")
    final = metrics(logs / "6_report.json")
    slack = corner_slack(reports / "6_corner_slack.rpt")

    row = {
        "unit": unit,
        "cells": final.get("finish__design__instance__count__stdcell"),
        "macros": final.get("finish__design__instance__count__macros"),
        "drc": route.get("detailedroute__route__drc_errors"),
    }
    faults = []
    if row["drc"] is None:
        faults.append("no router DRC count")
    elif row["drc"] != 0:
        faults.append(f"{row['drc']} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = slack.get((corner, kind))
            row[f"{kind}_{corner}"] = value
            if value is None:
                faults.append(f"no {kind} slack at {corner}")
            elif value < 0:
                faults.append(f"{kind} slack {value} ps at {corner}")
    early = slack.get(("all", "io_early"))
    for corner in CORNERS:
        tree = slack.get((corner, "tree_min"))
        if early is None or tree is None:
            faults.append(f"no clock insertion figures for {corner}")
        elif early > tree:
            faults.append(f"early I/O latency {early} ps above the {tree} ps tree at {corner}")
    return row, faults


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check.py WORK_HOME UNIT...")
    work = Path(sys.argv[1])
    failed = False
    print(f"{'unit':14} {'cells':>7} {'macros':>6} {'drc':>5} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8}  result")
    for unit in sys.argv[2:]:
        try:
            row, faults = check_unit(work, unit)
        except (FileNotFoundError, ValueError) as error:
            print(f"{unit:14} FAIL: {error}")
            failed = True
            continue
        cells = "-" if row["cells"] is None else row["cells"]
        macros = "-" if row["macros"] is None else row["macros"]
        print(f"{unit:14} {cells:>7} {macros:>6} {row['drc']!s:>5} "
              f"{row['setup_WC']!s:>9} {row['hold_WC']!s:>8} "
              f"{row['setup_BC']!s:>9} {row['hold_BC']!s:>8}  "
              + ("pass" if not faults else "FAIL: " + ", ".join(faults)))
        failed |= bool(faults)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
