#!/usr/bin/env python3
"""Print line and branch coverage of the RTL from a Verilator lcov file."""

import sys
from collections import defaultdict


def main(path):
    lines = defaultdict(lambda: [0, 0])
    branches = defaultdict(lambda: [0, 0])
    source = None
    for raw in open(path):
        line = raw.strip()
        if line.startswith("SF:"):
            source = line[3:]
        elif line.startswith("DA:") and source:
            _, hits = line[3:].split(",")[:2]
            lines[source][0] += int(hits) > 0
            lines[source][1] += 1
        elif line.startswith("BRDA:") and source:
            taken = line.split(",")[-1]
            branches[source][0] += taken not in ("-", "0")
            branches[source][1] += 1
    rtl = [name for name in lines if "/rtl/" in name or name.startswith("rtl/")]
    total_lines = [sum(lines[name][i] for name in rtl) for i in range(2)]
    total_branches = [sum(branches[name][i] for name in rtl) for i in range(2)]
    for name in sorted(rtl):
        hit, count = lines[name]
        print(f"{name:48} lines {hit:6}/{count:<6} {100.0 * hit / max(count, 1):5.1f}%")
    print(f"RTL lines {total_lines[0]}/{total_lines[1]} "
          f"{100.0 * total_lines[0] / max(total_lines[1], 1):.1f}%, branches "
          f"{total_branches[0]}/{total_branches[1]} "
          f"{100.0 * total_branches[0] / max(total_branches[1], 1):.1f}%")


if __name__ == "__main__":
    main(sys.argv[1])
