"""Collect the unit timing results into one table and fail on any gap or violation.

Usage: timing_table.py RESULT_DIR small/hum_csr large/hum_csr ...
"""

import argparse
import json
import re
import sys
from pathlib import Path


def read_status(unit_dir, step):
    path = unit_dir / f"{step}.status"
    if not path.is_file():
        return None
    rc, seconds = path.read_text().split()
    return int(rc), int(seconds)


def read_summary(unit_dir):
    values = {}
    for line in (unit_dir / "sta.txt").read_text().splitlines():
        key, value = line.split()
        values[key] = value
    return values


def signal(pin):
    # Registers are named after the signal they hold, with a _reg suffix.
    # A RAM macro is shown as the wrapper that holds it.
    name = pin.rsplit("/", 1)[0]
    name = re.sub(r"\.g_macro\.u_tiles\.g_row\[\d+\]\.g_col\[\d+\]\.g_\w+\.u_macro$",
                  ".macro", name)
    return re.sub(r"_reg(\[\d+\])?$", r"\1", name)


def worst_path(unit_dir):
    checks = json.loads((unit_dir / "paths_buffered.json").read_text())["checks"]
    worst = checks[0]
    # Cells between the launching and the capturing register
    levels = len({point["instance"] for point in worst["source_path"]}) - 2
    return signal(worst["startpoint"]), signal(worst["endpoint"]), levels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("result_dir", type=Path)
    parser.add_argument("runs", nargs="+", help="build/unit")
    args = parser.parse_args()

    rows = []
    problems = []
    for run in args.runs:
        build, unit = run.split("/")
        unit_dir = args.result_dir / build / unit
        synth = read_status(unit_dir, "synth")
        sta = read_status(unit_dir, "sta")
        if synth is None:
            problems.append(f"{build} {unit}: synthesis did not run")
            continue
        if synth[0] != 0:
            reason = "timed out" if synth[0] == 124 else f"failed with exit {synth[0]}"
            problems.append(f"{build} {unit}: synthesis {reason} after {synth[1]} s")
            continue
        if sta is None or sta[0] != 0:
            reason = "did not run" if sta is None else f"exited with {sta[0]}"
            problems.append(f"{build} {unit}: timing {reason}")
            continue
        try:
            summary = read_summary(unit_dir)
            start, end, levels = worst_path(unit_dir)
        except (OSError, KeyError, IndexError, ValueError) as error:
            problems.append(f"{build} {unit}: timing results unreadable ({error})")
            continue
        wns = float(summary["wns_buffered_ps"])
        rows.append(
            [
                build,
                unit,
                summary["cells"],
                summary["macros"],
                summary["cells_buffered"],
                f"{float(summary['wns_raw_ps']):.0f}",
                f"{wns:.0f}",
                f"{float(summary['tns_buffered_ps']):.0f}",
                summary["failing_buffered"],
                str(levels),
                start,
                end,
                str(synth[1]),
                str(sta[1]),
            ]
        )
        if wns < 0:
            problems.append(
                f"{build} {unit}: negative slack {wns:.0f} ps on "
                f"{summary['failing_buffered']} endpoints, worst {start} to {end}"
            )

    # Slack is given before (raw) and after fanout buffering, and only the
    # buffered figure decides the result.
    header = ["build", "unit", "cells", "macros", "cells_buf", "wns_raw_ps", "wns_ps",
              "tns_ps", "failing", "levels", "start", "end", "synth_s", "sta_s"]
    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    table = "\n".join(lines) + "\n"
    (args.result_dir / "timing.txt").write_text(table)
    print(table)

    if problems:
        print("synth: FAILED", file=sys.stderr)
        for problem in problems:
            print(f"  {problem}", file=sys.stderr)
        return 1
    print("synth: every unit meets 2777 ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
