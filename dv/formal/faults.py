"""Check that every formal proof fails on its planted fault.

Each row of the table names a proof, a file and one text replacement. The replacement is made in a
copy of rtl/ and dv/formal/ under the work folder, and the proof is run there. A fault counts as
caught only when SymbiYosys ends with FAIL, so an error or a time-out is not a kill.
"""

import argparse
import pathlib
import shutil
import subprocess
import sys


def read_table(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            raise SystemExit(f"{path}: expected 6 tab-separated fields: {line!r}")
        rows.append(dict(zip(("proof", "sby", "task", "file", "original", "replacement"), fields)))
    return rows


def plant(tree, row):
    target = tree / row["file"]
    text = target.read_text()
    count = text.count(row["original"])
    if count != 1:
        raise SystemExit(f"{row['proof']}: '{row['original']}' found {count} times in {row['file']}")
    target.write_text(text.replace(row["original"], row["replacement"]))


def run(tree, row, work):
    command = ["sby", "-f", "-d", str(work), row["sby"]]
    if row["task"] != "-":
        command.append(row["task"])
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log = (work / "logfile.txt")
    text = log.read_text() if log.exists() else result.stdout
    if "DONE (FAIL" in text:
        return "KILLED"
    if "DONE (PASS" in text:
        return "SURVIVED"
    return "UNDECIDED"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--only", help="run the mutant of this proof only")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    work = pathlib.Path(args.work).resolve()
    rows = [row for row in read_table(args.table) if not args.only or row["proof"] == args.only]
    failed = 0
    for row in rows:
        tree = work / row["proof"] / "tree"
        if tree.exists():
            shutil.rmtree(tree)
        for folder in ("rtl", "dv/formal"):
            shutil.copytree(root / folder, tree / folder)
        plant(tree, row)
        verdict = run(tree, row, work / row["proof"] / "sby")
        print(f"{verdict:9} {row['proof']}: {row['file']}: {row['replacement']}", flush=True)
        if verdict != "KILLED":
            failed += 1

    if failed or not rows:
        print(f"FAIL formal faults: {failed} of {len(rows)} not caught")
        return 1
    print(f"PASS formal faults: {len(rows)} of {len(rows)} caught")
    return 0


if __name__ == "__main__":
    sys.exit(main())
