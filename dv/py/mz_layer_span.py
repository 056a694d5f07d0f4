#!/usr/bin/env python3
"""Longest layer of the schedule model, from its first read issue to its last write issue, in cycles."""
import argparse
import sys

import mz_schedule as sched


def layer_spans(bg, zc, lanes, n_layers, iters, term):
    """Per-layer spans of the cycle model with the table's read and write orders."""
    rows = sched.base_graph(bg)
    read_order, write_order = sched.include_orders(bg)
    passes = next(p for p in (1, 2, 4) if zc <= p * lanes)
    lifting_set = sched.set_index(zc)
    ready = {}
    last_write = []
    last_read = -1
    spans = []
    for iteration in range(iters):
        for layer in range(n_layers):
            edges = rows[layer]
            first_read = None
            for sub in range(passes):
                u = len(last_write)
                words = [(c, (sub + v[lifting_set] % zc) % passes) for c, v in edges]
                cycle = last_read + 1
                if u >= sched.Q_BANKS:
                    cycle = max(cycle, last_write[u - sched.Q_BANKS] + 1)
                if term and iteration > 0 and layer == 0 and sub == 0:
                    cycle = max(cycle, last_write[u - 1] + sched.DRAIN_GAP)
                for k, edge in enumerate(read_order[layer]):
                    if k > 0:
                        cycle = last_read + 1
                    cycle = max(cycle, ready.get(words[edge], 0))
                    if first_read is None:
                        first_read = cycle
                    last_read = cycle
                first = last_read + sched.DEPTH
                if u >= 1:
                    first = max(first, last_write[u - 1] + 1)
                for k, edge in enumerate(write_order[layer]):
                    ready[words[edge]] = first + k + 1
                last_write.append(first + len(edges) - 1)
            spans.append(last_write[-1] + 1 - first_read)
    return spans


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bg", type=int, default=1, choices=(1, 2))
    parser.add_argument("--zc", type=int, default=384)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--term", type=int, default=0)
    args = parser.parse_args()
    longest = 0
    for n_layers in range(4, sched.ROWS[args.bg] + 1):
        longest = max(longest, max(layer_spans(args.bg, args.zc, args.lanes, n_layers, 3, args.term)))
    print(longest)
    return 0


if __name__ == "__main__":
    sys.exit(main())
