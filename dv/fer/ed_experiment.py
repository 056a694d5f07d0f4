#!/usr/bin/env python3
"""Early decision against standard decoding in the fixed-point model (BG1, Zc = 64, rate 1/2)."""
import argparse
import itertools
import multiprocessing
import sys
import time

import numpy as np

import mz_link as link

BG, ZC, KP, E = 1, 64, 1408, 2816

# T0 and TD in APP steps (eight per nat), ED_LIMIT in iterations, below the cap so that failing blocks fall back.
# Standard decoding takes about 7 iterations at the operating point, and a limit of 3 cut no more than 1% of the
# writes on the tuning blocks, so the search starts at 5.
T0_CHOICES = (64, 96, 128, 160, 192, 256)
TD_CHOICES = (0, 16, 32, 64)
LIMIT_CHOICES = (5, 6, 7)

# Blocks and model of the worker processes, inherited at fork
shared = {}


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


def run_span(task):
    first, last, ed = task
    model, code, args = shared["model"], shared["code"], shared["args"]
    totals = dict.fromkeys(("errors", "app_writes", "decided_sum", "fallbacks", "fallbacks_passed",
                            "limit_fallbacks", "crc_fallbacks", "iterations"), 0)
    for sent, dec_in in zip(shared["bits"][first:last], shared["inputs"][first:last]):
        result = model.decode(code, dec_in, args.max_iter, args.offset, ed)
        error = int(not result["pass"] or not np.array_equal(result["hard"], sent))
        totals["errors"] += error
        totals["app_writes"] += result["app_writes"]
        totals["decided_sum"] += result["decided_sum"]
        totals["fallbacks"] += result["fallback"]
        totals["fallbacks_passed"] += result["fallback"] and not error
        totals["limit_fallbacks"] += result["fallback"] and result["ed_end"] == 2
        totals["crc_fallbacks"] += result["fallback"] and result["ed_end"] == 1
        totals["iterations"] += result["iterations"]
    return totals


def add(parts, blocks):
    totals = {key: sum(part[key] for part in parts) for key in parts[0]}
    totals["blocks"] = blocks
    totals["fer"] = totals["errors"] / blocks
    return totals


def workers(model, code, bits, inputs, args):
    """Pool whose processes see these blocks."""
    shared.update(model=model, code=code, bits=bits, inputs=inputs, args=args)
    return multiprocessing.get_context("fork").Pool(args.workers)


def run(pool, blocks, args, ed=None):
    step = -(-blocks // args.workers)
    parts = pool.map(run_span, [(first, first + step, ed) for first in range(0, blocks, step)])
    return add(parts, blocks)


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
            f"fallbacks {totals['fallbacks']} ({totals['fallbacks_passed']} passed)  "
            f"iterations {totals['iterations']}")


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
    parser.add_argument("--workers", type=int, default=3)
    args = parser.parse_args()
    if max(LIMIT_CHOICES) >= args.max_iter:
        sys.exit(f"every ED_LIMIT must be below the cap of {args.max_iter}")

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
    settings = list(itertools.product(LIMIT_CHOICES, T0_CHOICES, TD_CHOICES))
    with workers(model, code, bits, inputs, args) as pool:
        standard = run(pool, len(bits), args)
        print(f"tuning on {args.tune_blocks} blocks of seed [{args.tune_seed}]: {line('standard', standard)}")
        tasks = [(0, len(bits), (limit, t0, td)) for limit, t0, td in settings]
        results = pool.imap(run_span, tasks)
        best = None
        for (limit, t0, td), part in zip(settings, results):
            totals = add([part], len(bits))
            cut = 1 - totals["app_writes"] / standard["app_writes"]
            fits = totals["errors"] <= args.tune_margin * standard["errors"] and totals["fallbacks"] > 0
            print(f"  ED_LIMIT {limit} T0 {t0:3d} TD {td:2d}  errors {totals['errors']:3d}  write cut {cut:6.1%}  "
                  f"fallbacks {totals['fallbacks']} ({totals['fallbacks_passed']} passed)"
                  f"{'' if fits else '  (FER too high or no fallback)'}", flush=True)
            if fits and (best is None or cut > best[0]):
                best = (cut, limit, t0, td)
    if best is None:
        print("RESULT no threshold set keeps the tuning FER with a fallback taken")
        print("FAIL ed")
        return 1
    _, limit, t0, td = best
    print(f"RESULT chosen ED_LIMIT {limit}, T0 {t0}, TD {td} (best write cut with errors within "
          f"{args.tune_margin} times standard on the tuning blocks)", flush=True)

    # MEASUREMENT
    bits, inputs = draw(model, code, snr, [args.measure_seed], args.measure_blocks)
    with workers(model, code, bits, inputs, args) as pool:
        standard = run(pool, len(bits), args)
        early = run(pool, len(bits), args, (limit, t0, td))
    print(f"measurement on {args.measure_blocks} blocks of seed [{args.measure_seed}] at {snr:.2f} dB:")
    print("  " + line("standard", standard))
    print("  " + line("early", early))
    ratio = early["fer"] / standard["fer"] if standard["errors"] else float("inf")
    cut = 1 - early["app_writes"] / standard["app_writes"]
    fer_ok = early["errors"] <= args.fer_ratio * standard["errors"]
    cut_ok = cut >= args.write_cut
    fell_back = early["fallbacks"] > 0
    print(f"RESULT FER ratio {ratio:.2f} (limit {args.fer_ratio}): {'met' if fer_ok else 'missed'}")
    print(f"RESULT APP write cut {cut:.1%} (at least {args.write_cut:.0%}): {'met' if cut_ok else 'missed'}")
    print(f"RESULT {early['fallbacks']} blocks fell back ({early['limit_fallbacks']} at ED_LIMIT, "
          f"{early['crc_fallbacks']} on a CRC mismatch), {early['fallbacks_passed']} of them then passed"
          f"{'' if fell_back else ' (none fell back)'}")
    print(f"({time.time() - began:.0f} s)")
    passed = fer_ok and cut_ok and fell_back
    print("PASS ed" if passed else "FAIL ed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
