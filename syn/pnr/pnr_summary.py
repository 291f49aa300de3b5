#!/usr/bin/env python3
"""Closing lines of make pnr: every unit or gate-level run that did not pass, and why."""

import argparse
import sys
from pathlib import Path

UNIT_STEPS = ("synthesis", "layout", "report", "figures", "equivalence")
GATE_LEVEL_STEPS = ("setup", "reset", "test")


def step_result(path):
    """pass, a line that starts with failed, or None for a step that never started."""
    if not path.is_file():
        return None
    lines = path.read_text(errors="replace").splitlines()
    if len(lines) == 1 and (lines[0] == "pass" or lines[0].startswith("failed")):
        return lines[0]
    return f"failed: unparsed result in {path}"


def not_passed(results, name, steps):
    """One line for a unit or check with a step that did not pass, or None. The first such step
    is given in full, because the later ones mostly follow from it."""
    open_steps = [(step, results / f"{name}.{step}") for step in steps]
    open_steps = [(step, step_result(path)) for step, path in open_steps]
    open_steps = [(step, result) for step, result in open_steps if result != "pass"]
    if not open_steps:
        return None
    step, result = open_steps[0]
    line = f"{step} {result}" if result else f"{step} not run"
    if len(open_steps) > 1:
        line += f"; also not passed: {', '.join(step for step, _ in open_steps[1:])}"
    return line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", required=True, type=Path, help="folder of the step results")
    parser.add_argument("--units", required=True, help="units, separated by spaces")
    args = parser.parse_args()

    units = args.units.split()
    failed_units = []
    for unit in units:
        line = not_passed(args.results, unit, UNIT_STEPS)
        if line:
            failed_units.append(unit)
            print(f"pnr: {unit} FAILED: {line}")
    gate_level = not_passed(args.results, "gate_level", GATE_LEVEL_STEPS)
    if gate_level:
        print(f"pnr: gate-level runs FAILED: {gate_level}")

    if failed_units or gate_level or not units:
        print(f"pnr: {len(failed_units)} of {len(units)} units failed"
              f"{' (' + ' '.join(failed_units) + ')' if failed_units else ''}, "
              f"gate-level runs {'failed' if gate_level else 'passed'}")
        return 1
    print(f"pnr: {len(units)} of {len(units)} units and the gate-level runs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
