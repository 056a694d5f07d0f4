#!/usr/bin/env python3
"""FER of the fixed-point model against a floating-point sum-product decoder."""
import argparse
import sys
import time

import numpy as np

import mz_link as link

# name, BG, Zc, K', E, first SNR of the scan (dB)
CODES = (
    ("bg2_r1_3", 2, 64, 576, 1728, -1.0),
    ("bg1_r2_3", 1, 64, 1408, 2112, 3.0),
)


def measure(model, code, code_index, args):
    """Both curves over one SNR scan. Every point draws its blocks from its own seed."""
    curves = {"model": [], "float": []}
    finished = {"model": False, "float": False}
    point = 0
    snr = args.start if args.start is not None else code.start
    while not all(finished.values()):
        seed = [args.seed, code_index, point]
        rng = np.random.default_rng(seed)
        active = {name for name, done in finished.items() if not done}
        blocks = {name: 0 for name in active}
        errors = {name: 0 for name in active}
        while active:
            bits, f = code.transmit(rng, args.batch)
            llr = link.qpsk_awgn(f, snr, rng)
            if "model" in active:
                for i in range(args.batch):
                    result = model.decode(code, model.decoder_input(code, link.quantize(llr[i])), args.max_iter,
                                          args.offset)
                    errors["model"] += int(not result["pass"] or not np.array_equal(result["hard"], bits[i]))
                blocks["model"] += args.batch
            if "float" in active:
                hard = link.float_decode(code, link.float_decoder_input(code, llr), args.max_iter)
                errors["float"] += int((hard != bits).any(axis=1).sum())
                blocks["float"] += args.batch
            for name in list(active):
                if errors[name] >= args.min_errors or blocks[name] >= args.max_blocks:
                    active.discard(name)
        for name in blocks:
            fer = errors[name] / blocks[name]
            curves[name].append((snr, fer, errors[name], blocks[name], seed))
            print(f"  {name:5s} {snr:6.2f} dB  seed {seed}  blocks {blocks[name]:6d}  errors {errors[name]:5d}  "
                  f"FER {fer:.3e}", flush=True)
            if point == 0 and fer < args.target:
                sys.exit(f"{code.name}: FER {fer:.2e} at the first point, start the scan lower")
            if fer < args.target:
                finished[name] = True
        point += 1
        snr = round(snr + args.step, 3)
    return curves


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--tables", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--codes", nargs="*", default=[c[0] for c in CODES])
    parser.add_argument("--max-iter", type=int, default=8)
    parser.add_argument("--offset", type=int, default=4)
    parser.add_argument("--target", type=float, default=1e-2)
    parser.add_argument("--limit-db", type=float, default=0.3)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--start", type=float, default=None)
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--max-blocks", type=int, default=60000)
    parser.add_argument("--batch", type=int, default=250)
    args = parser.parse_args()

    model = link.Model(args.lib, args.tables)
    print(f"QPSK on AWGN, Es/N0 in dB. Fixed-point model at LLR_W = HARQ_W = {link.LLR_W}, offset {args.offset}, "
          f"cap {args.max_iter}, termination on. LLR = 2 sqrt(2) y / N0, times {link.LLR_STEPS_PER_NAT:g} and "
          f"rounded, saturated to +-127. Floating-point decoder: layered sum-product, same cap, stopping at a "
          f"codeword. A block error is any of the K' bits wrong (or no pass in the model). Each point runs "
          f"until {args.min_errors} errors or {args.max_blocks} blocks, with seed [base {args.seed}, code, point].")
    missed = False
    for code_index, (name, bg, zc, kp, e, start) in enumerate(CODES):
        if name not in args.codes:
            continue
        code = link.Code(bg, zc, kp, e)
        code.name, code.start = name, start
        print(f"{name}: {code.describe()}", flush=True)
        began = time.time()
        curves = measure(model, code, code_index, args)
        at = {key: link.log_interpolate([(p[0], p[1]) for p in points], args.target)
              for key, points in curves.items()}
        if None in at.values():
            print(f"RESULT {name}: a curve does not bracket FER {args.target:g}")
            missed = True
            continue
        gap = at["model"] - at["float"]
        verdict = "met" if gap <= args.limit_db else "missed"
        missed |= gap > args.limit_db
        print(f"RESULT {name}: FER {args.target:g} at {at['model']:.2f} dB (model) and {at['float']:.2f} dB (float), "
              f"gap {gap:+.2f} dB against {args.limit_db} dB: {verdict} ({time.time() - began:.0f} s)", flush=True)
    if missed:
        print("FAIL accuracy")
        return 1
    print("PASS accuracy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
