#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from py3gpp import nrCRCEncode, nrLDPCEncode, nrRateMatchLDPC
from py3gpp.nrDLSCHInfo import getCBSInfo
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import gen_bg_table  # noqa: E402
import mz_schedule  # noqa: E402

ROWS = {1: 46, 2: 42}
COLS = {1: 68, 2: 52}
KB = {1: 22, 2: 10}
SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
LIFTING_SET = {a << j: i for i, a in enumerate(SET_BASES) for j in range(8) if a << j <= 384}
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "model_cases.txt")

FORMATS = """Files (every one goes into the folder given by --out, never into the repository):
  tables   the base-graph table read by the C model (MZ_BG_TABLES): one entry a line
           (bg row column V0..V7), then the read and write order of every row
           (rd|wr bg row, then the in-row edge index at each position)
  job      for each transmission t, DIR/tx<t>/ holds desc.hex (the 512-bit descriptor on
           one line, byte 0 rightmost), llr.hex (one 512-bit ingress beat a line, each
           code block padded to whole beats), tb.hex (the sent transport block, one
           byte a line) and job.txt (descriptor fields, BEATS per code block, SEED)
  engine   llr.hex (decoder input in codeword order, one HARQ_W-bit value a line as
           two hex digits), bits.hex (sent codeword bits) and cfg.txt"""

# DESCRIPTOR FIELDS: name -> (lsb, width)
FIELDS = {
    "HARQ_ADDR": (0, 64), "IN_ADDR": (64, 64), "OUT_ADDR": (128, 64), "CBS_ADDR": (192, 64),
    "OP": (256, 2), "BG": (258, 1), "NEW_DATA": (259, 1), "HARQ_EN": (260, 1), "TERM_EN": (261, 1),
    "ED_EN": (262, 1), "SOFT_EN": (263, 1), "TAG": (264, 8), "MAX_ITER": (272, 8), "ED_LIMIT": (280, 8),
    "ZC": (288, 9), "HARQ_KEEP": (297, 1), "COVER_COLS": (304, 7), "C": (312, 8), "KP": (320, 16), "K": (336, 16), "F": (352, 16),
    "NCB": (368, 16), "TBS": (384, 24), "EA_COUNT": (408, 8), "EA": (416, 16), "EB": (432, 16),
    "QM": (448, 4), "RV": (452, 2), "OFFSET": (456, 3), "T0": (464, 10), "TD": (480, 8),
    "COOKIE": (496, 16),
}

# Code-block-group fields of the descriptor
FIELDS.update({"CBG_EN": (298, 1), "CBG_MAX": (300, 4), "CBGTI": (488, 8)})


# BASE-GRAPH TABLE


def base_graph(bg, lifting_set):
    return _load_basegraph(lifting_set, bg).astype(int)


def write_tables(path):
    """Text table read by the C model: one line per entry, bg row column V0..V7, then the orders.

    The orders are computed by the order function of the table generator, not
    read back from the include.
    """
    lines = ["# bg row column V(set 0) .. V(set 7), from py3gpp's base-graph loader"]
    entries = 0
    for bg in (1, 2):
        sets = np.array([base_graph(bg, i) for i in range(8)])
        if sets.shape[1:] != (ROWS[bg], COLS[bg]):
            raise ValueError(f"BG{bg}: loader gave shape {sets.shape[1:]}")
        for r in range(ROWS[bg]):
            for c in range(COLS[bg]):
                present = sets[:, r, c] >= 0
                if present.any() != present.all():
                    raise ValueError(f"BG{bg} ({r}, {c}) is empty in some sets only")
                if present.all():
                    lines.append(f"{bg} {r} {c} " + " ".join(str(v) for v in sets[:, r, c]))
                    entries += 1
    lines.append("# rd|wr bg row, then the in-row edge read or written at each position (scripts/gen_bg_table.py)")
    for bg in (1, 2):
        rows = mz_schedule.base_graph(bg)
        for kind, orders in zip(("rd", "wr"), gen_bg_table.table_orders(bg, rows)):
            for r, order in enumerate(orders):
                if sorted(order) != list(range(len(rows[r]))):
                    raise ValueError(f"BG{bg} row {r}: {kind} order is not a permutation of its edges")
                lines.append(f"{kind} {bg} {r} " + " ".join(str(e) for e in order))
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return entries


def syndrome(bg, zc, codeword, rows=None):
    """Unsatisfied checks of the first rows of the lifted graph over a full codeword."""
    matrix = base_graph(bg, LIFTING_SET[zc])
    blocks = np.asarray(codeword, dtype=int).reshape(-1, zc)
    count = 0
    for r in range(rows or ROWS[bg]):
        check = np.zeros(zc, dtype=int)
        for c in np.nonzero(matrix[r] >= 0)[0]:
            check ^= np.roll(blocks[c], -(matrix[r, c] % zc))
        count += int(check.sum())
    return count


# SEGMENTATION AND CRC


def tb_crc_type(tbs):
    return "24A" if tbs > 3824 else "16"


def segment(tbs, bg):
    """Code-block segmentation of TS 38.212 section 5.2.2 for one transport block."""
    crc_tb = 24 if tbs > 3824 else 16
    info = getCBSInfo(tbs + crc_tb, bg)
    c, k, zc, f = int(info["C"]), int(info["K"]), int(info["Zc"]), int(info["F"])
    crc_cb = 24 if c > 1 else 0
    kp = k - f
    if c * (kp - crc_cb) != tbs + crc_tb:
        raise ValueError(f"TBS {tbs} does not split evenly into {c} code blocks")
    return {"bg": bg, "tbs": tbs, "C": c, "KP": kp, "K": k, "ZC": zc, "F": f, "L": crc_cb, "L_TB": crc_tb,
            "N": (66 if bg == 1 else 50) * zc}


def code_blocks(tb_bits, seg):
    """Message bits of each code block (K rows, C columns), filler as -1."""
    with_crc = nrCRCEncode(np.asarray(tb_bits, dtype=int), tb_crc_type(seg["tbs"]))[:, 0]
    payload = seg["KP"] - seg["L"]
    blocks = -np.ones((seg["K"], seg["C"]), dtype=int)
    for r in range(seg["C"]):
        part = with_crc[r * payload:(r + 1) * payload]
        if seg["C"] > 1:
            part = nrCRCEncode(part, "24B")[:, 0]
        blocks[:seg["KP"], r] = part
    return blocks


def py3gpp_set(bg, zc):
    """Set that nrLDPCEncode takes: it picks Kb below 10 from K for a BG2 K up to 640."""
    k = KB[bg] * zc
    kb = 22 if bg == 1 else 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    return LIFTING_SET[min(z for z in LIFTING_SET if kb * z >= k)]


def ldpc_encode(blocks, bg, zc):
    """Codewords without the punctured columns (N rows), filler as -1, as nrLDPCEncode gives them.

    For BG2 with K up to 640 nrLDPCEncode lifts from another set than that of
    Zc, and its default encoder fails there, so those code blocks go through
    py3gpp's second encoder with the Zc set's own base graph. Every codeword is
    checked against the full graph.
    """
    k = blocks.shape[0]
    if py3gpp_set(bg, zc) == LIFTING_SET[zc] and (bg == 1 or k > 640):
        coded = nrLDPCEncode(blocks.copy(), bg)
    else:
        coded = np.zeros(((COLS[bg] - 2) * zc, blocks.shape[1]), dtype=int)
        matrix = base_graph(bg, LIFTING_SET[zc])
        for r in range(blocks.shape[1]):
            message = np.where(blocks[:, r] < 0, 0, blocks[:, r])
            full = _encode_thangaraj(matrix, zc, message).astype(int)
            coded[:, r] = full[2 * zc:]
        coded[(blocks[:, 0] < 0)[2 * zc:k].nonzero()[0], :] = -1
    for r in range(blocks.shape[1]):
        full = np.concatenate((np.where(blocks[:2 * zc, r] < 0, 0, blocks[:2 * zc, r]),
                               np.where(coded[:, r] < 0, 0, coded[:, r])))
        if syndrome(bg, zc, full):
            raise RuntimeError(f"BG{bg} Zc {zc}: encoded code block {r} has a nonzero syndrome")
    return coded.astype(int)


# RATE MATCHING


def k0(bg, zc, ncb, rv):
    return (K0_FACTOR[bg][rv] * ncb // ((66 if bg == 1 else 50) * zc)) * zc


def e_split(g, c, qm):
    """EA, EB and EA_COUNT of TS 38.212 section 5.4.2.1 with one layer."""
    symbols = g // qm
    ea = qm * (symbols // c)
    eb = qm * -(-symbols // c)
    return ea, eb, c - symbols % c


def e_of(split, r):
    ea, eb, count = split
    return ea if r < count else eb


def select_positions(e, start, ncb, filler):
    """Circular-buffer position of each e_t: from k0, modulo Ncb, skipping filler."""
    low, high = filler
    positions = []
    k = start
    while len(positions) < e:
        if not low <= k < high:
            positions.append(k)
        k = (k + 1) % ncb
    return np.array(positions, dtype=int)


def filler_range(seg):
    return max(seg["KP"] - 2 * seg["ZC"], 0), seg["K"] - 2 * seg["ZC"]


def rate_match(codeword, seg, e, rv, qm, ncb):
    """Bit selection from k0 over Ncb and the Qm interleaver for one code block."""
    positions = select_positions(e, k0(seg["bg"], seg["ZC"], ncb, rv), ncb, filler_range(seg))
    selected = np.asarray(codeword)[positions]
    return selected.reshape(qm, e // qm).T.reshape(-1), positions


def covered_columns(positions, seg):
    """Leading codeword columns up to the last one holding a covered position."""
    if not len(positions):
        return 0
    return min(int(np.max(positions) + 2 * seg["ZC"]) // seg["ZC"] + 1, COLS[seg["bg"]])


# MODULATION AND LLRS


def constellation(qm):
    """Points of TS 38.211 section 5.1 indexed by the bits b0 (MSB) .. b(Qm-1)."""
    if qm == 1:
        return np.array([1 + 1j, -1 - 1j]) / np.sqrt(2)
    half = qm // 2
    points = []
    for symbol in range(1 << qm):
        bits = [(symbol >> (qm - 1 - i)) & 1 for i in range(qm)]
        axes = []
        for first in (0, 1):
            level = 1
            chain = bits[first::2]
            for i in range(half - 1, 0, -1):
                level = (1 << (half - i)) - (1 - 2 * chain[i]) * level
            axes.append((1 - 2 * chain[0]) * level)
        points.append(axes[0] + 1j * axes[1])
    points = np.array(points)
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def channel_llrs(bits, qm, snr_db, rng, scale):
    """AWGN at Es/N0 = snr_db, max-log LLRs (positive favours 0), scaled and rounded."""
    points = constellation(qm)
    bits = np.asarray(bits).reshape(-1, qm)
    index = np.zeros(len(bits), dtype=int)
    for i in range(qm):
        index = (index << 1) | bits[:, i]
    noise_power = 10 ** (-snr_db / 10)
    received = points[index] + np.sqrt(noise_power / 2) * (rng.standard_normal(len(index))
                                                            + 1j * rng.standard_normal(len(index)))
    distance = np.abs(received[:, None] - points[None, :]) ** 2
    labels = (np.arange(1 << qm)[:, None] >> (qm - 1 - np.arange(qm))[None, :]) & 1
    llrs = np.empty((len(index), qm))
    for i in range(qm):
        llrs[:, i] = (distance[:, labels[:, i] == 1].min(axis=1) - distance[:, labels[:, i] == 0].min(axis=1))
    return np.rint(llrs.reshape(-1) / noise_power * scale)


def quantize(values):
    return np.clip(values, -128, 127).astype(int)


def llrs_for(bits, qm, snr_db, rng, scale, magnitude):
    """8-bit LLRs of transmitted bits, noiseless when snr_db is None."""
    bits = np.asarray(bits, dtype=int)
    if snr_db is None:
        return np.where(bits == 0, magnitude, -magnitude).astype(int)
    return quantize(channel_llrs(bits, qm, snr_db, rng, scale))


# DESCRIPTOR


def pack_descriptor(values):
    word = 0
    for name, value in values.items():
        lsb, width = FIELDS[name]
        if not 0 <= value < 1 << width:
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << lsb
    return word.to_bytes(64, "little")


# TRANSMISSIONS


def transmissions(case, seed):
    """Descriptors, packets and the sent transport block for each rv of a case."""
    rng = np.random.default_rng(seed)
    seg = segment(case["tbs"], case["bg"])
    ncb = case.get("ncb") or seg["N"]
    if not seg["K"] - 2 * seg["ZC"] <= ncb <= seg["N"]:
        raise ValueError(f"Ncb {ncb} outside K - 2Zc to N")
    qm = case["qm"]
    g = case["g"]
    split = e_split(g, seg["C"], qm)
    tb = rng.integers(0, 2, case["tbs"])
    blocks = code_blocks(tb, seg)
    coded = ldpc_encode(blocks, case["bg"], seg["ZC"])
    cover = 0
    result = []
    for t, rv in enumerate(case["rv"]):
        packets, positions = [], []
        for r in range(seg["C"]):
            e = e_of(split, r)
            bits, where = rate_match(coded[:, r], seg, e, rv, qm, ncb)
            packets.append(llrs_for(bits, qm, case.get("snr"), rng, case.get("scale", 2.0),
                                    case.get("magnitude", 32)))
            positions.append(where)
        cover = max(cover, covered_columns(np.concatenate(positions), seg))
        fields = {
            "HARQ_ADDR": 0x100000, "OUT_ADDR": 0x200000, "CBS_ADDR": 0x300000, "OP": 0,
            "BG": case["bg"] - 1, "NEW_DATA": int(t == 0), "HARQ_EN": int(case.get("harq", 1)),
            "TERM_EN": int(case.get("term", 1)), "ED_EN": int(case.get("ed", 0)), "TAG": case.get("tag", 1),
            "MAX_ITER": case.get("max_iter", 8), "ED_LIMIT": case.get("ed_limit", 0), "ZC": seg["ZC"],
            "COVER_COLS": cover, "C": seg["C"], "KP": seg["KP"], "K": seg["K"], "F": seg["F"], "NCB": ncb,
            "TBS": case["tbs"], "EA_COUNT": split[2], "EA": split[0], "EB": split[1], "QM": qm, "RV": rv,
            "OFFSET": case.get("offset", 1), "T0": case.get("t0", 0), "TD": case.get("td", 0),
            "COOKIE": (seed + t) & 0xFFFF,
        }
        result.append({"fields": fields, "descriptor": pack_descriptor(fields), "packets": packets,
                       "positions": positions})
    return {"seg": seg, "tb": tb, "blocks": blocks, "coded": coded, "split": split, "tx": result}


def tb_bytes(tb):
    bits = np.asarray(tb, dtype=int).reshape(-1, 8)
    return bytes(int((row << np.arange(8)).sum()) for row in bits)


def beat_lines(values):
    data = (np.asarray(values, dtype=int) & 0xFF).astype(np.uint8)
    data = np.concatenate((data, np.zeros(-len(data) % 64, dtype=np.uint8)))
    return [bytes(beat[::-1]).hex() for beat in data.reshape(-1, 64)]


def write_job(folder, case, seed):
    job = transmissions(case, seed)
    write_tx(folder, job, seed)
    return job


def engine_block(bg, zc, kp, snr_db, seed, harq_w=8, qm=2, scale=2.0, magnitude=32, cover_cols=None):
    """Decoder input of one code block: random message with CRC24B, encoded, through
    the channel, punctured columns and columns past cover_cols zero, filler at
    +(2^(HARQ_W-1) - 1)."""
    rng = np.random.default_rng(seed)
    k = KB[bg] * zc
    message = np.zeros(k, dtype=int)
    message[:kp] = nrCRCEncode(rng.integers(0, 2, kp - 24), "24B")[:, 0]
    blocks = message.copy()[:, None]
    blocks[kp:] = -1
    coded = ldpc_encode(blocks, bg, zc)[:, 0]
    codeword = np.concatenate((message[:2 * zc], np.where(coded < 0, 0, coded)))
    sent = codeword[2 * zc:]
    sent = np.concatenate((sent, np.zeros(-len(sent) % qm, dtype=int)))
    llr = llrs_for(sent, qm, snr_db, rng, scale, magnitude)[:len(codeword) - 2 * zc]
    limit = (1 << (harq_w - 1)) - 1
    values = np.concatenate((np.zeros(2 * zc, dtype=int), np.clip(llr, -limit, limit)))
    values[kp:k] = limit
    values[(cover_cols or COLS[bg]) * zc:] = 0
    return codeword, values


def write_engine(folder, bg, zc, kp, snr_db, seed, harq_w, cover_cols):
    codeword, values = engine_block(bg, zc, kp, snr_db, seed, harq_w, cover_cols=cover_cols)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "llr.hex"), "w") as handle:
        handle.write("\n".join(f"{v & 0xFF:02x}" for v in values) + "\n")
    with open(os.path.join(folder, "bits.hex"), "w") as handle:
        handle.write("\n".join(str(b) for b in codeword) + "\n")
    with open(os.path.join(folder, "cfg.txt"), "w") as handle:
        for name, value in (("BG", bg - 1), ("ZC", zc), ("KP", kp), ("CRC_SEL", 1), ("HARQ_W", harq_w),
                            ("COVER_COLS", cover_cols or COLS[bg]), ("BITS", len(values)), ("SEED", seed)):
            handle.write(f"{name} = {value}\n")


# CASES


def read_cases(path=CASES):
    """Named cases, one a line: NAME key=value ... (rv takes a comma list, snr 'none')."""
    cases = {}
    with open(path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            case = {"name": words[0]}
            for word in words[1:]:
                key, value = word.split("=")
                if key == "rv":
                    case[key] = [int(v) for v in value.split(",")]
                elif key == "snr":
                    case[key] = None if value == "none" else float(value)
                elif key == "scale":
                    case[key] = float(value)
                else:
                    case[key] = int(value)
            for key in ("bg", "tbs", "qm", "g", "rv"):
                if key not in case:
                    raise ValueError(f"case {words[0]} lacks {key}")
            case.setdefault("snr", None)
            cases[words[0]] = case
    return cases



# CODE-BLOCK GROUPS


def cbg_groups(c, n):
    """Blocks of each group (TS 38.214 section 6.1.5.1): M = min(N, C) groups, the first C mod M of
    ceil(C/M) blocks and the others of floor(C/M), consecutive from block 0."""
    m_count = min(n, c)
    k1, k2, m1 = -(-c // m_count), c // m_count, c % m_count
    groups, start = [], 0
    for m in range(m_count):
        size = k1 if m < m1 else k2
        groups.append(list(range(start, start + size)))
        start += size
    return groups


def cbg_scheduled(c, n, cbgti):
    return [r for m, blocks in enumerate(cbg_groups(c, n)) if (cbgti >> m) & 1 for r in blocks]


def cbg_segment(c, bg=2, zc=16, kp=120):
    """A transport block of C small code blocks, sized by hand rather than by the segmentation of
    TS 38.212, so that any C fits a short test."""
    crc_cb = 24 if c > 1 else 0
    k = KB[bg] * zc
    payload = kp - crc_cb
    tbs = c * payload - 16
    if tbs <= 0 or tbs % 8 or payload % 8 or kp > k or tbs > 3824:
        raise ValueError(f"C {c} K' {kp} Zc {zc} gives no valid TBS")
    return {"bg": bg, "tbs": tbs, "C": c, "KP": kp, "K": k, "ZC": zc, "F": k - kp, "L": crc_cb, "L_TB": 16,
            "N": (66 if bg == 1 else 50) * zc}


def cbg_transmissions(spec, seed, noise=None):
    """Transmissions of one transport block with code-block groups. spec: C, N, and tx, a list of
    dicts with CBGTI, and optionally rv, NEW_DATA, CBG_EN, weak (blocks sent with weak, partly wrong
    LLRs, so that they fail alone and pass once combined with a good copy), SOFT_EN, HARQ_KEEP and
    further descriptor fields. Packets are those of the scheduled blocks, in r order.

    With tbs and bg in spec the block is segmented by TS 38.212 section 5.2.2 instead of sized by
    hand, and with snr every packet goes through AWGN at that Es/N0. The noise is drawn from noise
    when given, so that several retransmissions of one transport block can be drawn apart."""
    rng = np.random.default_rng(seed)
    if "tbs" in spec:
        seg = segment(spec["tbs"], spec["bg"])
    else:
        seg = cbg_segment(spec["C"], spec.get("bg", 2), spec.get("zc", 16), spec.get("kp", 120))
    noise = noise or rng
    qm, e_block = spec.get("qm", 2), spec.get("e", 240)
    ncb = spec.get("ncb", seg["N"])
    tb = rng.integers(0, 2, seg["tbs"])
    blocks = code_blocks(tb, seg)
    coded = ldpc_encode(blocks, seg["bg"], seg["ZC"])
    result = []
    for t, tx in enumerate(spec["tx"]):
        cbg_en = tx.get("CBG_EN", 1)
        n = tx.get("CBG_MAX", spec["N"])
        cbgti = tx.get("CBGTI", 0)
        if cbg_en and n in (2, 4, 6, 8) and cbgti and not cbgti >> min(n, seg["C"]):
            sched = cbg_scheduled(seg["C"], n, cbgti)
        else:
            sched = list(range(seg["C"])) if not cbg_en else []
        sent = len(tx.get("send", sched))
        split = e_split(tx.get("g", e_block * max(sent, 1)), max(sent, 1), qm)
        rv = tx.get("rv", 0)
        packets, positions = [], []
        for j, r in enumerate(tx.get("send", sched)):
            bits, where = rate_match(coded[:, r], seg, e_of(split, j), rv, qm, ncb)
            llr = llrs_for(bits, qm, spec.get("snr"), noise, spec.get("scale", 2.0), 32)
            if r in tx.get("weak", ()):
                flip = rng.random(len(llr)) < 0.4
                llr = np.where(flip, -llr, llr) // 16
            packets.append(llr)
            positions.append(where)
        cover = covered_columns(np.concatenate(positions), seg) if positions else COLS[seg["bg"]]
        fields = {
            "HARQ_ADDR": 0x100000, "OUT_ADDR": 0x200000, "CBS_ADDR": 0x300000, "OP": 0,
            "BG": seg["bg"] - 1, "NEW_DATA": int(t == 0), "HARQ_EN": 1, "TERM_EN": 1, "ED_EN": 0,
            "TAG": spec.get("tag", 1), "MAX_ITER": spec.get("max_iter", 6), "ED_LIMIT": 0,
            "ZC": seg["ZC"], "COVER_COLS": COLS[seg["bg"]] if t else cover, "C": seg["C"],
            "KP": seg["KP"], "K": seg["K"], "F": seg["F"], "NCB": ncb, "TBS": seg["tbs"],
            "EA_COUNT": split[2], "EA": split[0], "EB": split[1], "QM": qm, "RV": rv, "OFFSET": 1,
            "T0": 0, "TD": 0, "COOKIE": (seed + t) & 0xFFFF, "CBG_EN": cbg_en, "CBG_MAX": n, "CBGTI": cbgti,
        }
        fields.update({key: value for key, value in tx.items() if key in FIELDS})
        result.append({"fields": fields, "descriptor": pack_descriptor(fields), "packets": packets,
                       "scheduled": tx.get("send", sched), "positions": positions})
    return {"seg": seg, "tb": tb, "blocks": blocks, "coded": coded, "tx": result}


def cbg_nack_job(spec, seed, mask):
    """The retransmission of the groups in mask of a spec with nack, its noise drawn apart from that of
    the first transmission and of the other masks."""
    retx = dict(spec, tx=[dict(spec["nack"], CBGTI=mask)])
    return cbg_transmissions(retx, seed, noise=np.random.default_rng([seed, mask]))


def write_cbg_job(folder, spec, seed):
    """The transmissions of a CBG transport block, in the layout of write_job."""
    job = cbg_transmissions(spec, seed)
    write_tx(folder, job, seed)
    return job


def write_tx(folder, job, seed):
    for t, tx in enumerate(job["tx"]):
        path = os.path.join(folder, f"tx{t}")
        os.makedirs(path, exist_ok=True)
        with open(os.path.join(path, "desc.hex"), "w") as handle:
            handle.write(tx["descriptor"][::-1].hex() + "\n")
        lines = []
        for packet in tx["packets"]:
            lines += beat_lines(packet)
        with open(os.path.join(path, "llr.hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        with open(os.path.join(path, "tb.hex"), "w") as handle:
            handle.write("\n".join(f"{b:02x}" for b in tb_bytes(job["tb"])) + "\n")
        with open(os.path.join(path, "job.txt"), "w") as handle:
            for name, value in tx["fields"].items():
                handle.write(f"{name} = {value}\n")
            handle.write(f"BEATS = {' '.join(str(-(-len(p) // 64)) for p in tx['packets'])}\n")
            handle.write(f"SEED = {seed}\n")


# COMMAND LINE


def main(argv=None):
    parser = argparse.ArgumentParser(description="Vectors and tables for the LDPC model and testbenches",
                                     epilog=FORMATS, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    tables = sub.add_parser("tables", help="write the base-graph table file of the C model")
    tables.add_argument("--out", required=True)
    job = sub.add_parser("job", help="write the transmissions of one case")
    job.add_argument("--out", required=True)
    job.add_argument("--seed", type=int, required=True)
    job.add_argument("--case", required=True)
    job.add_argument("--cases", default=CASES)
    engine = sub.add_parser("engine", help="write the decoder input of one code block")
    engine.add_argument("--out", required=True)
    engine.add_argument("--seed", type=int, required=True)
    engine.add_argument("--bg", type=int, choices=(1, 2), required=True)
    engine.add_argument("--zc", type=int, required=True)
    engine.add_argument("--kp", type=int, required=True)
    engine.add_argument("--snr", type=float, default=None, help="Es/N0 in dB, noiseless when left out")
    engine.add_argument("--harq-w", type=int, default=8)
    engine.add_argument("--cover-cols", type=int, default=None, help="columns sent, all when left out")
    args = parser.parse_args(argv)

    if args.command == "tables":
        count = write_tables(args.out)
        print(f"{count} base-graph entries and the row orders written to {args.out}")
    elif args.command == "job":
        case = read_cases(args.cases)[args.case]
        result = write_job(args.out, case, args.seed)
        print(f"{args.case}: {len(result['tx'])} transmissions, C = {result['seg']['C']}, "
              f"written to {args.out}")
    else:
        write_engine(args.out, args.bg, args.zc, args.kp, args.snr, args.seed, args.harq_w, args.cover_cols)
        print(f"BG{args.bg} Zc {args.zc} decoder input written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
