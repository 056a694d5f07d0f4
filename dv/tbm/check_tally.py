#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "py"))

import numpy as np  # noqa: E402

import mz_vectors as vec  # noqa: E402
from check_model import Mismatch, Model, expect, record_field  # noqa: E402

# HARQ_RD_ERR, HARQ_WR_ERR and FALLBACK, which the tally leaves at zero
UNTALLIED = 0b111 << 89


def partials(job, t, result):
    """Partial TB CRC remainder of each scheduled block over its payload bits as decoded. The last
    block holds the TB CRC, which is not written out, so it must have passed and its sent bits are
    used."""
    seg = job["seg"]
    payload = seg["KP"] - seg["L"]
    sel = 0 if seg["tbs"] > 3824 else 2
    bits = np.unpackbits(np.frombuffer(result["out"], dtype=np.uint8), bitorder="little")
    values = {}
    for r in job["tx"][t]["scheduled"]:
        if r == seg["C"] - 1:
            expect(record_field(result["cbs"][r], 0, 1) == 1, f"tx {t}: the last block failed, its CRC bits are unknown")
            block = job["blocks"][:payload, r]
        else:
            block = bits[r * payload:(r + 1) * payload]
        values[r] = model.crc(sel, block)
    return values


def tally(job, t, result, ctx=None, ctx_rd_err=False, abort=False, data_err=False):
    """The same job through mz_dpi_job_tally, from the block results of the run."""
    lib = model.lib
    lib.mz_dpi_job_reset()
    descriptor = job["tx"][t]["descriptor"]
    for i in range(16):
        lib.mz_dpi_job_set_desc(i, int.from_bytes(descriptor[4 * i:4 * i + 4], "little", signed=True))
    lib.mz_dpi_job_set_ring(3, 17)
    if ctx is not None:
        for i in range(16):
            lib.mz_dpi_job_set_ctx(i, int.from_bytes(ctx[4 * i:4 * i + 4], "little", signed=True))
    if ctx_rd_err:
        lib.mz_dpi_job_set_ctx_rd_err()
    if abort:
        lib.mz_dpi_job_set_abort()
    if data_err:
        lib.mz_dpi_job_set_data_wr_err()
    if not abort:
        for r, partial in partials(job, t, result).items():
            status = lib.mz_dpi_job_set_block(r, record_field(result["cbs"][r], 0, 1),
                                              record_field(result["cbs"][r], 8, 8), partial)
            expect(status == 0, f"mz_dpi_job_set_block({r}) returned {status}")
    status = lib.mz_dpi_job_tally()
    expect(status >= 0, f"mz_dpi_job_tally returned {status}")
    return status


def compare(name, job, t, stored=None, **extra):
    tx = job["tx"][t]
    result = model.job(tx["descriptor"], tx["packets"], stored, blocks=tx["scheduled"], **extra)
    status = tally(job, t, result, **extra)
    lib = model.lib
    cpl = [lib.mz_dpi_job_cpl_word(w) & 0xFFFFFFFF for w in range(16)]
    run_cpl = sum(word << (32 * w) for w, word in enumerate(result["cpl"])) & ~UNTALLIED
    tally_cpl = sum(word << (32 * w) for w, word in enumerate(cpl))
    ctx = [lib.mz_dpi_job_ctx_word(w) & 0xFFFFFFFF for w in range(16)]
    expect(status == result["status"], f"{name}: tally status {status}, run {result['status']}")
    expect(tally_cpl == run_cpl, f"{name}: tally record {tally_cpl:0128x}, run {run_cpl:0128x}")
    expect(ctx == result["ctx_words"], f"{name}: tally context {ctx}, run {result['ctx_words']}")
    expect((lib.mz_dpi_job_ctx_read(), lib.mz_dpi_job_ctx_written()) == (result["ctx_read"], result["ctx_written"]),
           f"{name}: context read and write flags")

    # j to r, E of j and the soft-output offsets
    fields = tx["fields"]
    n = fields["CBG_MAX"] if fields["CBG_EN"] else 0
    order = [lib.mz_dpi_cbg_block_of(fields["C"], n, fields["CBGTI"], j) for j in range(len(tx["scheduled"]) + 1)]
    expect(order[:-1] == tx["scheduled"] and order[-1] < 0, f"{name}: blocks by j {order}")
    if status != 3:
        expect(result["scheduled"] == tx["scheduled"], f"{name}: scheduled {result['scheduled']}")
        e_sizes = [lib.mz_dpi_job_block_e(j) for j in range(len(order) - 1)]
        offsets = [lib.mz_dpi_job_soft_offset(j) for j in range(len(order) - 1)]
        expect(offsets == [sum(e_sizes[:j]) for j in range(len(e_sizes))], f"{name}: soft offsets {offsets}")
        expect(all(e == len(packet) for e, packet in zip(e_sizes, tx["packets"])), f"{name}: E {e_sizes}")
        if fields.get("SOFT_EN"):
            expect(len(result["soft"]) == sum(e_sizes), f"{name}: soft output of {len(result['soft'])} bytes")
    return result


def main():
    global model
    parser = argparse.ArgumentParser(description="Check the model's tally of given block results against its job run")
    parser.add_argument("--lib", required=True)
    parser.add_argument("--tables", required=True)
    args = parser.parse_args()
    runs = 0
    try:
        model = Model(args.lib, args.tables)

        # C 10 N 4: first transmission, then groups 0 and 2 with every kind of context
        job = vec.cbg_transmissions({"C": 10, "N": 4, "tx": [
            {"CBGTI": 0xF, "weak": [1, 7]},
            {"CBGTI": 0x5, "NEW_DATA": 0},
            {"CBGTI": 0x5, "NEW_DATA": 0, "SOFT_EN": 1, "IN_ADDR": 0x400000},
            {"CBG_EN": 0, "weak": [4]},
        ]}, 11)
        first = compare("first", job, 0)
        context = first["ctx"]
        compare("retransmission", job, 1, first["harq"], ctx=context)
        compare("soft output", job, 2, first["harq"], ctx=context)
        compare("read error", job, 1, first["harq"], ctx=context, ctx_rd_err=True)
        for field, (lsb, width, value) in {"C": (0, 8, 11), "M": (8, 4, 3), "TBS": (32, 24, 8)}.items():
            whole = int.from_bytes(context, "little") & ~(((1 << width) - 1) << lsb) | value << lsb
            compare(f"{field} mismatch", job, 1, first["harq"], ctx=whole.to_bytes(64, "little"))
        compare("data write error", job, 1, first["harq"], ctx=context, data_err=True)
        compare("aborted", job, 1, first["harq"], ctx=context, abort=True)
        compare("without CBG_EN", job, 3)
        runs += 10

        # groups of two sizes, C below N, C = 1
        for c, n, cbgti, weak in ((7, 6, 0x15, [2]), (3, 8, 0x7, [0]), (1, 2, 0x1, []), (13, 8, 0xE0, [9])):
            job = vec.cbg_transmissions({"C": c, "N": n, "tx": [
                {"CBGTI": (1 << min(c, n)) - 1, "weak": weak},
                {"CBGTI": cbgti, "NEW_DATA": 0},
            ]}, 40 + c)
            first = compare(f"C {c} N {n} first", job, 0)
            compare(f"C {c} N {n} CBGTI {cbgti:#x}", job, 1, first["harq"], ctx=first["ctx"])
            runs += 2
    except Mismatch as error:
        print(f"FAIL {error}")
        return 1
    print(f"PASS tbm_tally_check: {runs} jobs, the tally equals the job run in record, context, j order, E "
          "and soft offsets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
