#!/usr/bin/env python3
"""Known-answer CRC cases for tb_mz_crc, computed with py3gpp's nrCRCEncode."""

import argparse

import numpy as np
from py3gpp import nrCRCEncode

BEAT = 128
GENERATORS = {"24A": 0, "24B": 1, "16": 2}
WIDTHS = {"24A": 24, "24B": 24, "16": 16}
LENGTHS = [1, 2, 8, 15, 16, 17, 23, 24, 25, 100, 127, 128, 129, 255, 256, 257, 1000, 3816, 8424]


def messages(rng):
    for length in LENGTHS:
        yield rng.integers(0, 2, length)
    yield np.ones(300, dtype=int)
    yield np.zeros(200, dtype=int)
    yield np.eye(1, 170, 0, dtype=int)[0]
    yield np.eye(1, 170, 169, dtype=int)[0]


def write_case(out, name, bits):
    encoded = nrCRCEncode(bits.astype(int), name).flatten()
    width = WIDTHS[name]
    parity = 0
    for bit in encoded[-width:]:
        parity = (parity << 1) | int(bit)
    out.write(f"{GENERATORS[name]} {len(bits)} {parity:06x}\n")
    for start in range(0, len(bits), BEAT):
        word = 0
        for position, bit in enumerate(bits[start : start + BEAT]):
            word |= int(bit) << position
        out.write(f"{word:032x}\n")
    return encoded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = 0
    with open(args.out, "w") as out:
        for name in GENERATORS:
            for bits in messages(rng):
                encoded = write_case(out, name, bits)
                # the block with its parity attached leaves a zero remainder
                write_case(out, name, encoded)
                cases += 2
    print(f"{cases} CRC cases written to {args.out}")


if __name__ == "__main__":
    main()
