"""QPSK over AWGN through the fixed-point model and a floating-point decoder."""
import ctypes
import math
import os
import sys

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402
from py3gpp.nrCRCEncode import nrCRCEncode  # noqa: E402
from py3gpp.nrLDPCEncode import _load_basegraph  # noqa: E402
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "py"))
import engine_vectors  # noqa: E402

GRAPH = engine_vectors.GRAPH
CRC_SEL = {"24A": 0, "24B": 1, "16": 2}
QM = 2

# Fixed-point receiver: LLR_W = HARQ_W = 8, eight steps per nat, saturated to +-127
LLR_W = 8
HARQ_W = 8
LLR_STEPS_PER_NAT = 8.0


# CODE


class Code:
    """One code block of a single-block transport block, rv 0, full circular buffer."""

    def __init__(self, bg, zc, kp, e, crc="16"):
        graph = GRAPH[bg]
        self.bg, self.zc, self.kp, self.e, self.crc = bg, zc, kp, e, crc
        self.crc_len = 16 if crc == "16" else 24
        self.k = graph["kb"] * zc
        self.cols = graph["cols"]
        self.n = (self.cols - 2) * zc
        self.ncb = self.n
        self.filler = np.arange(kp - 2 * zc, self.k - 2 * zc)

        # circular-buffer position of every sent bit, from the rate matcher itself
        index = np.arange(self.n)
        index[self.filler] = -1
        self.positions = nrRateMatchLDPC(index.reshape(-1, 1), e, 0, "QPSK", 1).astype(int)
        if len(self.positions) != e or (self.positions < 0).any():
            raise RuntimeError("rate matcher gave an unexpected bit map")
        self.cover_cols = int((self.positions.max() + 2 * zc) // zc) + 1
        self.layers = 4 + min(graph["rows"] - 4, max(0, self.cover_cols - graph["kb"] - 4))

        self.base = _load_basegraph(engine_vectors.set_index(zc), bg).astype(int)
        z = np.arange(zc)
        self.rows = []
        for r in range(self.layers):
            cols = np.nonzero(self.base[r] >= 0)[0]
            self.rows.append(np.array([c * zc + (z + self.base[r, c]) % zc for c in cols]))

    @property
    def rate(self):
        return self.kp / self.e

    def describe(self):
        return (f"BG{self.bg} Zc={self.zc} K'={self.kp} K={self.k} E={self.e} rate {self.rate:.4f} "
                f"CRC{self.crc} COVER_COLS={self.cover_cols} decoded rows {self.layers}")

    def codeword(self, bits):
        """Whole codeword (cols Zc bits, filler 0) of K' bits, by the py3gpp encoder."""
        info = np.concatenate([bits, -np.ones(self.k - self.kp, dtype=int)])
        return engine_vectors.encode(self.bg, self.zc, info)

    def rate_match(self, word):
        d = word[2 * self.zc:].copy()
        d[self.filler] = -1
        return nrRateMatchLDPC(d.reshape(-1, 1), self.e, 0, "QPSK", 1).astype(int)

    def generator(self):
        """Payload bits to codeword: CRC attachment and encoding are both linear over GF(2)."""
        if not hasattr(self, "_generator"):
            rows = []
            for i in range(self.kp - self.crc_len):
                payload = np.zeros(self.kp - self.crc_len, dtype=int)
                payload[i] = 1
                rows.append(self.codeword(nrCRCEncode(payload, self.crc)[:, 0].astype(int)))
            self._generator = np.array(rows, dtype=np.float32)
        return self._generator

    def transmit(self, rng, blocks):
        """Sent K' bits and rate-matched bits f_0..f_(E-1) of a batch of blocks.

        Block 0 of every batch is encoded and rate-matched directly and must agree
        with the generator, and every codeword must satisfy all rows."""
        payload = rng.integers(0, 2, (blocks, self.kp - self.crc_len))
        words = (payload.astype(np.float32) @ self.generator()).astype(np.int64) % 2
        bits = words[:, :self.kp]
        direct = self.codeword(nrCRCEncode(payload[0], self.crc)[:, 0].astype(int))
        if not np.array_equal(direct, words[0]):
            raise RuntimeError("generator and encoder disagree")
        if not self.all_rows_zero(words):
            raise RuntimeError("a generated word is not a codeword")
        f = words[:, self.positions + 2 * self.zc]
        if not np.array_equal(self.rate_match(words[0]), f[0]):
            raise RuntimeError("bit map and rate matcher disagree")
        return bits, f

    def all_rows_zero(self, words):
        zc = self.zc
        for row in self.base:
            parity = np.zeros((words.shape[0], zc), dtype=np.int64)
            for col in np.nonzero(row >= 0)[0]:
                parity ^= np.roll(words[:, col * zc:(col + 1) * zc], -(int(row[col]) % zc), axis=1)
            if parity.any():
                return False
        return True

    def syndrome_zero(self, hard):
        """Per block of a batch: every decoded row satisfied."""
        ok = np.ones(hard.shape[0], dtype=bool)
        for v in self.rows:
            ok &= ~(hard[:, v].sum(axis=1) % 2).astype(bool).any(axis=1)
        return ok


# CHANNEL


def qpsk_awgn(f, snr_db, rng):
    """Bit LLRs of Gray QPSK at Es/N0 = snr_db, unit symbol energy."""
    n0 = 10.0 ** (-snr_db / 10.0)
    x = (1.0 - 2.0 * f) / math.sqrt(2.0)
    y = x + rng.normal(0.0, math.sqrt(n0 / 2.0), f.shape)
    return 2.0 * math.sqrt(2.0) * y / n0


def quantize(llr, steps=LLR_STEPS_PER_NAT):
    return np.clip(np.rint(llr * steps), -127, 127).astype(np.int8)


# FIXED-POINT MODEL


class RateConfig(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in
                ("bg", "zc", "kp", "k", "ncb", "e", "qm", "rv", "llr_w", "harq_w", "harq_en", "new_data", "rd_err")]


class DecConfig(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in
                ("bg", "zc", "kp", "crc_sel", "max_iter", "term_en", "ed_en", "ed_limit", "t0", "td", "offset",
                 "cover_cols", "harq_w", "lanes")]


MAX_ITER = 255
MAX_BITS = 68 * 384


class DecResult(ctypes.Structure):
    _fields_ = [("pass_", ctypes.c_int), ("crc_ok", ctypes.c_int), ("syn_zero", ctypes.c_int),
                ("fallback", ctypes.c_int), ("iterations", ctypes.c_int), ("ed_iterations", ctypes.c_int),
                ("crc_rem", ctypes.c_uint32), ("app_writes", ctypes.c_uint32), ("decided_sum", ctypes.c_uint32),
                ("layers", ctypes.c_int), ("hard", ctypes.c_uint8 * MAX_BITS),
                ("app", ctypes.c_int16 * MAX_BITS), ("sched_iters", ctypes.c_int),
                ("iter_start", ctypes.c_int * MAX_ITER), ("iter_cycles", ctypes.c_int * MAX_ITER),
                ("iter_last_write", ctypes.c_int * MAX_ITER), ("iter_reads", ctypes.c_int * MAX_ITER),
                ("iter_passed", ctypes.c_int * MAX_ITER), ("iter_writes", ctypes.c_uint32 * MAX_ITER),
                ("iter_decided", ctypes.c_uint32 * MAX_ITER), ("reenables", ctypes.c_uint32),
                ("overturned", ctypes.c_uint32), ("ed_end", ctypes.c_int), ("fallback_reenables", ctypes.c_uint32)]


def pointer(array):
    return array.ctypes.data_as(ctypes.c_void_p)


class Model:
    def __init__(self, library, tables):
        self.lib = ctypes.CDLL(os.path.abspath(library))
        status = self.lib.mz_bg_load(tables.encode())
        if status != 0:
            raise RuntimeError(f"base-graph table {tables} did not load ({status})")
        self.result = DecResult()

    def decoder_input(self, code, llr):
        cfg = RateConfig(code.bg, code.zc, code.kp, code.k, code.ncb, code.e, QM, 0, LLR_W, HARQ_W, 0, 1, 0)
        llr = np.ascontiguousarray(llr, dtype=np.int8)
        dec_in = np.zeros(code.cols * code.zc, dtype=np.int16)
        status = self.lib.mz_rate_recover(ctypes.byref(cfg), pointer(llr), None, None, None, None, pointer(dec_in))
        if status != 0:
            raise RuntimeError(f"mz_rate_recover returned {status}")
        return dec_in

    def decode(self, code, dec_in, max_iter, offset, ed=None):
        """Decode one block; ed is (ed_limit, t0, td) or None."""
        ed_limit, t0, td = ed if ed else (0, 0, 0)
        cfg = DecConfig(code.bg, code.zc, code.kp, CRC_SEL[code.crc], max_iter, 1, int(ed is not None), ed_limit,
                        t0, td, offset, code.cover_cols, HARQ_W, 384)
        res = self.result
        status = self.lib.mz_decode(ctypes.byref(cfg), pointer(dec_in), ctypes.byref(res))
        if status != 0:
            raise RuntimeError(f"mz_decode returned {status}")
        hard = np.frombuffer(res.hard, dtype=np.uint8, count=code.kp)
        return {"pass": res.pass_, "hard": hard.astype(int), "iterations": res.iterations,
                "ed_iterations": res.ed_iterations, "fallback": res.fallback, "app_writes": res.app_writes,
                "decided_sum": res.decided_sum, "ed_end": res.ed_end, "reenables": res.reenables,
                "fallback_reenables": res.fallback_reenables}


# FLOATING-POINT SUM-PRODUCT (layered, batched over blocks)


def phi(x):
    x = np.clip(x, 1e-12, 50.0)
    return -np.log(np.tanh(x / 2.0))


def float_decoder_input(code, llr):
    """Decoder input of a batch (blocks x E LLRs): punctured 0, filler certain, sent bits combined."""
    blocks = llr.shape[0]
    dec_in = np.zeros((blocks, code.cols * code.zc))
    np.add.at(dec_in, (slice(None), code.positions + 2 * code.zc), llr)
    dec_in[:, code.filler + 2 * code.zc] = 1e3
    return dec_in


def float_decode(code, dec_in, max_iter):
    """Hard decisions of K' bits per block, each block stopping at its first codeword."""
    app = dec_in.copy()
    messages = [np.zeros((app.shape[0],) + v.shape) for v in code.rows]
    hard_out = np.zeros((app.shape[0], code.kp), dtype=int)
    active = np.arange(app.shape[0])
    for _ in range(max_iter):
        for r, v in enumerate(code.rows):
            q = app[:, v] - messages[r]
            magnitude = phi(np.abs(q))
            total = magnitude.sum(axis=1, keepdims=True)
            negative = q < 0
            sign = np.where((negative.sum(axis=1, keepdims=True) - negative) % 2 == 1, -1.0, 1.0)
            new = sign * phi(np.maximum(total - magnitude, 1e-12))
            messages[r] = new
            app[:, v] = q + new

        # blocks at a codeword leave the batch
        hard = (app < 0).astype(np.uint8)
        done = code.syndrome_zero(hard)
        hard_out[active[done]] = hard[done, :code.kp]
        keep = ~done
        active, app = active[keep], app[keep]
        messages = [m[keep] for m in messages]
        if not len(active):
            break
    hard_out[active] = (app[:, :code.kp] < 0).astype(int)
    return hard_out


# CURVES


def log_interpolate(points, target):
    """SNR where log FER crosses target, between the two points that bracket it."""
    points = sorted(points)
    for (s0, f0), (s1, f1) in zip(points, points[1:]):
        if f0 >= target >= f1 and f0 > 0 and f1 > 0 and f0 != f1:
            return s0 + (math.log(f0) - math.log(target)) / (math.log(f0) - math.log(f1)) * (s1 - s0)
    return None
