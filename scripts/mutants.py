#!/usr/bin/env python3
"""Draw and run one-line RTL mutants listed in dv/mutants/mutants.csv."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from functools import lru_cache
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = Path(os.environ.get("HUM_MUTANTS_TABLE", ROOT / "dv" / "mutants" / "mutants.csv"))
WAIVERS = ROOT / "dv" / "mutants" / "waivers.csv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.csv"
CONTROLS = ROOT / "dv" / "mutants" / "controls.csv"
REMOVED = ROOT / "dv" / "mutants" / "removed.csv"
WORK = ROOT / "build" / "mutants"
FIELDS = ["id", "file", "line", "old", "new", "kind", "test"]
COPY_DIRS = ["rtl", "dv", "syn", "formal"]
TIMEOUT_S = int(os.environ.get("HUM_MUTANT_TIMEOUT", "900"))
PROOF_TIMEOUT_S = int(os.environ.get("HUM_PROOF_TIMEOUT", "1800"))
CORES = len(os.sched_getaffinity(0))  # taskset included
# The prove command runs two proofs side by side, which share HUM_PROOF_JOBS jobs
# for their partitions (every core by default).
PROOF_TOTAL = int(os.environ.get("HUM_PROOF_JOBS", CORES))
PROOF_POOL = min(2, PROOF_TOTAL)
PROOF_JOBS = str(max(1, PROOF_TOTAL // PROOF_POOL))
CCACHE_DIR = os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache"))

# OPERATORS
# Tried in this order on a drawn line; the first that changes it is the fault.
# Each entry is (name, pattern, replacement) applied to the first match only.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&|~^])&(?![&=])", "|"),
    ("bitor-to-bitand", r"(?<![&|~^])\|(?![|=-])", "&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:=])", "-"),
    ("minus-to-plus", r"(?<![-\[])-(?![-:>=])", "+"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("invert-condition", r"\bif \(", "if (!("),
    ("drop-not", r"(?<![!=])!(?!=)", ""),
    ("constant-plus-one", r"(?<![\w'.])([1-9][0-9]*)(?![\w'.])", None),
]

# Lines worth mutating: logic that assigns, tests or computes something.
LOGIC = re.compile(r"(<=|=|\bif\b|\?|&&|\|\||==|!=)")
SKIP = re.compile(
    r"^\s*(//|`|import\b|module\b|endmodule|package\b|parameter\b|localparam\b|"
    r"typedef\b|input\b|output\b|logic\b|genvar\b|function\b|return\b|"
    r"assert|a_\w+\s*:|assume|cover|else\s+\$|\$)")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def assertion_lines(lines):
    """Line numbers inside `ifndef SYNTHESIS blocks, which hold checks only."""
    inside = set()
    depth = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            depth += 1
        elif depth and stripped.startswith("`ifdef"):
            depth += 1
        elif depth and stripped.startswith("`endif"):
            depth -= 1
        elif depth:
            inside.add(number)
    return inside


def matching_paren(text, open_at):
    depth = 0
    for position in range(open_at, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return None


def mutate(text):
    """First operator from the fixed list that changes the line."""
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if not match:
            continue
        if name == "constant-plus-one":
            new_code = code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
        elif name == "invert-condition":
            close = matching_paren(code, match.end() - 1)
            if close is None:
                continue
            new_code = (code[:match.start()] + "if (!(" + code[match.end():close] + "))"
                        + code[close + 1:])
        else:
            new_code = code[:match.start()] + replacement + code[match.end():]
        if new_code != code:
            return name, new_code + sep + comment
    return None, None


# Control lines decide when something happens: conditions, handshakes, enables and
# state. Every other logic line is taken as data.
CONTROL = re.compile(r"(\bif\b|\bcase\b|\?|valid|ready|\bwe\b|\ben\b|_en\b|\bre\b|"
                     r"state|take|grant|req\b|done|full|empty|stall|last|\bsop\b|\beop\b)")


def kind_of(text):
    return "control" if CONTROL.search(text.split("//")[0]) else "data"


def candidates(path, kind=None):
    lines = path.read_text().splitlines()
    checks = assertion_lines(lines)
    found = []
    for number, text in enumerate(lines, 1):
        if number in checks or SKIP.match(text) or not LOGIC.search(text.split("//")[0]):
            continue
        if kind is not None and kind_of(text) != kind:
            continue
        if mutate(text)[0] is not None:
            found.append(number)
    return lines, found


def shuffled(numbers, seed):
    """Shuffle with shuf and a repeatable random source, so a draw can be replayed."""
    data = "\n".join(str(n) for n in numbers) + "\n"
    command = f"shuf --random-source=<(yes {int(seed)})"
    result = subprocess.run(["bash", "-c", command], input=data, capture_output=True,
                            text=True, check=True)
    return [int(n) for n in result.stdout.split()]


def cmd_draw(args):
    path = (ROOT / args.file).resolve()
    relative = path.relative_to(ROOT).as_posix()
    lines, found = candidates(path, args.kind)
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows + removed()}
    order = [n for n in shuffled(found, args.seed) if (relative, str(n)) not in taken]
    if len(order) < args.count:
        sys.exit(f"mutants: only {len(order)} candidate lines left in {relative}")
    next_id = 1 + max((int(row["id"][1:]) for row in rows + removed()), default=0)
    for number in order[:args.count]:
        old = lines[number - 1]
        _, new = mutate(old)
        rows.append({"id": f"M{next_id:03d}", "file": relative, "line": str(number),
                     "old": old.strip(), "new": new.strip(), "kind": args.kind,
                     "test": args.test})
        print(f"M{next_id:03d} {relative}:{number}: {old.strip()}  ->  {new.strip()}")
        next_id += 1
    write_table(rows)


def waived():
    if not WAIVERS.exists():
        return {}
    with WAIVERS.open(newline="") as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle)
                if row.get("reason", "").strip()}


def run_pytest(tree, node, python, log, env=None):
    """Run one pytest node in TREE; returns the exit code, or None on a timeout."""
    command = [python, "-m", "pytest", "-p", "no:cacheprovider", "-x", "-q", node]
    try:
        with log.open("w") as handle:
            result = subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=TIMEOUT_S, env=env)
    except subprocess.TimeoutExpired:
        return None
    return result.returncode


def classify(code, log):
    if code is None:
        return "timeout"
    text = log.read_text(errors="replace")
    # Verilator stops with this line only while compiling, never at run time.
    if "Exiting due to" in text or "make: ***" in text:
        return "build-error"
    if code == 0:
        return "survived"
    if code == 1:
        return "killed"
    return "no-result"


@lru_cache(maxsize=None)
def source_files():
    """The files of COPY_DIRS that git tracks. Copying this fixed list, not the folders,
    keeps a copy from racing with files that a baseline run writes beside the sources."""
    result = subprocess.run(["git", "ls-files", "-z", "--"] + COPY_DIRS, cwd=ROOT,
                            capture_output=True, check=True, stdin=subprocess.DEVNULL)
    names = [name for name in result.stdout.decode().split("\0") if name]
    if not names:
        raise RuntimeError("git lists no source files under " + ", ".join(COPY_DIRS))
    return tuple(names)


def mutant_tree(row, tree):
    """Copy the tree to TREE and apply ROW; False when its line is gone."""
    if tree.exists():
        shutil.rmtree(tree)
    for name in source_files():
        (tree / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, tree / name)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def removed():
    """Rows that left the table, kept so that a later draw never takes their lines again."""
    if not REMOVED.exists():
        return []
    with REMOVED.open(newline="") as handle:
        return list(csv.DictReader(handle))


def elaborates(tree, top):
    """Slang elaboration of module TOP, the front end of lint and synthesis."""
    sources = sorted(str(path) for path in (tree / "rtl").rglob("*.sv"))
    command = ["slang", "-q", "--top", top] + sources
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL)
    return result.returncode == 0


@lru_cache(maxsize=None)
def elaborates_unchanged(top):
    return elaborates(ROOT, top)


def run_one(row, python, build_jobs=1):
    """Outcome of ROW. The copy's builds are removed once it is classified and only its
    log stays, so that the run's disk use is bounded by the jobs, not by the rows."""
    tree = WORK / row["id"]
    try:
        return run_in_tree(row, python, tree, build_jobs)
    except OSError as error:
        (WORK / f"{row['id']}.error").write_text(f"{error}\n")
        return "copy-error"
    finally:
        build = tree / "build"
        if build.exists():
            shutil.rmtree(build, ignore_errors=True)


def run_in_tree(row, python, tree, build_jobs):
    if not mutant_tree(row, tree):
        return "line-gone"
    # Verilator accepts some faults that slang rejects, such as a constant index
    # past an unpacked array, and then reads a wrapped index. Such a mutant does
    # not build in the synthesis flow, so it is no kill either.
    if shutil.which("slang") is None:
        return "no-result"
    top = Path(row["file"]).stem
    if elaborates_unchanged(top) and not elaborates(tree, top):
        return "build-error"
    log = tree / "pytest.log"
    # Mutants build without coverage, which only adds counters and build time. The
    # copies share one compiler cache, so a mutant recompiles only the C++ files that
    # its change touched, and the simulation stops at the first failing test, which
    # already kills the mutant.
    env = dict(os.environ, HUM_COVERAGE="0", HUM_SIM_JOBS=str(build_jobs),
               CCACHE_DIR=CCACHE_DIR, COCOTB_MAX_FAILURES="1")
    return classify(run_pytest(tree, row["test"], python, log, env), log)


def run_baseline(node, python):
    """Outcome of NODE on the unchanged tree. It inherits HUM_COVERAGE, so that after make
    test with the same setting it reuses that run's builds and only simulates."""
    log = WORK / ("baseline_" + re.sub(r"\W+", "_", node) + ".log")
    return classify(run_pytest(ROOT, node, python, log), log), log


# EQUIVALENCE PROOFS
# A row listed in equivalent.csv names an eqy configuration whose [gold] section
# reads the sources through @GOLD@ and whose [gate] section reads them through
# @GATE@. @GOLD_RTL@ and @GATE_RTL@ stand for every file of rtl/hum.f in that tree.
# Gold is the unchanged tree and gate is a copy with the row applied.
# The same configuration must also reject its control, a fault from controls.csv
# known to change the design, or the proof itself is not trusted.
def proofs():
    if not EQUIVALENT.exists():
        return {}
    with EQUIVALENT.open(newline="") as handle:
        return {row["id"]: row for row in csv.DictReader(handle)}


def controls():
    if not CONTROLS.exists():
        return {}
    with CONTROLS.open(newline="") as handle:
        return {row["id"]: row for row in csv.DictReader(handle)}


def run_eqy(row, config):
    """Run CONFIG with ROW applied to the gate; returns PASS, FAIL or an error name."""
    base = WORK / "eqy" / row["id"]
    if not mutant_tree(row, base / "gate"):
        return "line-gone"
    rtl = [line.split("//")[0].strip() for line in (ROOT / "rtl" / "hum.f").read_text().splitlines()]
    rtl = [name for name in rtl if name]
    text = config.read_text()
    for mark, tree in (("@GOLD", ROOT), ("@GATE", base / "gate")):
        text = text.replace(f"{mark}_RTL@", " ".join(str(tree / name) for name in rtl))
        text = text.replace(f"{mark}@", str(tree))
    (base / "proof.eqy").write_text(text)
    log = base / "eqy.log"
    env = dict(os.environ, TMPDIR="/tmp")
    command = ["eqy", "-f", "-j", PROOF_JOBS, "-d", str(base / "work"), str(base / "proof.eqy")]
    try:
        with log.open("w") as handle:
            result = subprocess.run(command, cwd=base, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=env, timeout=PROOF_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout"
    text = log.read_text(errors="replace")
    if result.returncode == 0 and "DONE (PASS" in text:
        return "PASS"
    if "DONE (FAIL" in text:
        return "FAIL"
    return "error"


def proof_key(row, proof, control):
    """Digest of everything a proof reads: the tracked sources, its configuration, the row
    and its control. A result is reused only for the same digest."""
    digest = hashlib.sha256()
    for name in source_files():
        digest.update(name.encode() + b"\0" + (ROOT / name).read_bytes())
    digest.update((ROOT / proof["proof"]).read_bytes())
    digest.update(repr(sorted(row.items())).encode() + repr(sorted(control.items())).encode())
    return digest.hexdigest()


def prove_one(row, proof):
    """'equivalent' only when eqy passes the row and fails its control. An 'equivalent' of a
    proof run earlier on the same sources (by the prove command) is reused."""
    if shutil.which("eqy") is None:
        return "proof-error"
    config = ROOT / proof["proof"]
    control = controls().get(proof.get("control", ""))
    if not config.exists() or control is None:
        return "proof-error"
    key = proof_key(row, proof, control)
    record = WORK / "proofs" / f"{row['id']}.txt"
    if record.exists() and record.read_text().split() == [key, "equivalent"]:
        return "equivalent"
    outcome = check_proof(row, config, control)
    record.parent.mkdir(parents=True, exist_ok=True)
    record.write_text(f"{key} {outcome}\n")
    return outcome


def check_proof(row, config, control):
    outcome = run_eqy(row, config)
    if outcome != "PASS":
        return "proof-failed" if outcome == "FAIL" else f"proof-{outcome}"
    checked = run_eqy(control, config)
    if checked == "line-gone":
        return "proof-control-line-gone"
    if checked != "FAIL":
        return "proof-control-passed"
    return "equivalent"


def cmd_run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: the table has no rows to run")
    python = str(ROOT / ".venv" / "bin" / "python")
    reasons = waived()
    listed = proofs()
    WORK.mkdir(parents=True, exist_ok=True)

    # BASELINE, MUTANTS AND PROOFS
    # Every named test must pass on the unchanged tree, or a kill means nothing. The
    # baseline runs share the pool with the mutants and go ahead of them, so no copy waits
    # for the slowest baseline, and a failing baseline still stops the run. A survivor with
    # a proof listed is resolved only by that proof passing, which starts as soon as the
    # row has survived.
    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(run_baseline, node, python): ("baseline", node)
                   for node in sorted({row["test"] for row in rows})}
        build_jobs = max(1, CORES // args.jobs)
        pending.update({pool.submit(run_one, row, python, build_jobs): ("mutant", row)
                        for row in rows})
        while pending:
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                step, item = pending.pop(future)
                if step == "baseline":
                    outcome, log = future.result()
                    if outcome != "survived":
                        pool.shutdown(wait=False, cancel_futures=True)
                        sys.exit(f"mutants: {item} does not pass on the unchanged tree "
                                 f"({outcome}), see {log}")
                    continue
                row = item
                results[row["id"]] = future.result()
                print(f"{row['id']} {row['file']}:{row['line']} {results[row['id']]}", flush=True)
                if step == "mutant" and results[row["id"]] == "survived" and row["id"] in listed:
                    pending[pool.submit(prove_one, row, listed[row["id"]])] = ("proof", row)

    counts = {}
    for outcome in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    survivors = sorted(i for i, o in results.items() if o == "survived" and i not in reasons)
    waived_survivors = sorted(i for i, o in results.items() if o == "survived" and i in reasons)
    broken = sorted(i for i, o in results.items()
                    if o not in ("killed", "survived", "equivalent"))
    summary = ", ".join(f"{n} {o}" for o, n in sorted(counts.items()))
    print(f"mutants: {len(rows)} run, {summary}, {len(waived_survivors)} of them waived")
    for ident in waived_survivors:
        print(f"mutants: {ident} survived, waived: {reasons[ident]}")
    for ident in survivors:
        print(f"mutants: {ident} survived and is not waived")
    for ident in broken:
        print(f"mutants: {ident} gave {results[ident]}, which is no kill")
    if len(waived_survivors) > 2:
        print("mutants: more than two waivers")
    if survivors or broken or len(waived_survivors) > 2:
        sys.exit(1)


def cmd_prove(args):
    listed = proofs()
    rows = [row for row in read_table() if row["id"] in listed]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no listed proof to run")
    WORK.mkdir(parents=True, exist_ok=True)
    failed = []
    with ThreadPoolExecutor(max_workers=PROOF_POOL) as pool:
        futures = {pool.submit(prove_one, row, listed[row["id"]]): row for row in rows}
        for future in futures:
            row = futures[future]
            outcome = future.result()
            print(f"{row['id']} {row['file']}:{row['line']} {outcome}", flush=True)
            if outcome != "equivalent":
                failed.append(row["id"])
    print(f"mutants: {len(rows)} proofs, {len(rows) - len(failed)} equivalent")
    if failed:
        sys.exit(1)


def matches(path, old):
    lines = path.read_text().splitlines()
    return [n for n, line in enumerate(lines, 1) if line.strip() == old]


def cmd_relocate(args):
    """Follow rows whose line moved: the same text once in its file, or once in the RTL
    when the file was split. A row whose text is gone or ambiguous is only reported."""
    lost = []
    for table, fields in ((TABLE, FIELDS), (CONTROLS, None)):
        with table.open(newline="") as handle:
            reader = csv.DictReader(handle)
            fields = fields or reader.fieldnames
            rows = list(reader)
        for row in rows:
            path = ROOT / row["file"]
            if path.exists() and row["line"].isdigit():
                lines = path.read_text().splitlines()
                number = int(row["line"])
                if number <= len(lines) and lines[number - 1].strip() == row["old"]:
                    continue
            found = [(row["file"], n) for n in matches(path, row["old"])] if path.exists() else []
            if not found:
                found = [(f.relative_to(ROOT).as_posix(), n)
                         for f in sorted((ROOT / "rtl").rglob("*.sv"))
                         for n in matches(f, row["old"])]
            if len(found) == 1:
                print(f"{row['id']} {row['file']}:{row['line']} -> {found[0][0]}:{found[0][1]}")
                row["file"], row["line"] = found[0][0], str(found[0][1])
            else:
                lost.append(row["id"])
                print(f"{row['id']} {row['file']}:{row['line']} {len(found)} matches, not moved")
        with table.open("w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
            writer.writeheader()
            writer.writerows(rows)
    if lost:
        sys.exit(f"mutants: {len(lost)} rows need a decision: {' '.join(lost)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw", help="append rows drawn from one RTL file")
    draw.add_argument("--file", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--seed", type=int, required=True)
    draw.add_argument("--test", required=True, help="pytest node that must kill the mutants")
    draw.add_argument("--kind", choices=["control", "data"], required=True)
    draw.set_defaults(func=cmd_draw)
    run = sub.add_parser("run", help="apply each row to a copy and run its test")
    run.add_argument("ids", nargs="*", help="row ids, all rows when none")
    run.add_argument("--jobs", type=int, default=int(os.environ.get("HUM_MUTANT_JOBS", CORES)))
    run.set_defaults(func=cmd_run)
    prove = sub.add_parser("prove", help="run the equivalence proofs of listed rows")
    prove.add_argument("ids", nargs="*", help="row ids, all listed rows when none")
    prove.set_defaults(func=cmd_prove)
    relocate = sub.add_parser("relocate", help="follow rows whose line moved")
    relocate.set_defaults(func=cmd_relocate)
    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
