#!/usr/bin/env python3
"""Writes sw/tl_regs.h from the register table below."""

import argparse
import sys

RW, RO, W1C = "RW", "RO", "W1C"

NUM_PORTS = 4
NUM_CLASSES = 8

# name, offset, count, access, live, fields (name, lsb, width, reset[, floor, ceiling])
# A live register mirrors unit state and has no fixed reset value. A write that would leave a
# field under its floor or over its ceiling stores that limit. A ceiling of None is the
# field's largest value.
REGISTERS = [
    ("LINK_CTRL", 0x000, 1, RW, False, [
        ("ENABLE", 0, 1, 1),
        ("MAX_WIDTH", 4, 2, 2),
        ("REQ_WIDTH", 8, 2, 2),
        ("RETRAIN_COUNT", 16, 6, 8),
    ]),
    ("NODE_ID", 0x004, 1, RW, False, [("NODE", 0, 10, 0)]),
    ("LINK_TIMERS", 0x008, 1, RW, False, [
        ("REPLAY_TIMEOUT", 0, 16, 512),
        ("QUIET_TIME", 16, 16, 1024),
    ]),
    ("LINK_STATUS", 0x00C, 1, RO, True, [
        ("STATE", 0, 3, 0),
        ("WIDTH", 4, 2, 0),
        ("PEER_NODE", 16, 10, 0),
    ]),
    ("INTR_STATUS", 0x010, 1, W1C, False, [
        ("LINK_DOWN", 0, 1, 0),
        ("LINK_UP", 1, 1, 0),
        ("RETRAIN", 2, 1, 0),
        ("WATCHDOG", 3, 1, 0),
        ("NODE_ERROR", 4, 1, 0),
        ("POISON", 5, 1, 0),
    ]),
    ("INTR_ENABLE", 0x014, 1, RW, False, [("ENABLE", 0, 6, 0)]),
    ("WD_THRESHOLD", 0x018, 1, RW, False, [("CYCLES", 0, 16, 4096)]),
    ("WD_EXPIRED", 0x01C, 1, RO, True, [("CLASS", 0, 8, 0)]),
    ("CRC_ERRORS", 0x020, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("NAKS_SENT", 0x024, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("NAKS_RECEIVED", 0x028, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("REPLAYS", 0x02C, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("TIMEOUTS", 0x030, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("RETRAINS", 0x034, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("LINK_DOWNS", 0x038, 1, RO, False, [("COUNT", 0, 32, 0)]),

    ("CLASS_MAP0", 0x100, 1, RW, False,
     [(f"QOS{q}", 4 * q, 3, q) for q in range(8)]),
    ("CLASS_MAP1", 0x104, 1, RW, False,
     [(f"QOS{q + 8}", 4 * q, 3, q) for q in range(8)]),
    ("APERTURE_BASE_LO", 0x108, 1, RW, False, [("ADDR", 0, 32, 0)]),
    ("APERTURE_BASE_HI", 0x10C, 1, RW, False, [("ADDR", 0, 16, 0)]),
    ("APERTURE_MASK_LO", 0x110, 1, RW, False, [("ADDR", 0, 32, 0)]),
    ("APERTURE_MASK_HI", 0x114, 1, RW, False, [("ADDR", 0, 16, 0)]),
    ("NODE_FIELD", 0x118, 1, RW, False, [("LSB", 0, 6, 38)]),
    ("PORT_CAP", 0x120, NUM_PORTS, RW, False, [("LINES", 0, 9, 64, 4, None)]),
    ("LOCAL_ERRORS", 0x130, NUM_PORTS, RO, False, [("COUNT", 0, 32, 0)]),
    ("RQ_MIN", 0x140, NUM_CLASSES, RW, False, [
        ("HEADERS", 0, 9, 16),
        ("BLOCKS", 12, 7, 4),
        ("WRITE_HEADERS", 20, 9, 4),
    ]),
    ("PORT_HDR_CAP", 0x160, NUM_PORTS, RW, False, [
        ("READS", 0, 10, 128, 16, 512),
        ("WRITES", 16, 10, 64, 16, 512),
    ]),
    ("PORT_LIMIT", 0x170, NUM_PORTS, RW, False, [
        ("BLOCKS", 0, 8, 32, 16, 128),
        ("WRITE_TAGS", 16, 8, 32, 1, 128),
    ]),
    ("PORT_WAIT", 0x180, 1, RW, False, [("CYCLES", 0, 16, 1024, 16, None)]),
    ("DEFER_STATUS", 0x184, 1, RO, True, [
        ("PORT_BUSY", 0, 8, 0),
        ("RETURNED", 8, 1, 0),
        ("PEER_BUSY", 9, 1, 0),
    ]),
    ("PEER_FIELD", 0x188, 1, RW, False, [("SHIFT", 0, 3, 0, 0, 4)]),

    ("SCHED_MODE", 0x200, 1, RW, False, [("MODE", 0, 2, 0)]),
    ("SCHED_STATUS", 0x204, 1, RO, True, [("PENDING", 0, 1, 1)]),
    ("QUANTUM0", 0x208, 1, RW, False,
     [(f"CLASS{c}", 8 * c, 8, 4) for c in range(4)]),
    ("QUANTUM1", 0x20C, 1, RW, False,
     [(f"CLASS{c + 4}", 8 * c, 8, 4) for c in range(4)]),
    ("GROUP", 0x210, 1, RW, False,
     [(f"CLASS{c}", 4 * c, 3, c) for c in range(8)]),
    ("RATE", 0x220, NUM_CLASSES, RW, False, [
        ("MIN_RATE", 0, 11, 0),
        ("MAX_RATE", 16, 11, 1024),
    ]),

    ("CC_CTRL", 0x300, 1, RW, False, [
        ("MODE", 0, 2, 0, 0, 2),
        ("SHIFT", 4, 4, 1),
    ]),
    ("CC_TIMING", 0x304, 1, RW, False, [
        ("WINDOW", 0, 16, 256),
        ("PERIOD", 16, 16, 1024),
    ]),
    ("CC_STEP", 0x308, 1, RW, False, [
        ("STEP", 0, 11, 16),
        ("MIN_RATE", 16, 11, 64),
    ]),
    ("TGT_CONG", 0x30C, 1, RW, False, [
        ("DATA_LINES", 0, 9, 192),
        ("OUTSTANDING", 16, 7, 48),
    ]),
    ("CC_PEER_INDEX", 0x310, 1, RW, False, [("PEER", 0, 6, 0)]),
    ("CC_PEER_RATE", 0x314, 1, RO, True, [
        ("RATE", 0, 11, 0),
        ("VALID", 16, 1, 0),
    ]),
    ("CC_CLASS_RATE", 0x320, NUM_CLASSES, RO, True, [("RATE", 0, 11, 0)]),

    ("GRANTS", 0x400, NUM_CLASSES, RO, False, [("COUNT", 0, 32, 0)]),
    ("GRANT_BYTES", 0x420, NUM_CLASSES, RO, False, [("COUNT", 0, 32, 0)]),
    ("WD_EXPIRIES", 0x440, NUM_CLASSES, RO, False, [("COUNT", 0, 32, 0)]),
    ("CC_MARKS", 0x460, NUM_CLASSES, RO, False, [("COUNT", 0, 32, 0)]),
    ("TGT_NODE_ERRORS", 0x480, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("TGT_POISON", 0x484, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("TGT_MARKS", 0x488, 1, RO, False, [("COUNT", 0, 32, 0)]),
    ("DEFERRALS", 0x490, NUM_CLASSES, RO, False, [("COUNT", 0, 32, 0)]),
]

APB_BYTES = 4096

ACCESS_CODE = {RW: 0, RO: 1, W1C: 2}


def field_mask(width):
    return (1 << width) - 1


def limits(field):
    """Floor and ceiling of a field, or None."""
    return field[4:6] if len(field) == 6 else None


def register_mask(fields):
    mask = 0
    for _, lsb, width, *_ in fields:
        mask |= field_mask(width) << lsb
    return mask


def register_reset(fields):
    value = 0
    for _, lsb, width, reset, *_ in fields:
        value |= reset << lsb
    return value


def check_table():
    words = {}
    for name, offset, count, _, _, fields in REGISTERS:
        if register_mask(fields) != sum(field_mask(f[2]) << f[1] for f in fields):
            sys.exit(f"{name}: fields overlap")
        if register_mask(fields) >> 32:
            sys.exit(f"{name}: fields pass bit 31")
        for field in fields:
            if len(field) not in (4, 6):
                sys.exit(f"{name}.{field[0]}: a field has a reset and optionally a floor and a ceiling")
            field_name, _, width, reset = field[:4]
            if reset > field_mask(width):
                sys.exit(f"{name}.{field_name}: reset {reset} does not fit {width} bits")
            if limits(field):
                floor, ceiling = limits(field)
                if not floor <= reset <= (ceiling or reset) <= field_mask(width):
                    sys.exit(f"{name}.{field_name}: reset, floor and ceiling out of order")

        # Every element of an array has an address of its own
        for i in range(count):
            address = offset + 4 * i
            if address % 4 or address >= APB_BYTES:
                sys.exit(f"{name}[{i}]: offset {address:#x} is not a word of the APB window")
            if address in words:
                sys.exit(f"{name}: offset {address:#x} also used by {words[address]}")
            words[address] = name if count == 1 else f"{name}[{i}]"


def header_text():
    lines = [
        "/* Generated by sw/gen_tl_regs.py from its register table. Do not edit. */",
        "#ifndef TL_REGS_H",
        "#define TL_REGS_H",
        "",
        "/* Tartu-LSL register map, byte offsets on the APB4 port */",
        "",
        f"#define TL_ACCESS_RW {ACCESS_CODE[RW]}",
        f"#define TL_ACCESS_RO {ACCESS_CODE[RO]}",
        f"#define TL_ACCESS_W1C {ACCESS_CODE[W1C]}",
        "",
        f"#define TL_NUM_PORTS {NUM_PORTS}",
        f"#define TL_NUM_CLASSES {NUM_CLASSES}",
    ]
    for name, offset, count, access, live, fields in REGISTERS:
        prefix = f"TL_REG_{name}"
        lines.append("")
        if count == 1:
            lines.append(f"#define {prefix}_OFFSET 0x{offset:03x}u")
        else:
            lines.append(f"#define {prefix}_OFFSET(i) (0x{offset:03x}u + 4u * (i))")
            lines.append(f"#define {prefix}_COUNT {count}")
        lines.append(f"#define {prefix}_ACCESS TL_ACCESS_{access}")
        lines.append(f"#define {prefix}_MASK 0x{register_mask(fields):08x}u")
        if live:
            lines.append(f"#define {prefix}_LIVE 1")
        else:
            lines.append(f"#define {prefix}_RESET 0x{register_reset(fields):08x}u")
        for field in fields:
            field_name, lsb, width = field[:3]
            lines.append(f"#define {prefix}_{field_name}_SHIFT {lsb}")
            lines.append(f"#define {prefix}_{field_name}_MASK 0x{field_mask(width):x}u")
            if limits(field):
                floor, ceiling = limits(field)
                lines.append(f"#define {prefix}_{field_name}_MIN {floor}u")
                if ceiling is not None:
                    lines.append(f"#define {prefix}_{field_name}_MAX {ceiling}u")
    lines += ["", "#endif /* TL_REGS_H */", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="sw/tl_regs.h")
    args = parser.parse_args()
    check_table()
    with open(args.out, "w", encoding="ascii") as out:
        out.write(header_text())


if __name__ == "__main__":
    main()
