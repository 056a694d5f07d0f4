#!/usr/bin/env python3
"""Search for engine cases that reach an early-decision event in the C model.

Draws the decoder input of an engine case as engine_vectors.py does for the
seed of the run, for every case seed and early-decision setting of the ranges
given, decodes it with the model and prints the settings whose results meet
every condition of --want. The case line printed can be pasted into a case
file. Only the model decides; no RTL is run.

With --cases and --suite it instead decodes every case of that suite as the
testbench will and reports whether the model meets its expect words.

Example:
  ed_search.py --lib LIB --tables TABLES --case "bg=2 zc=64 kp=616 tx=1848 llr=snr:0 iter=10 term=1" \
    --seeds 1:200 --t0 20:60:10 --td 0:8:4 --edlimit 4 --want "pass=1,fallback=0,reenables>0,overturned>0"
"""
import argparse
import ctypes
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import engine_vectors  # noqa: E402

RESULTS = ("pass", "crc_ok", "syn_zero", "fallback", "iterations", "ed_iterations", "crc", "app_writes",
           "decided_sum", "figures", "layers", "reenables", "overturned", "ed_end", "carried")
ED_FIELDS = ("ed", "edlimit", "t0", "td", "expect")


def span(text):
    parts = [int(v) for v in text.split(":")]
    if len(parts) == 1:
        return [parts[0]]
    step = parts[2] if len(parts) > 2 else 1
    return list(range(parts[0], parts[1] + 1, step))


def conditions(text):
    tests = []
    for item in filter(None, text.split(",")):
        for op in (">=", "<=", "!=", ">", "<", "="):
            if op in item:
                key, value = item.split(op, 1)
                if key not in RESULTS and key != "cap":
                    raise ValueError(f"unknown result {key}")
                tests.append((key, op, value))
                break
        else:
            raise ValueError(f"condition without an operator: {item}")
    return tests


def holds(result, tests):
    for key, op, value in tests:
        got = result[key]
        want = result[value] if value in result else int(value)
        if not {"=": got == want, "!=": got != want, ">": got > want, "<": got < want,
                ">=": got >= want, "<=": got <= want}[op]:
            return False
    return True


class Model:
    def __init__(self, lib, tables):
        self.lib = ctypes.CDLL(lib)
        if self.lib.mz_bg_load(tables.encode()) != 0:
            raise RuntimeError(f"model did not load {tables}")

    def decode(self, row, llr, harq_w, lanes, ed, edlimit, t0, td):
        bg, zc, kp, crc, cap, term, offset, cover = row[1:9]
        lib = self.lib
        lib.mz_dpi_dec_reset()
        status = lib.mz_dpi_dec_cfg(bg - 1, zc, kp, crc, cap, term, ed, edlimit, t0, td, offset, cover, harq_w,
                                    lanes)
        if status:
            raise RuntimeError(f"model refused the configuration ({status})")
        for n, value in enumerate(llr):
            if lib.mz_dpi_dec_set_llr(n, int(value)):
                raise RuntimeError(f"model refused LLR {n} = {value}")
        if lib.mz_dpi_dec_run():
            raise RuntimeError("model run failed")
        result = {key: lib.mz_dpi_dec_result(i) for i, key in enumerate(RESULTS)}
        result["cap"] = cap
        return result


# Model side of each expect word; the checker events are stood in for by the model's statistics
MODEL_SIDE = {
    "decide": lambda r: r["decided_sum"] > 0 or r["reenables"] > 0,
    "reenable": lambda r: r["reenables"] > 0,
    "fallback": lambda r: r["fallback"] == 1,
    "limit": lambda r: r["ed_end"] == 2,
    "crcfallback": lambda r: r["ed_end"] == 1,
    "edpass": lambda r: r["ed_iterations"] > 0,
    "fbflag": lambda r: r["fallback"] == 1,
    "decided": lambda r: r["decided_sum"] > 0,
    "overturned": lambda r: r["overturned"] > 0,
    "capfail": lambda r: r["iterations"] == r["cap"] and r["pass"] == 0,
    "passreenable": lambda r: r["reenables"] > 0,
    "limitend": lambda r: r["ed_end"] == 2,
    "crcend": lambda r: r["ed_end"] == 1,
    "carried": lambda r: r["carried"] > 0,
    "fbpassed": lambda r: r["fallback"] == 1 and r["pass"] == 1,
}


CHECKER_WORDS = ("decide", "reenable", "fallback", "limit", "crcfallback")


def check_suite(model, path, suite, run_seed):
    suites, cases = engine_vectors.read_cases(path)
    harq_w, lanes = suites[suite]["harq_w"], suites[suite]["lanes"]
    failed = 0
    for name, fields in cases:
        if fields["suite"] != suite or fields["zc"] == "all":
            continue
        rng = np.random.default_rng([run_seed, int(fields["seed"]), int(fields["zc"])])
        row, llr, _ = engine_vectors.resolve(name, fields, harq_w, rng)
        ed, edlimit, t0, td, expect = row[18:23]
        result = model.decode(row, llr, harq_w, lanes, ed, edlimit, t0, td)
        missed = []
        for word in ([] if expect == "none" else expect.split(",")):
            # An abort cuts the checker's events short, so their absence is not the model's to show
            if row[12] and word.startswith("!") and word[1:] in CHECKER_WORDS:
                continue
            if MODEL_SIDE[word.lstrip("!")](result) == word.startswith("!"):
                missed.append(word)
        note = " (aborted in the testbench)" if row[12] else ""
        shown = " ".join(f"{k}={result[k]}" for k in RESULTS if k not in ("crc", "figures"))
        print(f"{name}: ed={ed} limit={edlimit} t0={t0} td={td} | {shown} | "
              f"{'missed ' + ','.join(missed) if missed else 'ok'}{note}")
        failed += bool(missed)
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--lib", required=True, help="shared object of dv/model/mz_model.c and mz_dpi.c")
    parser.add_argument("--tables", required=True, help="base-graph table of mz_vectors.py tables")
    parser.add_argument("--case", help="case fields as in an engine case file")
    parser.add_argument("--cases", help="case file to check against the model, with --suite")
    parser.add_argument("--suite")
    parser.add_argument("--harq-w", type=int, default=8)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--run-seed", type=int, default=1, help="seed of the run (SEED of the Makefile)")
    parser.add_argument("--seeds", default="1:50", help="case seeds, FIRST:LAST")
    parser.add_argument("--t0", default="64")
    parser.add_argument("--td", default="0")
    parser.add_argument("--edlimit", default="4")
    parser.add_argument("--want", default="", help="conditions on the results, comma separated")
    parser.add_argument("--first", type=int, default=5, help="stop after this many hits")
    args = parser.parse_args()

    model = Model(args.lib, args.tables)
    if args.cases:
        return 1 if check_suite(model, args.cases, args.suite, args.run_seed) else 0
    tests = conditions(args.want)
    base = dict(word.split("=", 1) for word in args.case.split())
    hits = 0
    for seed in span(args.seeds):
        fields = {**engine_vectors.DEFAULTS, **{k: v for k, v in base.items() if k not in ED_FIELDS}}
        fields["seed"] = str(seed)
        rng = np.random.default_rng([args.run_seed, seed, int(fields["zc"])])
        row, llr, _ = engine_vectors.resolve("search", fields, args.harq_w, rng)
        for t0 in span(args.t0):
            for td in span(args.td):
                for edlimit in span(args.edlimit):
                    result = model.decode(row, llr, args.harq_w, args.lanes, 1, edlimit, t0, td)
                    if holds(result, tests):
                        hits += 1
                        shown = " ".join(f"{k}={result[k]}" for k in RESULTS if k not in ("crc", "figures"))
                        print(f"{args.case} ed=1 edlimit={edlimit} t0={t0} td={td} seed={seed} | {shown}")
                        if hits >= args.first:
                            return 0
                        break
    if not hits:
        print("no setting met the conditions")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
