#!/usr/bin/env python3
"""Early-decision blocks at the operating point, in the engine testbench's vector format.

Writes OUT/run.txt (header "LANES HARQ_W COUNT", then one decode a line with
the fields of engine_vectors.py, ED_EN ED_LIMIT T0 TD EXPECT SOFT NCB SOBP) and, per
block, NAME.llr (decoder input of bit n on line n, 8-bit hex) and NAME.bits
(the K' sent bits). The blocks are QPSK on AWGN through the rate matcher,
with the LLR scaling of the FER experiments. With --lib the model decodes
every block and the sample must hold at least --min-fallbacks blocks that
fall back."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fer"))
import mz_link as link  # noqa: E402

BG, ZC, KP, E = 1, 64, 1408, 2816
CRC16 = 2


def decoder_input(code, llr):
    """Rate recovery of one block sent once from k0 = 0: punctured 0, filler +max."""
    top = (1 << (link.HARQ_W - 1)) - 1
    if len(np.unique(code.positions)) != len(code.positions):
        raise ValueError("a position is sent twice, which this generator does not combine")
    dec_in = np.zeros(code.cols * code.zc, dtype=int)
    dec_in[code.positions + 2 * code.zc] = np.clip(link.quantize(llr).astype(int), -top, top)
    dec_in[code.filler + 2 * code.zc] = top
    return dec_in


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True)
    parser.add_argument("--blocks", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--ed-limit", type=int, required=True)
    parser.add_argument("--t0", type=int, required=True)
    parser.add_argument("--td", type=int, required=True)
    parser.add_argument("--max-iter", type=int, default=8)
    parser.add_argument("--offset", type=int, default=4)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--lib", help="shared object of the model, to count the blocks that fall back")
    parser.add_argument("--tables", help="base-graph table of mz_vectors.py tables, with --lib")
    parser.add_argument("--min-fallbacks", type=int, default=0)
    args = parser.parse_args()
    model = link.Model(args.lib, args.tables) if args.lib else None
    fallbacks = fallbacks_passed = 0

    code = link.Code(BG, ZC, KP, E)
    rng = np.random.default_rng([args.seed, 41])
    bits, f = code.transmit(rng, args.blocks)
    llr = link.qpsk_awgn(f, args.snr, rng)
    app_per_iter = code.zc * sum(len(v) for v in code.rows)

    os.makedirs(args.out, exist_ok=True)
    rows = []
    for block in range(args.blocks):
        name = f"ed_{block:03d}"
        dec_in = decoder_input(code, llr[block])
        if model:
            result = model.decode(code, dec_in.astype(np.int16), args.max_iter, args.offset,
                                  (args.ed_limit, args.t0, args.td))
            fallbacks += result["fallback"]
            fallbacks_passed += result["fallback"] and result["pass"]
        with open(os.path.join(args.out, name + ".llr"), "w") as handle:
            handle.write("\n".join(f"{v & 0xFF:02x}" for v in dec_in) + "\n")
        with open(os.path.join(args.out, name + ".bits"), "w") as handle:
            handle.write("\n".join(str(b) for b in bits[block]) + "\n")
        rows.append([name, BG, ZC, KP, CRC16, args.max_iter, 1, args.offset, code.cover_cols, app_per_iter, 20, 20,
                     0, int(rng.integers(0, 4)), 0, 1, 0, int(rng.integers(1, 1 << 31)),
                     1, args.ed_limit, args.t0, args.td, "none", 0, 66 * ZC, 0])
    if model:
        print(f"the model falls back on {fallbacks} of the {args.blocks} blocks, and {fallbacks_passed} of these pass")
        if fallbacks < args.min_fallbacks:
            print(f"FAIL fewer than {args.min_fallbacks} blocks fall back, so no run list is written")
            return 1
    with open(os.path.join(args.out, "run.txt"), "w") as handle:
        handle.write(f"{args.lanes} {link.HARQ_W} {len(rows)}\n")
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    print(f"{len(rows)} early-decision blocks at {args.snr} dB in {args.out} ({code.describe()}, "
          f"ED_LIMIT {args.ed_limit}, T0 {args.t0}, TD {args.td}, seed {args.seed})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
