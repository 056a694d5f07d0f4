#!/usr/bin/env python3
"""Code blocks and expected rate-matched output for tb_mz_rmt, from py3gpp's LDPC rate matching.

The output is a build-time file: one line per job with its expected record and output bytes,
then the code blocks in the order the encoder hands them over, each with the 68 columns of its
buffer (column col holds d bits col Zc to col Zc + Zc - 1).
"""

import argparse
import sys

import numpy as np
from py3gpp import nrRateMatchLDPC

RATE_MATCH = sys.modules["py3gpp.nrRateMatchLDPC"]

MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
K0_FACTORS = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
COLUMNS = 68
ST_OK = 0
ST_ABORTED = 3
ST_IN_RD_ERR = 6


class Job:
    def __init__(self, rng, job, bg, zc, kp, ncb, c, energies, qm, rv, tb_crc=None, in_rd_err=0,
                 carried=None):
        self.job = job
        # Blocks that the job writes. The encoder sends no code word for the others, whose E is 0,
        # so the blocks written are packed with no gap.
        self.carried = carried if carried is not None else [True] * c
        energies = [e if self.carried[r] else 0 for r, e in enumerate(energies)]
        self.bg = bg
        self.zc = zc
        self.kb = 22 if bg == 1 else 10
        self.k = self.kb * zc
        self.n = (66 if bg == 1 else 50) * zc
        self.kp = kp
        self.ncb = ncb
        self.c = c
        self.energies = energies
        self.qm = qm
        self.rv = rv
        self.out_addr = int(rng.integers(1, 1 << 20)) * 64
        self.tb_crc = int(rng.integers(0, 1 << 24)) if tb_crc is None else tb_crc
        self.in_rd_err = in_rd_err
        self.words = [self.codeword(rng) for _ in range(c)]
        self.outputs = [self.rate_match(r) if self.carried[r] else np.zeros(0, int) for r in range(c)]
        self.offsets = list(np.cumsum([0] + energies[:-1]))
        self.aborted_at = None

    def codeword(self, rng):
        # Filler and punctured positions hold random bits, which the block must never send.
        return rng.integers(0, 2, (self.kb + 46 if self.bg == 1 else self.kb + 42) * self.zc)

    def d_sequence(self, r):
        d = self.words[r][2 * self.zc :].astype(int).copy()
        start = max(self.kp, 2 * self.zc) - 2 * self.zc
        d[start : self.k - 2 * self.zc] = -1
        return d

    def k0(self):
        factor = K0_FACTORS[self.bg][self.rv]
        return (factor * self.ncb // self.n) * self.zc

    def rate_match(self, r):
        d = self.d_sequence(r)
        e_len = self.energies[r]
        if self.ncb == self.n:
            # Full buffer: the library call, one code block with outlen = E
            f = nrRateMatchLDPC(d.reshape(-1, 1), e_len, self.rv, MODULATIONS[self.qm], 1)
        else:
            # Limited buffer: the library's selection and interleaving over the first Ncb bits
            f = RATE_MATCH._rateMatch(d[: self.ncb], e_len, self.k0(), self.ncb, self.qm)
        f = np.asarray(f).astype(int)
        assert len(f) == e_len and set(np.unique(f)) <= {0, 1}
        return f

    def expected(self):
        blocks = self.c if self.aborted_at is None else self.aborted_at
        bits = np.concatenate(self.outputs[:blocks]) if blocks else np.zeros(0, int)
        written = sum(self.carried[:blocks])
        status = ST_OK
        if self.aborted_at is not None:
            status = ST_ABORTED
        elif self.in_rd_err:
            status = ST_IN_RD_ERR
        if status == ST_ABORTED:
            return status, 0, 0, 0, 0, b""
        padded = np.concatenate([bits, np.zeros((-len(bits)) % 8, int)])
        data = np.packbits(padded.reshape(-1, 8)[:, ::-1], axis=1).flatten().tobytes()
        return status, self.c, written, self.tb_crc, self.in_rd_err, data


def block_line(job, r, skip=False, end=False):
    """A header; skip ends the job as aborted, end (skip field 2) at its last block, which it does
    not write, with the bit offset after the blocks written."""
    last = skip or end or r == job.c - 1
    fields = [
        job.job, r, int(r == 0), int(last), job.bg - 1, job.zc, job.kp, job.k, job.ncb,
        job.energies[r] if not skip else 0, job.qm, job.rv
    ]
    line = "B " + " ".join(str(int(v)) for v in fields)
    line += f" {job.out_addr:x} {job.offsets[r] if not skip else 0} {2 if end else int(skip)} {job.c}"
    line += f" {job.tb_crc:x} {job.in_rd_err}\n"
    if skip or end:
        return line
    word = job.words[r]
    for col in range(COLUMNS):
        value = 0
        if (col + 3) * job.zc <= len(word):
            for z in range(job.zc):
                value |= int(word[(col + 2) * job.zc + z]) << z
        line += f"{value:096x}\n"
    return line


def split_e(rng, qm, c, g_symbols):
    """E of each block as the standard splits G = qm g_symbols over C blocks."""
    base = g_symbols // c
    extra = g_symbols % c
    return [qm * (base + (1 if r >= c - extra else 0)) for r in range(c)]


def pick_kp(rng, zc, bg, c, low_to_2zc=False):
    k = (22 if bg == 1 else 10) * zc
    if low_to_2zc:
        return int(rng.integers(1, 2 * zc))
    # K' - L a multiple of 8 and at most K, filler present where the size allows
    length = 24 if c > 1 else 0
    top = (k - length) // 8
    units = int(rng.integers(max(1, top // 2), top + 1))
    return units * 8 + length


def max_ncb(bg, zc):
    return (66 if bg == 1 else 50) * zc


def suite_qm(rng):
    jobs = []
    number = 0
    for qm in (1, 2, 4, 6, 8):
        for rv in range(4):
            bg = 1 + (number % 2)
            zc = int(rng.choice([16, 36, 64, 104, 208, 384]))
            c = 2 + number % 2
            kp = pick_kp(rng, zc, bg, c)
            ncb = max_ncb(bg, zc)
            symbols = int(rng.integers(c * 40, c * 700)) // 1
            energies = split_e(rng, qm, c, symbols)
            jobs.append(Job(rng, (number % 8) * 8 + number // 8, bg, zc, kp, ncb, c, energies, qm, rv))
            number += 1
    return [(job, list(range(job.c))) for job in jobs]


def suite_lbrm(rng):
    jobs = []
    for number, (bg, zc, rv, qm) in enumerate(
        [(1, 384, 3, 2), (2, 96, 3, 6), (1, 52, 2, 4), (2, 240, 1, 8), (1, 20, 3, 1), (2, 7, 3, 2)]
    ):
        c = 2
        kp = pick_kp(rng, zc, bg, c)
        k = (22 if bg == 1 else 10) * zc
        low = k - 2 * zc
        ncb = int(rng.integers(low, (low + max_ncb(bg, zc)) // 2))
        usable = ncb - (k - max(kp, 2 * zc))
        # E above the buffer, so rv 3 wraps at least once
        symbols = (int(usable * 2.5) // qm) * c
        symbols = min(symbols, (32768 // qm) * c)
        energies = split_e(rng, qm, c, symbols)
        jobs.append(Job(rng, number * 8 + 1, bg, zc, kp, ncb, c, energies, qm, rv))
    return [(job, list(range(job.c))) for job in jobs]


def suite_small(rng):
    jobs = []
    cases = [(1, 2, 0, 2), (2, 2, 3, 1), (2, 2, 1, 4), (1, 2, 2, 6), (2, 3, 3, 8), (1, 4, 1, 2)]
    for number, (bg, zc, rv, qm) in enumerate(cases):
        c = 1
        low = number in (1, 4)
        kp = pick_kp(rng, zc, bg, c, low_to_2zc=low)
        k = (22 if bg == 1 else 10) * zc
        ncb = max_ncb(bg, zc) if number % 2 == 0 else int(rng.integers(k - 2 * zc, max_ncb(bg, zc)))
        symbols = int(rng.integers(200, 2000)) // qm * 4
        energies = split_e(rng, qm, c, symbols)
        jobs.append(Job(rng, number * 8 + 2, bg, zc, kp, ncb, c, energies, qm, rv))
    # A last beat with 509 bits, whose strobe covers all 64 bytes
    kp = pick_kp(rng, 8, 1, 1)
    jobs.append(Job(rng, 7 * 8 + 3, 1, 8, kp, max_ncb(1, 8), 1, [3 * 512 + 509], 1, 2))
    return [(job, list(range(job.c))) for job in jobs]


def suite_preempt(rng):
    # Job a of queue 3 is preempted by job b of queue 0 after two blocks, then resumes. Job c of
    # queue 5 is aborted after its first block, and job d has an input read error.
    a = Job(rng, 3 * 8 + 2, 1, 96, pick_kp(rng, 96, 1, 4), max_ncb(1, 96), 4,
            split_e(rng, 6, 4, 4 * 811), 6, 1)
    b = Job(rng, 0 * 8 + 5, 2, 64, pick_kp(rng, 64, 2, 3), max_ncb(2, 64), 3,
            split_e(rng, 2, 3, 3 * 1003), 2, 0)
    c = Job(rng, 5 * 8 + 0, 2, 48, pick_kp(rng, 48, 2, 3), max_ncb(2, 48), 3,
            split_e(rng, 4, 3, 3 * 301), 4, 2)
    c.aborted_at = 1
    d = Job(rng, 6 * 8 + 7, 1, 24, pick_kp(rng, 24, 1, 2), max_ncb(1, 24), 2,
            split_e(rng, 1, 2, 2 * 777), 1, 3, in_rd_err=1)
    order = [(a, [0, 1]), (b, [0, 1, 2]), (a, [2, 3]), (c, [0, "skip"]), (d, [0, 1])]
    return order


def suite_rate(rng):
    one = Job(rng, 1 * 8 + 0, 1, 384, 8448, max_ncb(1, 384), 1, [16896], 2, 0)
    four = Job(rng, 2 * 8 + 0, 1, 384, 8448 - 16, max_ncb(1, 384), 4, [16896] * 4, 2, 2)
    return [(one, [0]), (four, [0, 1, 2, 3])]


def suite_cbg(rng):
    # Code-block groups: job a writes blocks 0 and 3 of four (review row DR21), job b only block 0,
    # so it ends at block 3 without a code word and writes its tail beat there. Job p of queue 3
    # writes blocks 0 and 2 of four and is preempted after block 0 by job q of queue 0, whose first
    # block written is its block 1.
    a = Job(rng, 2 * 8 + 1, 2, 16, pick_kp(rng, 16, 2, 4), max_ncb(2, 16), 4,
            split_e(rng, 2, 4, 4 * 301), 2, 0, carried=[True, False, False, True])
    b = Job(rng, 2 * 8 + 2, 1, 24, pick_kp(rng, 24, 1, 4), max_ncb(1, 24), 4,
            split_e(rng, 4, 4, 4 * 203), 4, 2, carried=[True, False, False, False])
    p = Job(rng, 3 * 8 + 4, 1, 32, pick_kp(rng, 32, 1, 4), max_ncb(1, 32), 4,
            split_e(rng, 6, 4, 4 * 157), 6, 1, carried=[True, False, True, False])
    q = Job(rng, 0 * 8 + 3, 2, 24, pick_kp(rng, 24, 2, 3), max_ncb(2, 24), 3,
            split_e(rng, 1, 3, 3 * 499), 1, 3, carried=[False, True, True])
    return [(a, [0, 3]), (b, [0, "end"]), (p, [0]), (q, [1, 2]), (p, [2, "end"])]


SUITES = {
    "rmt_cbg": suite_cbg,
    "rmt_qm": suite_qm,
    "rmt_lbrm": suite_lbrm,
    "rmt_small": suite_small,
    "rmt_preempt": suite_preempt,
    "rmt_rate": suite_rate,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", required=True, choices=sorted(SUITES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    order = SUITES[args.suite](rng)
    jobs = []
    for job, _ in order:
        if job not in jobs:
            jobs.append(job)

    with open(args.out, "w") as out:
        for job in jobs:
            status, num_cb, passed, tb_crc, in_rd_err, data = job.expected()
            limit = (sum(job.energies) + 7) // 8
            out.write(f"J {job.job} {job.out_addr:x} {len(data)} {status} {num_cb} {passed} "
                      f"{tb_crc:x} {in_rd_err} {limit}\n")
            for byte in data:
                out.write(f"{byte:02x}\n")
        for job, blocks in order:
            for r in blocks:
                if r == "skip":
                    out.write(block_line(job, job.aborted_at, skip=True))
                elif r == "end":
                    out.write(block_line(job, job.c - 1, end=True))
                else:
                    out.write(block_line(job, r))
        out.write("X\n")


if __name__ == "__main__":
    main()
