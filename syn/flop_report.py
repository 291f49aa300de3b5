#!/usr/bin/env python3
"""Sum the flip-flops of the last statistics in a Yosys log, per unit and in all."""

import argparse
import re
import sys

FLOP_CELL = re.compile(r"^\s+(\d+)\s+\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|SR)_\S*$")
MODULE = re.compile(r"^=== (\S+) ===$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--target", type=int, required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--id-width", type=int, required=True)
    args = parser.parse_args()

    lines = open(args.log).read().splitlines()
    starts = [i for i, line in enumerate(lines) if line.strip().endswith("Printing statistics.")]
    if not starts:
        print(f"flops: no statistics in {args.log}")
        return 1

    # Module name is the unit and its instance path, for example tl_ingress$tl_top.g_ingress[2].u_ingress
    per_module = {}
    module = None
    for line in lines[starts[-1]:]:
        if line.startswith("=== "):
            # The design hierarchy summary repeats the counts, so it ends the per-module part
            match = MODULE.match(line)
            if not match:
                break
            module = match.group(1).lstrip("\\")
            per_module.setdefault(module, 0)
            continue
        match = FLOP_CELL.match(line)
        if match and module is not None:
            per_module[module] += int(match.group(1))

    units = args.units.split()
    per_unit = {unit: 0 for unit in units}
    instances = {unit: 0 for unit in units}
    glue = 0
    for name, count in per_module.items():
        unit = name.split("$", 1)[0]
        if unit in per_unit:
            per_unit[unit] += count
            instances[unit] += 1
        elif unit == "tl_top":
            glue += count
        else:
            print(f"flops: module {name} is neither a unit nor the top")
            return 1

    missing = [unit for unit in units if instances[unit] == 0]
    if missing:
        print(f"flops: no statistics for {' '.join(missing)}")
        return 1

    total = glue + sum(per_unit.values())
    print(f"{'unit':<16} {'instances':>9} {'flip-flops':>10}")
    for unit in units:
        print(f"{unit:<16} {instances[unit]:>9} {per_unit[unit]:>10}")
    print(f"{'tl_top (glue)':<16} {1:>9} {glue:>10}")
    print(f"flops: {total} at AxiIdWidth {args.id_width} (target < {args.target})")
    return 0 if total < args.target else 1


if __name__ == "__main__":
    sys.exit(main())
