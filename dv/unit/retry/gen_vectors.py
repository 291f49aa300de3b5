#!/usr/bin/env python3
"""Flit payloads and CRC terms from zlib for the retry testbench.

CRC-32 is affine over messages of one length, so for a flit body P with the header slot
zero and a header H, crc(P ^ H) = crc(P) ^ (xor of crc(e_i) ^ crc(0) over the set bits i
of H), where e_i is the body with only bit i set. The testbench builds every expected CRC
from these zlib values and has no CRC code of its own. The terms of all 2,016 body bits let it
also check the CRC of a flit padded after a link down.
"""

import argparse
import random
import zlib
from pathlib import Path

FLIT_BYTES = 256
BODY_BYTES = 252
BEAT_BYTES = 64
SLOT_BYTES = 16
HEADER_BITS = 128
FIRST_PAYLOAD = SLOT_BYTES
END_PAYLOAD = FLIT_BYTES - SLOT_BYTES


def beat_hex(flit: bytes, beat: int) -> str:
    chunk = flit[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
    return f"{int.from_bytes(chunk, 'little'):0{2 * BEAT_BYTES}x}\n"


def main() -> None:
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    with open(args.out / "payload.hex", "w", encoding="ascii") as beats, \
         open(args.out / "payload_crc.hex", "w", encoding="ascii") as crcs:
        for _ in range(args.count):
            flit = bytearray(FLIT_BYTES)
            for index in range(FIRST_PAYLOAD, END_PAYLOAD):
                flit[index] = rng.getrandbits(8)
            for beat in range(FLIT_BYTES // BEAT_BYTES):
                beats.write(beat_hex(bytes(flit), beat))
            crcs.write(f"{zlib.crc32(bytes(flit[:BODY_BYTES])):08x}\n")

    zero = zlib.crc32(bytes(BODY_BYTES))
    with open(args.out / "zero_crc.hex", "w", encoding="ascii") as out:
        out.write(f"{zero:08x}\n")

    deltas = []
    for bit in range(8 * BODY_BYTES):
        body = bytearray(BODY_BYTES)
        body[bit // 8] = 1 << (bit % 8)
        deltas.append(f"{zlib.crc32(bytes(body)) ^ zero:08x}\n")
    with open(args.out / "hdr_delta.hex", "w", encoding="ascii") as out:
        out.writelines(deltas[:HEADER_BITS])
    with open(args.out / "body_delta.hex", "w", encoding="ascii") as out:
        out.writelines(deltas)


if __name__ == "__main__":
    main()
