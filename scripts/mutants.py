#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, run them against their tests, or prove them equivalent.

draw:  picks lines with shuf, half in control logic, and one operator from a fixed list for each.
run:   applies each row to a copy of the tree and runs the row's make target there; a row whose test is
       eqy is proved equivalent instead, and a waived row (at most two) is only counted.
equiv: proves a row's module equal to the unmutated one by eqy.
harness: runs an eqy harness on the faults it must find, then on its own row.
"""
import argparse
import concurrent.futures
import csv
import json
import os
import random
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]
MAX_WAIVED = 2
MUTANT_TIMEOUT = 5400

# UNITS: name, kind, file pattern, make target that must catch the fault
UNITS = [
    ("dct", "control", r"rtl/dec/mz_(dct|dct_ed|dec_edgegen|dec_wrseq|dec_engine)\.v$", "mut-engine"),
    ("ddp", "data", r"rtl/dec/mz_(ddp|dec_shifter|dec_cnu|dec_hbpack)\.v$", "mut-engine"),
    ("fifo", "control", r"rtl/common/mz_fifo\.v$", "sim-mz_fifo"),
    ("crc", "data", r"rtl/common/mz_crc\.v$", "sim-mz_crc"),
    ("cbg", "control", r"rtl/common/mz_cbg_divide\.v$", "sim-mz_cbg_divide"),
    ("jfe", "control", r"rtl/ul/mz_jfe.*\.v$", "mut-top"),
    ("dsp", "control", r"rtl/ul/mz_dsp.*\.v$", "mut-top"),
    ("tbm", "control", r"rtl/ul/mz_tbm.*\.v$", "mut-top"),
    ("dma", "control", r"rtl/ul/mz_dma.*\.v$", "mut-top"),
    ("rrc", "data", r"rtl/ul/mz_rrc.*\.v$", "mut-top"),
    ("hcb", "data", r"rtl/ul/mz_hcb.*\.v$", "mut-top"),
    ("opk", "data", r"rtl/ul/mz_opk.*\.v$", "mut-top"),
    ("enc", "data", r"rtl/dl/mz_enc.*\.v$", "mut-dl"),
    ("rmt", "control", r"rtl/dl/mz_rmt.*\.v$", "mut-dl"),
    # SOR's walk and its buffer and request control, and its transposer and packer
    ("sor", "control", r"rtl/ul/mz_sor(_walk)?\.v$", "mut-sor"),
    ("sor", "data", r"rtl/ul/mz_sor_(tps|pack)\.v$", "mut-sor"),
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
            path, line = entry.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                old = handle.read().splitlines()[int(line) - 1]
            unit, test = owner[entry]
            # Numbers continue after the highest in the table, because a row that left it keeps its number
            number = max((int(row["id"][1:]) for row in rows), default=0) + 1
            rows.append({"id": f"M{number:02d}", "unit": unit, "kind": kind, "file": path,
                         "line": line, "old": old.strip(), "new": mutate(old).strip(), "test": test})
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
    # Vectors and C model libraries already made by make test are reused; make remakes them if their
    # sources are newer
    for part in ("vectors", "engine_tb", os.path.join("sim", "dpi")):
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
        # test's own length; the testbench's cycle watchdog still ends a hung mutant. A run ends at its
        # first error, which is all that a kill needs.
        status = subprocess.run(["make", "-C", copy, f"SIM_TIMEOUT={MUTANT_TIMEOUT}", "FIRST_ERROR=1", row["test"]],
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
    # The proof of the largest module first, because it takes the longest
    proofs = sorted((row for row in rows if row["test"] == "eqy"),
                    key=lambda row: -os.path.getsize(os.path.join(ROOT, row["file"])))

    def timed(task, row):
        start = time.monotonic()
        verdict = task(row)
        return verdict, time.monotonic() - start

    # The proofs are the longest rows, so they start first and the simulations fill the other jobs
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(timed, lambda row: "proved equivalent" if prove_any(row) else "not proved", row)
                   for row in proofs}
        futures.update({row["id"]: pool.submit(timed, lambda row: run_one(row, work), row) for row in simulated})
        results = {ident: future.result() for ident, future in futures.items()}
    verdicts = {ident: verdict for ident, (verdict, _) in results.items()}
    verdicts.update({row["id"]: "waived" for row in rows if row["test"] == "waived"})
    bad = 0
    for row in rows:
        verdict = verdicts[row["id"]]
        good = verdict in ("killed", "proved equivalent", "waived")
        known = not good and row["id"] in args.known
        bad += not good and not known
        flag = "" if good else (" (known)" if known else " FAIL")
        took = f" ({results[row['id']][1]:.0f} s)" if row["id"] in results else ""
        print(f"{row['id']} {row['unit']:5} {row['file']}:{row['line']} {verdict}{flag}{took}")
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


# EQUIVALENCE BY EQY
# A row whose test is eqy is proved equal to the product by eqy, on the module that holds its line or on
# the harness's top. The modules below it are black boxes, the same in both copies, unless the harness
# flattens them in. eqy cuts both copies at every net that they share by name, and proves each part
# first by induction over one step and, where that is undecided, by PDR. Gold registers start unknown,
# and an unknown gold value is compared with nothing, so a register is compared from its reset on.
#
# The harness dv/mutants/ID.txt, where a row has one, holds one setting a line:
#   top MODULE              the module proved (the row's own module by default)
#   flatten MODULE ...      submodules read whole and flattened into the top
#   nomatch NET ...         nets left out of the cut, so that the part which holds them also holds the
#                           state that they depend on; a name may be a pattern (*), or a regular
#                           expression between slashes, which the wrapper's instance name does not prefix
#   valid VALID FIELD ...   output fields compared only while VALID is high; VALID itself is compared
#                           through its complement, a net of its own, so that no cut falls on it
#   uncut PORT ...          outputs compared through their complement likewise, because eqy always cuts
#                           at a port, and a port that is another name of an internal net would cut it
#   bits                    one part per bit, where a wide net's whole cone in one part is slower
#   merge                   equal cells merged and memories kept whole on reading, where no black box
#                           shares a comparison
#   fails ID | FILE LINE    a fault that the proof must find: a table row, or a line whose old and new
#                           text follow on the next two lines, each after a tab

EQY_CONFIG = """[gold]
{gold}
[gate]
{gate}
{nomatch}{collect}[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
"""

# No opt_merge: a comparison that a state machine shares with the pin of a black box would take the cut
# at that pin into the state machine
READ_SCRIPT = """verilog_defaults -add -I {include}
{library}read_verilog {sources}
hierarchy -check -top {top}
proc
flatten
opt_expr -keepdc
opt_clean
memory -nomap
memory_map
opt_clean
"""

# With merging and memories kept whole, for a harness that names it: the parts of a wide gather are
# then decided in seconds where mapped memories took minutes
MERGED_SCRIPT = """verilog_defaults -add -I {include}
{library}read_verilog {sources}
prep -top {top} -flatten
"""

PORTS_SCRIPT = """verilog_defaults -add -I {include}
{library}read_verilog {sources}
hierarchy -top {top}
proc
write_json {output}
"""


def read_harness(ident, base):
    path = os.path.join(base, "dv", "mutants", ident + ".txt")
    settings = {"top": None, "flatten": [], "nomatch": [], "valid": [], "uncut": [], "fails": [], "bits": False, "merge": False}
    if not os.path.exists(path):
        return settings
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    index = 0
    while index < len(lines):
        line = lines[index]
        index += 1
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        key, _, value = line.strip().partition(" ")
        if key == "top":
            settings["top"] = value.strip()
        elif key in ("bits", "merge"):
            settings[key] = True
        elif key in ("flatten", "nomatch", "uncut"):
            settings[key] += value.split()
        elif key == "valid":
            words = value.split()
            settings["valid"].append((words[0], words[1:]))
        elif key == "fails":
            words = value.split()
            if len(words) == 1:
                settings["fails"].append(words[0])
            else:
                # A planted fault: its old and new lines follow, each after a tab
                old, new = lines[index][1:], lines[index + 1][1:]
                index += 2
                settings["fails"].append({"id": f"{words[0]}:{words[1]}", "file": words[0], "line": words[1],
                                          "old": old.strip(), "new": new.strip()})
        else:
            raise ValueError(f"{path}: unparsed line {line!r}")
    return settings


def module_file(rtl, module):
    found = [os.path.join(rtl, part, module + ".v") for part in ("common", "dec", "ul", "dl")
             if os.path.exists(os.path.join(rtl, part, module + ".v"))]
    if len(found) != 1:
        raise ValueError(f"no single file holds module {module}")
    return found[0]


def write_wrapper(folder, top, ports, valid, uncut):
    """A top over the module that leaves each qualified field unknown while its valid is low, and gives
    each valid inverted, so that the valid's own net is no port and stays out of the cut."""
    qualified = {}
    for flag, fields in valid:
        for field in [flag] + fields:
            if field not in ports or ports[field][0] != "output":
                raise ValueError(f"valid {flag}: {field} is not an output of {top}")
        qualified.update({field: flag for field in fields})
    flags = {flag for flag, _ in valid} | set(uncut)
    for name in uncut:
        if name not in ports or ports[name][0] != "output":
            raise ValueError(f"uncut {name}: not an output of {top}")
    declared = []
    body = []
    connections = []
    for name, (direction, width) in ports.items():
        if name in flags:
            declared.append(f"    output wire [{width - 1}:0] not_{name}")
            body.append(f"  wire [{width - 1}:0] {name};")
            body.append(f"  assign not_{name} = ~{name};")
            connections.append(f"      .{name}({name})")
        elif name in qualified:
            declared.append(f"    output wire [{width - 1}:0] {name}")
            body.append(f"  wire [{width - 1}:0] field_{name};")
            body.append(f"  assign {name} = {qualified[name]} ? field_{name} : {{{width}{{1'bx}}}};")
            connections.append(f"      .{name}(field_{name})")
        else:
            declared.append(f"    {direction} wire [{width - 1}:0] {name}")
            connections.append(f"      .{name}({name})")
    lines = [f"module {top}_eqy (", ",\n".join(declared), ");", ""] + body
    lines += ["", f"  {top} product (", ",\n".join(connections), "  );", "", "endmodule", ""]
    path = os.path.join(folder, "wrapper.v")
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return path


def prove(row, harness_id=None, label="equiv"):
    """Prove a row's fault equal to the product by eqy. Returns PASS, FAIL (a part that is not equal), or
    another word for a run that decided nothing."""
    harness_id = harness_id or row["id"]
    name = row["id"] if harness_id == row["id"] else f"{harness_id}-{re.sub(r'[^A-Za-z0-9]', '_', row['id'])}"
    folder = os.path.join(ROOT, "build", "mutants", label, name)
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        extract(os.path.join(folder, side), "rtl", "dv/mutants")
    settings = read_harness(harness_id, os.path.join(folder, "gold"))
    if not plant(row, os.path.join(folder, "gate")):
        return "LINE GONE"
    top = settings["top"] or os.path.splitext(os.path.basename(row["file"]))[0]
    include = os.path.join(folder, "gold", "rtl", "include")

    # The top and the flattened modules are read whole, and the modules that they instantiate as black
    # boxes, one module sitting in each file
    def parts(side):
        rtl = os.path.join(folder, side, "rtl")
        modules = [top] + settings["flatten"]
        whole = [module_file(rtl, module) for module in modules]
        children = set()
        for path in whole:
            with open(path) as handle:
                children |= set(re.findall(r"^\s*(mz_\w+)\s*(?:#\s*\(|\w+\s*\()", handle.read(), re.M))
        # A name without a file is a parameter check that instantiates a missing module on purpose
        library = sorted(os.path.join(rtl, part, module + ".v") for module in children - set(modules)
                         for part in ("common", "dec", "ul", "dl")
                         if os.path.exists(os.path.join(rtl, part, module + ".v")))
        return whole, f"read_verilog -lib {' '.join(library)}\n" if library else ""

    with open(os.path.join(folder, "eqy.log"), "w") as log:
        proved = top
        wrapper = []
        if settings["valid"] or settings["uncut"]:
            whole, library = parts("gold")
            with open(os.path.join(folder, "ports.ys"), "w") as handle:
                handle.write(PORTS_SCRIPT.format(include=include, library=library, sources=" ".join(whole),
                                                 top=top, output=os.path.join(folder, "ports.json")))
            if subprocess.run(["yosys", "-q", "-s", "ports.ys"], cwd=folder, stdout=log,
                              stderr=subprocess.STDOUT).returncode != 0:
                return "ERROR"
            with open(os.path.join(folder, "ports.json")) as handle:
                described = json.load(handle)["modules"][top]["ports"]
            ports = {port: (value["direction"], len(value["bits"])) for port, value in described.items()}
            wrapper = [write_wrapper(folder, top, ports, settings["valid"], settings["uncut"])]
            proved = top + "_eqy"
        scripts = {}
        for side in ("gold", "gate"):
            whole, library = parts(side)
            scripts[side] = (MERGED_SCRIPT if settings["merge"] else READ_SCRIPT).format(include=include, library=library,
                                               sources=" ".join(wrapper + whole), top=proved)
        # Inside the wrapper the module's nets sit below its instance. A valid, and each field and its
        # masked value, differ between the copies where the field is not compared, so none is cut.
        nets = list(settings["nomatch"])
        if wrapper:
            nets = [net if net.startswith(("/", "*")) else f"product.{net}" for net in nets]
            for flag, fields in settings["valid"]:
                nets += [flag, f"product.{flag}"] + [f"{prefix}{field}" for field in fields
                                                     for prefix in ("field_", "product.")]
            nets += [name for port in settings["uncut"] for name in (port, f"product.{port}")]
        nomatch = ""
        if nets:
            nomatch = "[match *]\n" + "".join(f"gold-nomatch {net}\n" for net in nets) + "\n"
        with open(os.path.join(folder, "check.eqy"), "w") as handle:
            collect = "" if settings["bits"] else "[collect *]\njoin *\n\n"
            handle.write(EQY_CONFIG.format(gold=scripts["gold"], gate=scripts["gate"], nomatch=nomatch,
                                           collect=collect))
        try:
            code = subprocess.run(["eqy", "-f", "check.eqy"], cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=MUTANT_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return "TIMEOUT"
    with open(os.path.join(folder, "eqy.log")) as handle:
        text = handle.read()
    if code == 0 and "Successfully proved designs equivalent" in text:
        return "PASS"
    # A part shown unequal is a failure of the proof; any other end decided nothing
    if "partitions not equivalent" in text:
        return "FAIL"
    return "UNKNOWN"


def verdict(row, harness_id=None, label="equiv"):
    try:
        return prove(row, harness_id, label)
    except (OSError, ValueError, KeyError) as error:
        print(f"{row['id']}: {error}")
        return "ERROR"


def prove_any(row):
    return verdict(row) == "PASS"


def harness_check(args):
    """Run each harness on the faults that its proof must find (FAIL), then on its own row (PASS)."""
    table = {row["id"]: row for row in read_table()}
    bad = 0
    for ident in args.ids:
        settings = read_harness(ident, ROOT)
        for fault in settings["fails"]:
            row = table[fault] if isinstance(fault, str) else fault
            result = verdict(row, ident, "harness")
            bad += result != "FAIL"
            print(f"{ident} harness on {row['file']}:{row['line']}"
                  + (f" ({row['id']})" if isinstance(fault, str) else "") + f": {result}"
                  + ("" if result == "FAIL" else " (the proof must find this fault)"))
        # A folder of its own, so that a run of the table's proofs may go on beside it
        result = verdict(table[ident], label="harness")
        bad += result != "PASS"
        print(f"{ident} harness on its own fault: {result}")
    return 1 if bad else 0


def equiv(args):
    rows = [row for row in read_table() if row["id"] in args.ids]
    results = [(row, prove_any(row)) for row in rows]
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
    p_harness = sub.add_parser("harness", help="check the eqy harnesses of rows: their faults fail, their row passes")
    p_harness.add_argument("ids", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv, "harness": harness_check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
