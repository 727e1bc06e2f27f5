#!/usr/bin/env python3
"""Line, branch and cover point report of the last make test."""

import argparse
import csv
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[1]
FILELIST = ROOT / "rtl" / "hum.f"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.csv"
NOT_REACHED = ROOT / "dv" / "coverage" / "not_reached.csv"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
WHOLE_FILE = "*"
FUNCTION = "function:"


class Report:
    def __init__(self, path):
        self.path = path
        self.lines = []
        self.failures = []

    def say(self, text=""):
        print(text)
        self.lines.append(text)

    def fail(self, text):
        self.failures.append(text)

    def close(self):
        if self.failures:
            self.say()
            self.say("FAILED")
            for text in self.failures:
                self.say(f"  {text}")
        self.path.write_text("\n".join(self.lines) + "\n")
        return 1 if self.failures else 0


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}" if total else "     -"


def read_csv(path, fields):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        missing = [field for field in fields if not (row.get(field) or "").strip()]
        if missing:
            raise SystemExit(f"coverage: {path.relative_to(ROOT)}: row {row} lacks {missing}")
    return rows


# CODE COVERAGE DATA
def rtl_path(name):
    """Path of a covered source relative to the repository, or None outside rtl/."""
    parts = Path(name).parts
    for index, part in enumerate(parts):
        if part == "rtl" and (ROOT.joinpath(*parts[index:])).exists():
            return Path(*parts[index:]).as_posix()
    return None


def lines_of(span):
    found = set()
    for piece in span.split(","):
        if "-" in piece:
            low, high = piece.split("-")
            found.update(range(int(low), int(high) + 1))
        elif piece:
            found.add(int(piece))
    return found


def read_points(merged):
    """Points of the merged data as dictionaries of their key fields and count."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in merged.read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def function_lines(source, name):
    """Line numbers from the header of function NAME to its endfunction."""
    found = set()
    inside = False
    for number, text in enumerate(source, 1):
        if re.match(rf"\s*function\b.*\b{re.escape(name)}\s*\(", text):
            inside = True
        if inside:
            found.add(number)
            if re.match(r"\s*endfunction\b", text):
                inside = False
    return found


def design_files():
    files = []
    for text in FILELIST.read_text().splitlines():
        text = text.split("//")[0].strip()
        if text.endswith(".sv"):
            files.append(Path(text).as_posix())
    return files


def is_package(path):
    return not re.search(r"^\s*module\b", (ROOT / path).read_text(), re.MULTILINE)


def code_coverage(report, build, floor):
    data = sorted((build / "data").glob("*.dat"))
    if not data:
        report.fail(f"no code coverage data in {build / 'data'}; run make test with COVERAGE=1")
        return
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    exclusions = read_csv(EXCLUSIONS, ["file", "text", "reason"])
    used = [0] * len(exclusions)
    sources = {}

    def excluded(path, line):
        if path not in sources:
            sources[path] = (ROOT / path).read_text().splitlines()
        text = sources[path][line - 1].strip() if line <= len(sources[path]) else ""
        for index, row in enumerate(exclusions):
            if row["file"] != path or row["text"] == WHOLE_FILE:
                continue
            if row["text"].startswith(FUNCTION):
                hit = line in function_lines(sources[path], row["text"][len(FUNCTION):])
            else:
                hit = row["text"].strip() == text
            if hit:
                used[index] += 1
                return True
        return False

    # Line hits are merged over instances and builds, and so are branch counts.
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    user_hits = {}
    for point in read_points(merged):
        path = rtl_path(point.get("f", ""))
        if path is None:
            continue
        kind = point.get("t", "")
        count = point["count"]
        if kind in ("line", "branch"):
            # A point's span lists the statement lines it runs, and an empty else has none.
            for line in lines_of(point.get("S", "")):
                line_hits[path][line] = line_hits[path].get(line, 0) + count
        if kind == "branch":
            key = (int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
            branch_hits[path][key] = branch_hits[path].get(key, 0) + count
        elif kind not in ("line", "toggle"):
            key = (path, int(point["l"]), point.get("o", ""))
            user_hits[key] = user_hits.get(key, 0) + count

    listed = design_files()
    whole = {row["file"]: row["reason"] for row in exclusions if row["text"] == WHOLE_FILE}
    for index, row in enumerate(exclusions):
        if row["text"] == WHOLE_FILE and not (ROOT / row["file"]).exists():
            report.fail(f"exclusion of missing file {row['file']}")
        elif row["text"] == WHOLE_FILE:
            used[index] += 1
    for path in sorted(p.relative_to(ROOT).as_posix() for p in (ROOT / "rtl").rglob("*.sv")):
        if path not in listed and path not in whole:
            report.fail(f"{path} is not in {FILELIST.name} and has no exclusion with a reason")

    report.say("Code coverage over rtl/ (line and branch points merged over instances, "
               "builds and tests)")
    report.say(f"  data files: {len(data)}")
    report.say()
    report.say(f"  {'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>5}")
    totals = [0, 0, 0, 0]
    for path in listed:
        if path in whole:
            continue
        lines = {line: hits for line, hits in line_hits[path].items()
                 if not excluded(path, line)}
        branches = {key: hits for key, hits in branch_hits[path].items()
                    if not excluded(path, key[0])}
        skipped = len(line_hits[path]) - len(lines) + len(branch_hits[path]) - len(branches)
        if not line_hits[path] and not branch_hits[path]:
            if is_package(path):
                report.say(f"  {path:44} {'package, no points':>13}")
            else:
                report.fail(f"{path}: no coverage data, so none of its tests ran with coverage")
                report.say(f"  {path:44} {'no data':>13}")
            continue
        counts = [sum(1 for hits in lines.values() if hits), len(lines),
                  sum(1 for hits in branches.values() if hits), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        report.say(f"  {path:44} {counts[0]:>6}/{counts[1]:<6} {percent(counts[0], counts[1])}"
                   f" {counts[2]:>6}/{counts[3]:<6} {percent(counts[2], counts[3])}"
                   f" {skipped:>5}")
    report.say(f"  {'total':44} {totals[0]:>6}/{totals[1]:<6} {percent(totals[0], totals[1])}"
               f" {totals[2]:>6}/{totals[3]:<6} {percent(totals[2], totals[3])}")
    for path, reason in sorted(whole.items()):
        report.say(f"  {path}: not counted. {reason}")
    report.say()

    if not totals[1]:
        report.fail("no line points in rtl/")
    elif 100.0 * totals[0] / totals[1] < floor:
        report.fail(f"line coverage {percent(totals[0], totals[1]).strip()}% is below {floor}%")
    if not totals[3]:
        report.fail("no branch points in rtl/")
    elif 100.0 * totals[2] / totals[3] < floor:
        report.fail(f"branch coverage {percent(totals[2], totals[3]).strip()}% is below {floor}%")
    for row, count in zip(exclusions, used):
        if not count:
            report.fail(f"exclusion matches no point: {row['file']}: {row['text']}")

    # A cover property not yet reached is listed in the not-reached table with the point
    # "cover property" and its file and name as the bin.
    waived = {row["bin"]: row["reason"] for row in read_csv(NOT_REACHED, ["point", "bin", "reason"])
              if row["point"] == "cover property"}
    report.say(f"Cover properties: {len(user_hits)}, "
               f"{sum(1 for hits in user_hits.values() if hits)} hit")
    for (path, line, name), hits in sorted(user_hits.items()):
        key = f"{path} {name}"
        if not hits and key in waived:
            report.say(f"  {path}:{line} {name} {hits}  not yet reached: {waived[key]}")
            continue
        report.say(f"  {path}:{line} {name} {hits}")
        if not hits:
            report.fail(f"cover property never hit: {path}:{line} {name}")
        elif key in waived:
            report.fail(f"cover property {path} {name} is hit but listed as not reached")
    named = {f"{path} {name}" for path, _, name in user_hits}
    for key in sorted(set(waived) - named):
        report.fail(f"not-reached row names no cover property: {key}")
    report.say()


# FUNCTIONAL COVERAGE
def planned_points():
    text = TEST_PLAN.read_text()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n)", text, re.S | re.M)
    if not section:
        return None
    return sorted(set(re.findall(r"``([a-z]+(?:\.[a-z_]+)+)``", section.group(1))))


def functional_coverage(report, build):
    files = sorted((build / "functional").glob("*.yml"))
    if not files:
        report.fail(f"no cover point data in {build / 'functional'}")
        return
    hits = {}
    for path in files:
        for name, item in (yaml.safe_load(path.read_text()) or {}).items():
            bins = item.get("bins:_hits") if isinstance(item, dict) else None
            if bins is None:
                continue
            merged = hits.setdefault(name, {})
            for key, count in bins.items():
                merged[str(key)] = merged.get(str(key), 0) + count

    waived = {(row["point"], row["bin"]): row["reason"]
              for row in read_csv(NOT_REACHED, ["point", "bin", "reason"])
              if row["point"] != "cover property"}
    planned = planned_points()
    if planned is None:
        report.fail(f"no Cover points section in {TEST_PLAN.name}")
        planned = []
    for name in planned:
        if name not in hits:
            report.fail(f"cover point {name} of the test plan was never sampled")

    report.say(f"Cover points (cocotb-coverage, {len(files)} simulations)")
    for name in sorted(hits):
        bins = hits[name]
        reached = sum(1 for count in bins.values() if count)
        report.say(f"  {name}: {reached}/{len(bins)} bins, {sum(bins.values())} hits")
        for key, count in bins.items():
            note = ""
            if not count and (name, key) in waived:
                note = f"  not yet reached: {waived[name, key]}"
            elif not count:
                report.fail(f"cover point {name} bin {key} never hit")
                note = "  never hit"
            elif (name, key) in waived:
                report.fail(f"cover point {name} bin {key} is hit but listed as not reached")
            report.say(f"    {key:28} {count:>9}{note}")
    for name, key in waived:
        if name not in hits or key not in hits[name]:
            report.fail(f"not-reached row names no bin: {name} {key}")
    report.say()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)
    report = Report(args.build / "report.txt")
    code_coverage(report, args.build, args.min)
    functional_coverage(report, args.build)
    return report.close()


if __name__ == "__main__":
    sys.exit(main())
