#!/usr/bin/env python3
"""Decoder inputs for the engine testbench.

Reads the case list, resolves every random choice of one suite from the seed
given here, and writes into OUT/SUITE/ a run list (run.txt, one decode a line)
and per decode its decoder-input LLRs (NAME.llr, one 8-bit two's complement
hex value a line, codeword bit n on line n) and, for codewords, the K' sent
bits (NAME.bits).

Case fields (key=value, defaults in DEFAULTS):
  suite      simulator run the case belongs to
  bg, zc     base graph and lifting size (zc=all: one decode per lifting size)
  kp         K' (number, full for K' = K, rand for a random multiple of 8)
  crc        24a, 24b, 16, or auto (16 when K' - 16 <= 3824, else 24a or 24b)
  crcok      0 sends a payload without a valid CRC (zero syndrome, CRC mismatch)
  llr        snr:X (codeword over BPSK at Es/N0 = X dB), clean:A (codeword at
             +-A), rand:M (no codeword: every bit uniform in -M..M, with the
             punctured columns at 0 and filler at +max as rate recovery gives
             them), raw:M (every bit uniform in -M..M, punctured and filler too)
  tx         codeword bits sent from k0 = 0 of the circular buffer, skipping
             filler (all, rand, or a count E)
  cover      COVER_COLS (auto: the columns the transmission reaches, rand, N)
  iter, term, offset     iteration cap, early termination, min-sum offset
  ed         early decision (0, 1 or rand)
  edlimit    ED_LIMIT, iterations of the early-decision pass (N or rand: 1 to 8)
  t0, td     decision threshold T0 + TD i (N or rand)
  hbbp, resbp            percent of cycles with hard-bit or result ready low
  action     none, abort (mid-iterations), abort_early (from the first cycle),
             abort_pass, abort_switch, abort_fallback (in the middle of the
             early-decision pass, right after its last write, or in the first
             fallback iteration, of a decode that falls back),
             reset (mid-iterations), reset_load (in the APP load),
             reset_stream (after the first hard-bit beat)
  gap        idle cycles between the previous result and this command
  conv       last: the testbench sets the cap one below the iteration in
             which the block passes with termination (final syndrome sweep)
  known      1 for a listed known issue: its failure is reported, not counted
  expect     what the case must show, comma separated (see engine_ed_cases.txt), or none
  soft       1 asks for the soft readout
  ncb        NCB (full for the whole circular buffer, rand for K to full, or N)
  sobp       percent of cycles with soft-output ready low
  seed       case seed, combined with the seed of the command line
"""
import argparse
import functools
import os
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZlist
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph

SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
GRAPH = {1: {"kb": 22, "rows": 46, "cols": 68}, 2: {"kb": 10, "rows": 42, "cols": 52}}
CRC_SEL = {"24a": 0, "24b": 1, "16": 2}
CRC_NAME = {0: "24A", 1: "24B", 2: "16"}
ACTIONS = {"none": 0, "abort": 1, "abort_early": 2, "reset": 3, "reset_load": 4, "reset_stream": 5,
           "abort_pass": 6, "abort_switch": 7, "abort_fallback": 8}
DEFAULTS = {
    "bg": "1", "zc": "384", "kp": "full", "crc": "auto", "crcok": "1", "llr": "clean:24", "tx": "all",
    "cover": "auto", "iter": "2", "term": "0", "offset": "1", "hbbp": "20", "resbp": "20",
    "action": "none", "gap": "0", "conv": "none", "known": "0", "seed": "1",
    "ed": "0", "edlimit": "4", "t0": "256", "td": "16", "expect": "none",
    "soft": "0", "ncb": "full", "sobp": "0",
}
EXPECT_WORDS = ("decide", "reenable", "fallback", "limit", "crcfallback", "edpass", "fbflag", "decided",
                "overturned", "capfail", "passreenable", "limitend", "crcend", "carried", "fbpassed", "softsat")


# CASE LIST


def read_cases(path):
    suites, cases = {}, []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            kind, name, fields = words[0], words[1], {}
            for word in words[2:]:
                key, sep, value = word.partition("=")
                if not sep:
                    raise ValueError(f"{path}:{number}: field without '=': {word}")
                fields[key] = value
            if kind == "suite":
                suites[name] = {"lanes": int(fields["lanes"]), "harq_w": int(fields["harq_w"])}
            elif kind == "case":
                unknown = set(fields) - set(DEFAULTS) - {"suite"}
                if unknown:
                    raise ValueError(f"{path}:{number}: unknown fields {sorted(unknown)}")
                cases.append((name, {**DEFAULTS, **fields}))
            else:
                raise ValueError(f"{path}:{number}: unknown line kind {kind}")
    return suites, cases


# CODE


def set_index(zc):
    for index, base in enumerate(SET_BASES):
        if zc % base == 0 and (zc // base) & (zc // base - 1) == 0:
            return index
    raise ValueError(f"Zc = {zc} is not a lifting size")


# Both are read once a lifting size, because parsing the table and lifting it cost far more than an
# encoding and the FER samples encode the same code many times
@functools.lru_cache(maxsize=None)
def base_graph(bg, zc):
    return _load_basegraph(set_index(zc), bg)


@functools.lru_cache(maxsize=None)
def encoder_parts(bg, zc):
    return _gen_submat(base_graph(bg, zc), GRAPH[bg]["kb"], zc, bg)


def encode(bg, zc, info):
    """Whole codeword (N + 2Zc bits, filler as 0) of K info bits with -1 at filler.

    This is the encoder inside py3gpp's nrLDPCEncode with the standard's set index
    and all kb systematic columns. nrLDPCEncode itself takes kb < 10 from K for BG2
    with K <= 640 and cannot encode K = 10 Zc there."""
    message = np.where(info < 0, 0, info)
    return _encode(message, *encoder_parts(bg, zc)).astype(int)


def syndrome_weight(bg, zc, word):
    bm = base_graph(bg, zc)
    weight = 0
    for row in bm:
        parity = np.zeros(zc, dtype=int)
        for col in np.nonzero(row >= 0)[0]:
            parity ^= np.roll(word[col * zc:(col + 1) * zc], -(int(row[col]) % zc))
        weight += int(parity.sum())
    return weight


# ONE DECODE


def resolve(name, fields, harq_w, rng):
    bg = int(fields["bg"])
    zc = int(fields["zc"])
    graph = GRAPH[bg]
    k = graph["kb"] * zc
    cols = graph["cols"]
    n_bits = cols * zc
    top = (1 << (harq_w - 1)) - 1

    # K' and CRC
    if fields["kp"] == "full":
        kp = k
    elif fields["kp"] == "rand":
        kp = k if k < 32 or rng.random() < 0.25 else 8 * int(rng.integers(3, k // 8 + 1))
    else:
        kp = int(fields["kp"])
    if fields["crc"] == "auto":
        crc = 2 if kp - 16 <= 3824 or kp < 25 else int(rng.integers(0, 2))
    else:
        crc = CRC_SEL[fields["crc"]]
    crc_len = 16 if crc == 2 else 24
    if not 0 < kp <= k:
        raise ValueError(f"{name}: K' = {kp} outside 1..{k}")

    # DECODER INPUT
    llr = np.zeros(n_bits, dtype=int)
    bits = None
    cover_reach = cols
    kind, _, value = fields["llr"].partition(":")
    if kind in ("rand", "raw"):
        magnitude = min(int(value), top)
        llr = rng.integers(-magnitude, magnitude + 1, n_bits)
        if kind == "rand":
            llr[kp:k] = top
            llr[:2 * zc] = 0
    elif kind in ("snr", "clean"):
        if fields["crcok"] == "1" and kp >= crc_len:
            payload = rng.integers(0, 2, kp - crc_len)
            bits = nrCRCEncode(payload, CRC_NAME[crc])[:, 0].astype(int)
        else:
            bits = rng.integers(0, 2, kp)
        info = np.concatenate([bits, -np.ones(k - kp, dtype=int)])
        word = encode(bg, zc, info)
        if len(word) != n_bits or syndrome_weight(bg, zc, word):
            raise RuntimeError(f"{name}: the encoder gave no codeword")

        # rv 0 transmission over the full circular buffer, filler skipped
        n_cb = n_bits - 2 * zc
        sent_max = n_cb - (k - kp)
        if fields["tx"] == "all":
            e = sent_max
        elif fields["tx"] == "rand":
            last_col = int(rng.integers(graph["kb"] + 3, cols + 1))
            e = (last_col - 1) * zc - 2 * zc - (k - kp) + int(rng.integers(1, zc + 1))
        else:
            e = int(fields["tx"])
        e = max(1, min(e, sent_max))
        positions = np.arange(n_cb)
        positions = positions[(positions < kp - 2 * zc) | (positions >= k - 2 * zc)][:e]
        sign = 1 - 2 * word[positions + 2 * zc]
        if kind == "clean":
            received = sign * min(int(value), top)
        else:
            sigma2 = 1.0 / (2.0 * 10 ** (float(value) / 10))
            y = sign + rng.normal(0.0, np.sqrt(sigma2), e)
            received = np.clip(np.rint(2.0 * y / sigma2 * 2.0 ** (harq_w - 7)), -top, top).astype(int)
        llr[positions + 2 * zc] = received
        llr[kp:k] = top
        llr[:2 * zc] = 0
        cover_reach = int((positions[-1] + 2 * zc) // zc) + 1
    else:
        raise ValueError(f"{name}: unknown llr {fields['llr']}")

    if fields["cover"] == "auto":
        cover = cover_reach
    elif fields["cover"] == "rand":
        cover = int(rng.integers(0, 128))
    else:
        cover = int(fields["cover"])
    term = int(rng.integers(0, 2)) if fields["term"] == "rand" else int(fields["term"])
    offset = int(rng.integers(0, 8)) if fields["offset"] == "rand" else int(fields["offset"])

    # APP lane writes of one iteration, from the degrees of the decoded rows
    layers = 4 + min(graph["rows"] - 4, max(0, cover - graph["kb"] - 4))
    base = base_graph(bg, zc)
    app_per_iter = zc * int((base[:layers] >= 0).sum())

    row = [name, bg, zc, kp, crc, int(fields["iter"]), term, offset, cover, app_per_iter, int(fields["hbbp"]),
           int(fields["resbp"]), ACTIONS[fields["action"]], int(fields["gap"]),
           int(fields["conv"] == "last"), int(bits is not None), int(fields["known"]), int(rng.integers(1, 1 << 31))]

    # Early decision is drawn after the row seed, so the draws of cases without it stay as they were.
    app_max = (1 << (harq_w + 1)) - 1
    ed = int(rng.integers(0, 2)) if fields["ed"] == "rand" else int(fields["ed"])
    ed_limit = int(rng.integers(1, 9)) if fields["edlimit"] == "rand" else int(fields["edlimit"])
    if fields["t0"] == "rand":
        t0 = int(rng.integers(0, 1024)) if rng.random() < 0.1 else int(rng.integers(app_max // 4, app_max + 1))
    else:
        t0 = int(fields["t0"])
    if fields["td"] == "rand":
        td = int(rng.integers(0, 256)) if rng.random() < 0.1 else int(rng.integers(0, 32))
    else:
        td = int(fields["td"])
    if ed not in (0, 1) or not 1 <= ed_limit <= 255 or not 0 <= t0 <= 1023 or not 0 <= td <= 255:
        raise ValueError(f"{name}: early-decision fields out of range")
    row += [ed, ed_limit, t0, td]

    if fields["expect"] != "none":
        for word in fields["expect"].split(","):
            if word.lstrip("!") not in EXPECT_WORDS:
                raise ValueError(f"{name}: unknown expect word {word}")
    row.append(fields["expect"])

    # Soft readout, drawn last so that the draws of the other cases stay as they were
    n_cb = n_bits - 2 * zc
    if fields["ncb"] == "full":
        ncb = n_cb
    elif fields["ncb"] == "rand":
        ncb = int(rng.integers(k, n_cb + 1))
    else:
        ncb = int(fields["ncb"])
    if not k - 2 * zc < ncb <= n_cb:
        raise ValueError(f"{name}: NCB = {ncb} outside {k - 2 * zc + 1}..{n_cb}")
    row += [int(fields["soft"]), ncb, int(fields["sobp"])]
    return row, llr, bits


# COMMAND LINE


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--suite", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    suites, cases = read_cases(args.cases)
    if args.suite not in suites:
        sys.exit(f"suite {args.suite} is not in {args.cases}")
    harq_w = suites[args.suite]["harq_w"]
    folder = os.path.join(args.out, args.suite)
    os.makedirs(folder, exist_ok=True)

    rows = []
    for name, fields in cases:
        if fields["suite"] != args.suite:
            continue
        sizes = getZlist() if fields["zc"] == "all" else [int(fields["zc"])]
        for zc in sizes:
            label = f"{name}_z{zc}" if fields["zc"] == "all" else name
            rng = np.random.default_rng([args.seed, int(fields["seed"]), int(zc)])
            row, llr, bits = resolve(label, {**fields, "zc": str(zc)}, harq_w, rng)
            with open(os.path.join(folder, label + ".llr"), "w") as handle:
                handle.write("\n".join(f"{v & 0xFF:02x}" for v in llr) + "\n")
            if bits is not None:
                with open(os.path.join(folder, label + ".bits"), "w") as handle:
                    handle.write("\n".join(str(b) for b in bits) + "\n")
            rows.append(row)

    if not rows:
        sys.exit(f"suite {args.suite} has no case")
    with open(os.path.join(folder, "run.txt"), "w") as handle:
        handle.write(f"{suites[args.suite]['lanes']} {harq_w} {len(rows)}\n")
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    print(f"{args.suite}: {len(rows)} decodes in {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
