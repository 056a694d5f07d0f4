#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

ROWS = {1: 46, 2: 42}
COLS = {1: 68, 2: 52}
KB = {1: 22, 2: 10}
SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
LIFTING_SET = {a << j: i for i, a in enumerate(SET_BASES) for j in range(8) if a << j <= 384}


# BASE-GRAPH TABLE


def write_tables(path):
    """Text table read by the C model: one line per entry, bg row column V0..V7."""
    lines = ["# bg row column V(set 0) .. V(set 7), from py3gpp's base-graph loader"]
    for bg in (1, 2):
        sets = np.array([_load_basegraph(i, bg) for i in range(8)], dtype=int)
        if sets.shape[1:] != (ROWS[bg], COLS[bg]):
            raise ValueError(f"BG{bg}: loader gave shape {sets.shape[1:]}")
        for r in range(ROWS[bg]):
            for c in range(COLS[bg]):
                present = sets[:, r, c] >= 0
                if present.any() != present.all():
                    raise ValueError(f"BG{bg} ({r}, {c}) is empty in some sets only")
                if present.all():
                    lines.append(f"{bg} {r} {c} " + " ".join(str(v) for v in sets[:, r, c]))
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines) - 1


# COMMAND LINE


def main(argv=None):
    parser = argparse.ArgumentParser(description="Vectors and tables for the LDPC model and testbenches")
    sub = parser.add_subparsers(dest="command", required=True)
    tables = sub.add_parser("tables", help="write the base-graph table file of the C model")
    tables.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    if args.command == "tables":
        count = write_tables(args.out)
        print(f"{count} base-graph entries written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
