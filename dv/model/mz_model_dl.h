#ifndef MZ_MODEL_DL_H
#define MZ_MODEL_DL_H

#include <stdint.h>

#include "mz_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MZ_ST_ABORTED 3
#define MZ_ST_IN_RD_ERR 6

/* SEGMENTATION (TS 38.212 section 5.2.2)
 * Gives MZ_ERR_ARG when the transport block does not split into equal code
 * blocks of whole bytes, which the descriptor check requires. */
typedef struct {
    int c;
    int kp;
    int k;
    int zc;
    int f;
} mz_seg;

int mz_segment(int tbs, int bg, mz_seg *seg);

/* RATE MATCHING (one code block)
 * cw holds the code word c of cols * Zc bits, one bit a byte, with d_n = c_(n+2Zc).
 * f receives the E rate-matched bits in transmission order. */
typedef struct {
    int bg;  /* 1 or 2 */
    int zc;
    int kp;
    int k;
    int ncb;
    int e;
    int qm;
    int rv;
} mz_rm_cfg;

int mz_rate_match(const mz_rm_cfg *cfg, const uint8_t *cw, uint8_t *f);

/* Circular-buffer positions k_t of e_0 .. e_(E-1), for coverage */
int mz_rm_positions(const mz_rm_cfg *cfg, int *positions);

/* ENCODE JOB
 * The transport block bytes are those software placed at IN_ADDR. mz_enc_job_run
 * gives the output bytes (G bits packed, last byte padded with zeros) and the
 * completion record. The error flags stand for the memory model's injections. */
typedef struct {
    /* inputs */
    mz_params params;
    uint8_t desc_bytes[64];
    int queue;
    int sq_index;
    int in_rd_err;       /* an encoder input read was answered with an error */
    int data_wr_err;     /* an output write was answered with an error */
    uint8_t *tb;
    int tb_len;

    /* outputs */
    mz_desc desc;
    int desc_err;
    int c;
    long g;
    uint8_t *out;        /* ceil(G / 8) bytes */
    int out_len;
    uint32_t tb_crc;
    int cover_cols;      /* leading code-word columns holding a transmitted bit */
    uint8_t cpl[64];
    int cbg_en;
    int cbg_max;         /* N */
    int cbgti;
    int scheduled;       /* C', blocks encoded and written */
    uint8_t block_scheduled[256];
    long block_first_bit[256]; /* output bit of f_0 of a scheduled block, -1 otherwise */
} mz_enc_job;

void mz_enc_job_init(mz_enc_job *job);
void mz_enc_job_free(mz_enc_job *job);
int mz_enc_job_set_tb(mz_enc_job *job, int offset, int value);
int mz_enc_job_run(mz_enc_job *job); /* completion STATUS, or a negative error */

/* CODE-BLOCK GROUPS (TS 38.214 section 5.1.7.1)
 * Group of block r for C blocks and N = CBG_MAX, and the descriptor codes 13 to 16, which
 * come right after code 5 (0 when every CBG check holds or CBG_EN is clear). */
int mz_cbg_group(int c, int n, int r);
int mz_cbg_check(const mz_desc *d, int cbg_en, int cbg_max, int cbgti);

/* Code word r of a checked descriptor over the transport block bytes (cols * Zc bits) */
int mz_enc_codeword(const mz_desc *d, const uint8_t *tb, int r, uint8_t *cw);

/* CHANNEL
 * BPSK (Qm 1) or QPSK (Qm 2) over AWGN at Es/N0 = snr_db, with the LLR scaled so
 * that a noiseless bit reads +-amplitude (positive favours 0), rounded and
 * saturated to 8 bits. A negative snr_db gives the noiseless LLRs. */
int mz_channel_llr(const uint8_t *bits, int n, int qm, double snr_db, int amplitude, uint32_t seed,
                   int8_t *llr);

/* DPI-C, ENCODE JOBS
 *  mz_dpi_enc_reset()                 drop every input and output of the encode job
 *  mz_dpi_enc_set_desc(i, word)       descriptor bytes 4i to 4i+3, little-endian, i < 16
 *  mz_dpi_enc_set_ring(queue, index)  QUEUE and SQ_INDEX of the record
 *  mz_dpi_enc_set_tb(offset, value)   transport block byte at IN_ADDR + offset
 *  mz_dpi_enc_set_in_rd_err()         an encoder input read fails
 *  mz_dpi_enc_set_data_wr_err()       an output write fails
 *  mz_dpi_enc_run()                   run; returns STATUS or a negative error
 *  mz_dpi_enc_desc_err()              descriptor error code, 0 if none
 *  mz_dpi_enc_g()                     G, the output bits
 *  mz_dpi_enc_out_len()               bytes written at OUT_ADDR, ceil(G / 8)
 *  mz_dpi_enc_out_byte(i)             output byte i (0 to 255)
 *  mz_dpi_enc_cover_cols()            COVER_COLS a decode of the output would use
 *  mz_dpi_enc_cpl_word(w)             word w (< 16) of the completion record
 *  mz_dpi_enc_scheduled()             C', the blocks encoded and written
 *  mz_dpi_enc_block_first_bit(r)      output bit of f_0 of block r, -1 when it is not scheduled
 *  mz_dpi_cbg_group(c, n, r)          code-block group of block r
 *
 *  mz_dpi_segment(tbs, bg, field)    segmentation of TBS (bg 0 BG1, 1 BG2): field 0 C, 1 K', 2 K,
 *                                     3 Zc, 4 F; negative when it does not split evenly
 *
 * DPI-C, CODE-WORD SYNDROME (testbench monitor)
 * The encoder writes the columns of d, so the punctured columns c_0 to c_(2Zc-1)
 * come from the model's code word of the same block.
 *  mz_dpi_cw_job_reset()              drop the job the code words are taken from
 *  mz_dpi_cw_job_desc(i, word)        its descriptor bytes 4i to 4i+3, i < 16
 *  mz_dpi_cw_job_tb(offset, value)    its transport block byte at IN_ADDR + offset
 *  mz_dpi_cw_begin(r)                 clear the written code word and encode block r of the job
 *  mz_dpi_cw_put(col, chunk, value)   bits z = 32 chunk .. 32 chunk + 31 (z < Zc) of column col of d
 *  mz_dpi_cw_syndrome()               unsatisfied checks over every row of the punctured columns
 *                                     followed by the written d, or a negative error
 *  mz_dpi_cw_differences()            bits of the written d that differ from the model's
 *
 * DPI-C, CHANNEL
 *  mz_dpi_chan_reset()                drop the bits
 *  mz_dpi_chan_push(bit)              append a transmitted bit
 *  mz_dpi_chan_run(qm, snr_centi_db, amplitude, seed)  make the LLRs (snr below 0: noiseless)
 *  mz_dpi_chan_llr(i)                 LLR of bit i (-128 to 127)
 */
int mz_dpi_enc_reset(void);
int mz_dpi_enc_set_desc(int i, int word);
int mz_dpi_enc_set_ring(int queue, int sq_index);
int mz_dpi_enc_set_tb(int offset, int value);
int mz_dpi_enc_set_in_rd_err(void);
int mz_dpi_enc_set_data_wr_err(void);
int mz_dpi_enc_run(void);
int mz_dpi_enc_desc_err(void);
int mz_dpi_enc_g(void);
int mz_dpi_enc_out_len(void);
int mz_dpi_enc_out_byte(int i);
int mz_dpi_enc_cover_cols(void);
int mz_dpi_enc_cpl_word(int w);
int mz_dpi_enc_scheduled(void);
int mz_dpi_enc_block_first_bit(int r);
int mz_dpi_cbg_group(int c, int n, int r);
int mz_dpi_segment(int tbs, int bg, int field);
int mz_dpi_cw_job_reset(void);
int mz_dpi_cw_job_desc(int i, int word);
int mz_dpi_cw_job_tb(int offset, int value);
int mz_dpi_cw_begin(int r);
int mz_dpi_cw_put(int col, int chunk, int value);
int mz_dpi_cw_syndrome(void);
int mz_dpi_cw_differences(void);
int mz_dpi_chan_reset(void);
int mz_dpi_chan_push(int bit);
int mz_dpi_chan_run(int qm, int snr_centi_db, int amplitude, int seed);
int mz_dpi_chan_llr(int i);

#ifdef __cplusplus
}
#endif

#endif
