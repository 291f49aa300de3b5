#!/usr/bin/env python3
"""Random CRC-32 vectors with expected values from zlib, written for tb_crc."""

import argparse
import random
import zlib
from pathlib import Path

MASK = 0xFFFFFFFF
MAX_BYTES = 64
# Marks a line that was really written, so a short file cannot pass as zero vectors
MARKER = 0x1


def register_after(state: int, data: bytes) -> int:
    """Register state after data, from zlib, which works on the complemented register."""
    return ~zlib.crc32(data, ~state & MASK) & MASK


def line(state: int, data: bytes, width: int, extra: str = "") -> str:
    data_hex = f"{int.from_bytes(data, 'little'):0{2 * width}x}"
    return f"{MARKER:x}{extra}{state:08x}{data_hex}{register_after(state, data):08x}\n"


def main() -> None:
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=256)
    parser.add_argument("--widths", default="64,16,3,1")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    # Full-width vectors for each module width: the start value, the all-ones reset value and
    # the textbook check string are the first lines
    for width in (int(w) for w in args.widths.split(",")):
        with open(args.out / f"crc_{width}.hex", "w", encoding="ascii") as out:
            check = (b"123456789" * 8)[:width]
            out.write(line(0xFFFFFFFF, check, width))
            out.write(line(0xFFFFFFFF, bytes(width), width))
            for _ in range(args.count - 2):
                data = bytes(rng.getrandbits(8) for _ in range(width))
                out.write(line(rng.getrandbits(32), data, width))

    # Partial beats for the package function: a byte count and a padded 64-byte field
    with open(args.out / "crc_partial.hex", "w", encoding="ascii") as out:
        for index in range(args.count):
            used = 1 + index % MAX_BYTES
            data = bytes(rng.getrandbits(8) for _ in range(used))
            padding = bytes(rng.getrandbits(8) for _ in range(MAX_BYTES - used))
            state = rng.getrandbits(32)
            data_hex = f"{int.from_bytes(data + padding, 'little'):0{2 * MAX_BYTES}x}"
            expected = register_after(state, data)
            out.write(f"{MARKER:x}{used:02x}{state:08x}{data_hex}{expected:08x}\n")

    # Whole-buffer check: zlib's own crc32 of a flit body of 252 bytes, as four chained beats
    with open(args.out / "crc_flit.hex", "w", encoding="ascii") as out:
        for _ in range(args.count // 8):
            body = bytes(rng.getrandbits(8) for _ in range(252))
            padded = body + bytes(4)
            beats = "".join(
                f"{int.from_bytes(padded[i:i + MAX_BYTES], 'little'):0{2 * MAX_BYTES}x}"
                for i in reversed(range(0, 256, MAX_BYTES)))
            out.write(f"{MARKER:x}{beats}{zlib.crc32(body):08x}\n")


if __name__ == "__main__":
    main()
