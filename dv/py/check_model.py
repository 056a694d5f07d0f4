#!/usr/bin/env python3
import argparse
import ctypes
import os
import sys

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402
from py3gpp import nrCRCEncode, nrRateMatchLDPC, nrRateRecoverLDPC
from py3gpp.nrDLSCHInfo import nrDLSCHInfo

import mz_schedule
import mz_vectors as vec
import top_vectors

CRC_NAMES = {0: "24A", 1: "24B", 2: "16"}


class Mismatch(Exception):
    pass


def expect(condition, text):
    if not condition:
        raise Mismatch(text)


# MODEL ACCESS


class RateConfig(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in
                ("bg", "zc", "kp", "k", "ncb", "e", "qm", "rv", "llr_w", "harq_w", "harq_en", "new_data", "rd_err")]


def pointer(array):
    return array.ctypes.data_as(ctypes.c_void_p)


class Model:
    def __init__(self, library, tables):
        self.lib = ctypes.CDLL(library)
        status = self.lib.mz_bg_load(tables.encode())
        expect(status == 0, f"base-graph table {tables} did not load ({status})")
        self.lib.mz_crc.restype = ctypes.c_uint32

    def crc(self, sel, bits):
        bits = np.ascontiguousarray(bits, dtype=np.uint8)
        return self.lib.mz_crc(sel, pointer(bits), len(bits))

    def rate_recover(self, seg, e, qm, rv, ncb, llr, stored=None, harq_en=0, new_data=1, rd_err=0,
                     llr_w=8, harq_w=8):
        cfg = RateConfig(seg["bg"], seg["ZC"], seg["KP"], seg["K"], ncb, e, qm, rv, llr_w, harq_w, harq_en,
                         new_data, rd_err)
        llr = np.ascontiguousarray(llr, dtype=np.int8)
        combined = np.zeros(ncb, dtype=np.int16)
        covered = np.zeros(ncb, dtype=np.uint8)
        image = np.zeros(vec_stride(ncb), dtype=np.int8)
        dec_in = np.zeros(vec.COLS[seg["bg"]] * seg["ZC"], dtype=np.int16)
        stored_ptr = None
        if stored is not None:
            stored = np.ascontiguousarray(stored, dtype=np.int8)
            stored_ptr = pointer(stored)
        status = self.lib.mz_rate_recover(ctypes.byref(cfg), pointer(llr), stored_ptr, pointer(combined),
                                          pointer(covered), pointer(image), pointer(dec_in))
        expect(status == 0, f"mz_rate_recover returned {status}")
        return combined.astype(int), covered.astype(bool), image.astype(int), dec_in.astype(int)

    def decode(self, cfg, llr):
        """Engine-level decode through the DPI-C functions."""
        lib = self.lib
        lib.mz_dpi_dec_reset()
        status = lib.mz_dpi_dec_cfg(cfg["bg"] - 1, cfg["zc"], cfg["kp"], cfg["crc_sel"], cfg["max_iter"],
                                    cfg["term_en"], cfg["ed_en"], cfg["ed_limit"], cfg["t0"], cfg["td"],
                                    cfg["offset"], cfg["cover_cols"], cfg["harq_w"], cfg["lanes"])
        expect(status == 0, f"mz_dpi_dec_cfg returned {status}")
        for n, value in enumerate(llr):
            if value:
                expect(lib.mz_dpi_dec_set_llr(n, int(value)) == 0, f"mz_dpi_dec_set_llr({n}, {value})")
        expect(lib.mz_dpi_dec_run() == 0, "mz_dpi_dec_run failed")
        fields = ("pass", "crc_ok", "syn_zero", "fallback", "iterations", "ed_iterations", "crc_rem",
                  "app_writes", "decided_sum", "sched_iters", "layers")
        result = {name: lib.mz_dpi_dec_result(i) for i, name in enumerate(fields)}
        result.update(reenabled=lib.mz_dpi_dec_result(11), ed_end=lib.mz_dpi_dec_result(13),
                      carried=lib.mz_dpi_dec_result(14))
        result["hard"] = np.array([lib.mz_dpi_dec_hard(n) for n in range(len(llr))])
        count = result["sched_iters"]
        result["start"] = [lib.mz_dpi_dec_iter_start(i) for i in range(count)]
        result["cycles"] = [lib.mz_dpi_dec_iter_cycles(i) for i in range(count)]
        result["last_write"] = [lib.mz_dpi_dec_iter_last_write(i) for i in range(count)]
        result["iter_writes"] = [lib.mz_dpi_dec_iter_app_writes(i) for i in range(count)]
        result["iter_passed"] = [lib.mz_dpi_dec_iter_passed(i) for i in range(count)]
        return result

    def job(self, descriptor, packets, stored=None, params=(8, 8, 384, 0), rd_err=(), wr_err=(),
            data_err=False, tag_in_use=False, blocks=None, ctx=None, ctx_rd_err=False, abort=False):
        """Job-level run through the DPI-C functions."""
        lib = self.lib
        lib.mz_dpi_job_reset()
        expect(lib.mz_dpi_job_params(*params) == 0, "mz_dpi_job_params")
        for i in range(16):
            word = int.from_bytes(descriptor[4 * i:4 * i + 4], "little", signed=True)
            expect(lib.mz_dpi_job_set_desc(i, word) == 0, "mz_dpi_job_set_desc")
        lib.mz_dpi_job_set_ring(3, 17)
        lib.mz_dpi_job_set_tag_in_use(int(tag_in_use))
        for i, packet in enumerate(packets):
            for value in packet:
                lib.mz_dpi_job_push_llr(blocks[i] if blocks is not None else i, int(value))
        if ctx is not None:
            for i in range(16):
                lib.mz_dpi_job_set_ctx(i, int.from_bytes(ctx[4 * i:4 * i + 4], "little", signed=True))
        if ctx_rd_err:
            lib.mz_dpi_job_set_ctx_rd_err()
        if abort:
            lib.mz_dpi_job_set_abort()
        if stored is not None:
            for offset, value in enumerate(stored):
                if value:
                    lib.mz_dpi_job_set_stored(offset, int(value))
        for r in rd_err:
            lib.mz_dpi_job_set_harq_rd_err(r)
        for r in wr_err:
            lib.mz_dpi_job_set_harq_wr_err(r)
        if data_err:
            lib.mz_dpi_job_set_data_wr_err()
        status = lib.mz_dpi_job_run()
        expect(status >= 0, f"mz_dpi_job_run returned {status}")
        out = bytes(lib.mz_dpi_job_out_byte(i) for i in range(lib.mz_dpi_job_out_len()))
        cbs = [[lib.mz_dpi_job_cbs_word(r, w) & 0xFFFFFFFF for w in range(4)]
               for r in range(lib.mz_dpi_job_num_cbs())]
        image = np.array([lib.mz_dpi_job_harq_byte(i) for i in range(lib.mz_dpi_job_harq_len())], dtype=int)
        cpl = [lib.mz_dpi_job_cpl_word(w) & 0xFFFFFFFF for w in range(16)]
        ctx_words = [lib.mz_dpi_job_ctx_word(w) & 0xFFFFFFFF for w in range(16)]
        return {"status": status, "desc_err": lib.mz_dpi_job_desc_err(), "out": out, "cbs": cbs,
                "harq": np.where(image > 127, image - 256, image), "cpl": cpl,
                "soft": [lib.mz_dpi_job_soft_byte(i) for i in range(lib.mz_dpi_job_soft_len())],
                "scheduled": [r for r in range(len(cbs)) if lib.mz_dpi_job_scheduled(r)],
                "out_written": [lib.mz_dpi_job_out_written(i) for i in range(len(out))],
                "ctx_read": lib.mz_dpi_job_ctx_read(), "ctx_written": lib.mz_dpi_job_ctx_written(),
                "ctx": b"".join(w.to_bytes(4, "little") for w in ctx_words), "ctx_words": ctx_words}


def vec_stride(ncb):
    return -(-ncb // 64) * 64


def record_field(words, lsb, width):
    value = 0
    for i, word in enumerate(words):
        value |= word << (32 * i)
    return (value >> lsb) & ((1 << width) - 1)


# SPECIFICATION DECODER (NumPy, written from the Decoding section independently of the C code)


def spec_decode(cfg, llr):
    bg, zc = cfg["bg"], cfg["zc"]
    matrix = vec.base_graph(bg, vec.LIFTING_SET[zc])
    layers = 4 + min(vec.ROWS[bg] - 4, max(0, cfg["cover_cols"] - vec.KB[bg] - 4))
    top = (1 << (cfg["harq_w"] + 1)) - 1
    z = np.arange(zc)
    passes = next(p for p in (1, 2, 4) if zc <= p * cfg["lanes"])
    word_bits = zc // passes
    index, columns, shifts = [], [], []
    for r in range(layers):
        cols = np.nonzero(matrix[r] >= 0)[0]
        index.append(np.array([c * zc + (z + matrix[r, c] % zc) % zc for c in cols]))
        columns.append(cols)
        shifts.append(matrix[r, cols] % zc)
    llr = np.asarray(llr, dtype=int)
    crc_type = CRC_NAMES[cfg["crc_sel"]]

    def crc_zero(hard):
        bits = hard[:cfg["kp"]]
        length = 16 if crc_type == "16" else 24
        again = nrCRCEncode(bits[:-length], crc_type)[-length:, 0]
        return np.array_equal(again, bits[-length:])

    def restart():
        return (llr.copy(), [np.zeros(i.shape, dtype=int) for i in index], np.zeros(len(llr), dtype=bool),
                np.zeros((vec.COLS[bg], passes), dtype=int))

    # Write k of an edge with shift s goes to word (s + k) mod P in rotation (s + k) div P, which wraps to 0
    # at Zp. Only a word written in its stored rotation leaves its kept bits unwritten.
    def word_writes(rotation, r, unwritten):
        total = 0
        for e, (c, s) in enumerate(zip(columns[r], shifts[r])):
            bit_word = ((z + s) % zc) % passes
            for k in range(passes):
                word = (s + k) % passes
                stored = (s + k) // passes % word_bits
                decided_lanes = int(unwritten[e][bit_word == word].sum())
                kept = rotation[c, word] == stored
                total += word_bits - (decided_lanes if kept else 0)
                counts["saved" if kept else "rewritten"] += decided_lanes
                rotation[c, word] = stored
        return total

    def iteration(state, early, threshold):
        app, messages, decided, rotation = state
        satisfied_all, changed, writes = True, False, 0
        for r in range(layers):
            v = index[r]
            read = app[v]
            q = np.clip(read - messages[r], -top, top)
            parity = (read < 0).sum(axis=0) % 2
            magnitude = np.minimum(np.abs(q), (1 << (cfg["harq_w"] - 1)) - 1)
            first = np.argmin(magnitude, axis=0)
            columns = np.arange(zc)
            min1 = magnitude[first, columns]
            masked = magnitude.copy()
            masked[first, columns] = 1 << (cfg["harq_w"] - 1)
            min2 = masked.min(axis=0)
            is_first = np.arange(len(v))[:, None] == first[None, :]
            negative = q < 0
            others = (negative.sum(axis=0)[None, :] - negative) % 2
            new = np.maximum(np.where(is_first, min2, min1) - cfg["offset"], 0)
            new = np.where(others == 1, -new, new)
            messages[r] = new
            was_decided = decided[v]
            unsatisfied = np.broadcast_to(parity == 1, v.shape)
            value = np.clip(q + new, -top, top)
            reenable = was_decided & (unsatisfied | (not early))
            value = np.where(reenable, np.clip(np.where(read < 0, -cfg["t0"], cfg["t0"]) + new, -top, top), value)
            write = ~was_decided | reenable
            decide = early & ~was_decided & (np.abs(value) > threshold)
            value = np.where(decide, np.where(value < 0, -top, top), value)
            counts["reenabled" if early else "carried"] += int(reenable.sum())
            decided[v[reenable]] = False
            decided[v[decide]] = True
            app[v[write]] = value[write]
            writes += word_writes(rotation, r, ~write)
            changed |= bool(((value < 0) != (read < 0))[write].any())
            satisfied_all &= not parity.any()
        return satisfied_all and not changed, writes

    counts = {"reenabled": 0, "carried": 0, "saved": 0, "rewritten": 0}
    state = restart()
    early = bool(cfg["ed_en"])
    iterations = ed_iterations = fallback = 0
    writes_total = decided_sum = 0
    passed = False
    while iterations < cfg["max_iter"]:
        passed, writes = iteration(state, early, cfg["t0"] + cfg["td"] * iterations)
        writes_total += writes
        iterations += 1
        if early:
            ed_iterations += 1
            decided_sum += int(state[2].sum())
            end = None
            if passed:
                if crc_zero((state[0] < 0).astype(int)):
                    break
                end = "crc"
            elif ed_iterations == cfg["ed_limit"]:
                end = "limit"
            if end:
                if iterations == cfg["max_iter"]:
                    break
                early, fallback = False, 1
                if end == "crc":
                    state = restart()
        elif cfg["term_en"] and passed:
            break
    hard = (state[0] < 0).astype(int)
    syn_zero = passed or vec.syndrome(bg, zc, hard, layers) == 0
    crc_ok = crc_zero(hard)
    return {"pass": int(syn_zero and crc_ok), "crc_ok": int(crc_ok), "syn_zero": int(syn_zero),
            "fallback": fallback, "iterations": iterations, "ed_iterations": ed_iterations,
            "app_writes": writes_total, "decided_sum": decided_sum, "layers": layers, "hard": hard,
            "reenabled": counts["reenabled"], "carried": counts["carried"], "passes": passes,
            "saved": counts["saved"], "rewritten": counts["rewritten"]}


def engine_cfg(bg, zc, kp, **extra):
    cfg = {"bg": bg, "zc": zc, "kp": kp, "crc_sel": 1, "max_iter": 8, "term_en": 1, "ed_en": 0, "ed_limit": 0,
           "t0": 0, "td": 0, "offset": 1, "cover_cols": vec.COLS[bg], "harq_w": 8, "lanes": 384}
    cfg.update(extra)
    return cfg


# CHECKS


def check_crc(model, rng, report):
    count = 0
    for sel, name in CRC_NAMES.items():
        for length in (1, 7, 24, 100, 1000, 8424):
            message = rng.integers(0, 2, length)
            coded = nrCRCEncode(message, name)[:, 0].astype(np.uint8)
            width = 16 if name == "16" else 24
            parity = int("".join(str(b) for b in coded[-width:]), 2)
            expect(model.crc(sel, message) == parity, f"CRC{name} of {length} bits differs from nrCRCEncode")
            expect(model.crc(sel, coded) == 0, f"CRC{name} remainder of a coded block is not zero")
            coded[rng.integers(0, len(coded))] ^= 1
            expect(model.crc(sel, coded) != 0, f"CRC{name} missed a single bit error")
            count += 1
    report.append(f"CRC: {count} random messages match nrCRCEncode (CRC24A, CRC24B, CRC16)")


RATE_CASES = [  # (tbs, R, qm, g, rv) with BG and C taken by nrDLSCHInfo
    (8424, 0.8, 2, 10000, 0), (8424, 0.8, 4, 16000, 1), (8424, 0.7, 6, 30000, 2), (8424, 0.7, 8, 40000, 3),
    (288, 0.3, 6, 330, 0), (288, 0.3, 6, 2988, 3), (3000, 0.5, 1, 7000, 2), (20016, 0.7, 6, 60006, 1),
    (5000, 0.3, 2, 13000, 3), (24, 0.2, 4, 600, 2), (1200, 0.2, 8, 8000, 1),
]


def check_rate(model, rng, report):
    matched = recovered = 0
    for tbs, rate, qm, g, rv in RATE_CASES:
        info = nrDLSCHInfo(tbs, rate)
        seg = vec.segment(tbs, int(info["BGN"]))
        expect(seg["ZC"] == info["Zc"] and seg["C"] == info["C"], f"segmentation of TBS {tbs} differs")
        c, n = seg["C"], seg["N"]
        split = vec.e_split(g, c, qm)
        blocks = vec.code_blocks(rng.integers(0, 2, tbs), seg)
        coded = vec.ldpc_encode(blocks, seg["bg"], seg["ZC"])
        ours = np.concatenate([vec.rate_match(coded[:, r], seg, vec.e_of(split, r), rv, qm, n)[0]
                               for r in range(c)])
        theirs = nrRateMatchLDPC(coded.astype(float), g, rv, vec.MODULATION[qm], 1)
        expect(np.array_equal(ours, theirs.astype(int)), f"rate matching TBS {tbs} rv {rv} Qm {qm} differs")
        matched += 1

        # small LLRs so that no lap sum saturates
        llrs = rng.integers(-20, 21, g)
        reference = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, vec.MODULATION[qm], 1, c)
        start = 0
        filler = vec.filler_range(seg)
        for r in range(c):
            e = vec.e_of(split, r)
            combined, covered, _, dec_in = model.rate_recover(seg, e, qm, rv, n, llrs[start:start + e])
            start += e
            column = reference[:, r]
            mask = np.ones(n, dtype=bool)
            mask[filler[0]:filler[1]] = False
            expect(np.array_equal(combined[mask], column[mask].astype(int)),
                   f"rate recovery TBS {tbs} rv {rv} Qm {qm} CB {r} differs from nrRateRecoverLDPC")
            expect(np.isinf(column[~mask]).all() and (dec_in[2 * seg["ZC"]:][~mask] == 127).all(),
                   f"filler of TBS {tbs} CB {r}")
            expect(not covered[~mask].any(), "a filler position is covered")
            recovered += 1
    report.append(f"rate matching: {matched} transport blocks match nrRateMatchLDPC (Ncb = N)")
    report.append(f"rate recovery: {recovered} code blocks match nrRateRecoverLDPC (Ncb = N, no saturation)")


def check_combining(model, rng, report):
    """Saturation, coverage, HARQ combining and the write-back image against the rules written out here."""
    seg = vec.segment(10000, 1)
    zc = seg["ZC"]
    filler = vec.filler_range(seg)
    count = 0
    for ncb, e, rv, qm, llr_w, harq_w in ((12000, 16000, 3, 2, 8, 8), (4800, 20000, 2, 4, 6, 7),
                                          (15840, 3000, 1, 8, 7, 6), (9000, 30000, 0, 6, 8, 6)):
        llr = rng.integers(-128, 128, e)
        stored = rng.integers(-128, 128, ncb)
        limit_llr, limit_harq = (1 << (llr_w - 1)) - 1, (1 << (harq_w - 1)) - 1
        interleaved = np.clip(llr, -limit_llr, limit_llr).reshape(e // qm, qm).T.reshape(-1)
        positions = vec.select_positions(e, vec.k0(1, zc, ncb, rv), ncb, filler)
        new = np.zeros(ncb, dtype=int)
        hit = np.zeros(ncb, dtype=bool)
        for value, k in zip(interleaved, positions):
            new[k] = np.clip(new[k] + value, -limit_harq, limit_harq)
            hit[k] = True
        old = np.clip(stored, -limit_harq, limit_harq)
        for harq_en, new_data, rd_err in ((0, 0, 0), (1, 1, 0), (1, 0, 0), (1, 0, 1)):
            if harq_en and not new_data:
                base = np.zeros(ncb, dtype=int) if rd_err else old
                expected = np.where(hit, np.clip(base + new, -limit_harq, limit_harq), base)
            else:
                expected = new.copy()
            expected[filler[0]:filler[1]] = 0
            codeword = np.zeros(vec.COLS[1] * zc, dtype=int)
            codeword[2 * zc:2 * zc + ncb] = expected
            codeword[seg["KP"]:seg["K"]] = limit_harq
            combined, covered, image, dec_in = model.rate_recover(
                seg, e, qm, rv, ncb, llr, stored, harq_en, new_data, rd_err, llr_w, harq_w)
            expect(np.array_equal(covered, hit), f"coverage Ncb {ncb} rv {rv}")
            expect(np.array_equal(combined, expected), f"combining Ncb {ncb} rv {rv} mode {harq_en}{new_data}{rd_err}")
            expect(np.array_equal(image[:ncb], expected) and not image[ncb:].any(), "write-back image")
            expect(np.array_equal(dec_in, codeword), f"decoder input Ncb {ncb} rv {rv}")
            count += 1
    report.append(f"combining: {count} saturation, coverage, HARQ and write-back cases match "
                  f"(LLR_W and HARQ_W 6 to 8, filler, Ncb from K - 2Zc to N)")


def check_encoder(model, rng, report):
    count = 0
    for bg in (1, 2):
        for zc in (2, 7, 40, 64, 72, 104, 208, 384):
            k = vec.KB[bg] * zc
            message = rng.integers(0, 2, k)
            blocks = message[:, None].copy()
            ours = np.zeros(vec.COLS[bg] * zc, dtype=np.uint8)
            status = model.lib.mz_ldpc_encode(bg, zc, pointer(message.astype(np.uint8)), pointer(ours))
            theirs = vec.ldpc_encode(blocks, bg, zc)[:, 0]
            expect(status == 0 and np.array_equal(ours[2 * zc:], theirs), f"encoder BG{bg} Zc {zc} differs from py3gpp")
            count += 1
    report.append(f"encoder: {count} codewords match py3gpp (the Zc set's own graph where nrLDPCEncode takes another)")


def check_schedule(model, report):
    count = 0
    for bg in (1, 2):
        rows = mz_schedule.base_graph(bg)
        read, write = mz_schedule.include_orders(bg)
        for r in range(len(rows)):
            ours = ([model.lib.mz_bg_read_order(bg, r, k) for k in range(len(rows[r]))],
                    [model.lib.mz_bg_write_order(bg, r, k) for k in range(len(rows[r]))])
            expect(ours == (read[r], write[r]), f"BG{bg} row {r}: table file orders {ours} differ from the include's")
        for zc in (2, 36, 104, 208, 352, 384):
            for lanes in (96, 192, 384):
                if zc > 4 * lanes:
                    continue
                for layers in (4, 5, 17, vec.ROWS[bg]):
                    for gated in (0, 1):
                        arrays = [(ctypes.c_int * 4)() for _ in range(4)]
                        status = model.lib.mz_schedule(bg, zc, lanes, layers, 4, gated, *arrays)
                        reference = mz_schedule.schedule(bg, zc, lanes, layers, 4, bool(gated), "opt", rows)
                        origin = reference[0]["start"]
                        ours = [tuple(a[i] for a in arrays) for i in range(4)]
                        theirs = [(it["start"] - origin, it["cycles"], it["end"] - origin, it["reads"])
                                  for it in reference]
                        expect(status == 0 and ours == theirs,
                               f"schedule BG{bg} Zc {zc} lanes {lanes} layers {layers} gated {gated}: "
                               f"{ours} against {theirs}")
                        count += 1
    report.append(f"schedule: the table file's row orders equal the include's, and {count} configurations match "
                  f"dv/py/mz_schedule.py with them over 4 iterations")


def engine_cases():
    yield engine_cfg(1, 384, 8448), None
    yield engine_cfg(1, 384, 8448), 3.0
    yield engine_cfg(1, 2, 30, term_en=0, max_iter=3), None
    yield engine_cfg(2, 40, 304, cover_cols=13), 4.0
    yield engine_cfg(2, 104, 1040, offset=0, max_iter=12, lanes=96), 1.5
    yield engine_cfg(1, 208, 4000, cover_cols=30, harq_w=6, offset=2, lanes=96), 2.0
    yield engine_cfg(1, 64, 1408, ed_en=1, ed_limit=5, t0=150, td=10, max_iter=10), 2.5
    yield engine_cfg(1, 64, 1408, ed_en=1, ed_limit=3, t0=60, td=0, max_iter=6, term_en=0), 1.5
    yield engine_cfg(2, 64, 640, ed_en=1, ed_limit=2, t0=40, td=5, max_iter=3), 0.5
    yield engine_cfg(2, 72, 720, ed_en=1, ed_limit=8, t0=100, td=30, max_iter=8, harq_w=7), 1.0
    yield engine_cfg(2, 144, 1440, ed_en=1, ed_limit=4, t0=100, td=10, max_iter=6, lanes=96), 1.5
    yield engine_cfg(2, 208, 2000, ed_en=1, ed_limit=4, t0=100, td=10, max_iter=6, lanes=96), 1.5


def check_engine(model, seeds, report):
    count = fallbacks = decided = exhausted = continued = 0
    saved, rewritten = {1: 0, 2: 0, 4: 0}, {1: 0, 2: 0, 4: 0}
    for cfg, snr in engine_cases():
        for seed in seeds:
            codeword, llr = vec.engine_block(cfg["bg"], cfg["zc"], cfg["kp"], snr, seed, cfg["harq_w"])
            ours = model.decode(cfg, llr)
            spec = spec_decode(cfg, llr)
            for name in ("pass", "crc_ok", "syn_zero", "fallback", "iterations", "ed_iterations", "app_writes",
                         "decided_sum", "layers", "reenabled", "carried"):
                expect(ours[name] == spec[name], f"engine {cfg} snr {snr} seed {seed}: {name} "
                                                  f"{ours[name]} against {spec[name]}")
            expect(np.array_equal(ours["hard"], spec["hard"]), f"engine {cfg} snr {snr}: hard decisions differ")
            expect(sum(ours["iter_writes"]) == ours["app_writes"], "per-iteration APP writes do not add up")
            if snr is None:
                expect(ours["pass"] and np.array_equal(ours["hard"][:cfg["kp"]], codeword[:cfg["kp"]]),
                       f"noiseless BG{cfg['bg']} Zc {cfg['zc']} did not decode")
            if not cfg["ed_en"]:
                degrees = sum(int((vec.base_graph(cfg["bg"], 0)[r] >= 0).sum()) for r in range(ours["layers"]))
                expect(ours["app_writes"] == ours["iterations"] * cfg["zc"] * degrees,
                       "APP writes without early decision are not Zc times the decoded degrees")
            fallbacks += ours["fallback"]
            decided += ours["decided_sum"] > 0
            exhausted += bool(spec["reenabled"] and ours["fallback"] and ours["iterations"] == cfg["max_iter"])
            continued += bool(ours["ed_end"] == 2 and ours["fallback"] and ours["carried"])
            saved[spec["passes"]] += spec["saved"]
            rewritten[spec["passes"]] += spec["rewritten"]
            count += 1
    expect(fallbacks and decided and exhausted and continued,
           "the engine cases no longer reach decided bits, a re-enable, a fallback, a fallback that exhausts "
           "the cap and a continued fallback with decided bits")
    expect(all(saved.values()) and all(rewritten.values()),
           f"the early-decision cases no longer leave decided lanes unwritten in a kept rotation and write them "
           f"in a moved one at P = 1, 2 and 4 (saved {saved}, rewritten {rewritten})")
    report.append(f"engine: {count} decodes match the NumPy transcription of the Decoding section bit for bit "
                  f"({fallbacks} with fallback, {decided} with decided bits, {exhausted} with a re-enabled bit "
                  f"and a fallback that exhausts the cap, {continued} continued fallbacks with decided bits)")
    report.append("APP lane writes by word and stored rotation, decided lanes left unwritten and written: " +
                  ", ".join(f"P = {p} {saved[p]} and {rewritten[p]}" for p in saved))


def check_crc_fallback(model, rng, report):
    """A valid codeword whose CRC is wrong: the early-decision pass ends on the CRC and falls back."""
    bg, zc, kp = 2, 64, 640
    message = nrCRCEncode(rng.integers(0, 2, kp - 24), "24B")[:, 0]
    message[kp - 1] ^= 1
    coded = vec.ldpc_encode(message[:, None], bg, zc)[:, 0]
    codeword = np.concatenate((message[:2 * zc], coded))
    llr = np.where(codeword == 0, 40, -40)
    llr[:2 * zc] = 0
    cfg = engine_cfg(bg, zc, kp, ed_en=1, ed_limit=4, t0=100, td=10, max_iter=6)
    ours, spec = model.decode(cfg, llr), spec_decode(cfg, llr)
    for name in ("pass", "syn_zero", "fallback", "iterations", "ed_iterations", "app_writes", "decided_sum"):
        expect(ours[name] == spec[name], f"CRC fallback case: {name} {ours[name]} against {spec[name]}")
    expect(ours["fallback"] and ours["syn_zero"] and not ours["pass"] and ours["ed_iterations"] < 4
           and ours["iterations"] < 6, f"CRC fallback case: {ours['ed_iterations']} early-decision iterations, "
                                       f"{ours['iterations']} in all, pass {ours['pass']}")
    report.append(f"early decision with a wrong CRC: the pass ends after {ours['ed_iterations']} iterations on the "
                  f"CRC, falls back and stops failed after {ours['iterations']}")


def check_harq_width(model, report):
    """Every HARQ_W keeps a decoded codeword through later iterations, because the message magnitude
    scales with HARQ_W (with 7-bit messages at HARQ_W of 6 or 7 the APP range was too narrow and decodes drifted)."""
    bg, zc, kp = 1, 208, 4200
    codeword, _ = vec.engine_block(bg, zc, kp, None, 1)
    lines = []
    for width in (6, 7, 8):
        limit = (1 << (width - 1)) - 1
        noisy = long = 0
        for seed in range(5):
            rng = np.random.default_rng(seed)
            for amplitude, term, count in ((0.375 * (limit + 1), 1, 20), (0.625 * (limit + 1), 0, 8)):
                values = np.where(codeword == 0, amplitude, -amplitude)
                values = values + amplitude / 2 * rng.standard_normal(len(codeword))
                llr = np.clip(np.rint(values), -limit, limit).astype(int)
                llr[:2 * zc] = 0
                llr[kp:vec.KB[bg] * zc] = limit
                result = model.decode(engine_cfg(bg, zc, kp, harq_w=width, term_en=term, max_iter=count), llr)
                if term:
                    noisy += result["pass"]
                else:
                    long += result["pass"]
        expect(noisy == 5 and long == 5, f"HARQ_W {width}: {noisy}/5 and {long}/5 blocks pass")
        lines.append(f"HARQ_W {width}: {noisy}/5 pass with termination at amplitude {0.375 * (limit + 1):g}, "
                     f"{long}/5 after 8 iterations without termination at amplitude {0.625 * (limit + 1):g}")
    report.append("HARQ widths, BG1 Zc 208 K' 4200, noise of half the amplitude: " + "; ".join(lines))


def run_case(model, case, seed):
    job = vec.transmissions(case, seed)
    stored = None
    results = []
    for tx in job["tx"]:
        result = model.job(tx["descriptor"], tx["packets"], stored)
        stored = result["harq"] if len(result["harq"]) else None
        results.append(result)
    return job, results


def check_jobs(model, seed, report):
    cases = vec.read_cases()
    for name, case in cases.items():
        job, results = run_case(model, case, seed)
        sent = vec.tb_bytes(job["tb"])
        last = results[-1]
        iterations = [[record_field(r, 8, 8) for r in res["cbs"]] for res in results]
        expect(last["status"] == 0 and last["out"] == sent,
               f"case {name}: status {last['status']}, output {'matches' if last['out'] == sent else 'differs'}")
        expect(record_field(last["cpl"], 64, 8) == job["seg"]["C"] == record_field(last["cpl"], 72, 8),
               f"case {name}: NUM_CB or CB_PASSED")
        expect(record_field(last["cpl"], 88, 1) == 1 and record_field(last["cpl"], 96, 24) == 0,
               f"case {name}: TB CRC")
        expect(record_field(last["cpl"], 128, 32) == sum(iterations[-1]), f"case {name}: ITER_SUM")
        expect(record_field(last["cpl"], 80, 8) == max(iterations[-1]), f"case {name}: MAX_ITER")
        for res in results:
            passed = sum(record_field(r, 0, 1) for r in res["cbs"])
            tb_ok, tb_crc = record_field(res["cpl"], 88, 1), record_field(res["cpl"], 96, 24)
            expect(tb_ok == (tb_crc == 0), f"case {name}: TB_CRC_OK against TB_CRC")
            expect(res["status"] == (0 if passed == job["seg"]["C"] and tb_ok else 1), f"case {name}: STATUS")
            expect(record_field(res["cpl"], 72, 8) == passed, f"case {name}: CB_PASSED")
            if job["seg"]["C"] == 1:
                expect(tb_crc == record_field(res["cbs"][0], 96, 24), f"case {name}: TB CRC of one code block")
            if len(res["harq"]):
                stride = vec_stride(job["tx"][0]["fields"]["NCB"])
                expect(len(res["harq"]) == stride * job["seg"]["C"], f"case {name}: HARQ image length")
        report.append(f"job {name}: C = {job['seg']['C']}, Zc = {job['seg']['ZC']}, F = {job['seg']['F']}, "
                      f"status per transmission {[r['status'] for r in results]}, iterations {iterations}")


def check_first_transmission(model, report):
    case = {"name": "first", "bg": 2, "tbs": 288, "qm": 6, "g": 330, "rv": [0], "snr": None}
    job, results = run_case(model, case, 1)
    seg, fields = job["seg"], job["tx"][0]["fields"]
    expect((seg["KP"], seg["ZC"], seg["F"], fields["EA"]) == (304, 40, 96, 330), f"segmentation {seg}")
    expect(results[0]["status"] == 0 and results[0]["out"] == vec.tb_bytes(job["tb"]),
           f"BG2 TBS 288 first transmission did not pass: status {results[0]['status']}")
    report.append(f"BG2 TBS 288 K' 304 Zc 40 F 96 Qm 6 E 330 rv 0 noiseless: passed, COVER_COLS "
                  f"{fields['COVER_COLS']}, {record_field(results[0]['cbs'][0], 8, 8)} iterations")


def check_descriptors(model, report):
    """Each check of the descriptor list broken alone gives its code."""
    case = {"name": "desc", "bg": 1, "tbs": 10008, "qm": 4, "g": 12000, "rv": [0], "snr": None}
    job = vec.transmissions(case, 2)
    good = dict(job["tx"][0]["fields"])
    broken = [
        (1, {"OP": 1}), (1, {"OP": 2}), (2, {"ZC": 17}), (3, {"K": good["K"] + 240}),
        (4, {"F": good["F"] + 1}), (4, {"KP": good["K"] + 1}), (5, {"TBS": good["TBS"] + 8}),
        (5, {"TBS": good["TBS"] + 4}), (5, {"C": 0}), (6, {"EA": 6002}), (6, {"EB": 32772}),
        (6, {"EA_COUNT": 3}), (7, {"QM": 3, "EA": 6000, "EB": 6000}), (8, {"CBS_ADDR": 0x300020}),
        (8, {"IN_ADDR": 0x40001}), (9, {}), (10, {"NCB": good["K"] - 2 * good["ZC"] - 1}),
        (10, {"NCB": 66 * good["ZC"] + 1}), (11, {"MAX_ITER": 0}), (11, {"ED_EN": 1, "ED_LIMIT": 0}),
        (12, {"HARQ_EN": 0, "HARQ_KEEP": 1}),
    ]
    for code, change in broken:
        fields = dict(good, **change)
        result = model.job(vec.pack_descriptor(fields), job["tx"][0]["packets"], tag_in_use=(code == 9))
        expect(result["status"] == 2 and result["desc_err"] == code,
               f"descriptor with {change} gave status {result['status']} code {result['desc_err']}, expected {code}")
        expect(record_field(result["cpl"], 56, 8) == code and record_field(result["cpl"], 16, 16) == good["COOKIE"]
               and not any(result["cpl"][2:]) and not result["out"] and not result["cbs"],
               f"record of descriptor error {code}")
    # K' at most 2Zc: NCB = K - 2Zc would hold filler positions only
    tiny = {"name": "desc_tiny", "bg": 2, "tbs": 8, "qm": 2, "g": 200, "rv": [0], "snr": None}
    tiny_job = vec.transmissions(tiny, 1)
    tiny_fields = dict(tiny_job["tx"][0]["fields"], ZC=12, K=120, F=120 - tiny_job["tx"][0]["fields"]["KP"])
    for ncb, code in ((96, 10), (97, 0)):
        result = model.job(vec.pack_descriptor(dict(tiny_fields, NCB=ncb)), tiny_job["tx"][0]["packets"])
        expect(result["desc_err"] == code, f"NCB {ncb} with K' {tiny_fields['KP']} and Zc 12 gave code "
               f"{result['desc_err']}, expected {code}")
    # A transport-block CRC that reaches past the last code block
    spread = dict(tiny_fields, NCB=97, EA_COUNT=3, EA=200, EB=200)
    for c, kp, tbs, code in ((3, 32, 8, 5), (2, 40, 16, 0)):
        fields = dict(spread, C=c, KP=kp, F=120 - kp, TBS=tbs, EA_COUNT=c)
        result = model.job(vec.pack_descriptor(fields), [np.zeros(200, dtype=int)] * c)
        expect(result["desc_err"] == code, f"C {c} K' {kp} TBS {tbs} gave code {result['desc_err']}, expected {code}")
    # An aborted refused job keeps its code
    result = model.job(vec.pack_descriptor(dict(good, MAX_ITER=0)), job["tx"][0]["packets"], abort=True)
    expect(result["status"] == 3 and record_field(result["cpl"], 0, 8) == 3 and record_field(result["cpl"], 56, 8) == 11,
           f"aborted job with code 11 gave status {result['status']} and DESC_ERR {record_field(result['cpl'], 56, 8)}")
    result = model.job(vec.pack_descriptor(good), job["tx"][0]["packets"], data_err=True)
    expect(result["status"] == 4 and record_field(result["cpl"], 92, 1) == 1, "data write error")
    report.append(f"descriptor checks: {len(broken)} broken descriptors give their error codes, "
                  f"data write error gives status 4")


def check_harq_errors(model, report):
    case = {"name": "harq", "bg": 2, "tbs": 5000, "qm": 2, "g": 13000, "rv": [0, 2], "snr": None}
    job = vec.transmissions(case, 3)
    first = model.job(job["tx"][0]["descriptor"], job["tx"][0]["packets"])
    second = model.job(job["tx"][1]["descriptor"], job["tx"][1]["packets"], first["harq"], rd_err=[1], wr_err=[0])
    expect(record_field(second["cbs"][1], 4, 1) == 1 and record_field(second["cbs"][0], 4, 1) == 0,
           "HARQ_RD_ERR of the CB status")
    expect(record_field(second["cbs"][0], 5, 1) == 1 and record_field(second["cpl"], 89, 2) == 3,
           "HARQ error flags of the record")
    stride = vec_stride(job["tx"][0]["fields"]["NCB"])
    fresh = model.job(job["tx"][1]["descriptor"], job["tx"][1]["packets"], None)
    expect(np.array_equal(second["harq"][stride:], fresh["harq"][stride:]),
           "a HARQ read error does not combine with zeros")
    report.append("HARQ errors: read error combines with zeros and is flagged, write error is flagged")


# CODE-BLOCK GROUPS


def cbg_run(model, job, t, stored=None, **extra):
    tx = job["tx"][t]
    return model.job(tx["descriptor"], tx["packets"], stored, blocks=tx["scheduled"], **extra)


def ctx_group(result, m):
    return record_field(result["ctx_words"], 64 + 32 * m, 24), record_field(result["ctx_words"], 88 + 32 * m, 8)


def check_cbg_grouping(model, report):
    """Known answers worked by hand, then the formula of the grouping against the model."""
    known = {(8, 4): [0, 0, 1, 1, 2, 2, 3, 3], (10, 4): [0, 0, 0, 1, 1, 1, 2, 2, 3, 3], (3, 8): [0, 1, 2],
             (1, 2): [0], (7, 6): [0, 0, 1, 2, 3, 4, 5], (2, 2): [0, 1], (13, 6): [0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5]}
    for (c, n), groups in known.items():
        seen = [model.lib.mz_dpi_cbg_group_of(c, n, r) for r in range(c)]
        expect(seen == groups, f"groups of C {c} N {n}: {seen}, expected {groups}")
        expect(model.lib.mz_dpi_cbg_groups(c, n) == max(groups) + 1, f"M of C {c} N {n}")
        expect([m for m, blocks in enumerate(vec.cbg_groups(c, n)) for _ in blocks] == groups,
               f"vector grouping of C {c} N {n}")
    for c in range(1, 41):
        for n in (2, 4, 6, 8):
            expected = [m for m, blocks in enumerate(vec.cbg_groups(c, n)) for _ in blocks]
            expect([model.lib.mz_dpi_cbg_group_of(c, n, r) for r in range(c)] == expected,
                   f"groups of C {c} N {n}")
    report.append(f"CBG grouping: {len(known)} hand-worked cases and C 1 to 40 with N 2, 4, 6, 8")


CBG_RATE_CASES = [  # (tbs, R, N, CBGTI, qm, G, rv, Ncb or None for N); BG, C and Zc by nrDLSCHInfo
    (25256, 0.8, 4, 0b1011, 4, 17204, 1, None), (15256, 0.2, 4, 0b0111, 2, 44442, 2, None),
    (76056, 0.8, 4, 0b1101, 6, 60018, 3, None), (19080, 0.2, 6, 0b101010, 8, 36008, 0, None),
    (15256, 0.2, 8, 0b10110, 1, 20003, 3, None), (25256, 0.8, 2, 0b01, 4, 30004, 2, 15000),
    (15256, 0.2, 8, 0b10110, 6, 21006, 3, 9000), (76056, 0.8, 4, 0b0100, 2, 30002, 1, 12000),
]


def cbg_rate_reference(llrs, seg, split, ncb, rv, qm, count):
    """Sums of the LLRs at each circular-buffer position of the first count blocks, by the bit
    selection of mz_vectors.py (py3gpp has no Ncb below N)."""
    columns, start = [], 0
    for j in range(count):
        e = vec.e_of(split, j)
        positions = vec.select_positions(e, vec.k0(seg["bg"], seg["ZC"], ncb, rv), ncb, vec.filler_range(seg))
        column = np.zeros(seg["N"])
        np.add.at(column, positions, llrs[start:start + e].reshape(e // qm, qm).T.reshape(-1))
        low, high = vec.filler_range(seg)
        column[low:high] = np.inf
        columns.append(column)
        start += e
    return np.array(columns).T


def check_cbg_rate(model, rng, report):
    """Rate recovery of the scheduled blocks of CBG jobs, G split over C', block by block."""
    compared = lbrm = 0
    for tbs, rate, n, cbgti, qm, g, rv, ncb in CBG_RATE_CASES:
        info = nrDLSCHInfo(tbs, rate)
        bg = int(info["BGN"])
        seg = vec.segment(tbs, bg)
        expect(seg["ZC"] == info["Zc"] and seg["C"] == info["C"], f"segmentation of TBS {tbs} differs")
        spec = {"tbs": tbs, "bg": bg, "N": n, "qm": qm, "ncb": ncb or seg["N"],
                "tx": [{"CBGTI": cbgti, "g": g, "rv": rv}, {"CBGTI": cbgti, "g": g, "rv": rv, "NEW_DATA": 0}]}
        job = vec.cbg_transmissions(spec, tbs + cbgti)
        tx = job["tx"][0]
        scheduled, fields = tx["scheduled"], tx["fields"]
        count = len(scheduled)
        name = f"TBS {tbs} C {seg['C']} N {n} CBGTI {cbgti:#x} Qm {qm} rv {rv} Ncb {fields['NCB']}"
        expect(count < seg["C"] and scheduled == vec.cbg_scheduled(seg["C"], n, cbgti), f"{name}: schedule")
        split = (fields["EA"], fields["EB"], fields["EA_COUNT"])
        expect(sum(vec.e_of(split, j) for j in range(count)) == g, f"{name}: E of the scheduled blocks")

        # small LLRs so that no sum saturates
        llrs = rng.integers(-12, 13, g)
        packets, start = [], 0
        for j in range(count):
            packets.append(llrs[start:start + vec.e_of(split, j)])
            start += vec.e_of(split, j)
        if ncb:
            reference = cbg_rate_reference(llrs, seg, split, ncb, rv, qm, count)
            lbrm += 1
        else:
            reference = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, vec.MODULATION[qm], 1, count)
            compared += 1
        expect(reference.shape == (seg["N"], count), f"{name}: reference shape {reference.shape}")

        # first transmission, then a combined one over stored buffers
        stride = vec_stride(fields["NCB"])
        stored = rng.integers(-12, 13, seg["C"] * stride)
        first = model.job(tx["descriptor"], packets, blocks=scheduled)
        again = model.job(job["tx"][1]["descriptor"], packets, stored, blocks=scheduled)
        low, high = vec.filler_range(seg)
        mask = np.ones(fields["NCB"], dtype=bool)
        mask[low:high] = False
        for label, result, base in (("first", first, 0), ("combined", again, stored)):
            expect(result["desc_err"] == 0 and result["scheduled"] == scheduled,
                   f"{name} {label}: code {result['desc_err']}, scheduled {result['scheduled']}")
            expect(len(result["harq"]) == seg["C"] * stride, f"{name} {label}: HARQ image length")
            for j, r in enumerate(scheduled):
                image = result["harq"][r * stride:r * stride + fields["NCB"]]
                expected = reference[:fields["NCB"], j][mask].astype(int)
                if label == "combined":
                    expected = expected + base[r * stride:r * stride + fields["NCB"]][mask]
                expect(np.array_equal(image[mask], expected),
                       f"{name} {label}: block {r} (j {j}) differs from the reference in "
                       f"{int((image[mask] != expected).sum())} positions")
                expect(not image[~mask].any() and np.isinf(reference[low:high, j]).all(),
                       f"{name} {label}: filler of block {r}")
                expect(not result["harq"][r * stride + fields["NCB"]:(r + 1) * stride].any(),
                       f"{name} {label}: padding of block {r}")
            payload = (seg["KP"] - seg["L"]) // 8
            for r in sorted(set(range(seg["C"])) - set(scheduled)):
                expect(not result["harq"][r * stride:(r + 1) * stride].any() and not any(result["cbs"][r]) and
                       not any(result["out_written"][r * payload:min((r + 1) * payload, len(result["out"]))]),
                       f"{name} {label}: block {r} is not scheduled but was written")
    report.append(f"CBG rate recovery: {compared} jobs match nrRateRecoverLDPC on the C' scheduled blocks "
                  f"(Ncb = N), {lbrm} jobs with Ncb below N match the bit selection of mz_vectors.py, first "
                  f"and combined transmissions, blocks not scheduled left unwritten")


def check_cbg_desc(model, report):
    """Codes 13 to 16 after code 5 and ahead of code 6, for decode and encode jobs."""
    spec = {"C": 10, "N": 4, "tx": [{"CBGTI": 0xF}]}
    job = vec.cbg_transmissions(spec, 5)
    good = dict(job["tx"][0]["fields"])
    packets = job["tx"][0]["packets"]
    cases = [
        (14, {"CBGTI": 0, "EA_COUNT": 5}), (13, {"CBG_MAX": 3}), (13, {"CBG_MAX": 0}),
        (13, {"CBG_MAX": 10, "CBGTI": 0}), (14, {"CBGTI": 0}), (15, {"CBGTI": 0x10}), (15, {"CBGTI": 0x81}),
        (16, {"CBGTI": 1, "EA_COUNT": 4}), (0, {"CBGTI": 1, "EA_COUNT": 3}), (5, {"CBG_MAX": 3, "TBS": good["TBS"] + 8}),
        (13, {"CBG_MAX": 5, "EA": 241}), (14, {"CBGTI": 0, "EB": 0}), (15, {"CBGTI": 0x20, "EA": 3}),
        (16, {"CBGTI": 2, "EA_COUNT": 9, "EB": 7}), (6, {"EA": 241}), (6, {"CBGTI": 2, "EA_COUNT": 3, "EB": 3}),
        (0, {"CBG_EN": 0, "CBG_MAX": 3, "CBGTI": 0}), (6, {"CBG_EN": 0, "EA_COUNT": 11}),
        (13, {"OP": 1, "CBG_MAX": 7}), (14, {"OP": 1, "CBGTI": 0}), (16, {"OP": 1, "CBGTI": 4, "EA_COUNT": 3}),
    ]
    for code, change in cases:
        fields = dict(good, **change)
        result = model.job(vec.pack_descriptor(fields), packets, params=(8, 8, 384, 1),
                           blocks=list(range(len(packets))))
        expect(result["desc_err"] == code, f"CBG descriptor with {change} gave code {result['desc_err']}, "
               f"expected {code}")
        if code:
            expect(result["status"] == 2 and not result["ctx_read"] and not result["ctx_written"]
                   and not any(result["cpl"][2:]), f"CBG descriptor error {code}: record or context")
    small = vec.cbg_transmissions({"C": 3, "N": 8, "tx": [{"CBGTI": 7}]}, 6)
    fields = dict(small["tx"][0]["fields"])
    for cbgti, code in ((8, 15), (4, 0), (0x80, 15)):
        result = model.job(vec.pack_descriptor(dict(fields, CBGTI=cbgti, EA_COUNT=0)), small["tx"][0]["packets"],
                           blocks=[0, 1, 2])
        expect(result["desc_err"] == code, f"C 3 N 8 CBGTI {cbgti:#x}: code {result['desc_err']}, expected {code}")
    report.append(f"CBG descriptor checks: {len(cases) + 3} descriptors, codes 13 to 16 in their place")


def group_terms_spec(model, result, seg, groups):
    """TB CRC term of each group from the decoded bytes, by a CRC over the block followed by zeros
    (groups whose blocks lie wholly inside the transport block)."""
    payload = seg["KP"] - seg["L"]
    bits = np.unpackbits(np.frombuffer(result["out"], dtype=np.uint8), bitorder="little")
    terms = {}
    for m, blocks in enumerate(groups):
        if (blocks[-1] + 1) * payload > seg["tbs"]:
            continue
        term = 0
        for r in blocks:
            padded = np.concatenate((bits[r * payload:(r + 1) * payload],
                                     np.zeros(payload * (seg["C"] - 1 - r), dtype=np.uint8)))
            term ^= model.crc(2, padded)
        terms[m] = term
    return terms


def check_cbg_jobs(model, report):
    spec = {"C": 10, "N": 4, "tx": [
        {"CBGTI": 0xF, "weak": [1, 7]},
        {"CBGTI": 0x5, "NEW_DATA": 0},
        {"CBGTI": 0xF},
        {"CBGTI": 0x5, "NEW_DATA": 0, "SOFT_EN": 1, "IN_ADDR": 0x400000},
    ]}
    job = vec.cbg_transmissions(spec, 11)
    seg = job["seg"]
    groups = vec.cbg_groups(10, 4)
    sent = vec.tb_bytes(job["tb"])

    # first transmission: groups 0 and 2 fail
    first = cbg_run(model, job, 0)
    cpl = first["cpl"]
    expect(first["status"] == 1 and record_field(cpl, 120, 8) == 0b1010 and record_field(cpl, 72, 8) == 8
           and record_field(cpl, 64, 8) == 10 and not record_field(cpl, 94, 1),
           f"CBG first transmission: status {first['status']}, CBG_ACK {record_field(cpl, 120, 8):#x}, "
           f"CB_PASSED {record_field(cpl, 72, 8)}")
    expect(not first["ctx_read"] and first["ctx_written"], "a first transmission writes and does not read")
    expect(record_field(first["ctx_words"], 0, 8) == 10 and record_field(first["ctx_words"], 8, 4) == 4
           and record_field(first["ctx_words"], 32, 24) == seg["tbs"], "context header")
    expect([ctx_group(first, m)[1] for m in range(8)] == [2, 3, 1, 2, 0, 0, 0, 0], "context counts")
    expect(record_field(first["ctx_words"], 12, 20) == 0 and record_field(first["ctx_words"], 56, 8) == 0
           and record_field(first["ctx_words"], 320, 192) == 0 and ctx_group(first, 4) == (0, 0),
           "context reserved bits")

    # whole-TB remainder against the XOR of the group terms
    whole = model.job(vec.pack_descriptor(dict(job["tx"][0]["fields"], CBG_EN=0)), job["tx"][0]["packets"])
    terms = [ctx_group(first, m)[0] for m in range(4)]
    xor = terms[0] ^ terms[1] ^ terms[2] ^ terms[3]
    expect(whole["status"] == 1 and record_field(whole["cpl"], 120, 8) == 0 and not whole["ctx_written"],
           "the same transmission without CBG_EN")
    expect(xor == record_field(whole["cpl"], 96, 24) == record_field(cpl, 96, 24) and xor != 0,
           f"XOR of group terms {xor:#x}, whole-TB remainder {record_field(whole['cpl'], 96, 24):#x}")
    spec_terms = group_terms_spec(model, first, seg, groups)
    expect(spec_terms and all(spec_terms[m] == terms[m] for m in spec_terms),
           f"group terms {terms}, by long division {spec_terms}")
    expect(first["out"] == whole["out"] and first["cbs"] == whole["cbs"], "CBG job bytes against the whole job")

    # retransmission of groups 0 and 2, combined
    retx = cbg_run(model, job, 1, first["harq"], ctx=first["ctx"])
    cpl = retx["cpl"]
    written = [i for i, flag in enumerate(retx["out_written"]) if flag]
    payload = (seg["KP"] - seg["L"]) // 8
    expected_written = [i for r in (0, 1, 2, 6, 7) for i in range(r * payload, (r + 1) * payload)]
    expect(retx["status"] == 0 and record_field(cpl, 120, 8) == 0xF and record_field(cpl, 72, 8) == 10
           and record_field(cpl, 88, 1) == 1 and record_field(cpl, 96, 24) == 0,
           f"CBG retransmission: status {retx['status']}, CBG_ACK {record_field(cpl, 120, 8):#x}")
    expect(retx["ctx_read"] and retx["scheduled"] == [0, 1, 2, 6, 7] and written == expected_written,
           f"scheduled {retx['scheduled']}, bytes written {len(written)}")
    expect(all(retx["out"][i] == sent[i] for i in written), "retransmitted blocks decode the sent bytes")
    expect(all(not any(retx["cbs"][r]) for r in (3, 4, 5, 8, 9)), "records of blocks not scheduled")
    expect(all(ctx_group(retx, m) == ctx_group(first, m) for m in (1, 3)) and ctx_group(retx, 0)[1] == 3
           and ctx_group(retx, 2)[1] == 2, "merged context")
    expect(record_field(cpl, 128, 32) == sum(record_field(retx["cbs"][r], 8, 8) for r in (0, 1, 2, 6, 7)),
           "ITER_SUM of this job's blocks")

    # soft output in j order, E of j
    soft = cbg_run(model, job, 3, first["harq"], ctx=first["ctx"])
    expect(len(soft["soft"]) == 5 * 240 and soft["status"] == 0, f"soft output length {len(soft['soft'])}")

    # failed and mismatched context reads
    changes = [("read error", None), ("C", (0, 8, 11)), ("M", (8, 4, 3)), ("TBS", (32, 24, seg["tbs"] + 8))]
    for name, change in changes:
        ctx = bytearray(first["ctx"])
        if change:
            lsb, width, value = change
            mz_put = int.from_bytes(ctx, "little") & ~(((1 << width) - 1) << lsb) | value << lsb
            ctx = mz_put.to_bytes(64, "little")
        bad = cbg_run(model, job, 1, first["harq"], ctx=bytes(ctx), ctx_rd_err=change is None)
        cpl = bad["cpl"]
        expect(bad["status"] == 1 and record_field(cpl, 94, 1) == 1 and record_field(cpl, 120, 8) == 0b0101
               and record_field(cpl, 72, 8) == 5 and ctx_group(bad, 1) == (0, 0) and ctx_group(bad, 3) == (0, 0)
               and ctx_group(bad, 0)[1] == 3, f"context {name}: status {bad['status']}, "
               f"CBG_ACK {record_field(cpl, 120, 8):#x}, CB_PASSED {record_field(cpl, 72, 8)}")
        expect(record_field(cpl, 96, 24) == ctx_group(bad, 0)[0] ^ ctx_group(bad, 2)[0],
               f"context {name}: TB_CRC from the carried groups alone")

    # data write error and abort of the retransmission
    failed = cbg_run(model, job, 1, first["harq"], ctx=first["ctx"], data_err=True)
    expect(failed["status"] == 4 and record_field(failed["cpl"], 120, 8) == 0b1010 and
           ctx_group(failed, 0) == (0, 0) and ctx_group(failed, 2) == (0, 0) and
           ctx_group(failed, 1) == ctx_group(first, 1), "data write error empties the carried groups")
    aborted = cbg_run(model, job, 1, first["harq"], ctx=first["ctx"], abort=True)
    expect(aborted["status"] == 3 and not any(aborted["cpl"][2:]) and aborted["ctx_written"] and
           ctx_group(aborted, 0) == (0, 0) and ctx_group(aborted, 3) == ctx_group(first, 3), "aborted CBG job")
    aborted = cbg_run(model, job, 1, first["harq"], ctx=first["ctx"], abort=True, ctx_rd_err=True)
    expect(all(ctx_group(aborted, m) == (0, 0) for m in range(4)), "aborted CBG job after a read error")

    # NEW_DATA discards the scheduled blocks' buffers only, and blocks not scheduled see nothing
    flushed = model.job(vec.pack_descriptor(dict(job["tx"][1]["fields"], NEW_DATA=1)), job["tx"][1]["packets"],
                        first["harq"], blocks=[0, 1, 2, 6, 7], ctx=first["ctx"], rd_err=[0, 4], wr_err=[3])
    fresh = model.job(vec.pack_descriptor(dict(job["tx"][1]["fields"], NEW_DATA=1)), job["tx"][1]["packets"],
                      None, blocks=[0, 1, 2, 6, 7], ctx=first["ctx"])
    expect(np.array_equal(flushed["harq"], fresh["harq"]) and flushed["cbs"] == fresh["cbs"] and
           record_field(flushed["cpl"], 89, 2) == 0, "NEW_DATA on a CBG job")
    errors = model.job(job["tx"][1]["descriptor"], job["tx"][1]["packets"], first["harq"],
                       blocks=[0, 1, 2, 6, 7], ctx=first["ctx"], rd_err=[4], wr_err=[5, 6])
    expect(record_field(errors["cpl"], 89, 2) == 2 and record_field(errors["cbs"][6], 5, 1) == 1 and
           not any(errors["cbs"][4]) and not any(errors["cbs"][5]), "HARQ errors of blocks not scheduled")
    report.append("CBG jobs: C 10 N 4 first transmission, combined retransmission of groups 0 and 2, context "
                  "read error and C, M, TBS mismatches, data write error, abort, NEW_DATA, soft output; XOR of "
                  f"group terms {xor:#08x} equals the whole-TB remainder")


def check_cbg_rows(model, report):
    """Small cases of the review rows and the grouping corners."""
    # DR20
    job = vec.cbg_transmissions({"C": 2, "N": 2, "tx": [{"CBGTI": 3, "weak": [1]},
                                                         {"CBGTI": 2, "NEW_DATA": 0}]}, 21)
    first = cbg_run(model, job, 0, data_err=True)
    expect(first["status"] == 4 and record_field(first["cpl"], 120, 8) == 0 and
           all(ctx_group(first, m) == (0, 0) for m in range(2)), "DR20 first transmission")
    second = cbg_run(model, job, 1, first["harq"], ctx=first["ctx"])
    expect(second["status"] == 1 and record_field(second["cpl"], 120, 8) == 2 and
           record_field(second["cpl"], 72, 8) == 1 and not record_field(second["cpl"], 94, 1),
           f"DR20 retransmission: status {second['status']}")

    # DR22
    job = vec.cbg_transmissions({"C": 2, "N": 2, "tx": [{"CBGTI": 3, "weak": [0, 1]},
                                                         {"CBGTI": 3, "NEW_DATA": 0},
                                                         {"CBGTI": 1, "NEW_DATA": 0}]}, 22)
    first = cbg_run(model, job, 0)
    second = cbg_run(model, job, 1, first["harq"], ctx=bytes(64), ctx_rd_err=True)
    third = cbg_run(model, job, 2, second["harq"], ctx=second["ctx"])
    acks = [record_field(r["cpl"], 120, 8) for r in (first, second, third)]
    expect([first["status"], second["status"], third["status"]] == [1, 0, 0] and acks == [0, 3, 3] and
           not second["ctx_read"] and not record_field(second["cpl"], 94, 1) and third["ctx_read"],
           f"DR22: status {[first['status'], second['status'], third['status']]}, CBG_ACK {acks}")

    # DR24
    job = vec.cbg_transmissions({"C": 10, "N": 4, "tx": [{"CBGTI": 0, "EA_COUNT": 5, "send": list(range(10))}]}, 24)
    result = cbg_run(model, job, 0)
    expect(result["desc_err"] == 14, f"DR24 code {result['desc_err']}")

    # grouping corners: the group terms of a first transmission add up to the whole remainder
    for c, n in ((3, 8), (1, 2), (8, 4), (10, 4), (7, 6), (2, 2)):
        job = vec.cbg_transmissions({"C": c, "N": n, "tx": [{"CBGTI": (1 << min(c, n)) - 1, "weak": [c - 1]}]},
                                    30 + c)
        first = cbg_run(model, job, 0)
        whole = model.job(vec.pack_descriptor(dict(job["tx"][0]["fields"], CBG_EN=0)), job["tx"][0]["packets"])
        m_count = min(c, n)
        terms = 0
        for m in range(m_count):
            terms ^= ctx_group(first, m)[0]
        sizes = [len(g) for g in vec.cbg_groups(c, n)]
        expect(terms == record_field(whole["cpl"], 96, 24) == record_field(first["cpl"], 96, 24) and
               [ctx_group(first, m)[1] for m in range(m_count)] == sizes[:-1] + [sizes[-1] - 1] and
               record_field(first["cpl"], 120, 8) == (1 << (m_count - 1)) - 1 and
               record_field(first["ctx_words"], 8, 4) == m_count,
               f"C {c} N {n}: terms {terms:#x}, whole {record_field(whole['cpl'], 96, 24):#x}")
    report.append("CBG review rows: DR20 does not report OK, DR22 statuses 1, 0, 0, DR24 code 14; "
                  "group terms of C < N, C = 1, M1 = 0 and M1 > 0 against the whole remainder")


def check_cbg_awgn(model, seed, report):
    """The case of top_cbg_retx over the seeds 1 to 20 and the seed of this run: the first transmission
    through AWGN should leave failed and passed groups, and the retransmission of the failed groups must
    end OK once combined."""
    spec = top_vectors.CBG_CASES["cbg_retx"]
    mixed = []
    for draw in sorted(set(range(1, 21)) | {seed}):
        job = vec.cbg_transmissions(spec, draw)
        seg = job["seg"]
        every = (1 << len(vec.cbg_groups(seg["C"], spec["N"]))) - 1
        first = cbg_run(model, job, 0)
        ack = record_field(first["cpl"], 120, 8)
        if ack in (0, every):
            continue
        expect(first["status"] == 1, f"cbg_retx seed {draw}: status {first['status']} with CBG_ACK {ack:#x}")
        mixed.append(draw)
        retx = cbg_run(model, vec.cbg_nack_job(spec, draw, every & ~ack), 0, first["harq"], ctx=first["ctx"])
        cpl = retx["cpl"]
        written = [i for i, flag in enumerate(retx["out_written"]) if flag]
        sent = vec.tb_bytes(job["tb"])
        expect(retx["status"] == 0 and record_field(cpl, 120, 8) == every and record_field(cpl, 72, 8) == seg["C"]
               and record_field(cpl, 88, 1) and written and all(retx["out"][i] == sent[i] for i in written),
               f"cbg_retx seed {draw}: retransmission of groups {every & ~ack:#x} gave status {retx['status']}, "
               f"CBG_ACK {record_field(cpl, 120, 8):#x}")
    drawn = len(set(range(1, 21)) | {seed})
    report.append(f"cbg_retx vectors (TBS {spec['tbs']} BG{spec['bg']}, Es/N0 {spec['snr']} dB): {len(mixed)} of "
                  f"{drawn} seeds leave failed and passed groups after the first transmission, and each of "
                  f"them ends OK after the retransmission; seed {seed} "
                  f"{'does' if seed in mixed else 'does not, so top_cbg_retx will fail with it'}")


def main():
    parser = argparse.ArgumentParser(description="Check the C reference model against py3gpp and the specification")
    parser.add_argument("--lib", required=True, help="shared library of the model")
    parser.add_argument("--tables", required=True, help="base-graph table file")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    report = []
    try:
        model = Model(args.lib, args.tables)
        rng = np.random.default_rng(args.seed)
        check_crc(model, rng, report)
        check_rate(model, rng, report)
        check_combining(model, rng, report)
        check_encoder(model, rng, report)
        check_schedule(model, report)
        check_engine(model, (args.seed, args.seed + 1), report)
        check_crc_fallback(model, rng, report)
        check_first_transmission(model, report)
        check_descriptors(model, report)
        check_harq_errors(model, report)
        check_jobs(model, args.seed, report)
        check_harq_width(model, report)
        check_cbg_grouping(model, report)
        check_cbg_desc(model, report)
        check_cbg_rate(model, rng, report)
        check_cbg_jobs(model, report)
        check_cbg_rows(model, report)
        check_cbg_awgn(model, args.seed, report)
    except (Mismatch, ValueError, OSError, RuntimeError, KeyError) as error:
        print("\n".join(report))
        print(f"model_check FAIL: {type(error).__name__}: {error}")
        return 1
    print("\n".join(report))
    print("model_check PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
