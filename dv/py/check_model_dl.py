#!/usr/bin/env python3
import argparse
import ctypes
import os
import sys

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrLDPCEncode, nrRateMatchLDPC  # noqa: E402
from py3gpp.nrDLSCHInfo import getCBSInfo  # noqa: E402
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph  # noqa: E402
from py3gpp.nrRateMatchLDPC import _rateMatch  # noqa: E402

import mz_vectors as vec  # noqa: E402

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
LIFTING_SET = {a << j: i for i, a in enumerate(SET_BASES) for j in range(8) if a << j <= 384}
COLS = {1: 68, 2: 52}
ROWS = {1: 46, 2: 42}
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

# Named cases: (name, bg, tbs, qm, g, rv, ncb or None for N)
CASES = [
    ("bg1 zc2 filler f4", 1, 24, 2, 120, (0, 1, 2, 3), None),
    ("bg1 zc2 filler f20", 1, 8, 1, 100, (0, 1, 2, 3), None),
    ("bg1 zc384 crc24a c1", 1, 8424, 8, 20000, (0, 1, 2, 3), None),
    ("bg2 zc384 crc16 c1", 2, 3824, 6, 9000, (0, 2), None),
    ("bg1 crc16 c1", 1, 3824, 4, 8000, (0,), None),
    ("bg1 crc24a c3 ea/eb", 1, 20016, 4, 24004, (0, 1), None),
    ("bg2 crc24a c2", 2, 5000, 2, 13000, (2, 3), None),
    ("bg2 k400 qm1", 2, 504, 1, 1200, (0,), None),
    ("bg2 qm2", 2, 504, 2, 1200, (1,), None),
    ("bg2 qm4", 2, 504, 4, 1200, (2,), None),
    ("bg2 qm6", 2, 504, 6, 1200, (3,), None),
    ("bg2 qm8", 2, 504, 8, 1200, (0,), None),
    ("bg1 lbrm rv3 wraps", 1, 8424, 2, 16000, (0, 3), 12000),
    ("bg2 lbrm rv3 wraps", 2, 5000, 2, 12000, (1, 3), 5000),
    ("bg1 lbrm at K - 2Zc", 1, 8424, 4, 12000, (2, 3), 8448 - 768),
    ("bg2 e above ncb", 2, 288, 2, 4400, (0, 1, 2, 3), None),
    ("bg1 e above lbrm ncb", 1, 1000, 6, 9000, (3,), 1200),
]

# Code-block group cases: (name, bg, tbs, N, CBGTI, qm, G over the scheduled blocks, rv)
CBG_FIELDS = {"CBG_EN": (298, 1), "CBG_MAX": (300, 4), "CBGTI": (488, 8)}
CBG_CASES = [
    ("c10 n4 middle out", 2, 34376, 4, 0b1101, 2, 8 * 1201 * 2, 0),
    ("c10 n4 k2 group out", 2, 34376, 4, 0b1011, 4, 4 * 2003, 1),
    ("c10 n4 last out", 2, 34376, 4, 0b0111, 6, 6 * 1607, 2),
    ("c10 n4 first only", 2, 34376, 4, 0b0001, 2, 2 * 4001, 3),
    ("c10 n4 all", 2, 34376, 4, 0b1111, 2, 2 * 9001, 0),
    ("c8 n4 middle out", 2, 26728, 4, 0b1011, 2, 2 * 6001, 0),
    ("c8 n4 last out", 2, 26728, 4, 0b0111, 8, 8 * 1501, 1),
    ("c8 n4 first only", 2, 26728, 4, 0b0001, 1, 5001, 0),
    ("c8 n6 singles out", 2, 26728, 6, 0b101011, 4, 4 * 3001, 2),
    ("c3 n8 middle out", 2, 7632, 8, 0b101, 2, 2 * 3001, 3),
    ("c3 n2 bg1 last out", 1, 16848, 2, 0b01, 2, 2 * 2001, 0),
]

# The small jobs of the top-level CBG tests, whose C blocks of PAYLOAD bytes lie outside the
# segmentation of TS 38.212: (name, bg, Zc, C, payload bytes, N, CBGTI, qm, G, rv)
SMALL_CBG_CASES = [
    ("c10 n4 middle out", 2, 16, 10, 12, 4, 0b1101, 2, 2 * (7 * 150 + 3), 1),
    ("c8 n4 m1=0 middle out", 1, 4, 8, 6, 4, 0b1011, 4, 4 * (6 * 40 + 1), 0),
    ("c6 n4 last out", 1, 8, 6, 16, 4, 0b0111, 4, 4 * (4 * 90 + 2), 2),
    ("c10 n4 first only", 2, 16, 10, 12, 4, 0b0001, 6, 6 * (3 * 70 + 1), 3),
    ("c8 n8 m1=0 first only", 2, 24, 8, 20, 8, 0b0000_0001, 1, 700, 0),
    ("dr21 c4 n4 0b1001", 2, 16, 4, 8, 4, 0b1001, 2, 2 * 2 * 150, 0),
]


class Mismatch(Exception):
    pass


def expect(condition, text):
    if not condition:
        raise Mismatch(text)


def pointer(array):
    return array.ctypes.data_as(ctypes.c_void_p)


# MODEL ACCESS


class Model:
    def __init__(self, library, tables):
        self.lib = ctypes.CDLL(library)
        expect(self.lib.mz_bg_load(tables.encode()) == 0, f"base-graph table {tables} did not load")

    def encode(self, descriptor, tb, in_rd_err=False, data_wr_err=False, queue=5, index=9):
        lib = self.lib
        lib.mz_dpi_enc_reset()
        for i in range(16):
            expect(lib.mz_dpi_enc_set_desc(i, int.from_bytes(descriptor[4 * i:4 * i + 4], "little", signed=True)) == 0,
                   "mz_dpi_enc_set_desc")
        lib.mz_dpi_enc_set_ring(queue, index)
        for offset, value in enumerate(tb):
            lib.mz_dpi_enc_set_tb(offset, value)
        if in_rd_err:
            lib.mz_dpi_enc_set_in_rd_err()
        if data_wr_err:
            lib.mz_dpi_enc_set_data_wr_err()
        status = lib.mz_dpi_enc_run()
        expect(status >= 0, f"mz_dpi_enc_run returned {status}")
        out = bytes(lib.mz_dpi_enc_out_byte(i) for i in range(lib.mz_dpi_enc_out_len()))
        record = sum((lib.mz_dpi_enc_cpl_word(w) & 0xFFFFFFFF) << (32 * w) for w in range(16))
        return {"status": status, "desc_err": lib.mz_dpi_enc_desc_err(), "g": lib.mz_dpi_enc_g(), "out": out,
                "record": record, "cover": lib.mz_dpi_enc_cover_cols()}

    def decode(self, descriptor, packets):
        lib = self.lib
        lib.mz_dpi_job_reset()
        lib.mz_dpi_job_params(8, 8, 384, 1)
        for i in range(16):
            lib.mz_dpi_job_set_desc(i, int.from_bytes(descriptor[4 * i:4 * i + 4], "little", signed=True))
        for r, packet in enumerate(packets):
            for value in packet:
                lib.mz_dpi_job_push_llr(r, int(value))
        status = lib.mz_dpi_job_run()
        expect(status >= 0, f"mz_dpi_job_run returned {status}")
        return status, bytes(lib.mz_dpi_job_out_byte(i) for i in range(lib.mz_dpi_job_out_len()))

    def channel(self, bits, qm, snr_db, amplitude, seed):
        lib = self.lib
        lib.mz_dpi_chan_reset()
        for bit in bits:
            lib.mz_dpi_chan_push(int(bit))
        snr = -1 if snr_db is None else int(round(snr_db * 100))
        expect(lib.mz_dpi_chan_run(qm, snr, amplitude, seed) == 0, "mz_dpi_chan_run")
        return np.array([lib.mz_dpi_chan_llr(i) for i in range(len(bits))])

    def syndrome(self, descriptor, tb, r, d_bits, zc):
        """Syndrome of block r with the model's punctured columns and the given d, and the bits of d
        that differ from the model's."""
        lib = self.lib
        lib.mz_dpi_cw_job_reset()
        for i in range(16):
            lib.mz_dpi_cw_job_desc(i, int.from_bytes(descriptor[4 * i:4 * i + 4], "little", signed=True))
        for offset, value in enumerate(tb):
            lib.mz_dpi_cw_job_tb(offset, value)
        expect(lib.mz_dpi_cw_begin(r) == 0, "mz_dpi_cw_begin")
        for col in range(len(d_bits) // zc):
            column = d_bits[col * zc:(col + 1) * zc]
            for chunk in range(-(-zc // 32)):
                bits = column[32 * chunk:32 * chunk + 32]
                value = int(sum(int(b) << i for i, b in enumerate(bits)))
                lib.mz_dpi_cw_put(col, chunk, value - (1 << 32) if value >= 1 << 31 else value)
        return lib.mz_dpi_cw_syndrome(), lib.mz_dpi_cw_differences()


def field(record, lsb, width):
    return (record >> lsb) & ((1 << width) - 1)


# PY3GPP REFERENCE


def segmentation(tbs, bg):
    crc_tb = 24 if tbs > 3824 else 16
    info = getCBSInfo(tbs + crc_tb, bg)
    c, k, zc, f = int(info["C"]), int(info["K"]), int(info["Zc"]), int(info["F"])
    crc_cb = 24 if c > 1 else 0
    kp = k - f
    if c * (kp - crc_cb) != tbs + crc_tb or (kp - crc_cb) % 8:
        return None
    return {"C": c, "K": k, "KP": kp, "F": f, "ZC": zc, "L": crc_cb, "L_TB": crc_tb, "N": (COLS[bg] - 2) * zc}


def py3gpp_set(bg, k):
    """Lifting set that nrLDPCEncode takes for a code block of K bits."""
    kb = 22 if bg == 1 else 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    return LIFTING_SET[min(z for z in LIFTING_SET if kb * z >= k)]


def reference_codewords(blocks, bg, zc):
    """d of every code block (N rows, filler -1). nrLDPCEncode picks its lifting set from K with Kb
    below 10 for a BG2 K up to 640, where the descriptor's K is 10 Zc, so those blocks are encoded
    by py3gpp's other encoder with the base graph of Zc's own set."""
    k = blocks.shape[0]
    if py3gpp_set(bg, k) == LIFTING_SET[zc]:
        return nrLDPCEncode(blocks.copy(), bg).astype(int), "nrLDPCEncode"
    matrix = _load_basegraph(LIFTING_SET[zc], bg).astype(int)
    coded = np.zeros(((COLS[bg] - 2) * zc, blocks.shape[1]), dtype=int)
    for r in range(blocks.shape[1]):
        message = np.where(blocks[:, r] < 0, 0, blocks[:, r])
        coded[:, r] = _encode_thangaraj(matrix, zc, message).astype(int)[2 * zc:]
    coded[np.nonzero(blocks[2 * zc:, 0] < 0)[0], :] = -1
    return coded, "py3gpp thangaraj encoder"


def reference_output(tb_bits, bg, seg, qm, g, rv, ncb):
    crc_name = "24A" if seg["L_TB"] == 24 else "16"
    with_crc = nrCRCEncode(np.asarray(tb_bits, dtype=int), crc_name)[:, 0]
    tb_crc = int("".join(str(int(b)) for b in with_crc[-seg["L_TB"]:]), 2)
    blocks = nrCodeBlockSegmentLDPC(with_crc, bg)
    expect(blocks.shape == (seg["K"], seg["C"]), f"nrCodeBlockSegmentLDPC gave {blocks.shape}")
    coded, encoder = reference_codewords(blocks, bg, seg["ZC"])
    n = seg["N"]
    if ncb == n:
        f = nrRateMatchLDPC(coded.astype(float), g, rv, MODULATION[qm], 1).astype(int)
        matcher = "nrRateMatchLDPC"
    else:
        # nrRateMatchLDPC takes Ncb = N and tiles the whole of d, so a limited buffer goes through
        # its per-block routine with d cut to Ncb and k0 of Ncb
        k0 = (K0_FACTOR[bg][rv] * ncb // n) * seg["ZC"]
        parts = []
        c = seg["C"]
        for r in range(c):
            e = qm * (g // (qm * c)) if r <= c - (g // qm) % c - 1 else qm * -(-g // (qm * c))
            parts.append(_rateMatch(coded[:ncb, r], e, k0, ncb, qm))
        f = np.concatenate(parts).astype(int)
        matcher = "py3gpp _rateMatch over d[:Ncb]"
    return f, tb_crc, blocks, coded, encoder, matcher


def pack_bits(bits):
    bits = np.concatenate((np.asarray(bits, dtype=int), np.zeros(-len(bits) % 8, dtype=int)))
    return bytes(int((row << np.arange(8)).sum()) for row in bits.reshape(-1, 8))


def descriptor_fields(bg, tbs, seg, qm, g, rv, ncb):
    ea, eb, ea_count = vec.e_split(g, seg["C"], qm)
    return {"IN_ADDR": 0x40000, "OUT_ADDR": 0x80000, "OP": 1, "BG": bg - 1, "TAG": 7, "ZC": seg["ZC"],
            "C": seg["C"], "KP": seg["KP"], "K": seg["K"], "F": seg["F"], "NCB": ncb, "TBS": tbs,
            "EA_COUNT": ea_count, "EA": ea, "EB": eb, "QM": qm, "RV": rv, "COOKIE": 0xBEEF}


def pack_cbg(fields, cbg):
    """Descriptor bytes with the code-block group fields, which mz_vectors does not place."""
    word = int.from_bytes(vec.pack_descriptor(fields), "little")
    for name, value in cbg.items():
        lsb, width = CBG_FIELDS[name]
        expect(0 <= value < 1 << width, f"{name} = {value} does not fit {width} bits")
        word |= value << lsb
    return word.to_bytes(64, "little")


def cbg_groups(c, n):
    """Blocks of each code-block group (TS 38.214 section 5.1.7.1)."""
    m = min(n, c)
    k1, k2, m1 = -(-c // m), c // m, c % m
    groups = [list(range(g * k1, (g + 1) * k1)) for g in range(m1)]
    start = m1 * k1
    for g in range(m1, m):
        groups.append(list(range(start, start + k2)))
        start += k2
    expect(start == c, f"groups of C {c} and N {n} end at {start}")
    return groups


# CHECKS


def check_case(model, rng, name, bg, tbs, qm, g, rv, ncb):
    seg = segmentation(tbs, bg)
    expect(seg is not None, f"{name}: TBS {tbs} does not split evenly")
    ncb = ncb or seg["N"]
    tb_bits = rng.integers(0, 2, tbs)
    fields = descriptor_fields(bg, tbs, seg, qm, g, rv, ncb)
    result = model.encode(vec.pack_descriptor(fields), pack_bits(tb_bits))
    f, tb_crc, blocks, coded, encoder, matcher = reference_output(tb_bits, bg, seg, qm, g, rv, ncb)
    expect(result["status"] == 0 and result["desc_err"] == 0,
           f"{name} rv {rv}: status {result['status']} code {result['desc_err']}")
    expect(result["g"] == g and len(f) == g, f"{name} rv {rv}: G {result['g']}, py3gpp {len(f)}, case {g}")
    expect(result["out"] == pack_bits(f), f"{name} rv {rv}: output differs from py3gpp ({matcher})")
    record = result["record"]
    expect(field(record, 0, 8) == 0 and field(record, 8, 8) == 7 and field(record, 16, 16) == 0xBEEF
           and field(record, 32, 16) == 9 and field(record, 48, 3) == 5 and field(record, 56, 8) == 0,
           f"{name}: record head")
    expect(field(record, 64, 8) == seg["C"] and field(record, 72, 8) == seg["C"], f"{name}: NUM_CB, CB_PASSED")
    expect(field(record, 96, 24) == tb_crc, f"{name}: TB_CRC {field(record, 96, 24):x}, py3gpp {tb_crc:x}")
    expect(field(record, 80, 16) == 0 and field(record, 120, 392) == 0, f"{name}: fields an encode job leaves zero")

    # py3gpp's d of every block after the model's punctured columns has zero syndrome and equals the
    # model's d, and a flipped bit shows
    zc = seg["ZC"]
    for r in range(seg["C"]):
        d_bits = np.where(coded[:, r] < 0, 0, coded[:, r])
        syndrome, differences = model.syndrome(vec.pack_descriptor(fields), pack_bits(tb_bits), r, d_bits, zc)
        expect(syndrome == 0 and differences == 0,
               f"{name}: block {r} has syndrome {syndrome} and {differences} bits from the model's")
        d_bits[rng.integers(0, len(d_bits))] ^= 1
        syndrome, differences = model.syndrome(vec.pack_descriptor(fields), pack_bits(tb_bits), r, d_bits, zc)
        expect(syndrome > 0 and differences == 1, f"{name}: a flipped bit of block {r} unseen")
    return seg, encoder, matcher


def check_cbg_case(model, rng, name, bg, tbs, n, cbgti, qm, g, rv):
    """The scheduled blocks alone through py3gpp's rate matching, with G split over C'."""
    seg = segmentation(tbs, bg)
    expect(seg is not None, f"{name}: TBS {tbs} does not split evenly")
    groups = cbg_groups(seg["C"], n)
    scheduled = [r for m, blocks in enumerate(groups) if cbgti >> m & 1 for r in blocks]
    ea, eb, ea_count = vec.e_split(g, len(scheduled), qm)
    tb_bits = rng.integers(0, 2, tbs)
    fields = dict(descriptor_fields(bg, tbs, seg, qm, g, rv, seg["N"]), EA=ea, EB=eb, EA_COUNT=ea_count)
    result = model.encode(pack_cbg(fields, {"CBG_EN": 1, "CBG_MAX": n, "CBGTI": cbgti}), pack_bits(tb_bits))

    with_crc = nrCRCEncode(np.asarray(tb_bits, dtype=int), "24A" if seg["L_TB"] == 24 else "16")[:, 0]
    tb_crc = int("".join(str(int(b)) for b in with_crc[-seg["L_TB"]:]), 2)
    blocks = nrCodeBlockSegmentLDPC(with_crc, bg)
    coded, encoder = reference_codewords(blocks, bg, seg["ZC"])
    f = nrRateMatchLDPC(coded[:, scheduled].astype(float), g, rv, MODULATION[qm], 1).astype(int)

    expect(result["status"] == 0 and result["desc_err"] == 0,
           f"{name}: status {result['status']} code {result['desc_err']}")
    expect(result["g"] == g and len(f) == g, f"{name}: G {result['g']}, py3gpp {len(f)}, case {g}")
    expect(result["out"] == pack_bits(f), f"{name}: output differs from nrRateMatchLDPC of blocks {scheduled}")
    record = result["record"]
    expect(field(record, 0, 8) == 0 and field(record, 56, 8) == 0, f"{name}: record head")
    expect(field(record, 64, 8) == seg["C"] and field(record, 72, 8) == len(scheduled),
           f"{name}: NUM_CB {field(record, 64, 8)}, CB_PASSED {field(record, 72, 8)}, C' {len(scheduled)}")
    expect(field(record, 96, 24) == tb_crc, f"{name}: TB_CRC {field(record, 96, 24):x}, py3gpp {tb_crc:x}")
    expect(field(record, 80, 16) == 0 and field(record, 120, 392) == 0,
           f"{name}: MAX_ITER, flags, CBG_CTX_ERR, CBG_ACK or later fields not zero")
    for r in scheduled:
        expect(model.lib.mz_dpi_enc_block_first_bit(r) == sum(vec.e_of((ea, eb, ea_count), j)
                                                              for j in range(scheduled.index(r))),
               f"{name}: first output bit of block {r}")
    for r in set(range(seg["C"])) - set(scheduled):
        expect(model.lib.mz_dpi_enc_block_first_bit(r) == -1, f"{name}: block {r} left out yet placed")
    for r in range(seg["C"]):
        m = model.lib.mz_dpi_cbg_group(seg["C"], n, r)
        expect(r in groups[m], f"{name}: the model puts block {r} in group {m}, {groups}")

    # a full CBGTI gives the output of the same job without CBG_EN
    if len(scheduled) == seg["C"]:
        plain = model.encode(vec.pack_descriptor(fields), pack_bits(tb_bits))
        expect(plain["out"] == result["out"] and plain["record"] == result["record"],
               f"{name}: every group carried differs from CBG_EN clear")
    return seg, groups, scheduled, encoder


def check_small_cbg_case(model, rng, name, bg, zc, c, payload, n, cbgti, qm, g, rv):
    """A job of C equal blocks of PAYLOAD bytes: TB CRC and block CRCs by nrCRCEncode, each block
    encoded with the base graph of Zc's own set, and the scheduled blocks through nrRateMatchLDPC."""
    bits = 8 * c * payload
    crc_tb = 24 if bits - 24 > 3824 else 16
    tbs = bits - crc_tb
    crc_cb = 24 if c > 1 else 0
    k = (22 if bg == 1 else 10) * zc
    kp = 8 * payload + crc_cb
    groups = cbg_groups(c, n)
    scheduled = [r for m, blocks in enumerate(groups) if cbgti >> m & 1 for r in blocks]
    ea, eb, ea_count = vec.e_split(g, len(scheduled), qm)
    fields = {"IN_ADDR": 0x40000, "OUT_ADDR": 0x80000, "OP": 1, "BG": bg - 1, "TAG": 3, "ZC": zc, "C": c,
              "KP": kp, "K": k, "F": k - kp, "NCB": (COLS[bg] - 2) * zc, "TBS": tbs, "EA_COUNT": ea_count,
              "EA": ea, "EB": eb, "QM": qm, "RV": rv, "COOKIE": 0x1234}
    tb_bits = rng.integers(0, 2, tbs)
    result = model.encode(pack_cbg(fields, {"CBG_EN": 1, "CBG_MAX": n, "CBGTI": cbgti}), pack_bits(tb_bits))

    with_crc = nrCRCEncode(np.asarray(tb_bits, dtype=int), "24A" if crc_tb == 24 else "16")[:, 0]
    matrix = _load_basegraph(LIFTING_SET[zc], bg).astype(int)
    coded = np.zeros(((COLS[bg] - 2) * zc, c), dtype=int)
    for r in range(c):
        block = with_crc[r * 8 * payload:(r + 1) * 8 * payload]
        if crc_cb:
            block = nrCRCEncode(block, "24B")[:, 0]
        message = np.concatenate((block, np.zeros(k - kp, dtype=int)))
        coded[:, r] = _encode_thangaraj(matrix, zc, message).astype(int)[2 * zc:]
        coded[kp - 2 * zc:k - 2 * zc, r] = -1
    f = nrRateMatchLDPC(coded[:, scheduled].astype(float), g, rv, MODULATION[qm], 1).astype(int)
    expect(result["status"] == 0 and result["desc_err"] == 0,
           f"{name}: status {result['status']} code {result['desc_err']}")
    expect(result["g"] == g and len(f) == g, f"{name}: G {result['g']}, py3gpp {len(f)}, case {g}")
    expect(result["out"] == pack_bits(f), f"{name}: output differs from nrRateMatchLDPC of blocks {scheduled}")
    expect(field(result["record"], 72, 8) == len(scheduled), f"{name}: CB_PASSED")
    return tbs, scheduled


def check_cbg_errors(model, rng, report):
    """Codes 13 to 16 after code 5 and ahead of code 6, and the fields unused without CBG_EN."""
    seg = segmentation(34376, 2)
    ea, eb, ea_count = vec.e_split(2 * 3001, 6, 2)
    fields = dict(descriptor_fields(2, 34376, seg, 2, 2 * 3001, 0, seg["N"]), EA=ea, EB=eb, EA_COUNT=ea_count)
    tb = pack_bits(rng.integers(0, 2, 34376))
    base = {"CBG_EN": 1, "CBG_MAX": 4, "CBGTI": 0b0011}
    expect(model.encode(pack_cbg(fields, base), tb)["desc_err"] == 0, "CBG base descriptor refused")
    cases = [
        (13, {}, {"CBG_MAX": 3}), (13, {}, {"CBG_MAX": 0}), (13, {}, {"CBG_MAX": 10}), (13, {}, {"CBG_MAX": 1}),
        (14, {}, {"CBGTI": 0}), (15, {}, {"CBGTI": 0b10011}), (15, {}, {"CBGTI": 0x80}),
        (16, {"EA_COUNT": 7}, {}), (16, {"EA_COUNT": 10}, {"CBGTI": 0b0001}),
        (5, {"TBS": 34384}, {"CBG_MAX": 3}), (2, {"ZC": 17}, {"CBGTI": 0}),
        (13, {"EA": 6001}, {"CBG_MAX": 5}), (14, {"QM": 3}, {"CBGTI": 0}),
        (15, {"IN_ADDR": 0x40020}, {"CBGTI": 0x30}), (16, {"NCB": seg["N"] + 1, "EA_COUNT": 8}, {}),
        (6, {"EA": 6001}, {}), (6, {"EA_COUNT": 11}, {"CBG_EN": 0}),
        (0, {}, {"CBG_EN": 0, "CBG_MAX": 3, "CBGTI": 0}), (0, {"EA_COUNT": 6}, {}),
    ]
    for code, change, cbg in cases:
        result = model.encode(pack_cbg(dict(fields, **change), dict(base, **cbg)), tb)
        record = result["record"]
        expect(result["desc_err"] == code and field(record, 56, 8) == code,
               f"CBG descriptor with {change} {cbg}: code {result['desc_err']}, expected {code}")
        if code:
            expect(result["status"] == 2 and field(record, 64, 448) == 0 and not result["out"],
                   f"CBG descriptor with {change} {cbg}: status {result['status']} or fields after DESC_ERR")
    wr = model.encode(pack_cbg(fields, base), tb, data_wr_err=True)
    expect(wr["status"] == 4 and field(wr["record"], 72, 8) == 6, "CBG job with a write error: CB_PASSED")
    report.append(f"code-block groups: {len(cases)} descriptors give codes 13 to 16 in their place after 5 "
                  f"and ahead of 6, and the CBG fields are ignored without CBG_EN")


def random_cases(rng, count):
    cases = []
    while len(cases) < count:
        bg = int(rng.integers(1, 3))
        tbs = 8 * int(rng.integers(1, (12000 if bg == 1 else 4000) // 8))
        seg = segmentation(tbs, bg)
        if seg is None:
            continue
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        low = seg["K"] - 2 * seg["ZC"]
        ncb = seg["N"] if rng.random() < 0.5 else int(rng.integers(low, seg["N"] + 1))
        g = qm * int(rng.integers(max(1, seg["C"]), 3 * ncb * seg["C"] // qm))
        if g // seg["C"] > 32768 or g // seg["C"] < qm:
            continue
        cases.append((f"random {len(cases)}", bg, tbs, qm, g, (int(rng.integers(0, 4)),), ncb))
    return cases


def check_segmentation(model, rng, report):
    count = refused = 0
    for tbs in [8, 24, 288, 504, 3824, 3840, 8424, 8440, 16824, 20016] + [8 * int(t) for t in rng.integers(1, 40000, 300)]:
        for bg in (1, 2):
            seg = segmentation(tbs, bg)
            ours = [model.lib.mz_dpi_segment(tbs, bg - 1, i) for i in range(5)]
            if seg is None:
                expect(ours[0] < 0, f"TBS {tbs} BG{bg}: the model splits what getCBSInfo does not split evenly")
                refused += 1
            else:
                expect(ours == [seg["C"], seg["KP"], seg["K"], seg["ZC"], seg["F"]],
                       f"TBS {tbs} BG{bg}: model {ours}, getCBSInfo {seg}")
                count += 1
    report.append(f"segmentation: {count} transport blocks match getCBSInfo, {refused} uneven splits refused by both")


def check_errors(model, rng, report):
    """Error flags, record fields of a failed or refused encode job, and the decode-only checks."""
    seg = segmentation(5000, 2)
    fields = descriptor_fields(2, 5000, seg, 2, 13000, 0, seg["N"])
    tb = pack_bits(rng.integers(0, 2, 5000))
    good = model.encode(vec.pack_descriptor(fields), tb)
    for in_rd, wr, status in ((True, False, 6), (False, True, 4), (True, True, 4)):
        result = model.encode(vec.pack_descriptor(fields), tb, in_rd_err=in_rd, data_wr_err=wr)
        record = result["record"]
        expect(result["status"] == status and field(record, 0, 8) == status, f"errors {in_rd} {wr}: status")
        expect(field(record, 93, 1) == in_rd and field(record, 92, 1) == wr, f"errors {in_rd} {wr}: flags")
        expect(field(record, 96, 24) == field(good["record"], 96, 24) and field(record, 64, 16) == 2 * 257,
               f"errors {in_rd} {wr}: NUM_CB, CB_PASSED, TB_CRC")
    for change in ({"MAX_ITER": 0}, {"ED_EN": 1, "ED_LIMIT": 0}, {"TAG": 0}, {"HARQ_ADDR": 0x1234500}):
        result = model.encode(vec.pack_descriptor(dict(fields, **change)), tb)
        expect(result["status"] == 0 and result["out"] == good["out"], f"encode with {change} refused or changed")
    broken = [(2, {"ZC": 17}), (3, {"K": seg["K"] + 10}), (4, {"F": seg["F"] + 1}), (5, {"TBS": 5008}),
              (6, {"EA": 13001}), (7, {"QM": 3, "EA": 6501, "EB": 6501}), (8, {"IN_ADDR": 0x40020}),
              (8, {"OUT_ADDR": 0x80001}), (10, {"NCB": seg["N"] + 1})]
    for code, change in broken:
        result = model.encode(vec.pack_descriptor(dict(fields, **change)), tb)
        record = result["record"]
        expect(result["status"] == 2 and result["desc_err"] == code and field(record, 56, 8) == code
               and field(record, 64, 448) == 0 and not result["out"],
               f"encode descriptor with {change}: status {result['status']} code {result['desc_err']}")
    report.append(f"errors: input read error gives status 6, output write error status 4, "
                  f"{len(broken)} broken descriptors their codes, MAX_ITER, ED_LIMIT and TAG unused")


def check_channel(model, rng, report):
    bits = rng.integers(0, 2, 20000)
    clean = model.channel(bits, 2, None, 24, 3)
    expect(np.array_equal(clean, np.where(bits == 0, 24, -24)), "noiseless LLRs")
    lines = []
    for qm, snr in ((1, 3.0), (2, 8.0)):
        noisy = model.channel(bits, qm, snr, 24, 5)
        sigma = np.sqrt(10 ** (-snr / 10) / 2) / np.sqrt(0.5) * 24 / (np.sqrt(2) if qm == 1 else 1)
        signed = noisy * np.where(bits == 0, 1, -1)
        expect(abs(signed.mean() - 24) < 0.5 and abs(signed.std() - sigma) < 0.05 * sigma,
               f"Qm {qm} at {snr} dB: mean {signed.mean():.2f}, deviation {signed.std():.2f}, expected {sigma:.2f}")
        lines.append(f"Qm {qm} at {snr} dB deviation {signed.std():.2f} (expected {sigma:.2f}), "
                     f"{(signed < 0).mean() * 100:.2f}% wrong signs")
    report.append("channel: " + "; ".join(lines))


def check_loop(model, rng, report):
    """Encode, noiseless and noisy channel, decode: the transport block comes back."""
    lines = []
    for bg, tbs, qm, g, rv, snr in ((2, 5000, 2, 13000, 0, None), (2, 5000, 2, 13000, 0, 8.0),
                                    (1, 1000, 1, 3000, 1, 4.0), (1, 24, 2, 120, 0, None)):
        seg = segmentation(tbs, bg)
        fields = descriptor_fields(bg, tbs, seg, qm, g, rv, seg["N"])
        tb = pack_bits(rng.integers(0, 2, tbs))
        enc = model.encode(vec.pack_descriptor(fields), tb)
        bits = np.unpackbits(np.frombuffer(enc["out"], dtype=np.uint8), bitorder="little")[:g]
        llr = model.channel(bits, qm, snr, 24, int(rng.integers(1, 1 << 30)))
        dec = dict(fields, OP=0, HARQ_ADDR=0x100000, OUT_ADDR=0x200000, CBS_ADDR=0x300000, NEW_DATA=1, TERM_EN=1,
                   MAX_ITER=12, OFFSET=1, COVER_COLS=enc["cover"])
        ea, eb, ea_count = fields["EA"], fields["EB"], fields["EA_COUNT"]
        packets, start = [], 0
        for r in range(seg["C"]):
            e = ea if r < ea_count else eb
            packets.append(llr[start:start + e])
            start += e
        status, out = model.decode(vec.pack_descriptor(dec), packets)
        expect(status == 0 and out == tb, f"loop BG{bg} TBS {tbs} snr {snr}: status {status}")
        lines.append(f"BG{bg} TBS {tbs} Qm {qm} {'noiseless' if snr is None else f'{snr} dB'}")
    report.append("loop through the decode model: " + ", ".join(lines) + " come back")


def main():
    parser = argparse.ArgumentParser(description="Check the encode model against py3gpp")
    parser.add_argument("--lib", required=True, help="shared library of the model")
    parser.add_argument("--tables", required=True, help="base-graph table file")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=12, help="random descriptors after the named cases")
    args = parser.parse_args()
    report = []
    try:
        model = Model(args.lib, args.tables)
        rng = np.random.default_rng(args.seed)
        used = set()
        for name, bg, tbs, qm, g, rvs, ncb in CASES + random_cases(rng, args.random):
            for rv in rvs:
                seg, encoder, matcher = check_case(model, rng, name, bg, tbs, qm, g, rv, ncb)
                used.add(encoder)
                used.add(matcher)
            report.append(f"{name}: BG{bg} TBS {tbs} C {seg['C']} Zc {seg['ZC']} K' {seg['KP']} F {seg['F']} "
                          f"Ncb {ncb or seg['N']} Qm {qm} G {g} rv {list(rvs)}: output and record match")
        for name, bg, tbs, n, cbgti, qm, g, rv in CBG_CASES:
            seg, groups, scheduled, encoder = check_cbg_case(model, rng, name, bg, tbs, n, cbgti, qm, g, rv)
            used.add(encoder)
            report.append(f"{name}: BG{bg} TBS {tbs} C {seg['C']} N {n} groups {[len(b) for b in groups]} "
                          f"CBGTI {cbgti:#b} blocks {scheduled} Qm {qm} G {g} rv {rv}: "
                          f"output matches nrRateMatchLDPC of the scheduled blocks, record matches")
        for name, bg, zc, c, payload, n, cbgti, qm, g, rv in SMALL_CBG_CASES:
            tbs, scheduled = check_small_cbg_case(model, rng, name, bg, zc, c, payload, n, cbgti, qm, g, rv)
            report.append(f"{name} (top test): BG{bg} Zc {zc} C {c} of {payload} bytes, TBS {tbs}, N {n} "
                          f"CBGTI {cbgti:#b} blocks {scheduled} Qm {qm} G {g} rv {rv}: output matches "
                          f"nrRateMatchLDPC of the scheduled blocks")
        used.add("nrRateMatchLDPC")
        report.append("references used: " + ", ".join(sorted(used)))
        check_cbg_errors(model, rng, report)
        check_segmentation(model, rng, report)
        check_errors(model, rng, report)
        check_channel(model, rng, report)
        check_loop(model, rng, report)
    except (Mismatch, ValueError, OSError, AssertionError) as error:
        print("\n".join(report))
        print(f"model_dl_check FAIL: {type(error).__name__}: {error}")
        return 1
    print("\n".join(report))
    print("PASS model_dl_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
