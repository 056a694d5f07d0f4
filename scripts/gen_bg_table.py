#!/usr/bin/env python3
import argparse
import itertools
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))

import mz_schedule  # noqa: E402

COL_W = 7
SHIFT_W = 9
START_W = 9
DEG_W = 5
LAYER_W = 6
ORDER_W = 5
STALL_W = 8
ITER_W = 16
LINE_LIMIT = 120


# ORDERS


def hazard_orders(rows):
    """Read columns shared with the previous row late and write those shared with the next row early."""
    count = len(rows)
    columns = [[c for c, _ in edges] for edges in rows]
    read_order, write_order = mz_schedule.natural_orders(rows)

    for r in range(count):
        before = [columns[r - 1][e] for e in write_order[r - 1]]
        read_order[r] = sorted(
            range(len(columns[r])),
            key=lambda e: (columns[r][e] in before, before.index(columns[r][e]) if columns[r][e] in before else e))
    for r in range(count):
        after = [columns[(r + 1) % count][e] for e in read_order[(r + 1) % count]]
        write_order[r] = sorted(
            range(len(columns[r])),
            key=lambda e: (columns[r][e] not in after, after.index(columns[r][e]) if columns[r][e] in after else e))
    return read_order, write_order


def improve(bg, rows, orders):
    """Keep any pair swap within one order that lowers the all-layer iteration count."""

    def cycles():
        return mz_schedule.steady(bg, 384, 384, len(rows), False, orders, rows)["cycles"]

    best = cycles()
    improved = True
    while improved:
        improved = False
        for r in range(len(rows)):
            for order in orders:
                for i, j in itertools.combinations(range(len(order[r])), 2):
                    order[r][i], order[r][j] = order[r][j], order[r][i]
                    trial = cycles()
                    if trial < best:
                        best, improved = trial, True
                    else:
                        order[r][i], order[r][j] = order[r][j], order[r][i]
    return orders


def table_orders(bg, rows):
    """Read and write orders of the table: the hazard orders, then pair swaps."""
    return improve(bg, rows, hazard_orders(rows))


# FIGURES


def iteration_table(bg, rows, orders, term):
    table = [0] * (len(rows) + 1)
    for layers in range(4, len(rows) + 1):
        table[layers] = mz_schedule.steady(bg, 384, 384, layers, term, orders, rows)["cycles"]
    return table


def layer_stalls(bg, rows, orders):
    return mz_schedule.steady(bg, 384, 384, len(rows), False, orders, rows)["layer_stalls"]


# VERILOG TEXT


def vector(name, width, fields, per_line=None, notes=None):
    """Concatenation with field 0 at the LSB, so the highest index is written first."""
    total = width * len(fields)
    for value in fields:
        if not 0 <= value < 1 << width:
            raise ValueError(f"{name}: {value} does not fit {width} bits")
    if per_line is None:
        per_line = max(1, LINE_LIMIT // (len(f"{width}'d{(1 << width) - 1}, ")))
    lines = [f"localparam [{total - 1}:0] {name} = {{"]
    groups = [fields[i:i + per_line] for i in range(0, len(fields), per_line)]
    for index in reversed(range(len(groups))):
        text = ", ".join(f"{width}'d{v}" for v in reversed(groups[index]))
        comma = "," if index else ""
        note = f"  // {notes[index]}" if notes else ""
        lines.append(f"  {text}{comma}{note}")
    lines.append("};")
    return lines


def graph_text(bg, rows, nat, opt):
    prefix = f"MZ_BG{bg}"
    degrees = [len(edges) for edges in rows]
    starts = list(itertools.accumulate([0] + degrees[:-1]))
    edge_list = [(r, c, v) for r, edges in enumerate(rows) for c, v in edges]
    read_order, write_order = opt

    lines = [f"// BASE GRAPH {bg}", ""]
    for key, value in (("ROWS", len(rows)), ("COLS", mz_schedule.KB[bg] + len(rows)), ("EDGES", len(edge_list)),
                       ("KB", mz_schedule.KB[bg]), ("MAX_DEG", max(degrees))):
        lines.append(f"localparam integer {prefix}_{key} = {value};")

    lines += ["", "// Edge columns, row-major"]
    lines += vector(f"{prefix}_EDGE_COL", COL_W, [c for _, c, _ in edge_list])
    lines += ["", "// Shift values V of sets 7 down to 0, one edge per line"]
    shifts = [value for _, _, v in edge_list for value in v]
    notes = [f"edge {g} row {r} col {c}" for g, (r, c, _) in enumerate(edge_list)]
    lines += vector(f"{prefix}_EDGE_SHIFT", SHIFT_W, shifts, per_line=8, notes=notes)
    lines += ["", "// Row edge ranges"]
    lines += vector(f"{prefix}_ROW_START", START_W, starts)
    lines += vector(f"{prefix}_ROW_DEG", DEG_W, degrees)
    lines += ["", "// Layer order"]
    lines += vector(f"{prefix}_LAYER_ROW", LAYER_W, list(range(len(rows))))
    lines += ["", "// Hazard-aware read and write orders, in-row edge index per edge slot"]
    lines += vector(f"{prefix}_RD_ORDER", ORDER_W, [e for order in read_order for e in order])
    lines += vector(f"{prefix}_WR_ORDER", ORDER_W, [e for order in write_order for e in order])
    lines += ["", "// Stall cycles per layer"]
    lines += vector(f"{prefix}_STALL_NAT", STALL_W, layer_stalls(bg, rows, nat))
    lines += vector(f"{prefix}_STALL_OPT", STALL_W, layer_stalls(bg, rows, opt))
    lines += ["", "// Iteration cycles by decoded layer count"]
    lines += vector(f"{prefix}_ITER_NAT", ITER_W, iteration_table(bg, rows, nat, False))
    lines += vector(f"{prefix}_ITER_OPT", ITER_W, iteration_table(bg, rows, opt, False))
    lines += vector(f"{prefix}_ITER_NAT_TERM", ITER_W, iteration_table(bg, rows, nat, True))
    lines += vector(f"{prefix}_ITER_OPT_TERM", ITER_W, iteration_table(bg, rows, opt, True))
    return lines + [""]


def main():
    parser = argparse.ArgumentParser(description="Write the base-graph localparam include")
    parser.add_argument("-o", "--output", default=os.path.join(ROOT, "rtl", "include", "mz_bg_table.vh"))
    args = parser.parse_args()

    lines = [
        "// Generated by scripts/gen_bg_table.py from TS 38.212 Tables 5.3.2-2 and 5.3.2-3 (py3gpp 0.6.0), do not edit",
        "",
        "// Included inside each module that needs it, so there is no include guard.",
        "// Edge g of row r is its g-th nonzero entry in row-major order. Field g of a vector sits at [g*W +: W],",
        "// and EDGE_SHIFT holds set s of edge g at [(g*8 + s)*9 +: 9].",
        "// Schedule figures use one word per cycle, a read-to-write depth of 6, three Q banks and a drain gap of 2.",
        "// STALL of layer l is the issue cycle of its last read minus that of the layer before, minus its read",
        "// count, at P = 1 with every layer decoded, termination off, in the second iteration.",
        "// ITER[L] is the steady-state iteration cycle count at P = 1 with L layers decoded, zero below 4.",
        "",
        "// Every module that includes the table uses only part of it.",
        "// verilator lint_off UNUSEDPARAM",
        "",
    ]
    for bg in (1, 2):
        rows = mz_schedule.base_graph(bg)
        nat = mz_schedule.natural_orders(rows)
        opt = table_orders(bg, rows)
        lines += graph_text(bg, rows, nat, opt)
    lines.append("// verilator lint_on UNUSEDPARAM")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines).rstrip("\n") + "\n")


if __name__ == "__main__":
    main()
