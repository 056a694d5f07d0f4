#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, run them against their tests, or prove them equivalent.

draw:  picks lines with shuf, half in control logic, and one operator from a fixed list for each.
run:   applies each row to a copy of the tree and runs the row's make target there; a row whose test is
       eqy or seq is proved equivalent instead, and a waived row (at most two) is only counted.
equiv: proves a row's module equal to the unmutated one, by eqy, or by a sequential miter for a seq row.
miter: runs a seq harness on the faults it must find, then on its own row.
"""
import argparse
import concurrent.futures
import csv
import fnmatch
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
        handle.write("# marked eqy or seq is proved equal to the product instead, and a waived row gives its reason.\n")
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
    simulated = [row for row in rows if row["test"] not in ("eqy", "seq", "waived")]
    # The proof of the largest module first, because it takes the longest
    proofs = sorted((row for row in rows if row["test"] in ("eqy", "seq")),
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


EQY_CONFIG = """[gold]
{gold_lib}read_verilog -I {include} {gold}
prep -top {top}

[gate]
{gate_lib}read_verilog -I {include} {gate}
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

    # Only the module that holds the line is proved. The modules that it instantiates are read as
    # black boxes, which are the same in both copies, so their outputs are common inputs of the proof
    # and their inputs are compared like the module's outputs.
    def sources(side):
        return sorted(os.path.join(folder, side, "rtl", part, name)
                      for part in ("common", "dec", "ul", "dl")
                      for name in os.listdir(os.path.join(folder, side, "rtl", part))
                      if name.endswith(".v") and "asap7" not in name)

    def own(side):
        return os.path.join(folder, side, row["file"])

    # The files of the modules that it instantiates, one module sitting in each
    with open(own("gold")) as handle:
        children = set(re.findall(r"^\s*(mz_\w+)\s*(?:#\s*\(|\w+\s*\()", handle.read(), re.M))

    def library(side):
        paths = [path for path in sources(side) if path != own(side)
                 and os.path.splitext(os.path.basename(path))[0] in children]
        include = os.path.join(folder, "gold", "rtl", "include")
        return f"read_verilog -I {include} -lib {' '.join(paths)}\n" if paths else ""
    # A note may name nets that the proof leaves unmatched ("unmatched: a b"), where the fault sits on a net
    # whose value differs although every output agrees
    unmatched = re.search(r"unmatched: ([\w* ]+)", row.get("note", ""))
    nomatch = ""
    if unmatched:
        nomatch = f"[match {top}]\n" + "".join(f"gold-nomatch {net}\n" for net in unmatched.group(1).split()) + "\n"
    with open(os.path.join(folder, "check.eqy"), "w") as handle:
        handle.write(EQY_CONFIG.format(include=os.path.join(folder, "gold", "rtl", "include"), top=top,
                                       gold=own("gold"), gate=own("gate"), gold_lib=library("gold"),
                                       gate_lib=library("gate"), nomatch=nomatch))
    return subprocess.run(["eqy", "-f", "check.eqy"], cwd=folder, stdout=subprocess.DEVNULL,
                          stderr=subprocess.DEVNULL).returncode == 0


# SEQUENTIAL MITER
# A row whose test is seq is proved by a miter of two flattened copies of the harness's top, the product
# (gold) and the mutant (gate), on common inputs from a common reset. Every register of both copies is
# cut out and held in the miter. A register outside the differ list is held once for both copies, and
# the miter asserts in every cycle that both copies compute the same next value, reset and reset value
# for it, so by induction it holds the same value in two separate copies. A register in the differ list
# is held twice, once a copy. The outputs are asserted equal, and the harness's lemmas relate the
# registers held twice. An undefined constant or undriven net is zero in both copies, because the solver
# would otherwise choose it apart in each, and an array read past its end gives zeros in the solver.
#
# The harness dv/mutants/ID.txt holds one setting a line:
#   top MODULE              the module flattened on both sides (the row's own module by default)
#   engine WORDS            the sby engine line (smtbmc bitwuzla by default)
#   depth N                 the induction depth (2 by default), or the bound of a bmc run
#   mode bmc                a bounded search for a fault that is not equal, which never proves a row
#   differ REG ...          registers held once a copy, the mutant's own register among them; a name
#                           may be a pattern (*), and !PATTERN takes registers out again
#   valid VALID FIELD ...   output fields compared only while the product's VALID is high
#   lemma EXPR              an assertion over gold_NAME and gate_NAME, proved with the rest
#   fails ID | FILE LINE    a fault that the miter must find: a table row, or a line whose old and new
#                           text follow on the next two lines, each after a tab
#   expect fail             the row's own fault is not equal to the product, and the miter must show it

SEQ_SCRIPT = """verilog_defaults -add -I {include}
read_verilog {source}
hierarchy -check -top {top} {libdirs}
proc
flatten
memory -nomap
memory_map
opt_clean
setundef -undriven -zero
write_json {side}_flat.json
expose -evert-dff t:$dff t:$adff
opt_clean
rename {top} {top}_{side}
write_rtlil {side}.il
write_json {side}.json
"""

SEQ_SBY = """[options]
mode {mode}
depth {depth}

[engines]
{engine}

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal miter.v
prep -flatten -top mz_miter

[files]
gold.il
gate.il
miter.v
"""

REGISTER_TYPES = {"$dff", "$adff"}


def read_harness(ident, base):
    path = os.path.join(base, "dv", "mutants", ident + ".txt")
    settings = {"top": None, "engine": "smtbmc bitwuzla", "depth": "2", "differ": [], "valid": [],
                "lemma": [], "fails": [], "expect": "pass", "mode": "prove"}
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    index = 0
    while index < len(lines):
        line = lines[index]
        index += 1
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        key, _, value = line.strip().partition(" ")
        if key in ("top", "engine", "depth", "expect", "mode"):
            settings[key] = value.strip()
        elif key == "differ":
            settings["differ"] += value.split()
        elif key == "valid":
            words = value.split()
            settings["valid"].append((words[0], words[1:]))
        elif key == "lemma":
            settings["lemma"].append(value.strip())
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


def signal_name(name):
    return re.sub(r"\W", "_", name)


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " "


def module_ports(path, module):
    with open(path) as handle:
        design = json.load(handle)
    ports = design["modules"][module]["ports"]
    return {name: (port["direction"], len(port["bits"])) for name, port in ports.items()}


def check_registers(path, module):
    """Refuse a flattened copy whose registers are not all flops on the rising edge of clk, with at most
    an asynchronous reset, which are what the miter's own registers model."""
    with open(path) as handle:
        design = json.load(handle)["modules"][module]
    clock = design["ports"]["clk"]["bits"]
    for name, cell in design["cells"].items():
        kind = cell["type"]
        if kind.startswith("$") and ("dff" in kind or "latch" in kind or kind in ("$ff", "$sr", "$mem", "$mem_v2")):
            if (kind not in REGISTER_TYPES or int(cell["parameters"].get("CLK_POLARITY", "1"), 2) != 1
                    or cell["connections"]["CLK"] != clock):
                raise ValueError(f"{module}: register {name} of type {kind} is not modelled by the miter")


def write_miter(folder, top, settings, ports, original):
    """Write miter.v over the cut copies, from the ports of each copy and the module's own ports."""
    gold, gate = ports
    if gold != gate:
        raise ValueError(f"the copies differ in their ports: {sorted(set(gold).symmetric_difference(gate))[:8]}")
    names = {}
    for name in gold:
        names.setdefault(signal_name(name), []).append(name)
    clashes = [name for name, group in names.items() if len(group) > 1]
    if clashes:
        raise ValueError(f"port names clash after renaming: {clashes[:4]}")
    inputs = [name for name in gold if name in original and gold[name][0] == "input"]
    outputs = [name for name in gold if name in original and gold[name][0] == "output"]
    registers = [name[:-2] for name in gold if name not in original and name.endswith(".q")]
    # Names in the differ list may be patterns, and a name after ! takes registers out of it again
    differ = set()
    for pattern in settings["differ"]:
        matched = fnmatch.filter(registers, pattern.lstrip("!"))
        if not matched:
            raise ValueError(f"differ {pattern} names no register of {top}")
        differ = differ - set(matched) if pattern.startswith("!") else differ | set(matched)
    qualified = {}
    for valid, fields in settings["valid"]:
        for field in fields:
            if field not in outputs or valid not in outputs:
                raise ValueError(f"valid {valid} {field}: not an output of {top}")
            qualified[field] = valid
    if set(original) - set(inputs) - set(outputs) or "rst_n" not in inputs or "clk" not in inputs:
        raise ValueError(f"{top}: ports not modelled, or no clk and rst_n")

    def width(name):
        return f"[{gold[name][1] - 1}:0]"

    pins = {register: [part for part in ("d", "r", "v") if f"{register}.{part}" in gold] for register in registers}
    for register in registers:
        if "d" not in pins[register]:
            raise ValueError(f"register {register} has no data pin")
    lines = ["module mz_miter (", ",\n".join(f"    input wire {width(name)} {signal_name(name)}" for name in inputs),
             ");", ""]
    for side in ("gold", "gate"):
        for name in outputs:
            lines.append(f"  wire {width(name)} {side}_port_{signal_name(name)};")
        for register in registers:
            base = signal_name(register)
            lines.append(f"  wire {width(register + '.q')} {side}_{base};")
            lines += [f"  wire {width(register + '.' + part)} {side}_{base}__{part};" for part in pins[register]]

    # Registers: one for both copies, or one a copy for those in the differ list
    lines.append("")
    for register in registers:
        base = signal_name(register)
        held = ["gold", "gate"] if register in differ else ["gold"]
        # An asynchronous reset shows its value at once and is sampled at the edge, as async2sync models it
        for side in held:
            state = f"{side}_{base}__state" if register in differ else f"{base}__state"
            lines.append(f"  reg {width(register + '.q')} {state};")
            if "r" in pins[register]:
                lines.append(f"  always @(posedge clk) {state} <= {side}_{base}__r ? {side}_{base}__v : {side}_{base}__d;")
            else:
                lines.append(f"  always @(posedge clk) {state} <= {side}_{base}__d;")
        for side in ("gold", "gate"):
            state = f"{side}_{base}__state" if register in differ else f"{base}__state"
            if "r" in pins[register]:
                lines.append(f"  assign {side}_{base} = {side}_{base}__r ? {side}_{base}__v : {state};")
            else:
                lines.append(f"  assign {side}_{base} = {state};")

    for side in ("gold", "gate"):
        connections = [f"      .{escaped(name)}({signal_name(name)})" for name in inputs]
        connections += [f"      .{escaped(name)}({side}_port_{signal_name(name)})" for name in outputs]
        for register in registers:
            base = signal_name(register)
            connections.append(f"      .{escaped(register + '.q')}({side}_{base})")
            connections += [f"      .{escaped(register + '.' + part)}({side}_{base}__{part})"
                            for part in pins[register]]
        lines += ["", f"  {top}_{side} {side} (", ",\n".join(connections), "  );"]

    # Both copies start from the same state, in reset; a reset value of their own shows at once
    lines += ["", "  always @(*) begin", "    if ($initstate) assume (!rst_n);"]
    lines += [f"    if ($initstate) assume (gold_{signal_name(register)}__state == gate_{signal_name(register)}__state);"
              for register in registers if register in differ]
    for name in outputs:
        check = f"gold_port_{signal_name(name)} == gate_port_{signal_name(name)}"
        if name in qualified:
            lines.append(f"    if (gold_port_{signal_name(qualified[name])}) assert ({check});")
        else:
            lines.append(f"    assert ({check});")
    for register in registers:
        if register not in differ:
            base = signal_name(register)
            lines += [f"    assert (gold_{base}__{part} == gate_{base}__{part});" for part in pins[register]]
    lines += [f"    assert ({lemma});" for lemma in settings["lemma"]]
    lines += ["  end", "", "endmodule", ""]
    with open(os.path.join(folder, "miter.v"), "w") as handle:
        handle.write("\n".join(lines))
    return len(outputs), len(registers), len(differ)


def seq_folder(row, harness_id, label):
    name = row["id"] if harness_id == row["id"] else f"{harness_id}-{signal_name(row['id'])}"
    return os.path.join(ROOT, "build", "mutants", label, name)


def prove_seq(row, harness_id=None, label="seq"):
    """Prove a row's fault equal to the product by the sequential miter of its harness. Returns PASS, FAIL
    (a trace from reset on which an assertion fails), or another word for a run that decided nothing."""
    harness_id = harness_id or row["id"]
    folder = seq_folder(row, harness_id, label)
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        extract(os.path.join(folder, side), "rtl", "dv/mutants")
    settings = read_harness(harness_id, os.path.join(folder, "gold"))
    if not plant(row, os.path.join(folder, "gate")):
        return "LINE GONE"
    top = settings["top"] or os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(folder, "seq.log"), "w") as log:
        # The top's file is read, and each submodule from the file of its name, one module sitting in each
        for side in ("gold", "gate"):
            rtl = os.path.join(folder, side, "rtl")
            found = [os.path.join(rtl, part, top + ".v") for part in ("common", "dec", "ul", "dl")
                     if os.path.exists(os.path.join(rtl, part, top + ".v"))]
            if len(found) != 1:
                return "ERROR"
            with open(os.path.join(folder, side + ".ys"), "w") as handle:
                handle.write(SEQ_SCRIPT.format(
                    include=os.path.join(rtl, "include"), source=found[0], top=top, side=side,
                    libdirs=" ".join(f"-libdir {os.path.join(rtl, part)}" for part in ("common", "dec", "ul", "dl"))))
            if subprocess.run(["yosys", "-q", "-s", side + ".ys"], cwd=folder, stdout=log,
                              stderr=subprocess.STDOUT).returncode != 0:
                return "ERROR"
            check_registers(os.path.join(folder, side + "_flat.json"), top)
        original = set(module_ports(os.path.join(folder, "gold_flat.json"), top))
        ports = [module_ports(os.path.join(folder, side + ".json"), f"{top}_{side}") for side in ("gold", "gate")]
        counts = write_miter(folder, top, settings, ports, original)
        log.write("miter: %d outputs, %d registers, %d held once a copy\n" % counts)
        log.flush()
        with open(os.path.join(folder, "miter.sby"), "w") as handle:
            handle.write(SEQ_SBY.format(mode=settings["mode"], depth=settings["depth"], engine=settings["engine"]))
        subprocess.run(["sby", "-f", "miter.sby"], cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                       timeout=MUTANT_TIMEOUT)
    status = os.path.join(folder, "miter", "status")
    if not os.path.exists(status):
        return "ERROR"
    with open(status) as handle:
        words = handle.read().split()
    # A bounded run that finds nothing proves nothing
    if words and words[0] == "PASS" and settings["mode"] != "prove":
        return "BOUNDED"
    return words[0] if words else "ERROR"


def failed_assertions(row, harness_id, label):
    """The text of the miter lines whose assertions failed in a run, from its log."""
    folder = seq_folder(row, harness_id, label)
    with open(os.path.join(folder, "seq.log")) as handle:
        numbers = sorted({int(number) for number in re.findall(r"failed assertion .* at miter\.v:(\d+)", handle.read())})
    with open(os.path.join(folder, "miter.v")) as handle:
        text = handle.read().split("\n")
    return [text[number - 1].strip() for number in numbers]


def seq_verdict(row, harness_id=None, label="seq"):
    try:
        return prove_seq(row, harness_id, label)
    except (OSError, ValueError, KeyError, subprocess.TimeoutExpired) as error:
        print(f"{row['id']}: {error}")
        return "ERROR"


def prove_any(row):
    if row["test"] == "seq":
        return seq_verdict(row) == "PASS"
    return prove(row)


def miter_check(args):
    """Run each harness's own faults, which its miter must find (FAIL), and its row, which it must prove."""
    table = {row["id"]: row for row in read_table()}
    bad = 0
    for ident in args.ids:
        settings = read_harness(ident, ROOT)
        for fault in settings["fails"]:
            row = table[fault] if isinstance(fault, str) else fault
            verdict = seq_verdict(row, ident, "miter")
            good = verdict == "FAIL"
            bad += not good
            print(f"{ident} miter on {row['file']}:{row['line']}"
                  + (f" ({row['id']})" if isinstance(fault, str) else "") + f": {verdict}"
                  + ("" if good else " (the miter must find this fault)"))
            for text in failed_assertions(row, ident, "miter") if good else []:
                print(f"  failed: {text}")
        # A folder of its own, so that a run of the table's proofs may go on beside it
        verdict = seq_verdict(table[ident], label="miter")
        expected = settings["expect"].upper()
        bad += verdict != expected
        print(f"{ident} miter on its own fault: {verdict}" + ("" if verdict == expected else f", {expected} expected"))
        for text in failed_assertions(table[ident], ident, "miter") if verdict == "FAIL" else []:
            print(f"  failed: {text}")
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
    p_miter = sub.add_parser("miter", help="check the seq harnesses of rows: their faults fail, their row passes")
    p_miter.add_argument("ids", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv, "miter": miter_check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
