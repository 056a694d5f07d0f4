#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from py3gpp import nrLDPCEncode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph

import mz_schedule

SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
LIFTING_SIZES = {a << j: i for i, a in enumerate(SET_BASES) for j in range(8) if a << j <= 384}
SIZES = {1: (46, 68, 22), 2: (42, 52, 10)}
MESSAGES = 2


class Mismatch(Exception):
    pass


def expect(condition, text):
    if not condition:
        raise Mismatch(text)


# TABLE FROM THE INCLUDE


def include_graph(bg, scalars, vectors):
    """Base matrices of the 8 sets rebuilt from the include fields, -1 where empty."""
    rows, cols, kb = SIZES[bg]
    prefix = f"MZ_BG{bg}_"
    edge_col = vectors[prefix + "EDGE_COL"]
    edge_shift = vectors[prefix + "EDGE_SHIFT"]
    start = vectors[prefix + "ROW_START"]
    degree = vectors[prefix + "ROW_DEG"]
    edges = len(edge_col)

    expect(scalars[prefix + "ROWS"] == rows, "ROWS")
    expect(scalars[prefix + "COLS"] == cols, "COLS")
    expect(scalars[prefix + "KB"] == kb, "KB")
    expect(scalars[prefix + "EDGES"] == edges, "EDGES against EDGE_COL length")
    expect(scalars[prefix + "MAX_DEG"] == max(degree), "MAX_DEG")
    expect(len(edge_shift) == 8 * edges, "EDGE_SHIFT length")
    expect(len(start) == rows and len(degree) == rows, "ROW_START or ROW_DEG length")
    expect(vectors[prefix + "LAYER_ROW"] == list(range(rows)), "LAYER_ROW is not the natural order")

    matrix = np.full((8, rows, cols), -1, dtype=int)
    for r in range(rows):
        expect(start[r] == sum(degree[:r]), f"ROW_START of row {r}")
        columns = edge_col[start[r]:start[r] + degree[r]]
        expect(columns == sorted(set(columns)) and columns[-1] < cols, f"columns of row {r} not increasing")
        for g in range(start[r], start[r] + degree[r]):
            for s in range(8):
                matrix[s, r, edge_col[g]] = edge_shift[g * 8 + s]
    expect(sum(degree) == edges, "ROW_DEG sum")
    return matrix


def check_orders(bg, vectors):
    rows = SIZES[bg][0]
    prefix = f"MZ_BG{bg}_"
    start, degree = vectors[prefix + "ROW_START"], vectors[prefix + "ROW_DEG"]
    for name in ("RD_ORDER", "WR_ORDER"):
        order = vectors[prefix + name]
        expect(len(order) == sum(degree), f"{name} length")
        for r in range(rows):
            expect(sorted(order[start[r]:start[r] + degree[r]]) == list(range(degree[r])), f"{name} row {r}")
    return 2 * sum(degree)


def check_figures(bg, vectors, rows):
    """Schedule figures against the model rerun on the orders read back."""
    prefix = f"MZ_BG{bg}_"
    count = len(rows)
    orders = {"NAT": "nat", "OPT": mz_schedule.include_orders(bg, ARGS.include)}
    checked = 0
    for name, order in orders.items():
        stalls = mz_schedule.steady(bg, 384, 384, count, False, order, rows)["layer_stalls"]
        expect(vectors[prefix + "STALL_" + name] == stalls, f"STALL_{name}")
        checked += count
        for suffix, term in (("", False), ("_TERM", True)):
            table = vectors[prefix + f"ITER_{name}{suffix}"]
            expect(len(table) == count + 1 and not any(table[:4]), f"ITER_{name}{suffix} shape")
            for layers in range(4, count + 1):
                cycles = mz_schedule.steady(bg, 384, 384, layers, term, order, rows)["cycles"]
                expect(table[layers] == cycles, f"ITER_{name}{suffix}[{layers}] {table[layers]} != {cycles}")
            checked += count + 1
    return checked


# LIFTED CODE


def syndrome(matrix, lifting_set, zc, codeword):
    rows = matrix.shape[1]
    blocks = codeword.reshape(-1, zc)
    checks = np.zeros((rows, zc), dtype=int)
    for r in range(rows):
        for c in np.nonzero(matrix[lifting_set, r] >= 0)[0]:
            checks[r] ^= np.roll(blocks[c], -(matrix[lifting_set, r, c] % zc))
    return checks


def py3gpp_set(bg, zc):
    """Set that nrLDPCEncode picks from K alone (it takes Kb below 10 for a BG2 K up to 640)."""
    k = SIZES[bg][2] * zc
    kb = 22 if bg == 1 else 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    return LIFTING_SIZES[min(z for z in LIFTING_SIZES if kb * z >= k)]


def check_lifted(bg, matrix, rng):
    rows, cols, kb = SIZES[bg]
    deviations = []
    for zc, lifting_set in sorted(LIFTING_SIZES.items()):
        messages = rng.integers(0, 2, (kb * zc, MESSAGES)).astype(np.int8)
        used = py3gpp_set(bg, zc)
        if used != lifting_set:
            deviations.append(zc)

        # The default encoder of nrLDPCEncode fails on BG2 with K up to 640, so its other encoder runs there.
        for algorithm in ("sionna",) if bg == 1 or kb * zc > 640 else ("thangaraj",):
            coded = nrLDPCEncode(messages, bg, algo=algorithm)
            expect(coded.shape == ((cols - 2) * zc, MESSAGES), f"BG{bg} Zc {zc}: codeword shape {coded.shape}")
            for m in range(MESSAGES):
                codeword = np.concatenate((messages[:2 * zc, m], coded[:, m])).astype(int)
                expect(codeword[kb * zc:].any() or not messages[:, m].any(), f"BG{bg} Zc {zc}: all-zero parity")
                expect(not syndrome(matrix, used, zc, codeword).any(),
                       f"BG{bg} Zc {zc} set {used} {algorithm}: nonzero syndrome")

        # nrLDPCEncode takes another set here, so the lifting size's own set is encoded through its loader.
        if used != lifting_set:
            reference = _load_basegraph(lifting_set, bg)
            for m in range(MESSAGES):
                codeword = _encode_thangaraj(reference, zc, messages[:, m]).astype(int)
                expect(not syndrome(matrix, lifting_set, zc, codeword).any(),
                       f"BG{bg} Zc {zc} set {lifting_set}: nonzero syndrome")
    return deviations


# MAIN


def main():
    scalars, vectors = mz_schedule.read_include(ARGS.include)
    rng = np.random.default_rng(ARGS.seed)
    entries = lifted = ordered = figures = 0
    for bg in (1, 2):
        rows, cols, _ = SIZES[bg]
        matrix = include_graph(bg, scalars, vectors)
        for lifting_set in range(8):
            reference = _load_basegraph(lifting_set, bg)
            expect(reference.shape == (rows, cols), f"py3gpp BG{bg} shape {reference.shape}")
            wrong = np.argwhere(matrix[lifting_set] != reference)
            expect(not len(wrong), f"BG{bg} set {lifting_set}: {len(wrong)} entries differ, first at {wrong[:1]}")
            entries += reference.size

        deviations = check_lifted(bg, matrix, rng)
        lifted += len(LIFTING_SIZES)
        if deviations:
            print(f"BG{bg}: nrLDPCEncode picks another set than that of Zc for Zc = "
                  f"{', '.join(map(str, deviations))}, so both sets were checked")

        ordered += check_orders(bg, vectors)
        figures += check_figures(bg, vectors, mz_schedule.base_graph(bg))

    print(f"{entries} base-graph entries (2 graphs, 8 sets) match py3gpp")
    print(f"{lifted} lifting sizes give zero syndrome on {MESSAGES} random messages each")
    print(f"{ordered} order slots are row permutations, {figures} schedule figures match the model")
    print("PASS bg_table_check")
    return 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Check the base-graph include against py3gpp")
    parser.add_argument("--include", default=mz_schedule.INCLUDE)
    parser.add_argument("--seed", type=int, default=1)
    ARGS = parser.parse_args()
    try:
        sys.exit(main())
    except (Mismatch, ValueError, KeyError, OSError) as error:
        print(f"bg_table_check FAIL: {type(error).__name__}: {error}")
        sys.exit(1)
