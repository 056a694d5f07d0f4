#!/usr/bin/env python3
"""Encode jobs, input memory and expected code words for the encoder testbench, from py3gpp."""
import argparse
import os
import random

import numpy as np
import py3gpp
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _lift_basegraph, _load_basegraph

ZC_LIST = sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if (a << j) <= 384})
KB = {1: 22, 2: 10}
NCOLS = {1: 66, 2: 50}
COL_BITS = 384

# Descriptor fields: name, bit position, width
FIELDS = {
    "IN_ADDR": (64, 64), "OUT_ADDR": (128, 64), "OP": (256, 2), "BG": (258, 1), "TAG": (264, 8),
    "ZC": (288, 9), "C": (312, 8), "KP": (320, 16), "K": (336, 16), "F": (352, 16), "NCB": (368, 16),
    "TBS": (384, 24), "EA_COUNT": (408, 8), "EA": (416, 16), "EB": (432, 16), "QM": (448, 4),
    "RV": (452, 2), "COOKIE": (496, 16), "CBG_EN": (298, 1), "CBG_MAX": (300, 4), "CBGTI": (488, 8),
}


def pack(values):
    word = 0
    for name, value in values.items():
        pos, width = FIELDS[name]
        assert 0 <= value < (1 << width), name
        word |= value << pos
    return word


def sizes(rng, bg, zc, c):
    """A payload per block S = K' - L with C S = TBS + L_TB that the descriptor checks accept."""
    k = KB[bg] * zc
    l = 24 if c > 1 else 0
    for _ in range(1000):
        s = 8 * rng.randint(1, (k - l) // 8)
        for ltb in (24, 16):
            tbs = c * s - ltb
            if tbs > 0 and (tbs > 3824) == (ltb == 24):
                return s, tbs, ltb
    raise ValueError(f"no size for BG{bg} Zc {zc} C {c}")


def cbg_scheduled(c, n_max, cbgti):
    """The blocks that CBGTI carries, by TS 38.214 section 5.1.7.1: M = min(N, C) groups, the
    first M1 = C mod M of K1 = ceil(C/M) blocks and the rest of K2 = floor(C/M)."""
    m = min(n_max, c)
    k1, k2, m1 = -(-c // m), c // m, c % m
    group = []
    for g in range(m):
        size = k1 if g < m1 else k2
        group += [g] * size
    assert len(group) == c
    return [bool(cbgti >> group[r] & 1) for r in range(c)]


def lifting_set(zc):
    odd = zc
    while odd % 2 == 0:
        odd //= 2
    return (odd - 1) // 2 if odd > 1 else 0


def ldpc_encode(blocks, bg, zc):
    """nrLDPCEncode, except for BG2 with K <= 640.

    There nrLDPCEncode takes the lifting set from a Kb of 6, 8 or 9 instead of from Zc and fails,
    so the same steps are taken here with py3gpp's own base graph, sub-matrices and encoder.
    """
    if bg == 1 or KB[bg] * zc > 640:
        return py3gpp.nrLDPCEncode(blocks, bg)
    bm = _load_basegraph(lifting_set(zc), bg)
    pcm_a, pcm_b_inv, pcm_c1, pcm_c2 = _gen_submat(bm, KB[bg], zc, bg)
    filler = blocks[:, 0] == -1
    message = np.where(blocks < 0, 0, blocks)
    coded = np.zeros((NCOLS[bg] * zc + 2 * zc, blocks.shape[1]), dtype=np.int64)
    for r in range(blocks.shape[1]):
        coded[:, r] = _encode(message[:, r], pcm_a, pcm_b_inv, pcm_c1, pcm_c2)
    coded[np.append(filler, np.zeros(coded.shape[0] - len(filler), dtype=bool)), :] = -1
    return coded[2 * zc:, :]


def check_syndrome(blocks, coded, bg, zc):
    """Every expected code word, filler as zero and punctured columns put back, has a zero syndrome."""
    pcm = _lift_basegraph(_load_basegraph(lifting_set(zc), bg), zc)
    for r in range(blocks.shape[1]):
        word = np.concatenate((blocks[:2 * zc, r], coded[:, r]))
        word = np.where(word < 0, 0, word)
        assert not np.any(pcm.dot(word) % 2), f"BG{bg} Zc {zc}: expected code word {r} fails its checks"


class Job:
    def __init__(self, rng, bg, zc, c, queue, slot, base, full=False, payload=None, cbg=None):
        self.bg, self.zc, self.c, self.queue, self.slot = bg, zc, c, queue, slot
        # cbg: (N, CBGTI), or None for a job without CBG
        self.cbg = cbg
        self.scheduled = cbg_scheduled(c, *cbg) if cbg else [True] * c
        assert any(self.scheduled)
        self.k = KB[bg] * zc
        l = 24 if c > 1 else 0
        if full:
            s = self.k - l
            tbs = c * s - 24
            assert tbs > 3824
            self.tbs, self.ltb = tbs, 24
        elif payload is not None:
            s = payload
            self.tbs, self.ltb = c * s - 16, 16
            assert 0 < self.tbs <= 3824
        else:
            s, self.tbs, self.ltb = sizes(rng, bg, zc, c)
        self.kp = s + l
        self.n = NCOLS[bg] * zc
        self.ncb = rng.randint(self.k - 2 * zc, self.n)
        self.qm = rng.choice((1, 2, 4, 6, 8))
        self.ea = self.qm * rng.randint(1, 32768 // self.qm)
        self.eb = self.qm * rng.randint(1, 32768 // self.qm)
        self.ea_count = rng.randint(0, sum(self.scheduled))
        self.rv = rng.randint(0, 3)
        self.in_addr = base
        self.out_addr = rng.randrange(0, 1 << 40) << 6
        self.data = bytes(rng.getrandbits(8) for _ in range(self.tbs // 8))
        self.encode()

    def encode(self):
        bits = np.unpackbits(np.frombuffer(self.data, dtype=np.uint8), bitorder="little").astype(np.int64)
        tb = py3gpp.nrCRCEncode(bits, "24A" if self.ltb == 24 else "16").ravel()
        crc_bits = tb[self.tbs:]
        self.tb_crc = int("".join(str(int(b)) for b in crc_bits), 2)
        l = 24 if self.c > 1 else 0
        s = self.kp - l
        blocks = np.zeros((self.k, self.c), dtype=np.int64)
        for r in range(self.c):
            part = tb[r * s:(r + 1) * s]
            if self.c > 1:
                part = py3gpp.nrCRCEncode(part, "24B").ravel()
            blocks[:self.kp, r] = part
            blocks[self.kp:, r] = -1
        coded = ldpc_encode(blocks, self.bg, self.zc)
        assert coded.shape[0] == self.n, coded.shape
        check_syndrome(blocks, coded, self.bg, self.zc)
        self.codewords = []
        for r in range(self.c):
            d = np.where(coded[:, r] < 0, 0, coded[:, r])
            columns = []
            for col in range(NCOLS[self.bg]):
                value = 0
                for z in range(self.zc):
                    value |= int(d[col * self.zc + z]) << z
                columns.append(value)
            self.codewords.append(columns)

    def desc(self):
        return pack({
            "IN_ADDR": self.in_addr, "OUT_ADDR": self.out_addr, "OP": 1, "BG": self.bg - 1,
            "TAG": random.getrandbits(8), "ZC": self.zc, "C": self.c, "KP": self.kp, "K": self.k,
            "F": self.k - self.kp, "NCB": self.ncb, "TBS": self.tbs, "EA_COUNT": self.ea_count,
            "EA": self.ea, "EB": self.eb, "QM": self.qm, "RV": self.rv, "COOKIE": random.getrandbits(16),
            "CBG_EN": 1 if self.cbg else 0, "CBG_MAX": self.cbg[0] if self.cbg else 0,
            "CBGTI": self.cbg[1] if self.cbg else 0,
        })

    def beats(self, rng):
        padded = self.data + bytes(rng.getrandbits(8) for _ in range((-len(self.data)) % 64))
        for index in range(len(padded) // 64):
            yield self.in_addr + 64 * index, int.from_bytes(padded[64 * index:64 * index + 64], "little")


class Suite:
    def __init__(self, seed, name):
        self.rng = random.Random(f"{seed}:{name}")
        random.seed(f"{seed}:{name}:fields")
        self.jobs = []
        self.posts = []  # (job index, cycle, after job, abort mode, abort trigger, error beat)
        self.orders = []
        self.next_base = 1 << 20
        self.used_slots = set()
        self.cfg = dict(lat_min=4, lat_max=60, rdreq_ready=70, beat_gap=20, free_min=0, free_max=80,
                        cb_ready=60)

    def add(self, bg, zc, c, queue, cycle=0, after=-1, abort=0, error=False, full=False, payload=None,
            abort_on=-1, cbg=None):
        """abort: 1 from reset, before the job starts; 2 after the first header of job abort_on
        (of this job when -1)."""
        slot = next(s for s in range(8) if (queue, s) not in self.used_slots)
        self.used_slots.add((queue, slot))
        job = Job(self.rng, bg, zc, c, queue, slot, self.next_base, full=full, payload=payload, cbg=cbg)
        self.next_base += ((job.tbs // 8 + 4095) // 4096 + 1) * 4096
        self.jobs.append(job)
        error_beat = -1
        if error:
            error_beat = self.rng.randrange(0, (job.tbs // 8 + 63) // 64)
        index = len(self.jobs) - 1
        self.posts.append((index, cycle, after, abort, index if abort_on < 0 else abort_on, error_beat))
        return len(self.jobs) - 1

    def write(self, path):
        with open(path, "w") as out:
            cfg = self.cfg
            out.write(f"CFG {cfg['lat_min']} {cfg['lat_max']} {cfg['rdreq_ready']} {cfg['beat_gap']} "
                      f"{cfg['free_min']} {cfg['free_max']} {cfg['cb_ready']}\n")
            for index, cycle, after, abort, abort_on, error_beat in self.posts:
                job = self.jobs[index]
                job_id = (job.queue << 3) | job.slot
                out.write(f"JOB {index} {cycle} {after} {job_id} {abort} {abort_on} {error_beat} {job.c} "
                          f"{job.desc():0128x}\n")
            for job in self.jobs:
                for addr, data in job.beats(self.rng):
                    out.write(f"MEM {addr:016x} {data:0128x}\n")
            for index, job in enumerate(self.jobs):
                ncols = NCOLS[job.bg]
                bit_offset = 0
                # A block that CBGTI leaves out has no code word, and j counts the blocks carried
                if job.cbg:
                    mask = sum(1 << r for r in range(job.c) if job.scheduled[r])
                    out.write(f"SCHED {index} {mask:x}\n")
                j = 0
                for r in range(job.c):
                    if not job.scheduled[r]:
                        continue
                    e = job.ea if j < job.ea_count else job.eb
                    j += 1
                    out.write(f"CB {index} {r} {e} {bit_offset} {ncols} {job.tb_crc:06x}\n")
                    for col in range(ncols):
                        out.write(f"{job.codewords[r][col]:096x}\n")
                    bit_offset += e
            for first, second in self.orders:
                out.write(f"ORDER {first} {second}\n")
            out.write("END\n")


def build(name, seed):
    suite = Suite(seed, name)
    rng = suite.rng
    if name == "enc_basic":
        # K' - L = 8 bits with C = 3: the CRC16 spans the last two blocks.
        suite.add(1, 2, 3, 4, payload=8)
        suite.add(1, 384, 1, 2)
        suite.add(2, 96, 1, 1)
        suite.add(1, 40, 3, 6)
        suite.add(2, 208, 2, 0)
        suite.add(1, 2, 1, 3)
    elif name in ("enc_sizes", "enc_lanes96", "enc_lanes192"):
        if name == "enc_sizes":
            # A slow rate matcher keeps both buffers taken for longer than a block takes to encode,
            # and the input sits across the 4 GB line.
            suite.cfg.update(free_min=200, free_max=1500, cb_ready=30)
            suite.next_base = (1 << 32) - 3 * 4096
        # BG2 needs Zc >= 4, since K = 20 leaves no valid transport block.
        picks = [(1, 2), (2, 4), (1, 384), (2, 384), (1, 208), (2, 176), (1, 96), (2, 192), (1, 104)]
        if name == "enc_sizes":
            picks += [(rng.choice((1, 2)), rng.choice(ZC_LIST[2:])) for _ in range(4)]
        else:
            picks = picks[:6]
        for number, (bg, zc) in enumerate(picks):
            c = rng.choice((1, 1, 2, 3))
            suite.add(bg, zc, c, number % 8, cycle=number * 40)
        if name == "enc_sizes":
            suite.add(1, 384, 2, 7, cycle=500, full=True)
    elif name in ("enc_zc_bg1", "enc_zc_bg2"):
        # Every lifting size of one base graph, one block each, eight jobs to a queue
        bg = 1 if name == "enc_zc_bg1" else 2
        for number, zc in enumerate(z for z in ZC_LIST if KB[bg] * z >= 30):
            suite.add(bg, zc, 1, number % 8, cycle=number * 8)
    elif name == "enc_preempt":
        long_job = suite.add(1, 384, 5, 3, full=True)
        urgent = suite.add(2, 160, 2, 0, after=long_job)
        suite.orders.append((urgent, long_job))
        # Posted together behind the long job: strict priority, then age within a queue
        low = suite.add(1, 64, 1, 6, cycle=20)
        high_old = suite.add(2, 48, 1, 2, cycle=20)
        high_new = suite.add(1, 24, 2, 2, cycle=21)
        suite.orders += [(high_old, high_new), (high_new, low)]
    elif name == "enc_preempt_small":
        # Small blocks leave several blocks of the long job in the loader, so each queue-0 job
        # drops several of them with their beats.
        long_job = suite.add(1, 64, 12, 5, full=True)
        first = suite.add(2, 32, 2, 0, after=long_job, cycle=40)
        second = suite.add(2, 48, 1, 0, after=first, cycle=300)
        suite.orders += [(first, long_job), (second, long_job)]
    elif name == "enc_abort_preempted":
        # A job preempted by queue 0 and then aborted ends at once, not after the queue-0 job.
        long_job = suite.add(1, 384, 5, 3, full=True)
        urgent = suite.add(1, 384, 8, 0, after=long_job, full=True)
        suite.posts[long_job] = suite.posts[long_job][:3] + (2, urgent) + suite.posts[long_job][5:]
        suite.orders.append((long_job, urgent))
    elif name == "enc_abort":
        # A job of an aborted queue ends at once, ahead of a long job of a higher queue.
        long_job = suite.add(1, 384, 4, 1, full=True)
        waiting = suite.add(1, 64, 1, 5, cycle=100, abort=1)
        suite.orders.append((waiting, long_job))
        suite.add(2, 32, 10, 4, cycle=150, abort=2)
        suite.add(1, 120, 2, 1, cycle=160)
        suite.add(1, 2, 1, 6, cycle=170)
        # A queue-0 job aborted while it runs
        suite.add(2, 64, 20, 0, cycle=1200, abort=2)
    elif name == "enc_rd_err":
        suite.add(1, 128, 3, 2, error=True)
        suite.add(2, 64, 1, 3, cycle=10)
        suite.add(1, 16, 1, 1, cycle=20, error=True)
    elif name == "enc_cbg":
        # Code-block groups (review row DR21): with C = 4 and N = 4, CBGTI 0b1001 leaves blocks 1
        # and 2 out, and 0b0001 all but block 0, so that job ends at a block it does not send.
        # Then groups of two sizes (C = 7, N = 4: 2, 2, 2, 1), N above C, and a queue-0 CBG job
        # that preempts a CBG job of queue 3 whose later blocks are left out.
        suite.add(2, 16, 4, 2, cbg=(4, 0b1001))
        suite.add(2, 16, 4, 2, cbg=(4, 0b0001), cycle=10)
        suite.add(1, 24, 7, 5, cbg=(4, 0b0110), cycle=20)
        suite.add(2, 32, 5, 6, cbg=(8, 0b10100), cycle=30)
        suite.add(1, 16, 3, 1, cbg=(2, 0b01), cycle=40)
        long_job = suite.add(1, 64, 9, 3, cbg=(6, 0b100011), cycle=1500)
        urgent = suite.add(2, 24, 4, 0, cbg=(2, 0b10), after=long_job, cycle=900)
        suite.orders.append((urgent, long_job))
    elif name == "enc_rate":
        suite.cfg = dict(lat_min=4, lat_max=8, rdreq_ready=100, beat_gap=0, free_min=0, free_max=0,
                         cb_ready=100)
        suite.add(1, 384, 8, 1, full=True)
    else:
        raise ValueError(name)
    return suite


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    build(args.suite, args.seed).write(args.out)


if __name__ == "__main__":
    main()
