#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, run them against their tests, or prove them equivalent.

draw:  picks lines with shuf, half in control logic, and one operator from a fixed list for each.
run:   applies each row to a copy of the tree and runs the row's make target there; a row whose test is
       eqy is proved equivalent instead, and a waived row (at most two) is only counted.
equiv: proves a row's module equal to the unmutated one.
"""
import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]
MAX_WAIVED = 2
MUTANT_TIMEOUT = 5400

# UNITS: name, kind, file pattern, make target that must catch the fault
UNITS = [
    ("dct", "control", r"rtl/dec/mz_(dct|dec_edgegen|dec_wrseq|dec_engine)\.v$", "mut-engine"),
    ("ddp", "data", r"rtl/dec/mz_(ddp|dec_shifter|dec_cnu|dec_hbpack)\.v$", "mut-engine"),
    ("fifo", "control", r"rtl/common/mz_fifo\.v$", "sim-mz_fifo"),
    ("crc", "data", r"rtl/common/mz_crc\.v$", "sim-mz_crc"),
    ("jfe", "control", r"rtl/ul/mz_jfe.*\.v$", "mut-top"),
    ("dsp", "control", r"rtl/ul/mz_dsp.*\.v$", "mut-top"),
    ("tbm", "control", r"rtl/ul/mz_tbm.*\.v$", "mut-top"),
    ("dma", "control", r"rtl/ul/mz_dma.*\.v$", "mut-top"),
    ("rrc", "data", r"rtl/ul/mz_rrc.*\.v$", "mut-top"),
    ("hcb", "data", r"rtl/ul/mz_hcb.*\.v$", "mut-top"),
    ("opk", "data", r"rtl/ul/mz_opk.*\.v$", "mut-top"),
    ("enc", "data", r"rtl/dl/mz_enc.*\.v$", "mut-dl"),
    ("rmt", "control", r"rtl/dl/mz_rmt.*\.v$", "mut-dl"),
]

# OPERATORS: a fixed list of (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])\s<\s", " <= "),
    (r"(?<![<>=!-])\s>\s", " >= "),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\w)\]])\s&\s(?=[\w(~!{])", " | "),
    (r"(?<=[\w)\]])\s\|\s(?=[\w(~!{])", " & "),
    (r"(?<=[\w)\]])\s\^\s(?=[\w(~!{])", " | "),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
]

SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar|module|endmodule|\*|/\*)")


def candidates(pattern):
    rows = []
    for folder, _, files in os.walk(os.path.join(ROOT, "rtl")):
        for name in sorted(files):
            path = os.path.relpath(os.path.join(folder, name), ROOT)
            if not re.search(pattern, path):
                continue
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//")[0]
                    if SKIP.match(text) or not code.strip():
                        continue
                    if any(re.search(op, code) for op, _ in OPERATORS):
                        rows.append(f"{path}:{number}")
    return rows


def shuf(lines, count):
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    code = text.split("//")[0]
    choices = [(op, new) for op, new in OPERATORS if re.search(op, code)]
    op, new = random.choice(choices)
    matches = list(re.finditer(op, code))
    match = random.choice(matches)
    return text[:match.start()] + new + text[match.end():]


def draw(args):
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    rows = list(existing)
    per_kind = {"control": args.count // 2, "data": args.count - args.count // 2}
    for kind, count in per_kind.items():
        pool = []
        owner = {}
        for unit, unit_kind, pattern, test in UNITS:
            if unit_kind != kind or (args.units and unit not in args.units):
                continue
            for entry in candidates(pattern):
                if tuple(entry.rsplit(":", 1)) not in taken:
                    pool.append(entry)
                    owner[entry] = (unit, test)
        for entry in shuf(pool, count):
            path, number = entry.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                old = handle.read().splitlines()[int(number) - 1]
            unit, test = owner[entry]
            rows.append({"id": f"M{len(rows) + 1:02d}", "unit": unit, "kind": kind, "file": path,
                         "line": number, "old": old.strip(), "new": mutate(old).strip(), "test": test})
    write_table(rows)
    print(f"{len(rows) - len(existing)} rows drawn, {len(rows)} in the table")
    return 0


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of the tree\n")
        handle.write("# by scripts/mutants.py run, never in the product. The test named must fail on it, a row\n")
        handle.write("# marked eqy is proved equal to the product instead, and a waived row gives its reason.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n", restval="")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Index of the row's line, following it when edits above have moved it; None when it is gone or
    cannot be told apart from an equal line."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    # A moved line is followed only when its text is unique in the file, because the nearest of
    # several equal lines may be another statement
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def extract(folder, *paths):
    """Write the committed tree, or the given parts of it, into folder."""
    os.makedirs(folder)
    archive = subprocess.run(["git", "-C", ROOT, "archive", "HEAD", *paths], capture_output=True,
                             check=True).stdout
    subprocess.run(["tar", "-x", "-C", folder], input=archive, check=True)


def plant(row, folder):
    """Apply the row's fault to its file below folder; False when its line is gone."""
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, row)
    if number is None:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, work):
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    # The copy is the committed tree, so that work in progress never decides a verdict
    extract(copy)
    # Vectors already made by make test are reused; make remakes them if their sources are newer
    for part in ("vectors", "engine_tb"):
        made = os.path.join(ROOT, "build", part)
        if os.path.isdir(made):
            shutil.copytree(made, os.path.join(copy, "build", part), symlinks=True)
    if not plant(row, copy):
        shutil.rmtree(copy, ignore_errors=True)
        return "line gone"
    log = os.path.join(work, row["id"] + ".log")
    with open(log, "w") as handle:
        # The elaboration check first, so that a mutant that does not build is never counted as killed
        built = subprocess.run(["make", "-C", copy, "compile-check"], stdout=handle,
                               stderr=subprocess.STDOUT).returncode == 0
        # Copies run side by side on a loaded machine, so the wall-clock limit is raised well past a
        # test's own length; the testbench's cycle watchdog still ends a hung mutant
        status = subprocess.run(["make", "-C", copy, f"SIM_TIMEOUT={MUTANT_TIMEOUT}", row["test"]],
                                stdout=handle, stderr=subprocess.STDOUT).returncode if built else None
    # A run stopped by the wall-clock limit is no kill; only the testbench's own checks count
    codes = [open(os.path.join(folder, name)).read().strip()
             for folder in [os.path.join(copy, "build", "sim")] if os.path.isdir(folder)
             for name in os.listdir(folder) if name.endswith(".rc")]
    shutil.rmtree(copy, ignore_errors=True)
    if status is None:
        return "build error"
    if status and "124" in codes:
        return "timed out"
    return "survived" if status == 0 else "killed"


def run(args):
    """Simulate each selected row against its test, prove the rows marked eqy, and count the waived ones."""
    rows = [row for row in read_table() if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutant rows selected")
        return 1
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    simulated = [row for row in rows if row["test"] not in ("eqy", "waived")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = dict(zip((row["id"] for row in simulated), pool.map(lambda row: run_one(row, work), simulated)))
        proofs = list(pool.map(lambda row: (row["id"], prove(row)), [row for row in rows if row["test"] == "eqy"]))
    verdicts.update({ident: "proved equivalent" if proved else "not proved" for ident, proved in proofs})
    verdicts.update({row["id"]: "waived" for row in rows if row["test"] == "waived"})
    bad = 0
    for row in rows:
        verdict = verdicts[row["id"]]
        good = verdict in ("killed", "proved equivalent", "waived")
        known = not good and row["id"] in args.known
        bad += not good and not known
        flag = "" if good else (" (known)" if known else " FAIL")
        print(f"{row['id']} {row['unit']:5} {row['file']}:{row['line']} {verdict}{flag}")
    waived = sum(verdict == "waived" for verdict in verdicts.values())
    killed = sum(verdict == "killed" for verdict in verdicts.values())
    proved = sum(verdict == "proved equivalent" for verdict in verdicts.values())
    others = sorted({verdict for verdict in verdicts.values()} - {"killed", "proved equivalent", "waived"})
    print(f"{len(rows)} rows: {killed} killed, {proved} proved equivalent, {waived} waived"
          + "".join(f", {sum(v == verdict for v in verdicts.values())} {verdict}" for verdict in others))
    if waived > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} rows waived")
        bad += 1
    return 1 if bad else 0


EQY_CONFIG = """[gold]
read_verilog -I {include} {gold}
prep -top {top}

[gate]
read_verilog -I {include} {gate}
prep -top {top}

{nomatch}[strategy sat]
use sat
depth 1
"""


def prove(row):
    """Prove a row's module equal to the unmutated one; True when eqy proves it."""
    folder = os.path.join(ROOT, "build", "mutants", "equiv", row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        extract(os.path.join(folder, side), "rtl")
    if not plant(row, os.path.join(folder, "gate")):
        return False
    top = os.path.splitext(os.path.basename(row["file"]))[0]

    # Every RTL file is read, so that a module keeps its submodules
    def sources(side):
        return " ".join(sorted(os.path.join(folder, side, "rtl", part, name)
                               for part in ("common", "dec", "ul", "dl")
                               for name in os.listdir(os.path.join(folder, side, "rtl", part))
                               if name.endswith(".v") and "asap7" not in name))
    # A note may name nets that the proof leaves unmatched ("unmatched: a b"), where the fault sits on a net
    # whose value differs although every output agrees
    unmatched = re.search(r"unmatched: ([\w* ]+)", row.get("note", ""))
    nomatch = ""
    if unmatched:
        nomatch = f"[match {top}]\n" + "".join(f"gold-nomatch {net}\n" for net in unmatched.group(1).split()) + "\n"
    with open(os.path.join(folder, "check.eqy"), "w") as handle:
        handle.write(EQY_CONFIG.format(include=os.path.join(folder, "gold", "rtl", "include"), top=top,
                                       gold=sources("gold"), gate=sources("gate"), nomatch=nomatch))
    return subprocess.run(["eqy", "-f", "check.eqy"], cwd=folder, stdout=subprocess.DEVNULL,
                          stderr=subprocess.DEVNULL).returncode == 0


def equiv(args):
    rows = [row for row in read_table() if row["id"] in args.ids]
    results = [(row, prove(row)) for row in rows]
    for row, proved in results:
        print(f"{row['id']} {row['file']}:{row['line']} {'proved equivalent' if proved else 'not proved'}")
    return 0 if rows and all(proved for _, proved in results) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--units", nargs="*", default=[], help="draw only from these units")
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", nargs="*", default=[])
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--ids", nargs="*", default=[])
    p_run.add_argument("--known", nargs="*", default=[], help="rows that survive today, in the known-issues list")
    p_equiv = sub.add_parser("equiv")
    p_equiv.add_argument("ids", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
