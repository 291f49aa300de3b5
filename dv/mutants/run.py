#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test there."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = REPO / "dv" / "mutants"
TABLE = HERE / "mutants.csv"
UNITS_IN_CI = HERE / "units_in_ci.txt"
WAIVERS = HERE / "waivers"
EQUIVALENT = HERE / "equivalent"
MAX_WAIVERS = 2
# The runner's own limit applies too; this one only catches a hung simulator
WALL_LIMIT = 1800
RESULT = re.compile(r"^(PASS|FAIL|TIMEOUT|known failure)\S*\s+(\S+)")


def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def read_list(path):
    entries = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.split("#", 1)[0].strip() if path == UNITS_IN_CI else raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                entries[name] = reason.strip()
    return entries


def copy_tree(destination):
    """The committed tree, so work in progress elsewhere in the checkout never leaks in."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=REPO, capture_output=True,
                             check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(destination)], input=archive, check=True)


def apply(row, tree):
    """Mutate the row's line, found by its text nearest to its recorded number."""
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines)
               if line.split("//", 1)[0].strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda index: abs(index + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def builds(row, tree):
    """Elaborate the mutated unit alone, so a build error is never read as a kill."""
    flist = tree / "rtl" / f"tl_{row['unit']}.f"
    # A file outside the unit's own list, such as a simulation check, is built with the top level
    if not flist.exists() or row["file"] not in flist.read_text().split():
        flist = tree / "rtl" / "tl_top.f"
    top = flist.stem
    result = subprocess.run(["slang", "-q", "-f", "rtl/macros.f", "-f", str(flist.relative_to(tree)),
                             "--top", top], cwd=tree, capture_output=True, text=True)
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / "elab.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def run_test(test, tree):
    """The runner's verdict on one test in a tree: pass, fail or timeout."""
    started = time.monotonic()
    command = ["make", "-s", "-f", "dv/dv.mk", "dv-test", f"TESTS={test}",
               f"DV_BUILD={tree / 'build' / 'dv'}", "DV_JOBS=1"]
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                                timeout=WALL_LIMIT)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return "timeout", time.monotonic() - started
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / "runner.log").write_text(output)
    verdicts = [match.group(1) for match in map(RESULT.match, output.splitlines()) if match]
    # A runner that ends without a verdict has crashed, which says nothing about the design
    if not verdicts:
        return "error", time.monotonic() - started
    if "TIMEOUT" in verdicts:
        return "timeout", time.monotonic() - started
    if all(verdict == "PASS" for verdict in verdicts):
        return "pass", time.monotonic() - started
    return "fail", time.monotonic() - started


def proved_equivalent(row, job, out):
    """A survivor listed as equivalent must also pass its equivalence proof."""
    command = ["eqy", "-f", str(REPO / job), "-d", f"eqy_{row['id']}"]
    try:
        result = subprocess.run(command, cwd=out, capture_output=True, text=True,
                                timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return False
    (out / f"eqy_{row['id']}.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def trim_logs(tree, limit=4 << 20):
    """Cut every log of a finished mutant to its first part, since a mutant that fires an
    assertion in every cycle writes gigabytes and the copies are kept for reading."""
    for log in (tree / "build").rglob("*.log"):
        if log.stat().st_size > limit:
            with open(log, "rb") as handle:
                head = handle.read(limit)
            log.write_bytes(head + b"\n[log cut at %d bytes after the run]\n" % limit)


def run_mutant(row, out, equivalent):
    tree = out / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        return row, "line gone", 0.0
    if not builds(row, tree):
        return row, "no build", 0.0
    verdict, seconds = run_test(row["test"], tree)
    trim_logs(tree)
    outcome = {"fail": "killed", "pass": "survived", "timeout": "timed out",
               "error": "no verdict"}[verdict]
    if outcome == "survived" and row["id"] in equivalent:
        if proved_equivalent(row, equivalent[row["id"]], out):
            outcome = "equivalent"
    return row, outcome, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--ids", default="", help="comma-separated mutant ids instead of CI's")
    parser.add_argument("--all", action="store_true", help="every row, landed or not")
    args = parser.parse_args()

    out = Path(args.out)
    rows = read_rows()
    in_ci = read_list(UNITS_IN_CI)
    waivers = read_list(WAIVERS)
    equivalent = read_list(EQUIVALENT)
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in in_ci]
    if not rows:
        print("mutants: no rows to run")
        return 1

    # Every test must pass on the unchanged tree first, or a kill means nothing
    baseline = out / "baseline"
    copy_tree(baseline)
    failing = set()
    for test in sorted({row["test"] for row in rows}):
        verdict, seconds = run_test(test, baseline)
        print(f"baseline {test}: {verdict} ({seconds:.0f} s)", flush=True)
        if verdict != "pass":
            failing.add(test)

    counts = {}
    bad = 0
    runnable = [row for row in rows if row["test"] not in failing]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, out, equivalent) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, seconds = future.result()
            label = outcome
            if outcome == "survived" and row["id"] in waivers:
                label = "waived"
            elif outcome not in ("killed", "equivalent"):
                bad += 1
            counts[label] = counts.get(label, 0) + 1
            print(f"{row['id']} {row['unit']:12} {row['kind']:9} {label:10} "
                  f"{row['test']} {seconds:5.0f} s  {row['file']}:{row['line']}", flush=True)
    for row in rows:
        if row["test"] in failing:
            print(f"{row['id']} {row['unit']:12} {row['kind']:9} not run, its test fails unchanged")
            bad += 1
    summary = ", ".join(f"{count} {label}" for label, count in sorted(counts.items()))
    print(f"mutants: {summary or 'none run'}; {len(failing)} tests fail unchanged")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
