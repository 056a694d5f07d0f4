#!/usr/bin/env python3

import argparse
import os
import re
import sys

SIGNOFF_KEYS = ["cells", "macros", "die_width_um", "die_height_um", "cell_area_um2",
                "macro_area_um2", "core_area_um2", "utilization_pct", "nets", "open_nets",
                "clock_latency_min_ps", "clock_latency_max_ps", "clock_skew_setup_ps",
                "clock_skew_hold_ps", "hold_buffers", "bc_xor_pins_checked", "bc_xor_pins_untimed",
                "reset_paths"]
CORNERS = ["WC", "BC"]
TIMING_KEYS = [f"{corner}_{check}_{figure}_ps" for corner in CORNERS
               for check in ("setup", "hold") for figure in ("wns", "tns")]


def read_figures(path, keys):
    figures = {}
    with open(path) as report:
        for line in report:
            words = line.split()
            if len(words) != 2:
                raise ValueError(f"{path}: unparsed line: {line.rstrip()}")
            figures[words[0]] = words[1]
    missing = [key for key in keys if key not in figures]
    if missing:
        raise ValueError(f"{path}: missing {' '.join(missing)}")
    return figures


def read_macros(path):
    macros = []
    with open(path) as report:
        for line in report:
            words = line.split()
            if len(words) != 6:
                raise ValueError(f"{path}: unparsed line: {line.rstrip()}")
            name, master = words[:2]
            macros.append((master, [float(word) for word in words[2:]]))
    if not macros:
        raise ValueError(f"{path}: no macros")
    return macros


# A violation counts at a macro when its box lies within this distance of the macro's box.
MACRO_REACH_UM = 1.0

BBOX = re.compile(r"bbox = \( *([-0-9.]+), *([-0-9.]+) *\) - \( *([-0-9.]+), *([-0-9.]+) *\) "
                  r"on Layer (\S+)$")


def read_violations(path, macros):
    """Each violation is a type line, a sources line, optional comment lines and a box line."""
    groups = {}
    kind = None
    with open(path) as report:
        for line in report:
            text = line.strip()
            if not text:
                continue
            if text.startswith("violation type:"):
                if kind is not None:
                    raise ValueError(f"{path}: violation without a box: {kind}")
                kind = text.split(":", 1)[1].strip()
                continue
            if kind is None:
                raise ValueError(f"{path}: unparsed line: {text}")
            if text.startswith("srcs:") or text.startswith("comment:"):
                continue
            match = BBOX.match(text)
            if not match:
                raise ValueError(f"{path}: unparsed line: {text}")
            left, bottom, right, top = (float(value) for value in match.groups()[:4])
            place = "core"
            for master, (macro_left, macro_bottom, macro_right, macro_top) in macros:
                if (left <= macro_right + MACRO_REACH_UM and right >= macro_left - MACRO_REACH_UM
                        and bottom <= macro_top + MACRO_REACH_UM
                        and top >= macro_bottom - MACRO_REACH_UM):
                    place = master
                    break
            key = (kind.replace(" ", "_"), match.group(5), place)
            groups[key] = groups.get(key, 0) + 1
            kind = None
    if kind is not None:
        raise ValueError(f"{path}: violation without a box: {kind}")
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synthesis", required=True)
    parser.add_argument("--signoff", required=True)
    parser.add_argument("--drc", required=True)
    parser.add_argument("--macros", required=True)
    parser.add_argument("--gds", required=True)
    parser.add_argument("--equivalence", action="append", default=[], metavar="NAME=EXIT_CODE_FILE")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines = []
    failures = []

    def add(name, value):
        lines.append(f"{name:<28} {value}")

    # SYNTHESIS
    try:
        synthesis = read_figures(args.synthesis, ["top", "cells", "macros", "netlist_wns_ps"])
        add("top", synthesis["top"])
        add("parameters", synthesis.get("parameters", ""))
        add("synthesized_cells", synthesis["cells"])
        add("synthesized_macros", synthesis["macros"])
        add("synthesized_wns_ps", synthesis["netlist_wns_ps"])
    except (OSError, ValueError) as error:
        failures.append(f"synthesis figures: {error}")

    # LAYOUT
    try:
        signoff = read_figures(args.signoff, SIGNOFF_KEYS + TIMING_KEYS)
        for key in SIGNOFF_KEYS + TIMING_KEYS:
            add(key, signoff[key])
        if int(signoff["open_nets"]) != 0:
            failures.append(f"{signoff['open_nets']} nets are not routed")
        if int(signoff["bc_xor_pins_checked"]) == 0:
            failures.append("no XOR2 or XNOR2 input was checked for timing at BC")
        if int(signoff["bc_xor_pins_untimed"]) != 0:
            failures.append(f"{signoff['bc_xor_pins_untimed']} XOR2 or XNOR2 inputs are not timed at BC")
        if int(signoff["reset_paths"]) == 0:
            failures.append("the reset is not timed into the asynchronous pins")
        for corner in CORNERS:
            for check in ("setup", "hold"):
                worst = float(signoff[f"{corner}_{check}_wns_ps"])
                if worst < 0:
                    failures.append(f"{check} slack at {corner} is {worst} ps")
    except (OSError, ValueError) as error:
        failures.append(f"sign-off figures: {error}")

    # ROUTER DRC
    # Violations are counted by rule, layer and the macro that they touch.
    try:
        groups = read_violations(args.drc, read_macros(args.macros))
        violations = sum(groups.values())
        add("route_drc_violations", violations)
        for (kind, layer, place), count in sorted(groups.items(), key=lambda item: -item[1]):
            add(f"drc {kind} {layer} {place}", count)
        if violations:
            failures.append(f"{violations} DRC violations after routing")
    except (OSError, ValueError) as error:
        failures.append(f"router DRC report: {error}")

    gds_bytes = os.path.getsize(args.gds) if os.path.isfile(args.gds) else 0
    add("gds_bytes", gds_bytes)
    if gds_bytes == 0:
        failures.append("no GDS")

    # EQUIVALENCE
    # Only exit code 0 is a proof; 2 is no answer and counts as a failure.
    for item in args.equivalence:
        name, _, path = item.partition("=")
        try:
            with open(path) as exit_file:
                code = int(exit_file.read().strip())
        except (OSError, ValueError) as error:
            failures.append(f"equivalence {name}: {error}")
            continue
        add(f"equivalence_{name}_exit", code)
        if code != 0:
            failures.append(f"equivalence of the {name} netlist exited with {code}")

    for failure in failures:
        lines.append(f"FAIL {failure}")
    lines.append("FAIL pnr" if failures else "PASS pnr")
    with open(args.out, "w") as summary:
        summary.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
