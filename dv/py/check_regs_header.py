#!/usr/bin/env python3
"""Check that sw/mz_ldpc_regs.h agrees with rtl/include/mz_defs.vh, by compiling a probe against the header."""
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

PROBE = r"""
#include <stdio.h>
#include <stddef.h>
#include "mz_ldpc_regs.h"
#define SHOW(name, value) printf("%s %llu\n", name, (unsigned long long)(value))
static unsigned lowest(unsigned long long mask) { unsigned bit = 0; while (!(mask & 1ull)) { mask >>= 1; bit++; } return bit; }
int main(void) {
    SHOW("MZ_R_ID", MZ_REG_ID); SHOW("MZ_R_CAPS", MZ_REG_CAPS); SHOW("MZ_R_CTRL", MZ_REG_CTRL);
    SHOW("MZ_R_STATUS", MZ_REG_STATUS); SHOW("MZ_R_CMD", MZ_REG_CMD); SHOW("MZ_R_ERR", MZ_REG_ERR);
    SHOW("MZ_R_DRAIN", MZ_REG_DRAIN); SHOW("MZ_R_CNT_JOBS", MZ_REG_CNT_JOBS); SHOW("MZ_R_CNT_CBS", MZ_REG_CNT_CBS);
    SHOW("MZ_R_CNT_CB_FAIL", MZ_REG_CNT_CB_FAIL); SHOW("MZ_R_CNT_AXI_ERR", MZ_REG_CNT_AXI_ERR);
    SHOW("MZ_R_DRAIN_TAG", MZ_REG_DRAIN_TAG(0)); SHOW("MZ_R_QUEUE", MZ_REG_QUEUE(0));
    SHOW("MZ_R_QUEUE_STRIDE", MZ_REG_QUEUE(1) - MZ_REG_QUEUE(0));
    SHOW("MZ_RQ_SQ_BASE_LO", MZ_RQ_SQ_BASE_LO); SHOW("MZ_RQ_SQ_BASE_HI", MZ_RQ_SQ_BASE_HI);
    SHOW("MZ_RQ_SQ_SIZE", MZ_RQ_SQ_SIZE); SHOW("MZ_RQ_SQ_HEAD", MZ_RQ_SQ_HEAD); SHOW("MZ_RQ_SQ_TAIL", MZ_RQ_SQ_TAIL);
    SHOW("MZ_RQ_CQ_BASE_LO", MZ_RQ_CQ_BASE_LO); SHOW("MZ_RQ_CQ_BASE_HI", MZ_RQ_CQ_BASE_HI);
    SHOW("MZ_RQ_CQ_SIZE", MZ_RQ_CQ_SIZE); SHOW("MZ_RQ_CQ_HEAD", MZ_RQ_CQ_HEAD); SHOW("MZ_RQ_CQ_TAIL", MZ_RQ_CQ_TAIL);
    SHOW("MZ_RQ_CTRL", MZ_RQ_CTRL); SHOW("MZ_RQ_STATUS", MZ_RQ_STATUS); SHOW("MZ_RQ_IRQ_EN", MZ_RQ_IRQ_EN);
    SHOW("MZ_ID_VALUE", MZ_ID_VALUE);
    SHOW("MZ_CTRL_STOP", lowest(MZ_CTRL_STOP)); SHOW("MZ_STATUS_IDLE", lowest(MZ_STATUS_IDLE));
    SHOW("MZ_STATUS_HELD", lowest(MZ_STATUS_HELD)); SHOW("MZ_STATUS_CLOSED", lowest(MZ_STATUS_CLOSED));
    SHOW("MZ_CMD_DISCARD", lowest(MZ_CMD_DISCARD)); SHOW("MZ_CMD_DRAIN_CLEAR", lowest(MZ_CMD_DRAIN_CLEAR));
    SHOW("MZ_CMD_DRAIN_INDEX", lowest(MZ_CMD_DRAIN_INDEX(1)));
    SHOW("MZ_QCTRL_ENABLE", lowest(MZ_QCTRL_ENABLE)); SHOW("MZ_QCTRL_ABORT", lowest(MZ_QCTRL_ABORT));
    SHOW("MZ_QSTATUS_HALTED", lowest(MZ_QSTATUS_HALTED)); SHOW("MZ_QSTATUS_ABORT_DONE", lowest(MZ_QSTATUS_ABORT_DONE));
    SHOW("MZ_QSTATUS_BUSY", lowest(MZ_QSTATUS_BUSY)); SHOW("MZ_QSTATUS_RECORD_OUT", lowest(MZ_QSTATUS_RECORD_OUT));
    /* descriptor fields as bit positions in the 64-byte record */
    SHOW("MZ_D_HARQ_ADDR", 8 * offsetof(struct mz_desc, harq_addr));
    SHOW("MZ_D_IN_ADDR", 8 * offsetof(struct mz_desc, in_addr));
    SHOW("MZ_D_OUT_ADDR", 8 * offsetof(struct mz_desc, out_addr));
    SHOW("MZ_D_CBS_ADDR", 8 * offsetof(struct mz_desc, cbs_addr));
    unsigned ctrl = 8 * offsetof(struct mz_desc, ctrl), shape = 8 * offsetof(struct mz_desc, shape);
    unsigned kpk = 8 * offsetof(struct mz_desc, kp_k), fncb = 8 * offsetof(struct mz_desc, f_ncb);
    unsigned tbs = 8 * offsetof(struct mz_desc, tbs_ea_count), eaeb = 8 * offsetof(struct mz_desc, ea_eb);
    unsigned qm = 8 * offsetof(struct mz_desc, qm_rv_offset_t0), td = 8 * offsetof(struct mz_desc, td_cookie);
    SHOW("MZ_D_OP", ctrl + lowest(MZ_D_OP(3))); SHOW("MZ_D_BG", ctrl + lowest(MZ_D_BG2));
    SHOW("MZ_D_NEW_DATA", ctrl + lowest(MZ_D_NEW_DATA)); SHOW("MZ_D_HARQ_EN", ctrl + lowest(MZ_D_HARQ_EN));
    SHOW("MZ_D_TERM_EN", ctrl + lowest(MZ_D_TERM_EN)); SHOW("MZ_D_ED_EN", ctrl + lowest(MZ_D_ED_EN));
    SHOW("MZ_D_SOFT_EN", ctrl + lowest(MZ_D_SOFT_EN)); SHOW("MZ_D_HARQ_KEEP", shape + lowest(MZ_D_HARQ_KEEP));
    SHOW("MZ_D_TAG", ctrl + lowest(MZ_D_TAG(1))); SHOW("MZ_D_MAX_ITER", ctrl + lowest(MZ_D_MAX_ITER(1)));
    SHOW("MZ_D_ED_LIMIT", ctrl + lowest(MZ_D_ED_LIMIT(1)));
    SHOW("MZ_D_ZC", shape + lowest(MZ_D_ZC(1))); SHOW("MZ_D_COVER_COLS", shape + lowest(MZ_D_COVER_COLS(1)));
    SHOW("MZ_D_C", shape + lowest(MZ_D_C(1)));
    SHOW("MZ_D_KP", kpk + lowest(MZ_D_KP(1))); SHOW("MZ_D_K", kpk + lowest(MZ_D_K(1)));
    SHOW("MZ_D_F", fncb + lowest(MZ_D_F(1))); SHOW("MZ_D_NCB", fncb + lowest(MZ_D_NCB(1)));
    SHOW("MZ_D_TBS", tbs + lowest(MZ_D_TBS(1))); SHOW("MZ_D_EA_COUNT", tbs + lowest(MZ_D_EA_COUNT(1)));
    SHOW("MZ_D_EA", eaeb + lowest(MZ_D_EA(1))); SHOW("MZ_D_EB", eaeb + lowest(MZ_D_EB(1)));
    SHOW("MZ_D_QM", qm + lowest(MZ_D_QM(1))); SHOW("MZ_D_RV", qm + lowest(MZ_D_RV(1)));
    SHOW("MZ_D_OFFSET", qm + lowest(MZ_D_OFFSET(1))); SHOW("MZ_D_T0", qm + lowest(MZ_D_T0(1)));
    SHOW("MZ_D_TD", td + lowest(MZ_D_TD(1))); SHOW("MZ_D_COOKIE", td + lowest(MZ_D_COOKIE(1)));
    SHOW("MZ_D_CBG_EN", shape + lowest(MZ_D_CBG_EN)); SHOW("MZ_D_CBG_MAX", shape + lowest(MZ_D_CBG_MAX(1)));
    SHOW("MZ_D_CBGTI", td + lowest(MZ_D_CBGTI(1)));
    /* completion record */
    SHOW("MZ_C_STATUS", lowest(MZ_C_STATUS(0xFFu))); SHOW("MZ_C_TAG", 8); SHOW("MZ_C_COOKIE", 16);
    unsigned w1 = 8 * offsetof(struct mz_cpl, index_queue_desc_err), w2 = 8 * offsetof(struct mz_cpl, counts_flags);
    SHOW("MZ_C_SQ_INDEX", w1); SHOW("MZ_C_QUEUE", w1 + 16); SHOW("MZ_C_DESC_ERR", w1 + 24);
    SHOW("MZ_C_NUM_CB", w2); SHOW("MZ_C_CB_PASSED", w2 + 8); SHOW("MZ_C_MAX_ITER", w2 + 16);
    SHOW("MZ_C_TB_CRC_OK", w2 + lowest(MZ_C_TB_CRC_OK)); SHOW("MZ_C_HARQ_RD_ERR", w2 + lowest(MZ_C_HARQ_RD_ERR));
    SHOW("MZ_C_HARQ_WR_ERR", w2 + lowest(MZ_C_HARQ_WR_ERR)); SHOW("MZ_C_FALLBACK", w2 + lowest(MZ_C_FALLBACK));
    SHOW("MZ_C_DATA_WR_ERR", w2 + lowest(MZ_C_DATA_WR_ERR)); SHOW("MZ_C_IN_RD_ERR", w2 + lowest(MZ_C_IN_RD_ERR));
    SHOW("MZ_C_CBG_CTX_ERR", w2 + lowest(MZ_C_CBG_CTX_ERR)); unsigned ack = 0; while (!MZ_C_CBG_ACK(1u << ack)) ack++;
    SHOW("MZ_C_CBG_ACK", 8 * offsetof(struct mz_cpl, tb_crc) + ack);
    SHOW("MZ_C_TB_CRC", 8 * offsetof(struct mz_cpl, tb_crc)); SHOW("MZ_C_ITER_SUM", 8 * offsetof(struct mz_cpl, iter_sum));
    SHOW("MZ_ST_OK", MZ_ST_OK); SHOW("MZ_ST_DECODE_FAIL", MZ_ST_DECODE_FAIL); SHOW("MZ_ST_DESC_ERR", MZ_ST_DESC_ERR);
    SHOW("MZ_ST_ABORTED", MZ_ST_ABORTED); SHOW("MZ_ST_WRITE_ERR", MZ_ST_WRITE_ERR); SHOW("MZ_ST_FETCH_ERR", MZ_ST_FETCH_ERR);
    SHOW("MZ_ST_IN_RD_ERR", MZ_ST_IN_RD_ERR);
    SHOW("MZ_DE_OP", MZ_DE_OP); SHOW("MZ_DE_ZC", MZ_DE_ZC); SHOW("MZ_DE_K", MZ_DE_K); SHOW("MZ_DE_FILLER", MZ_DE_FILLER);
    SHOW("MZ_DE_TBS", MZ_DE_TBS); SHOW("MZ_DE_E", MZ_DE_E); SHOW("MZ_DE_QM", MZ_DE_QM); SHOW("MZ_DE_ALIGN", MZ_DE_ALIGN);
    SHOW("MZ_DE_TAG", MZ_DE_TAG); SHOW("MZ_DE_NCB", MZ_DE_NCB); SHOW("MZ_DE_ITER", MZ_DE_ITER);
    SHOW("MZ_DE_KEEP", MZ_DE_KEEP); SHOW("MZ_DE_CBG_MAX", MZ_DE_CBG_MAX); SHOW("MZ_DE_CBGTI_EMPTY", MZ_DE_CBGTI_EMPTY);
    SHOW("MZ_DE_CBGTI_RANGE", MZ_DE_CBGTI_RANGE); SHOW("MZ_DE_CBG_EA_COUNT", MZ_DE_CBG_EA_COUNT);
    /* CBG context record */
    SHOW("MZ_X_C", lowest(MZ_X_C(0xFFu))); unsigned m_at = 0; while (!MZ_X_M(1u << m_at)) m_at++;
    SHOW("MZ_X_M", m_at);
    SHOW("MZ_X_TBS", 8 * offsetof(struct mz_cbg_ctx, tbs)); SHOW("MZ_X_GROUP", 8 * offsetof(struct mz_cbg_ctx, group));
    SHOW("MZ_X_GROUP_W", 8 * sizeof(((struct mz_cbg_ctx *)0)->group[0]));
    unsigned passed = 0; while (!MZ_X_PASSED(1u << passed)) passed++;
    SHOW("MZ_X_PASSED", passed); SHOW("MZ_X_TERM", lowest(MZ_X_TERM(0xFFFFFFu)));
    /* CB status record */
    SHOW("MZ_S_PASS", lowest(MZ_S_PASS)); SHOW("MZ_S_CRC_OK", lowest(MZ_S_CRC_OK)); SHOW("MZ_S_SYN_ZERO", lowest(MZ_S_SYN_ZERO));
    SHOW("MZ_S_FALLBACK", lowest(MZ_S_FALLBACK)); SHOW("MZ_S_HARQ_RD_ERR", lowest(MZ_S_HARQ_RD_ERR));
    SHOW("MZ_S_HARQ_WR_ERR", lowest(MZ_S_HARQ_WR_ERR));
    SHOW("MZ_S_ITER", 8); SHOW("MZ_S_CB_INDEX", 16);
    SHOW("MZ_S_DECIDED_SUM", 8 * offsetof(struct mz_cbs, decided_sum));
    SHOW("MZ_S_APP_WRITES", 8 * offsetof(struct mz_cbs, app_writes));
    SHOW("MZ_S_CB_CRC", 8 * offsetof(struct mz_cbs, crc_ed_iter)); SHOW("MZ_S_ED_ITER", 8 * offsetof(struct mz_cbs, crc_ed_iter) + 24);
    SHOW("MZ_DESC_BYTES", sizeof(struct mz_desc)); SHOW("MZ_CPL_BYTES", sizeof(struct mz_cpl)); SHOW("MZ_CBS_BYTES", sizeof(struct mz_cbs));
    if (sizeof(struct mz_cbg_ctx) != 64) { printf("context size %u\n", (unsigned)sizeof(struct mz_cbg_ctx)); return 1; }
    return 0;
}
"""


def verilog_values():
    values = {}
    text = open(os.path.join(ROOT, "rtl", "include", "mz_defs.vh")).read()
    for name, value in re.findall(r"localparam\s+(?:integer|\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", text):
        value = value.strip().replace("_", "")
        match = re.fullmatch(r"(\d+)?'([dhb])([0-9a-fA-F]+)", value)
        if match:
            values[name] = int(match.group(3), {"d": 10, "h": 16, "b": 2}[match.group(2)])
        elif value.isdigit():
            values[name] = int(value)
    return values


def main():
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "probe.c")
        binary = os.path.join(folder, "probe")
        with open(source, "w") as handle:
            handle.write(PROBE)
        subprocess.run(["cc", "-std=c11", "-O1", "-Wall", "-Werror", "-I", os.path.join(ROOT, "sw"),
                        source, "-o", binary], check=True)
        output = subprocess.run([binary], capture_output=True, text=True, check=True).stdout
    header = {name: int(value) for name, value in (line.split() for line in output.splitlines())}
    rtl = verilog_values()
    failures = 0
    for name, value in header.items():
        if name not in rtl:
            print(f"{name}: not in mz_defs.vh")
            failures += 1
        elif rtl[name] != value:
            print(f"{name}: header {value}, mz_defs.vh {rtl[name]}")
            failures += 1
    print(f"{len(header)} fields compared, {failures} mismatches")
    if failures:
        return 1
    print("PASS regs_header_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
