#!/usr/bin/env python3
"""Run the registered simulation tests in parallel and print one summary line."""

import argparse
import concurrent.futures
import os
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DEFAULT_TIMEOUT = 600
PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"
# A broken design can print an error in every cycle, so a log stops growing here and the rest of
# the output is read and dropped
LOG_LIMIT = 256 << 20


class Test:
    def __init__(self, name, flist, top, plusargs, options, origin):
        self.name = name
        self.flist = flist
        self.top = top
        self.plusargs = plusargs
        self.options = options
        self.origin = origin
        self.seed = int(options.get("seed", "1"))
        self.timeout = int(options.get("timeout", str(DEFAULT_TIMEOUT)))


def parse_list(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) < 3:
            raise SystemExit(f"{path}:{number}: need name, file list and top")
        name, flist, top = words[:3]
        plusargs = []
        options = {}
        for word in words[3:]:
            if word.startswith("+"):
                plusargs.append(word)
            elif "=" in word:
                key, value = word.split("=", 1)
                options[key] = value
            else:
                raise SystemExit(f"{path}:{number}: cannot read '{word}'")
        seeds = options.pop("seeds", None)
        if seeds:
            for seed in seeds.split(","):
                seeded = dict(options, seed=seed)
                tests.append(Test(f"{name}.s{seed}", flist, top, plusargs, seeded, path))
        else:
            tests.append(Test(name, flist, top, plusargs, options, path))
    return tests


def registered_tests():
    lists = sorted(REPO.glob("dv/unit/*/tests.list"))
    top_list = REPO / "dv" / "tests.list"
    if top_list.exists():
        lists.append(top_list)
    tests = []
    for path in lists:
        tests.extend(parse_list(path))
    names = [test.name for test in tests]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        raise SystemExit(f"duplicate test names: {' '.join(sorted(duplicates))}")
    return tests


def known_failures(build_kind):
    """Listed failures; a name ending in @kind applies to that build kind only."""
    path = REPO / "dv" / "known_failures.txt"
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                name, _, kind = name.partition("@")
                if not kind or kind == build_kind:
                    known[name] = reason.strip()
    return known


def fill(template, test, build):
    values = {
        "flist": str(REPO / test.flist),
        "top": test.top,
        "seed": str(test.seed),
        "build": str(build),
        "repo": str(REPO),
        "dut": test.options.get("dut", ""),
        "plusargs": " ".join(shlex.quote(arg.replace("{build}", str(build)))
                             for arg in test.plusargs + [f"+SEED={test.seed}"]),
    }
    return template.format(**values)


def run_capped(command, log, timeout):
    """Run one command into the log, up to LOG_LIMIT bytes; None when it runs out of time."""
    process = subprocess.Popen(command, shell=True, cwd=REPO, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    written = 0
    tail = bytearray()

    # Past the limit only the last part is kept, so the closing lines are still read
    def copy():
        nonlocal written, tail
        for chunk in iter(lambda: process.stdout.read(1 << 16), b""):
            if written < LOG_LIMIT:
                log.write(chunk[:LOG_LIMIT - written])
                tail += chunk[LOG_LIMIT - written:]
            else:
                tail += chunk
            written += len(chunk)
            del tail[:max(len(tail) - (1 << 20), 0)]
        if written > LOG_LIMIT:
            log.write(f"\nrunner: log cut at {LOG_LIMIT} of {written} bytes, its end follows\n"
                      .encode())
            log.write(bytes(tail))

    reader = threading.Thread(target=copy)
    reader.start()
    try:
        returncode = process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        returncode = None
    reader.join()
    return returncode


def scan_log(log_path):
    """Whether the log holds the pass mark, and whether it holds a failure, read line by line."""
    seen_pass = False
    seen_fail = False
    with open(log_path, errors="replace") as handle:
        for line in handle:
            seen_pass = seen_pass or PASS_MARK in line
            seen_fail = seen_fail or FAIL_MARK in line or "%Error" in line
    return seen_pass, seen_fail


def run_one(test, args):
    build = Path(args.build) / test.name
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "sim.log"
    commands = []
    if "pre" in test.options:
        commands.append(fill(test.options["pre"], test, build))
    if args.compile:
        commands.append(fill(args.compile, test, build))
    run = args.run
    if test.options.get("dut") and args.random_init:
        run = run + " " + args.random_init
    commands.append(fill(run, test, build))

    started = time.monotonic()
    status = "pass"
    with open(log_path, "wb") as log:
        for command in commands:
            log.write(f"$ {command}\n".encode())
            log.flush()
            remaining = test.timeout - (time.monotonic() - started)
            returncode = run_capped(command, log, max(remaining, 1))
            if returncode is None:
                log.write(f"\nrunner: timed out after {test.timeout} s\n".encode())
                status = "timeout"
                break
            if returncode != 0:
                status = "fail"
                break
    if status == "pass":
        seen_pass, seen_fail = scan_log(log_path)
        if not seen_pass or seen_fail:
            status = "fail"
    return test, status, time.monotonic() - started, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--compile", default="", help="command run before each test")
    parser.add_argument("--run", required=True, help="command that runs one test")
    parser.add_argument("--random-init", default="", help="options added when a test names its DUT")
    parser.add_argument("--build", default=str(REPO / "build" / "dv"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", default="", help="comma-separated test names or prefixes")
    parser.add_argument("--seed", type=int, help="seed for every test instead of its own")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--build-kind", default="simulator",
                        help="which known failures apply (simulator or coverage)")
    args = parser.parse_args()

    tests = registered_tests()
    if args.only:
        wanted = [name for name in args.only.split(",") if name]
        unknown = [w for w in wanted
                   if not any(t.name == w or t.name.startswith(w + ".") for t in tests)]
        if unknown:
            print(f"no registered test matches {', '.join(unknown)}")
            print("0 passed, 1 failed")
            return 1
        tests = [t for t in tests if any(t.name == w or t.name.startswith(w + ".") for w in wanted)]
    if args.seed is not None:
        for test in tests:
            test.seed = args.seed
    if args.list:
        for test in tests:
            print(f"{test.name:32} {test.origin.relative_to(REPO)}")
        return 0
    if not tests:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1

    known = known_failures(args.build_kind)
    passed = failed = expected = 0
    # Longest tests first so the slow top-level runs start early.
    tests.sort(key=lambda t: -t.timeout)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, args) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, status, seconds, log_path = future.result()
            log = log_path.relative_to(REPO) if log_path.is_relative_to(REPO) else log_path
            if status == "pass":
                passed += 1
                label = "PASS"
                if test.name in known:
                    label = "PASS (listed as known failure, remove it)"
            elif test.name in known:
                failed += 1
                expected += 1
                label = f"known failure ({known[test.name]})"
            else:
                failed += 1
                label = "TIMEOUT" if status == "timeout" else "FAIL"
            print(f"{label:8} {test.name} {seconds:6.1f} s  {log}", flush=True)
    if expected:
        print(f"{expected} of the failures are listed in dv/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed > expected else 0


if __name__ == "__main__":
    sys.exit(main())
