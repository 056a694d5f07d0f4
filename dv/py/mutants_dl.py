#!/usr/bin/env python3
"""Draw rows for the encoder and rate matcher into dv/mutants.tsv with the draw rules of scripts/mutants.py.

Rows are only appended: existing rows keep their ids and text. Half the new rows come from the rate
matcher (control) and half from the encoder (data), each with the mut-dl test set.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import mutants  # noqa: E402

UNITS = [
    ("rmt", "control", r"rtl/dl/mz_rmt.*\.v$", "mut-dl"),
    ("enc", "data", r"rtl/dl/mz_enc.*\.v$", "mut-dl"),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=10)
    args = parser.parse_args()
    existing = mutants.read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    rows = list(existing)
    per_unit = {"rmt": args.count // 2, "enc": args.count - args.count // 2}
    for unit, kind, pattern, test in UNITS:
        pool = [entry for entry in mutants.candidates(pattern) if tuple(entry.rsplit(":", 1)) not in taken]
        if not pool:
            print(f"no candidate lines for {unit}")
            return 1
        for entry in mutants.shuf(pool, per_unit[unit]):
            path, number = entry.rsplit(":", 1)
            with open(os.path.join(mutants.ROOT, path)) as handle:
                old = handle.read().splitlines()[int(number) - 1]
            rows.append({"id": f"M{len(rows) + 1:02d}", "unit": unit, "kind": kind, "file": path,
                         "line": number, "old": old.strip(), "new": mutants.mutate(old).strip(), "test": test})
    mutants.write_table(rows)
    print(f"{len(rows) - len(existing)} rows drawn: " + " ".join(row["id"] for row in rows[len(existing):]))
    return 0


if __name__ == "__main__":
    random.seed()
    sys.exit(main())
