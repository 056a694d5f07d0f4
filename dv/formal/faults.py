"""Check that every formal proof fails on its planted fault.

Each row of the table names a proof, a file and one text replacement. The replacement is made in a
copy of rtl/ and dv/formal/ under the work folder, and the proof is run there. A row may give a
depth and an engine, and the copied proof then runs as a bounded check to that depth, which must
reach the fault's counterexample. A fault counts as caught only when SymbiYosys ends with FAIL, so
a bounded run that passes, an error or a time-out is not a kill.
"""

import argparse
import pathlib
import shutil
import subprocess
import sys

FIELDS = ("proof", "sby", "task", "file", "original", "replacement", "depth", "engine")


def read_table(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(FIELDS):
            raise SystemExit(f"{path}: expected {len(FIELDS)} tab-separated fields: {line!r}")
        row = dict(zip(FIELDS, fields))
        if row["depth"] != "-" and (not row["depth"].isdigit() or row["engine"] == "-"):
            raise SystemExit(f"{path}: a bounded row needs a depth and an engine: {line!r}")
        rows.append(row)
    return rows


def bound(path, task, depth, engine):
    """Turn the copied proof of one task into a bounded check with the given engine."""
    lines = []
    section = None
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped
            lines.append(line)
            if section == "[options]":
                lines += ["mode bmc", f"depth {depth}"]
            elif section == "[engines]":
                lines.append(engine)
            continue
        words = stripped.split()
        if words and words[0].endswith(":"):
            if words[0] != task + ":":
                if section in ("[options]", "[engines]"):
                    continue
            words = words[1:]
        if section == "[options]" and words and words[0] in ("mode", "depth"):
            continue
        if section == "[engines]" and words:
            continue
        lines.append(line)
    path.write_text("\n".join(lines) + "\n")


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
        if row["depth"] != "-":
            bound(tree / row["sby"], row["task"], row["depth"], row["engine"])
        verdict = run(tree, row, work / row["proof"] / "sby")
        run_kind = "proof" if row["depth"] == "-" else f"bounded to {row['depth']}"
        print(f"{verdict:9} {row['proof']} ({run_kind}): {row['file']}: {row['replacement']}",
              flush=True)
        if verdict != "KILLED":
            failed += 1

    if failed or not rows:
        print(f"FAIL formal faults: {failed} of {len(rows)} not caught")
        return 1
    print(f"PASS formal faults: {len(rows)} of {len(rows)} caught")
    return 0


if __name__ == "__main__":
    sys.exit(main())
