#ifndef MZ_LDPC_REGS_H
#define MZ_LDPC_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define MZ_REG_ID            0x000u
#define MZ_REG_CAPS          0x004u
#define MZ_REG_CTRL          0x008u
#define MZ_REG_STATUS        0x00Cu
#define MZ_REG_CMD           0x010u
#define MZ_REG_ERR           0x014u
#define MZ_REG_DRAIN         0x018u
#define MZ_REG_CNT_JOBS      0x020u
#define MZ_REG_CNT_CBS       0x024u
#define MZ_REG_CNT_CB_FAIL   0x028u
#define MZ_REG_CNT_AXI_ERR   0x02Cu
#define MZ_REG_DRAIN_TAG(i)  (0x040u + 4u * (uint32_t)(i))

#define MZ_ID_VALUE          0x4D5A4C44u

#define MZ_CAPS_ENGINES(v)   ((v) & 0xFu)
#define MZ_CAPS_LANES(v)     ((((v) >> 4) & 0xFu) * 96u)
#define MZ_CAPS_LLR_W(v)     (((v) >> 8) & 0xFu)
#define MZ_CAPS_HARQ_W(v)    (((v) >> 12) & 0xFu)
#define MZ_CAPS_JOBS(v)      (((v) >> 16) & 0xFu)
#define MZ_CAPS_ENCODER      (1u << 20)

#define MZ_CTRL_STOP         (1u << 0)

#define MZ_STATUS_IDLE       (1u << 0)
#define MZ_STATUS_HELD       (1u << 1)
#define MZ_STATUS_CLOSED     (1u << 2)
#define MZ_STATUS_HELD_TAG(v) (((v) >> 8) & 0xFFu)

#define MZ_CMD_DISCARD       (1u << 0)
#define MZ_CMD_DRAIN_CLEAR   (1u << 1)
#define MZ_CMD_DRAIN_INDEX(i) (((uint32_t)(i) & 0x7u) << 8)

#define MZ_ERR_HALTED(v)     ((v) & 0xFFu)
#define MZ_ERR_HARQ_RD       (1u << 8)
#define MZ_ERR_HARQ_WR       (1u << 9)
#define MZ_ERR_DATA_WR       (1u << 10)
#define MZ_ERR_IN_RD         (1u << 11)

#define MZ_DRAIN_TAG(v)      ((v) & 0xFFu)
#define MZ_DRAIN_COUNT(v)    (((v) >> 16) & 0xFFFFu)
#define MZ_DRAIN_FOREVER     0xFFFFu

/* QUEUE REGISTERS */
#define MZ_NUM_QUEUES        8u
#define MZ_REG_QUEUE(q)      (0x100u + 0x40u * (uint32_t)(q))
#define MZ_RQ_SQ_BASE_LO     0x00u
#define MZ_RQ_SQ_BASE_HI     0x04u
#define MZ_RQ_SQ_SIZE        0x08u
#define MZ_RQ_SQ_HEAD        0x0Cu
#define MZ_RQ_SQ_TAIL        0x10u
#define MZ_RQ_CQ_BASE_LO     0x14u
#define MZ_RQ_CQ_BASE_HI     0x18u
#define MZ_RQ_CQ_SIZE        0x1Cu
#define MZ_RQ_CQ_HEAD        0x20u
#define MZ_RQ_CQ_TAIL        0x24u
#define MZ_RQ_CTRL           0x28u
#define MZ_RQ_STATUS         0x2Cu
#define MZ_RQ_IRQ_EN         0x30u

#define MZ_QCTRL_ENABLE      (1u << 0)
#define MZ_QCTRL_ABORT       (1u << 1)
#define MZ_QSTATUS_HALTED    (1u << 0)
#define MZ_QSTATUS_ABORT_DONE (1u << 1)
#define MZ_QSTATUS_BUSY      (1u << 2)
#define MZ_QSTATUS_RECORD_OUT (1u << 3)
#define MZ_QSTATUS_ERR(v)    (((v) >> 8) & 0xFFu)

/*
 * A write to SQ_BASE_LO/_HI or CQ_BASE_LO/_HI is taken only while ENABLE is 0
 * and BUSY is 0, and is otherwise refused with SLVERR, the register keeping its
 * value. A disabled queue takes no new job, so once both read 0 the base
 * writes that follow are taken. Size, SQ_HEAD and CQ_TAIL writes are ignored
 * with OKAY unless ENABLE is 0 and either BUSY is 0 or the queue is halted.
 * SQ_HEAD passes an entry once its descriptor beat is taken. An SQ_HEAD or
 * SQ_SIZE write that would be taken is still refused with SLVERR while a
 * descriptor fetch of the queue is in flight, which only a halted queue can
 * have. A CQ_TAIL or CQ_SIZE write that would be taken is refused with SLVERR
 * while a completion record of the queue is out (RECORD_OUT), which ends
 * within 16 cycles of that record's response, when CQ_TAIL moves or the queue
 * halts with code 2. Read CQ_TAIL again before the retry, since the record
 * may have landed.
 */
#define MZ_Q_BASE_WRITABLE(ctrl, status) \
    ((((ctrl) & MZ_QCTRL_ENABLE) == 0u) && (((status) & MZ_QSTATUS_BUSY) == 0u))
#define MZ_Q_RING_WRITABLE(ctrl, status) \
    ((((ctrl) & MZ_QCTRL_ENABLE) == 0u) && \
     ((((status) & MZ_QSTATUS_BUSY) == 0u) || (((status) & MZ_QSTATUS_HALTED) != 0u)))

#define MZ_QERR_FETCH        1u
#define MZ_QERR_COMPLETION   2u
#define MZ_QERR_RING_SIZE    3u

/* DESCRIPTOR, 64 BYTES */
#define MZ_OP_DECODE         0u
#define MZ_OP_ENCODE         1u

struct mz_desc {
    uint64_t harq_addr;
    uint64_t in_addr;       /* encoder input, or soft output of a decode job with SOFT_EN */
    uint64_t out_addr;
    uint64_t cbs_addr;
    uint32_t ctrl;          /* op, bg, flags, tag, iteration cap, early-decision limit */
    uint32_t shape;         /* zc, cover columns, code blocks */
    uint32_t kp_k;
    uint32_t f_ncb;
    uint32_t tbs_ea_count;
    uint32_t ea_eb;
    uint32_t qm_rv_offset_t0;
    uint32_t td_cookie;
};

#define MZ_D_OP(v)           ((uint32_t)(v) & 0x3u)
#define MZ_D_BG2             (1u << 2)
#define MZ_D_NEW_DATA        (1u << 3)
#define MZ_D_HARQ_EN         (1u << 4)
#define MZ_D_TERM_EN         (1u << 5)
#define MZ_D_ED_EN           (1u << 6)
#define MZ_D_SOFT_EN         (1u << 7)
#define MZ_D_TAG(v)          (((uint32_t)(v) & 0xFFu) << 8)
#define MZ_D_MAX_ITER(v)     (((uint32_t)(v) & 0xFFu) << 16)
#define MZ_D_ED_LIMIT(v)     (((uint32_t)(v) & 0xFFu) << 24)

#define MZ_D_ZC(v)           ((uint32_t)(v) & 0x1FFu)
#define MZ_D_HARQ_KEEP       (1u << 9)
#define MZ_D_CBG_EN          (1u << 10)
#define MZ_D_CBG_MAX(v)      (((uint32_t)(v) & 0xFu) << 12)
#define MZ_D_COVER_COLS(v)   (((uint32_t)(v) & 0x7Fu) << 16)
#define MZ_D_C(v)            (((uint32_t)(v) & 0xFFu) << 24)

#define MZ_D_KP(v)           ((uint32_t)(v) & 0xFFFFu)
#define MZ_D_K(v)            (((uint32_t)(v) & 0xFFFFu) << 16)
#define MZ_D_F(v)            ((uint32_t)(v) & 0xFFFFu)
#define MZ_D_NCB(v)          (((uint32_t)(v) & 0xFFFFu) << 16)
#define MZ_D_TBS(v)          ((uint32_t)(v) & 0xFFFFFFu)
#define MZ_D_EA_COUNT(v)     (((uint32_t)(v) & 0xFFu) << 24)
#define MZ_D_EA(v)           ((uint32_t)(v) & 0xFFFFu)
#define MZ_D_EB(v)           (((uint32_t)(v) & 0xFFFFu) << 16)
#define MZ_D_QM(v)           ((uint32_t)(v) & 0xFu)
#define MZ_D_RV(v)           (((uint32_t)(v) & 0x3u) << 4)
#define MZ_D_OFFSET(v)       (((uint32_t)(v) & 0x7u) << 8)
#define MZ_D_T0(v)           (((uint32_t)(v) & 0x3FFu) << 16)
#define MZ_D_TD(v)           ((uint32_t)(v) & 0xFFu)
#define MZ_D_CBGTI(v)        (((uint32_t)(v) & 0xFFu) << 8)
#define MZ_D_COOKIE(v)       (((uint32_t)(v) & 0xFFFFu) << 16)

#define MZ_DE_NONE           0u
#define MZ_DE_OP             1u
#define MZ_DE_ZC             2u
#define MZ_DE_K              3u
#define MZ_DE_FILLER         4u
#define MZ_DE_TBS            5u
#define MZ_DE_E              6u
#define MZ_DE_QM             7u
#define MZ_DE_ALIGN          8u
#define MZ_DE_TAG            9u
#define MZ_DE_NCB            10u
#define MZ_DE_ITER           11u
#define MZ_DE_KEEP           12u
#define MZ_DE_CBG_MAX        13u
#define MZ_DE_CBGTI_EMPTY    14u
#define MZ_DE_CBGTI_RANGE    15u
#define MZ_DE_CBG_EA_COUNT   16u

/* COMPLETION RECORD, 64 BYTES */
struct mz_cpl {
    uint32_t status_tag_cookie;
    uint32_t index_queue_desc_err;
    uint32_t counts_flags;
    uint32_t tb_crc;
    uint32_t iter_sum;
    uint32_t reserved[11];
};

#define MZ_ST_OK             0u
#define MZ_ST_DECODE_FAIL    1u
#define MZ_ST_DESC_ERR       2u
#define MZ_ST_ABORTED        3u
#define MZ_ST_WRITE_ERR      4u
#define MZ_ST_FETCH_ERR      5u
#define MZ_ST_IN_RD_ERR      6u

#define MZ_C_STATUS(v)       ((v) & 0xFFu)
#define MZ_C_TAG(v)          (((v) >> 8) & 0xFFu)
#define MZ_C_COOKIE(v)       (((v) >> 16) & 0xFFFFu)
#define MZ_C_SQ_INDEX(v)     ((v) & 0xFFFFu)
#define MZ_C_QUEUE(v)        (((v) >> 16) & 0x7u)
#define MZ_C_DESC_ERR(v)     (((v) >> 24) & 0xFFu)
#define MZ_C_NUM_CB(v)       ((v) & 0xFFu)
#define MZ_C_CB_PASSED(v)    (((v) >> 8) & 0xFFu)
#define MZ_C_MAX_ITER(v)     (((v) >> 16) & 0xFFu)
#define MZ_C_TB_CRC_OK       (1u << 24)
#define MZ_C_HARQ_RD_ERR     (1u << 25)
#define MZ_C_HARQ_WR_ERR     (1u << 26)
#define MZ_C_FALLBACK        (1u << 27)
#define MZ_C_DATA_WR_ERR     (1u << 28)
#define MZ_C_IN_RD_ERR       (1u << 29)
#define MZ_C_CBG_CTX_ERR     (1u << 30)
#define MZ_C_CBG_ACK(v)      (((v) >> 24) & 0xFFu)

/* CB STATUS RECORD, 16 BYTES */
struct mz_cbs {
    uint32_t flags_iter_index;
    uint32_t decided_sum;
    uint32_t app_writes;
    uint32_t crc_ed_iter;
};

#define MZ_S_PASS            (1u << 0)
#define MZ_S_CRC_OK          (1u << 1)
#define MZ_S_SYN_ZERO        (1u << 2)
#define MZ_S_FALLBACK        (1u << 3)
#define MZ_S_HARQ_RD_ERR     (1u << 4)
#define MZ_S_HARQ_WR_ERR     (1u << 5)
#define MZ_S_ITER(v)         (((v) >> 8) & 0xFFu)
#define MZ_S_CB_INDEX(v)     (((v) >> 16) & 0xFFFFu)
#define MZ_S_CB_CRC(v)       ((v) & 0xFFFFFFu)
#define MZ_S_ED_ITER(v)      (((v) >> 24) & 0xFFu)

/* CBG CONTEXT RECORD, 64 BYTES AT CBS_ADDR + 64 CEIL(C/4) */
struct mz_cbg_ctx {
    uint32_t c_m;           /* C, M */
    uint32_t tbs;
    uint32_t group[8];      /* transport-block CRC term, passed count */
    uint32_t reserved[6];
};

#define MZ_X_C(v)            ((v) & 0xFFu)
#define MZ_X_M(v)            (((v) >> 8) & 0xFu)
#define MZ_X_TBS(v)          ((v) & 0xFFFFFFu)
#define MZ_X_TERM(v)         ((v) & 0xFFFFFFu)
#define MZ_X_PASSED(v)       (((v) >> 24) & 0xFFu)
#define MZ_CBG_CTX_ADDR(cbs_addr, c) ((cbs_addr) + 64u * (((uint64_t)(c) + 3u) / 4u))

/* HARQ AREA STRIDE */
#define MZ_HARQ_STRIDE(ncb)  ((((uint32_t)(ncb)) + 63u) & ~63u)

#endif
