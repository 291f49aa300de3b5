#!/usr/bin/env python3
"""Turns the C register header into a register list for the register block testbench."""

import argparse
import re
import sys

DEFINE = re.compile(r"#define\s+TL_REG_(\w+?)_(OFFSET|COUNT|ACCESS|MASK|RESET|LIVE)(\(i\))?\s+(.*)$")
ACCESS = {"TL_ACCESS_RW": 0, "TL_ACCESS_RO": 1, "TL_ACCESS_W1C": 2}


def number(text):
    match = re.match(r"\(?\s*(0x[0-9a-fA-F]+|\d+)u?", text)
    if not match:
        sys.exit(f"cannot read a number from '{text}'")
    return int(match.group(1), 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default="sw/tl_regs.h")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    registers = {}
    order = []
    with open(args.header, encoding="ascii") as header:
        for line in header:
            match = DEFINE.match(line.strip())
            if not match:
                continue
            name, kind, _, value = match.groups()
            if kind in ("OFFSET", "ACCESS"):
                if name not in registers:
                    registers[name] = {"count": 1, "live": 0, "reset": 0}
                    order.append(name)
            elif name not in registers:
                continue
            entry = registers[name]
            if kind == "ACCESS":
                entry["access"] = ACCESS[value.strip()]
            elif kind == "LIVE":
                entry["live"] = 1
            else:
                entry[kind.lower()] = number(value)

    rows = []
    for name in order:
        entry = registers[name]
        for index in range(entry["count"]):
            rows.append((entry["offset"] + 4 * index, entry["access"], entry["mask"],
                         entry["reset"], entry["live"], f"{name}[{index}]" if entry["count"] > 1 else name))
    if not rows:
        sys.exit("no registers found in the header")

    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{len(rows)}\n")
        for offset, access, mask, reset, live, name in rows:
            out.write(f"{offset:03x} {access} {mask:08x} {reset:08x} {live} {name}\n")


if __name__ == "__main__":
    main()
