#!/usr/bin/env python3
"""Early decision against standard decoding in the fixed-point model (BG1, Zc = 64, rate 1/2)."""
import argparse
import itertools
import sys
import time

import numpy as np

import mz_link as link

BG, ZC, KP, E = 1, 64, 1408, 2816

# T0 and TD in APP steps (eight per nat), ED_LIMIT in iterations
T0_CHOICES = (64, 96, 128, 160, 192, 256)
TD_CHOICES = (0, 16, 32, 64)
LIMIT_CHOICES = (4, 6, 8)


def draw(model, code, snr, seed, blocks, batch=250):
    rng = np.random.default_rng(seed)
    bits, inputs = [], []
    while len(bits) < blocks:
        sent, f = code.transmit(rng, min(batch, blocks - len(bits)))
        llr = link.qpsk_awgn(f, snr, rng)
        for i in range(len(sent)):
            bits.append(sent[i])
            inputs.append(model.decoder_input(code, link.quantize(llr[i])))
    return bits, inputs


def run(model, code, bits, inputs, args, ed=None):
    totals = {"errors": 0, "app_writes": 0, "decided_sum": 0, "fallbacks": 0, "iterations": 0}
    for sent, dec_in in zip(bits, inputs):
        result = model.decode(code, dec_in, args.max_iter, args.offset, ed)
        totals["errors"] += int(not result["pass"] or not np.array_equal(result["hard"], sent))
        totals["app_writes"] += result["app_writes"]
        totals["decided_sum"] += result["decided_sum"]
        totals["fallbacks"] += result["fallback"]
        totals["iterations"] += result["iterations"]
    totals["blocks"] = len(bits)
    totals["fer"] = totals["errors"] / len(bits)
    return totals


def search(model, code, args):
    points = []
    snr = args.start
    for point in itertools.count():
        seed = [args.search_seed, point]
        rng = np.random.default_rng(seed)
        blocks = errors = 0
        while errors < args.min_errors and blocks < args.max_blocks:
            bits, f = code.transmit(rng, args.batch)
            llr = link.qpsk_awgn(f, snr, rng)
            for i in range(args.batch):
                result = model.decode(code, model.decoder_input(code, link.quantize(llr[i])), args.max_iter,
                                      args.offset)
                errors += int(not result["pass"] or not np.array_equal(result["hard"], bits[i]))
            blocks += args.batch
        fer = errors / blocks
        points.append((snr, fer))
        print(f"  standard {snr:5.2f} dB  seed {seed}  blocks {blocks:6d}  errors {errors:5d}  FER {fer:.3e}",
              flush=True)
        if point == 0 and fer < args.target:
            sys.exit("FER below the target at the first point, start the search lower")
        if fer < args.target:
            break
        snr = round(snr + args.step, 3)
    return round(link.log_interpolate(points, args.target), 2)


def line(label, totals):
    return (f"{label:9s} blocks {totals['blocks']}  errors {totals['errors']}  FER {totals['fer']:.2e}  "
            f"APP_WRITES {totals['app_writes']}  DECIDED_SUM {totals['decided_sum']}  "
            f"fallbacks {totals['fallbacks']}  iterations {totals['iterations']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--tables", required=True)
    parser.add_argument("--max-iter", type=int, default=8)
    parser.add_argument("--offset", type=int, default=4)
    parser.add_argument("--target", type=float, default=1e-2)
    parser.add_argument("--start", type=float, default=1.3)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--max-blocks", type=int, default=60000)
    parser.add_argument("--batch", type=int, default=250)
    parser.add_argument("--search-seed", type=int, default=11)
    parser.add_argument("--tune-seed", type=int, default=21)
    parser.add_argument("--tune-blocks", type=int, default=4000)
    parser.add_argument("--measure-seed", type=int, default=31)
    parser.add_argument("--measure-blocks", type=int, default=5000)
    parser.add_argument("--snr", type=float, default=None, help="skip the search")
    parser.add_argument("--fer-ratio", type=float, default=1.5)
    parser.add_argument("--write-cut", type=float, default=0.20)
    parser.add_argument("--tune-margin", type=float, default=1.2)
    args = parser.parse_args()

    model = link.Model(args.lib, args.tables)
    code = link.Code(BG, ZC, KP, E)
    print(f"{code.describe()}, QPSK on AWGN, cap {args.max_iter}, offset {args.offset}, termination on, "
          f"LLR times {link.LLR_STEPS_PER_NAT:g} per nat saturated to +-127", flush=True)
    began = time.time()

    # STANDARD DECODING AT FER 1E-2
    if args.snr is None:
        print(f"search: 0.1 dB steps from {args.start} dB, each point to {args.min_errors} errors or "
              f"{args.max_blocks} blocks")
        snr = search(model, code, args)
    else:
        snr = args.snr
    print(f"RESULT operating point {snr:.2f} dB (standard decoding at FER {args.target:g})", flush=True)

    # THRESHOLDS FROM THE TUNING BLOCKS
    bits, inputs = draw(model, code, snr, [args.tune_seed], args.tune_blocks)
    standard = run(model, code, bits, inputs, args)
    print(f"tuning on {args.tune_blocks} blocks of seed [{args.tune_seed}]: {line('standard', standard)}")
    best = None
    for limit, t0, td in itertools.product(LIMIT_CHOICES, T0_CHOICES, TD_CHOICES):
        totals = run(model, code, bits, inputs, args, (limit, t0, td))
        cut = 1 - totals["app_writes"] / standard["app_writes"]
        fits = totals["errors"] <= args.tune_margin * standard["errors"]
        print(f"  ED_LIMIT {limit} T0 {t0:3d} TD {td:2d}  errors {totals['errors']:3d}  write cut {cut:6.1%}  "
              f"fallbacks {totals['fallbacks']}{'' if fits else '  (FER too high)'}", flush=True)
        if fits and (best is None or cut > best[0]):
            best = (cut, limit, t0, td)
    if best is None:
        print("RESULT no threshold set keeps the tuning FER")
        print("FAIL ed")
        return 1
    _, limit, t0, td = best
    print(f"RESULT chosen ED_LIMIT {limit}, T0 {t0}, TD {td} (best write cut with errors within "
          f"{args.tune_margin} times standard on the tuning blocks)", flush=True)

    # MEASUREMENT
    bits, inputs = draw(model, code, snr, [args.measure_seed], args.measure_blocks)
    standard = run(model, code, bits, inputs, args)
    early = run(model, code, bits, inputs, args, (limit, t0, td))
    print(f"measurement on {args.measure_blocks} blocks of seed [{args.measure_seed}] at {snr:.2f} dB:")
    print("  " + line("standard", standard))
    print("  " + line("early", early))
    ratio = early["fer"] / standard["fer"] if standard["errors"] else float("inf")
    cut = 1 - early["app_writes"] / standard["app_writes"]
    fer_ok = early["errors"] <= args.fer_ratio * standard["errors"]
    cut_ok = cut >= args.write_cut
    print(f"RESULT FER ratio {ratio:.2f} (limit {args.fer_ratio}): {'met' if fer_ok else 'missed'}")
    print(f"RESULT APP write cut {cut:.1%} (at least {args.write_cut:.0%}): {'met' if cut_ok else 'missed'}")
    print(f"({time.time() - began:.0f} s)")
    print("PASS ed" if fer_ok and cut_ok else "FAIL ed")
    return 0 if fer_ok and cut_ok else 1


if __name__ == "__main__":
    sys.exit(main())
