#!/usr/bin/env python3
"""Decode a top-level vector job with the C model and print its CB status records.

Used to choose the early-decision settings of the top-level cases before a
simulation: the descriptor of DIR/tx<T>/desc.hex can be edited with
FIELD=VALUE arguments (names of mz_vectors.FIELDS), transmissions before T
are decoded first and their write-back is the stored buffer of the next.
"""
import argparse
import ctypes
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mz_vectors  # noqa: E402


def descriptor(folder, edits):
    with open(os.path.join(folder, "desc.hex")) as handle:
        word = int(handle.read().split()[0], 16)
    for name, value in edits.items():
        lsb, width = mz_vectors.FIELDS[name]
        word = (word & ~(((1 << width) - 1) << lsb)) | (value << lsb)
    return word


def packets(folder):
    fields = {}
    with open(os.path.join(folder, "job.txt")) as handle:
        for line in handle:
            key, _, value = line.partition("=")
            fields[key.strip()] = value.strip()
    with open(os.path.join(folder, "llr.hex")) as handle:
        beats = [bytes.fromhex(line.strip())[::-1] for line in handle if line.strip()]
    c, ea, eb, count = (int(fields[k]) for k in ("C", "EA", "EB", "EA_COUNT"))
    result, beat = [], 0
    for r in range(c):
        e = ea if r < count else eb
        data = b"".join(beats[beat:beat + (e + 63) // 64])[:e]
        result.append([v - 256 if v > 127 else v for v in data])
        beat += (e + 63) // 64
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--tables", required=True)
    parser.add_argument("--harq-w", type=int, default=8)
    parser.add_argument("--llr-w", type=int, default=8)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("case", help="vector folder of the case")
    parser.add_argument("edits", nargs="*", help="FIELD=VALUE applied to every transmission")
    args = parser.parse_args()

    lib = ctypes.CDLL(args.lib)
    if lib.mz_bg_load(args.tables.encode()):
        sys.exit("base-graph table not loaded")
    edits = {k: int(v, 0) for k, v in (e.split("=") for e in args.edits)}
    stored = b""
    t = 0
    while os.path.isdir(os.path.join(args.case, f"tx{t}")):
        folder = os.path.join(args.case, f"tx{t}")
        word = descriptor(folder, edits)
        lib.mz_dpi_job_reset()
        lib.mz_dpi_job_params(args.llr_w, args.harq_w, args.lanes, 0)
        for i in range(16):
            lib.mz_dpi_job_set_desc(i, ctypes.c_int32((word >> (32 * i)) & 0xFFFFFFFF))
        for r, values in enumerate(packets(folder)):
            for v in values:
                lib.mz_dpi_job_push_llr(r, v)
        for i, v in enumerate(stored):
            lib.mz_dpi_job_set_stored(i, v - 256 if v > 127 else v)
        status = lib.mz_dpi_job_run()
        words = [lib.mz_dpi_job_cpl_word(w) & 0xFFFFFFFF for w in range(16)]
        record = sum(w << (32 * i) for i, w in enumerate(words))
        print(f"tx{t}: status {status} desc_err {lib.mz_dpi_job_desc_err()} cb_passed {(record >> 72) & 0xFF} "
              f"max_iter {(record >> 80) & 0xFF} fallback {(record >> 91) & 1} iter_sum {(record >> 128) & 0xFFFFFFFF}")
        for r in range(lib.mz_dpi_job_num_cbs()):
            cbs = sum((lib.mz_dpi_job_cbs_word(r, w) & 0xFFFFFFFF) << (32 * w) for w in range(4))
            print(f"  cb {r}: pass {cbs & 1} crc_ok {(cbs >> 1) & 1} syn_zero {(cbs >> 2) & 1} "
                  f"fallback {(cbs >> 3) & 1} iter {(cbs >> 8) & 0xFF} ed_iter {(cbs >> 120) & 0xFF} "
                  f"decided_sum {(cbs >> 32) & 0xFFFFFFFF} app_writes {(cbs >> 64) & 0xFFFFFFFF}")
        stored = bytes(lib.mz_dpi_job_harq_byte(i) & 0xFF for i in range(lib.mz_dpi_job_harq_len()))
        t += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
