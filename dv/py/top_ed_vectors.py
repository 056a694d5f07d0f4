#!/usr/bin/env python3
"""Top-level vectors whose code blocks are codewords with a wrong CRC.

For every case of top_cases.txt with a crc_flip field, message bit crc_flip of
every code block is inverted after the CRCs are attached and before encoding,
so each block is a codeword (zero syndrome) whose CRC remainder is not zero.
The job is written like top_vectors.py writes it, into OUT/NAME_crcbad; tb.hex
keeps the transport block before the flip.
"""
import argparse
import os
import sys

import mz_vectors
import top_vectors


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default=top_vectors.CASES)
    args = parser.parse_args(argv)

    cases = {name: case for name, case in mz_vectors.read_cases(args.cases).items() if "crc_flip" in case}
    if not cases:
        sys.exit(f"no case of {args.cases} has a crc_flip field")
    attach = mz_vectors.code_blocks
    for name, case in sorted(cases.items()):
        position = case["crc_flip"]

        def flipped(tb_bits, seg, position=position):
            blocks = attach(tb_bits, seg)
            if not 0 <= position < seg["KP"]:
                raise ValueError(f"{name}: crc_flip {position} outside K' = {seg['KP']}")
            blocks[position, :] ^= 1
            return blocks

        mz_vectors.code_blocks = flipped
        try:
            job = mz_vectors.write_job(os.path.join(args.out, name + "_crcbad"), case, case["seed"])
        finally:
            mz_vectors.code_blocks = attach
        print(f"{name}_crcbad: {len(job['tx'])} transmissions, C = {job['seg']['C']}, bit {position} inverted")
    return 0


if __name__ == "__main__":
    sys.exit(main())
