#!/usr/bin/env python3
"""Vectors of the top-level testbench: every case of top_cases.txt (or the ones named)
written by mz_vectors.py with the seed of its case line, and the base-graph table."""
import argparse
import os
import sys

import mz_vectors

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "top_cases.txt")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default=CASES)
    parser.add_argument("names", nargs="*", help="cases to write (all when none)")
    args = parser.parse_args(argv)

    cases = mz_vectors.read_cases(args.cases)
    unknown = set(args.names) - set(cases)
    if unknown:
        parser.error(f"unknown cases {sorted(unknown)}")
    os.makedirs(args.out, exist_ok=True)
    mz_vectors.write_tables(os.path.join(args.out, "bg_tables.txt"))
    for name in args.names or sorted(cases):
        case = cases[name]
        if "seed" not in case:
            raise ValueError(f"case {name} has no seed")
        job = mz_vectors.write_job(os.path.join(args.out, name), case, case["seed"])
        print(f"{name}: {len(job['tx'])} transmissions, C = {job['seg']['C']}, Zc = {job['seg']['ZC']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
