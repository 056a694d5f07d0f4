#!/usr/bin/env python3
import argparse
import os
import re
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _load_basegraph

DEPTH = 6  # last read issue to first write issue of a sub-layer
DRAIN_GAP = 2  # last write of an iteration to the next first read, termination on
Q_BANKS = 3  # sub-layer u reuses the Q bank of sub-layer u - Q_BANKS
ROWS = {1: 46, 2: 42}
KB = {1: 22, 2: 10}
INCLUDE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include", "mz_bg_table.vh")


# BASE GRAPH


def set_index(zc):
    for index, sizes in enumerate(getZarray()):
        if zc in sizes:
            return index
    raise ValueError(f"Zc = {zc} is not a lifting size")


def base_graph(bg):
    """Rows as lists of (column, [V for sets 0..7]) in increasing column order."""
    sets = np.array([_load_basegraph(i, bg) for i in range(8)], dtype=int)
    rows = []
    for r in range(sets.shape[1]):
        columns = np.nonzero(sets[0, r] >= 0)[0]
        if not all((sets[:, r, c] >= 0).all() for c in columns) or (sets[:, r] >= 0).sum() != 8 * len(columns):
            raise ValueError(f"BG{bg} row {r} has a different pattern across the sets")
        rows.append([(int(c), [int(v) for v in sets[:, r, c]]) for c in columns])
    return rows


def natural_orders(rows):
    order = [list(range(len(edges))) for edges in rows]
    return order, [list(o) for o in order]


def decoded_layers(bg, cover_cols):
    kb = KB[bg]
    return 4 + min(max(cover_cols - (kb + 4), 0), ROWS[bg] - 4)


# INCLUDE READER


def read_include(path=INCLUDE):
    """Localparams of the include as {name: int} and {name: [fields, LSB first]}."""
    with open(path) as handle:
        text = handle.read()
    if not text.startswith("//"):
        raise ValueError("include does not start with its generated-file line")
    body = re.sub(r"//[^\n]*", "", text)
    scalars, vectors = {}, {}
    statements = [s.strip() for s in body.split(";")]
    if statements[-1]:
        raise ValueError(f"text after the last localparam: {statements[-1][:60]!r}")
    for statement in statements[:-1]:
        match = re.fullmatch(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)", statement)
        if match:
            scalars[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"localparam\s+\[(\d+):0\]\s+(\w+)\s*=\s*\{(.*)\}", statement, re.S)
        if not match:
            raise ValueError(f"unparsed statement: {statement[:80]!r}")
        width, name = int(match.group(1)) + 1, match.group(2)
        tokens = [t.strip() for t in match.group(3).split(",")]
        fields, total, field_width = [], 0, None
        for token in tokens:
            literal = re.fullmatch(r"(\d+)'d(\d+)", token)
            if not literal:
                raise ValueError(f"{name}: unparsed field {token!r}")
            size, value = int(literal.group(1)), int(literal.group(2))
            if value >= 1 << size or (field_width is not None and size != field_width):
                raise ValueError(f"{name}: bad field {token!r}")
            field_width = size
            fields.append(value)
            total += size
        if total != width:
            raise ValueError(f"{name}: fields give {total} bits, declared {width}")
        vectors[name] = fields[::-1]
    return scalars, vectors


def include_orders(bg, path=INCLUDE):
    _, vectors = read_include(path)
    start = vectors[f"MZ_BG{bg}_ROW_START"]
    degree = vectors[f"MZ_BG{bg}_ROW_DEG"]
    read = [vectors[f"MZ_BG{bg}_RD_ORDER"][start[r]:start[r] + degree[r]] for r in range(len(start))]
    write = [vectors[f"MZ_BG{bg}_WR_ORDER"][start[r]:start[r] + degree[r]] for r in range(len(start))]
    return read, write


# CYCLE MODEL


def schedule(bg, zc, lanes, n_layers, iters, term, orders="nat", rows=None):
    """Per-iteration start, cycles, reads and stalls, from the issue cycle of every read and write.

    orders is 'nat', 'opt' (the read and write orders of the committed include)
    or a (read, write) pair of per-row lists of in-row edge indices.
    """
    rows = rows if rows is not None else base_graph(bg)
    if orders == "nat":
        read_order, write_order = natural_orders(rows)
    elif orders == "opt":
        read_order, write_order = include_orders(bg)
    else:
        read_order, write_order = orders
    passes = next((p for p in (1, 2, 4) if zc <= p * lanes), None)
    if passes is None or zc % passes:
        raise ValueError(f"Zc = {zc} does not fit {lanes} lanes")
    lifting_set = set_index(zc)

    ready = {}  # word -> cycle after its latest write issue
    last_write = []  # per sub-layer, issue cycle of its last write
    last_read = -1
    results = []
    for iteration in range(iters):
        start = None
        reads = 0
        layer_stalls = []
        for layer in range(n_layers):
            row = layer
            edges = rows[row]
            layer_read_end_before = last_read
            for sub in range(passes):
                u = len(last_write)
                words = [(c, (sub + v[lifting_set] % zc) % passes) for c, v in edges]

                # reads
                cycle = last_read + 1
                if u >= Q_BANKS:
                    cycle = max(cycle, last_write[u - Q_BANKS] + 1)
                if term and iteration > 0 and layer == 0 and sub == 0:
                    cycle = max(cycle, last_write[u - 1] + DRAIN_GAP)
                for k, edge in enumerate(read_order[row]):
                    if k > 0:
                        cycle = last_read + 1
                    cycle = max(cycle, ready.get(words[edge], 0))
                    if start is None:
                        start = cycle
                    last_read = cycle

                # writes
                first = last_read + DEPTH
                if u >= 1:
                    first = max(first, last_write[u - 1] + 1)
                for k, edge in enumerate(write_order[row]):
                    ready[words[edge]] = first + k + 1
                last_write.append(first + len(edges) - 1)
                reads += len(edges)
            layer_stalls.append(last_read - layer_read_end_before - passes * len(edges))
        results.append({"start": start, "reads": reads, "layer_stalls": layer_stalls, "end": last_write[-1]})

    for i, result in enumerate(results):
        following = results[i + 1]["start"] if i + 1 < len(results) else result["end"] + 1
        result["cycles"] = following - result["start"]
        result["stalls"] = result["cycles"] - result["reads"]
    return results


def steady(bg, zc, lanes, n_layers, term, orders="nat", rows=None):
    """Second-iteration figures, confirmed equal to the third."""
    result = schedule(bg, zc, lanes, n_layers, 4, term, orders, rows)
    if result[1]["cycles"] != result[2]["cycles"] or result[1]["layer_stalls"] != result[2]["layer_stalls"]:
        raise RuntimeError(f"BG{bg} L = {n_layers}: iteration 1 and 2 differ")
    return result[1]


# COMMAND LINE


def main():
    parser = argparse.ArgumentParser(description="Layered decoder schedule figures")
    parser.add_argument("--bg", type=int, default=1, choices=(1, 2))
    parser.add_argument("--zc", type=int, default=384)
    parser.add_argument("--lanes", type=int, nargs="+", default=[384, 96])
    parser.add_argument("--layers", type=int, default=None)
    parser.add_argument("--budget", type=int, default=380, help="BG1 iteration budget at P = 1")
    args = parser.parse_args()
    layers = args.layers or ROWS[args.bg]
    rows = base_graph(args.bg)
    edges = sum(len(rows[r]) for r in range(layers))

    print(f"BG{args.bg} Zc = {args.zc}, {layers} layers, {edges} edges, steady-state iteration")
    print(f"{'lanes':>5} {'P':>2} {'order':>5} {'term':>4} {'cycles':>7} {'stalls':>6} {'budget':>6}")
    for lanes in args.lanes:
        passes = next(p for p in (1, 2, 4) if args.zc <= p * lanes)
        for orders in ("nat", "opt"):
            for term in (False, True):
                result = steady(args.bg, args.zc, lanes, layers, term, orders, rows)
                verdict = ""
                if passes == 1 and args.bg == 1:
                    verdict = "met" if result["cycles"] <= args.budget else "missed"
                print(f"{lanes:5d} {passes:2d} {orders:>5} {('on' if term else 'off'):>4} "
                      f"{result['cycles']:7d} {result['stalls']:6d} {verdict:>6}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
