#!/usr/bin/env python3
"""Vectors of the top-level testbench: every case of top_cases.txt (or the ones named)
written by mz_vectors.py with the seed of its case line, and the base-graph table. When no case is
named, also the CBG cases, those sent through AWGN with the noise of --seed. With --mix SEED, the
jobs that a random mix of that seed adds to the named cases, drawn from the seed."""
import argparse
import os
import sys

import numpy as np

import mz_vectors

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "top_cases.txt")


# Draws of a random mix: Es/N0 near the decoding threshold of each Qm at rate 1/2, so that a few
# blocks fail
MIX_QM = (1, 2, 4, 6, 8)
MIX_SNR = {1: -1.0, 2: 2.0, 4: 8.0, 6: 13.0, 8: 18.0}


def draw_case(rng, name):
    """One random job: base graph, size, Qm, G, Ncb, rv list and channel, in the ranges of the
    directed cases (one or two code blocks, at most four transmissions)."""
    while True:
        bg = int(rng.integers(1, 3))
        # One job in eight of BG1 may take two code blocks
        high = 476 if bg == 2 else 2104 if rng.integers(0, 8) == 0 else 1054
        tbs = 8 * int(rng.integers(1, high))
        try:
            seg = mz_vectors.segment(tbs, bg)
        except ValueError:
            continue
        break
    qm = int(rng.choice(MIX_QM))
    c = seg["C"]
    # Code rate from about 0.9 down to repetition of the whole circular buffer
    rate = float(rng.uniform(0.2, 0.9)) if rng.integers(0, 6) else float(rng.uniform(0.05, 0.2))
    e = max(qm, int(seg["KP"] / rate) // qm * qm)
    e = min(e, 30000 // qm * qm)
    case = {"name": name, "bg": bg, "tbs": tbs, "qm": qm, "g": e * c,
            "rv": [0] + [int(rv) for rv in rng.integers(0, 4, int(rng.integers(0, 4)))],
            "snr": round(MIX_SNR[qm] + 6 * (rate - 0.5) + float(rng.uniform(-1, 4)), 1),
            "max_iter": int(rng.integers(4, 11)), "seed": int(rng.integers(1, 1 << 30))}
    if rng.integers(0, 4) == 0:
        case["ncb"] = int(rng.integers(seg["K"] - 2 * seg["ZC"], seg["N"] + 1))
    if rng.integers(0, 8) == 0:
        case["term"] = 0
    return case


def draw_cbg(rng):
    """A CBG transport block: a first transmission of every group with some weak blocks, then one
    retransmission of the groups that hold them, with combining or as a whole block."""
    c = int(rng.integers(1, 11))
    n = int(rng.choice((2, 4, 6, 8)))
    groups = mz_vectors.cbg_groups(c, n)
    every = (1 << len(groups)) - 1
    weak = sorted(int(r) for r in rng.choice(c, int(rng.integers(0, min(c, 3) + 1)), replace=False))
    tx = [{"CBGTI": every, "weak": weak}]
    failed = sum(1 << m for m, blocks in enumerate(groups) if set(blocks) & set(weak))
    if failed:
        tx.append({"CBGTI": every if rng.integers(0, 4) == 0 else failed, "NEW_DATA": 0, "rv": 0})
    return {"C": c, "N": n, "tx": tx}


def write_mix(out, seed, count):
    """The jobs of a random mix of this seed in OUT/mix_seedSEED, listed in mix.txt as NAME
    TRANSMISSIONS followed by the case line."""
    rng = np.random.default_rng([seed, 0x6D6978])
    folder = os.path.join(out, f"mix_seed{seed}")
    os.makedirs(folder, exist_ok=True)
    lines = []
    # CBG transport blocks take the place of some jobs, drawn apart so that the other jobs stay
    cbg_rng = np.random.default_rng([seed, 0x636267])
    for n in range(count):
        case = draw_case(rng, f"mix_seed{seed}/job{n:02d}")
        if cbg_rng.integers(0, 4) == 0:
            spec = draw_cbg(cbg_rng)
            name = f"mix_seed{seed}/cbg{n:02d}"
            job = mz_vectors.write_cbg_job(os.path.join(out, name), spec, int(cbg_rng.integers(1, 1 << 30)))
            lines.append(f"{name} {len(job['tx'])} C={spec['C']} N={spec['N']} "
                         f"CBGTI={','.join(str(tx['CBGTI']) for tx in spec['tx'])}")
            print(lines[-1])
            continue
        job = mz_vectors.write_job(os.path.join(out, case["name"]), case, case["seed"])
        fields = " ".join(f"{key}={','.join(map(str, value)) if isinstance(value, list) else value}"
                          for key, value in case.items() if key != "name")
        lines.append(f"{case['name']} {len(job['tx'])} {fields} C={job['seg']['C']} Zc={job['seg']['ZC']}")
        print(lines[-1])
    with open(os.path.join(folder, "mix.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


# Transport blocks of the CBG tests: small blocks (BG2, Zc 16, K' 120, E 240), so that any C fits a
# short test. Blocks in weak fail alone and pass once combined with a good copy.
CBG_CASES = {
    "cbg_c10_n4": {"C": 10, "N": 4, "tx": [{"CBGTI": 0xF, "weak": [1, 7]}, {"CBGTI": 0x5, "NEW_DATA": 0}]},
    "cbg_c8_n4": {"C": 8, "N": 4, "tx": [{"CBGTI": 0xF, "weak": [0, 3]}, {"CBGTI": 0x3, "NEW_DATA": 0}]},
    "cbg_c3_n8": {"C": 3, "N": 8, "tx": [{"CBGTI": 0x7, "weak": [2]}, {"CBGTI": 0x4, "NEW_DATA": 0}]},
    "cbg_c1_n2": {"C": 1, "N": 2, "tx": [{"CBGTI": 0x1, "weak": [0]}, {"CBGTI": 0x1, "NEW_DATA": 0}]},
    "cbg_c4_n2": {"C": 4, "N": 2, "tx": [{"CBGTI": 0x3, "weak": [3]}, {"CBGTI": 0x2, "NEW_DATA": 0}]},
    "cbg_c7_n6": {"C": 7, "N": 6, "tx": [{"CBGTI": 0x3F, "weak": [0, 6]}, {"CBGTI": 0x21, "NEW_DATA": 0}]},
    "cbg_c9_n8": {"C": 9, "N": 8, "tx": [{"CBGTI": 0xFF, "weak": [8]}, {"CBGTI": 0x80, "NEW_DATA": 0}]},
    "cbg_dr20": {"C": 2, "N": 2, "tx": [{"CBGTI": 0x3, "weak": [1]}, {"CBGTI": 0x2, "NEW_DATA": 0}]},
    "cbg_dr22": {"C": 2, "N": 2, "tx": [{"CBGTI": 0x3, "weak": [0, 1]}, {"CBGTI": 0x3, "NEW_DATA": 0, "weak": [1]},
                                        {"CBGTI": 0x2, "NEW_DATA": 0}]},
    "cbg_dr23": {"C": 2, "N": 2, "tx": [{"CBGTI": 0x3, "weak": [1], "SOFT_EN": 1},
                                        {"CBGTI": 0x2, "NEW_DATA": 0, "SOFT_EN": 1}]},
    "cbg_keep": {"C": 4, "N": 4, "tx": [{"CBGTI": 0xF, "weak": [1, 2]},
                                        {"CBGTI": 0x6, "NEW_DATA": 0, "HARQ_KEEP": 1, "SOFT_EN": 1},
                                        {"CBGTI": 0x6, "NEW_DATA": 1}]},
    "cbg_ctx": {"C": 4, "N": 2, "tx": [{"CBGTI": 0x3, "weak": [0]}, {"CBGTI": 0x1, "NEW_DATA": 0}]},
    "cbg_desc": {"C": 10, "N": 4, "tx": [{"CBGTI": 0xF}]},
    # TBS 15256 on BG2 segments into five blocks of K' 3080 with Zc 320, in four groups (M1 = 1).
    # At Es/N0 -2.2 dB and R 0.24 some blocks fail, and the retransmission at rv 2 of the groups
    # that failed decodes once combined. Noise is drawn from the seed of the command line.
    "cbg_retx": {"tbs": 15256, "bg": 2, "N": 4, "qm": 2, "e": 12800, "snr": -2.2, "max_iter": 8,
                 "tx": [{"CBGTI": 0xF}], "nack": {"NEW_DATA": 0, "rv": 2, "COVER_COLS": 52}},
    # The second transmission halves CBG_MAX, so the stored header differs from it in M alone. Names
    # added here sort after the others, which keeps the seeds of the cases above.
    "cbg_wrong_m": {"C": 4, "N": 4, "tx": [{"CBGTI": 0xF, "weak": [0]}, {"CBGTI": 0x1, "CBG_MAX": 2, "NEW_DATA": 0},
                                           {"CBGTI": 0x2, "CBG_MAX": 2, "NEW_DATA": 0}]},
}


def write_cbg(out, seed):
    fixed = sorted((name, spec) for name, spec in CBG_CASES.items() if "nack" not in spec)
    for number, (name, spec) in enumerate(fixed, 1):
        job = mz_vectors.write_cbg_job(os.path.join(out, name), spec, 100 + number)
        print(f"{name}: {len(job['tx'])} transmissions, C = {job['seg']['C']}, N = {spec['N']}, "
              f"CBGTI {[tx['fields']['CBGTI'] for tx in job['tx']]}")
    for name, spec in sorted(CBG_CASES.items()):
        if "nack" in spec:
            write_cbg_nack(os.path.join(out, name), spec, seed)


def write_cbg_nack(folder, spec, seed):
    """A first transmission in FOLDER/tx0, and in FOLDER/nackM/tx0 the retransmission of each mask M
    of groups that the first can leave failed, so that the testbench sends the groups that its
    CBG_ACK asks for. Each retransmission draws its noise apart."""
    job = mz_vectors.write_cbg_job(folder, spec, seed)
    seg = job["seg"]
    every = (1 << len(mz_vectors.cbg_groups(seg["C"], spec["N"]))) - 1
    for mask in range(1, every):
        mz_vectors.write_tx(os.path.join(folder, f"nack{mask:x}"), mz_vectors.cbg_nack_job(spec, seed, mask), seed)
    print(f"{os.path.basename(folder)}: TBS {seg['tbs']}, C = {seg['C']}, Zc = {seg['ZC']}, N = {spec['N']}, "
          f"Es/N0 {spec['snr']} dB, seed {seed}, retransmissions of masks 1 to {every - 1:x}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default=CASES)
    parser.add_argument("--seed", type=int, help="seed of the channel noise of the CBG cases sent through AWGN")
    parser.add_argument("--mix", type=int, help="write the drawn jobs of the random mix of this seed alone")
    parser.add_argument("--mix-count", type=int, default=8)
    parser.add_argument("names", nargs="*", help="cases to write (all when none)")
    args = parser.parse_args(argv)
    if args.mix is not None:
        write_mix(args.out, args.mix, args.mix_count)
        return 0

    cases = mz_vectors.read_cases(args.cases)
    unknown = set(args.names) - set(cases)
    if unknown:
        parser.error(f"unknown cases {sorted(unknown)}")
    os.makedirs(args.out, exist_ok=True)
    mz_vectors.write_tables(os.path.join(args.out, "bg_tables.txt"))
    if not args.names:
        if args.seed is None:
            parser.error("--seed is needed to write the CBG cases")
        write_cbg(args.out, args.seed)
    for name in args.names or sorted(cases):
        case = cases[name]
        if "seed" not in case:
            raise ValueError(f"case {name} has no seed")
        job = mz_vectors.write_job(os.path.join(args.out, name), case, case["seed"])
        print(f"{name}: {len(job['tx'])} transmissions, C = {job['seg']['C']}, Zc = {job['seg']['ZC']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
