#!/usr/bin/env python3
"""Line and branch coverage of the RTL over every registered test, built with Verilator."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv"))
import run_tests  # noqa: E402

TARGET_PERCENT = 90.0
BUILD_TIMEOUT = 1800
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    # Verilator's -O2 crashed while building the top-level testbench with coverage
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Large units otherwise end up in one C++ file that takes the compiler most of an hour
    "--output-split", "20000", "--output-split-cfuncs", "2000", "-MAKEFLAGS", "OPT_FAST=-O1",
]
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions"
COVER_POINTS = REPO / "dv" / "coverage" / "cover_points"
COVER_LINE = re.compile(r"^COVER (\S+) (\d+)$")


def model_dir(out, flist, top):
    key = hashlib.sha1(f"{(REPO / flist).resolve()}:{top}".encode()).hexdigest()[:10]
    return Path(out) / "obj" / f"{top}-{key}"


def build(out, flist, top, threads):
    obj = model_dir(out, flist, top)
    obj.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(threads), "--Mdir", str(obj),
               "-o", "sim", "-f", flist, "--top-module", top]
    with open(obj / "build.log", "w") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=BUILD_TIMEOUT)
            ok = result.returncode == 0 and (obj / "sim").exists()
        except subprocess.TimeoutExpired:
            ok = False
    return flist, top, ok, obj / "build.log"


def execute(args):
    """Run one test from its prebuilt model; the runner calls this as its run command."""
    binary = model_dir(args.out, args.flist, args.top) / "sim"
    if not binary.exists():
        print(f"%Error: no coverage build of {args.top} from {args.flist}")
        return 1
    seed = max(args.seed, 1)
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{args.test_dir}/coverage.dat",
               *args.plusargs]
    print("$ " + shlex.join(command), flush=True)
    return subprocess.run(command, cwd=REPO).returncode


def read_exclusions():
    rules = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{EXCLUSIONS}:{number}: every exclusion needs a reason")
        path, _, span = where.partition(":")
        if span:
            first, _, last = span.partition("-")
            rules.append((path, int(first), int(last or first)))
        else:
            rules.append((path, 1, sys.maxsize))
    return rules


def excluded(rules, source, line):
    return any(fnmatch.fnmatch(source, path) and first <= line <= last
               for path, first, last in rules)


def read_points(path):
    """Hit counts of the RTL's lines and branches, merged over instances."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for raw in open(path, errors="replace"):
        if not raw.startswith("C '"):
            continue
        body, count = raw[3:].rstrip().rsplit("' ", 1)
        point = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        source = point.get("f", "")
        if os.path.isabs(source):
            source = os.path.relpath(source, REPO)
        hits = int(count)
        if point.get("t") == "line":
            for span in point.get("S", point.get("l", "")).split(","):
                first, _, last = span.partition("-")
                if not first:
                    continue
                for number in range(int(first), int(last or first) + 1):
                    lines[source][number] = max(lines[source].get(number, 0), hits)
        elif point.get("t") == "branch":
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[source][key] = max(branches[source].get(key, 0), hits)
    return lines, branches


def report(data, logs):
    rules = read_exclusions()
    lines, branches = read_points(data)
    total = defaultdict(int)
    print(f"{'file':44} {'lines':>14} {'branches':>14}")
    for source in sorted(set(lines) | set(branches)):
        if not source.startswith("rtl/"):
            continue
        counts = {}
        for kind, points in (("lines", lines[source]), ("branches", branches[source])):
            kept = [hits for key, hits in points.items()
                    if not excluded(rules, source, key if kind == "lines" else key[0])]
            counts[kind] = (sum(hits > 0 for hits in kept), len(kept))
            total[kind + "_hit"] += counts[kind][0]
            total[kind] += counts[kind][1]
        if counts["lines"][1] or counts["branches"][1]:
            print(f"{source:44} " + " ".join(
                f"{hit:6}/{count:<6} " for hit, count in counts.values()))

    percent = {kind: 100.0 * total[kind + "_hit"] / total[kind] if total[kind] else 0.0
               for kind in ("lines", "branches")}
    print(f"RTL lines {total['lines_hit']}/{total['lines']} {percent['lines']:.1f}%, "
          f"branches {total['branches_hit']}/{total['branches']} {percent['branches']:.1f}% "
          f"(target {TARGET_PERCENT:.0f}%)")

    # Test plan cover points, merged over every passing test
    seen = defaultdict(int)
    for log in logs:
        for raw in log.read_text(errors="replace").splitlines():
            match = COVER_LINE.match(raw.strip())
            if match:
                seen[match.group(1)] += int(match.group(2))
    missed = []
    for raw in COVER_POINTS.read_text().splitlines():
        pattern = raw.split("#", 1)[0].strip()
        if pattern and not any(fnmatch.fnmatchcase(name, pattern) and count
                               for name, count in seen.items()):
            missed.append(pattern)
    planned = sum(1 for raw in COVER_POINTS.read_text().splitlines()
                  if raw.split("#", 1)[0].strip())
    print(f"cover points: {planned - len(missed)} of {planned} hit")
    for pattern in missed:
        print(f"  missed: {pattern}")

    ok = bool(total["lines"]) and all(value >= TARGET_PERCENT for value in percent.values())
    return ok and not missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(REPO / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", default="", help="comma-separated test names or prefixes")
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--exec", dest="execute", action="store_true", help=argparse.SUPPRESS)
    parser.add_argument("--flist")
    parser.add_argument("--top")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test-dir")
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    if args.execute:
        return execute(args)

    out = Path(args.out)
    tests_dir = out / "tests"
    if not args.report_only:
        tests = run_tests.registered_tests()
        if args.only:
            wanted = args.only.split(",")
            tests = [t for t in tests
                     if any(t.name == w or t.name.startswith(w + ".") for w in wanted)]
        models = sorted({(t.flist, t.top) for t in tests})
        failed_builds = 0
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(build, out, flist, top, args.jobs) for flist, top in models]
            for future in concurrent.futures.as_completed(futures):
                flist, top, ok, log = future.result()
                print(f"{'built' if ok else 'BUILD FAILED':12} {top} from {flist} ({log})",
                      flush=True)
                failed_builds += not ok

        run = (f"{sys.executable} {Path(__file__).resolve()} --exec --out {out} "
               "--flist {flist} --top {top} --seed {seed} --test-dir {build} -- {plusargs}")
        command = [sys.executable, str(REPO / "dv" / "run_tests.py"), "--build", str(tests_dir),
                   "--jobs", str(args.jobs), "--run", run, "--build-kind", "coverage"]
        if args.only:
            command += ["--only", args.only]
        runner = subprocess.run(command, cwd=REPO)
        if failed_builds or runner.returncode:
            print("coverage: some tests did not build or failed in this build, see above")

    # Merge the data of passing tests only
    passing = []
    for log in sorted(tests_dir.glob("*/sim.log")):
        text = log.read_text(errors="replace")
        data = log.parent / "coverage.dat"
        if (run_tests.PASS_MARK in text and run_tests.FAIL_MARK not in text
                and "%Error" not in text and data.exists()):
            passing.append(log)
    if not passing:
        print("coverage: no passing test left coverage data")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged),
                    *[str(log.parent / "coverage.dat") for log in passing]], check=True)
    print(f"coverage: merged {len(passing)} passing tests")

    ok = report(merged, passing)
    if not args.report_only and (failed_builds or runner.returncode):
        ok = False
    print("coverage: PASS" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
