#!/usr/bin/env python3
"""Layout figures of the whole block and its worst paths between units, with a pass or fail."""

import argparse
import sys
from pathlib import Path

from pnr_report import CORNERS, ReportError, faults, read, unit_figures

TOP = "tl_top"
CHECKS = ("setup", "hold")


def unit_of(pin):
    """The unit of a path's start or end: the first part of its instance name, or 'port'."""
    instance, slash, _ = pin.rpartition("/")
    if not slash:
        return "port"
    return instance.split(".", 1)[0] if "." in instance else "top"


def unit_paths(path):
    """Worst path per corner, check and pair of units, worst first."""
    worst = {}
    lines = read(path).splitlines()
    for line in lines:
        words = line.split()
        if len(words) != 5 or words[0] not in CORNERS or words[1] not in CHECKS:
            raise ReportError(f"unparsed line '{line}' in {path}")
        corner, check, slack, start, end = words
        key = (corner, check, unit_of(start), unit_of(end))
        if key[2] == key[3]:
            raise ReportError(f"a path within {key[2]} in {path}")
        if key not in worst or float(slack) < worst[key][0]:
            worst[key] = (float(slack), start, end)
    for corner in CORNERS:
        for check in CHECKS:
            if not any(key[:2] == (corner, check) for key in worst):
                raise ReportError(f"no {check} path at {corner} in {path}")
    return sorted(worst.items(), key=lambda item: item[1][0])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path, help="the layout build folder")
    parser.add_argument("--pairs", type=int, default=8,
                        help="pairs of units listed per corner and check, besides every failing one")
    args = parser.parse_args()

    try:
        figures = unit_figures(args.build, TOP)
        reports = args.build / TOP / "flow" / "reports" / "asap7" / TOP / "base" / "unit_report"
        paths = unit_paths(reports / "unit_paths.txt")
    except ReportError as error:
        print(f"pnr-top: FAILED, {error}")
        return 1

    print(f"{TOP}: {figures['cells']} cells, {figures['macros']} macros")
    for corner in CORNERS:
        print(f"  {corner}: worst setup slack {figures[f'setup_{corner}']:.2f} ps, "
              f"worst hold slack {figures[f'hold_{corner}']:.2f} ps")
    print(f"  area {figures['area']:.1f} um2 (cells {figures['cell_area']:.1f}, "
          f"macros {figures['macro_area']:.1f}), utilization {figures['utilization']:.0f}%")
    print(f"  unrouted nets {figures['unrouted']}, router DRC violations {figures['drc']}")

    # Pairs of units, worst first, with their worst path
    print("worst paths between units (slack in ps; start and end by unit):")
    header = ("corner", "check", "from", "to", "slack", "start", "end")
    for corner in CORNERS:
        for check in CHECKS:
            rows = [(corner, check, key[2], key[3], f"{slack:.2f}", start, end)
                    for key, (slack, start, end) in paths
                    if key[:2] == (corner, check)]
            listed = [row for index, row in enumerate(rows)
                      if index < args.pairs or float(row[4]) < 0]
            widths = [max(len(row[column]) for row in listed + [header])
                      for column in range(len(header))]
            for row in [header] + listed:
                print("  " + "  ".join(cell.ljust(width)
                                       for cell, width in zip(row, widths)).rstrip())
            print()

    found = faults(figures)
    failing_pairs = sum(1 for _, (slack, _, _) in paths if slack < 0)
    between = [f"{failing_pairs} pairs of units with negative slack"] if failing_pairs else []
    if found or between:
        print(f"pnr-top: FAILED, {', '.join(found + between)}")
        return 1
    print("pnr-top: passed (slack in ps, clock period 2220 ps)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
