#!/usr/bin/env python3
"""Draw rows for the encoder and rate matcher into dv/mutants.tsv with the draw rules of scripts/mutants.py,
or prove such rows equivalent.

draw:  rows are only appended, so existing rows keep their ids and text. Half the new rows come from the
       rate matcher (control) and half from the encoder (data), each with the mut-dl test set.
equiv: the proof of scripts/mutants.py, with the downlink sources read as well, because that script
       reads only rtl/common, rtl/dec and rtl/ul.
"""
import argparse
import os
import random
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import mutants  # noqa: E402

UNITS = [
    ("rmt", "control", r"rtl/dl/mz_rmt.*\.v$", "mut-dl"),
    ("enc", "data", r"rtl/dl/mz_enc.*\.v$", "mut-dl"),
]


def prove(row):
    folder = os.path.join(mutants.ROOT, "build", "mutants", "equiv_dl", row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        mutants.extract(os.path.join(folder, side), "rtl")
    if not mutants.plant(row, os.path.join(folder, "gate")):
        return False
    top = os.path.splitext(os.path.basename(row["file"]))[0]

    def sources(side):
        return " ".join(sorted(os.path.join(folder, side, "rtl", part, name)
                               for part in ("common", "dec", "ul", "dl")
                               for name in os.listdir(os.path.join(folder, side, "rtl", part))
                               if name.endswith(".v") and "asap7" not in name))
    with open(os.path.join(folder, "check.eqy"), "w") as handle:
        handle.write(mutants.EQY_CONFIG.format(include=os.path.join(folder, "gold", "rtl", "include"), top=top,
                                               gold=sources("gold"), gate=sources("gate")))
    return subprocess.run(["eqy", "-f", "check.eqy"], cwd=folder, stdout=subprocess.DEVNULL,
                          stderr=subprocess.DEVNULL).returncode == 0


def equiv(args):
    rows = [row for row in mutants.read_table() if row["id"] in args.ids and row["file"].startswith("rtl/dl/")]
    for row in rows:
        print(f"{row['id']} {row['file']}:{row['line']} {'proved equivalent' if prove(row) else 'not proved'}",
              flush=True)
    return 0 if rows else 1


def draw(args):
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=10)
    p_equiv = sub.add_parser("equiv")
    p_equiv.add_argument("ids", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "equiv": equiv}[args.command](args)


if __name__ == "__main__":
    random.seed()
    sys.exit(main())
