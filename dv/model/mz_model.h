#ifndef MZ_MODEL_H
#define MZ_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define MZ_MAX_ZC 384
#define MZ_MAX_COLS 68
#define MZ_MAX_ROWS 46
#define MZ_MAX_BITS (MZ_MAX_COLS * MZ_MAX_ZC)
#define MZ_MAX_E 32768
#define MZ_MAX_ITER 255
#define MZ_SETS 8
#define MZ_DEPTH 6     /* last read issue to first write issue of a sub-layer */
#define MZ_DRAIN_GAP 2 /* last write to next first read at a checked iteration boundary */
#define MZ_Q_BANKS 3   /* sub-layer u reuses the Q bank of sub-layer u - 3 */

/* CRC SELECT */
#define MZ_CRC24A 0
#define MZ_CRC24B 1
#define MZ_CRC16 2

/* ERRORS (negative returns) */
#define MZ_ERR_TABLE -1    /* base-graph table file missing or malformed */
#define MZ_ERR_ARG -2      /* argument out of range */
#define MZ_ERR_STATE -3    /* call out of order (no configuration, no run) */
#define MZ_ERR_NODATA -4   /* fewer LLRs pushed for a code block than its E */
#define MZ_ERR_MEMORY -5
#define MZ_ERR_UNSUPPORTED -6 /* an encode job given to the decode job model (see mz_model_dl.h) */

/* COMPLETION STATUS AND DESCRIPTOR ERROR CODES */
#define MZ_ST_OK 0
#define MZ_ST_DECODE_FAIL 1
#define MZ_ST_DESC_ERR 2
#define MZ_ST_WRITE_ERR 4

/* BASE GRAPH
 * The table is a text file written by dv/py/mz_vectors.py (command "tables").
 * An edge line is "bg row column V0 ... V7", bg 1 or 2, in increasing column
 * order within a row, so edge e of a row is its e-th entry. An order line is
 * "rd bg row e0 ... e(d-1)" or "wr bg row ...", the edge read or written at
 * each position of the row's sub-layers, and every row has both. Lines
 * starting with '#' are ignored. mz_bg_load(NULL) takes the path from the
 * environment variable MZ_BG_TABLES, then build/model/mz_bg_tables.txt.
 * Loading is done once. */
int mz_bg_load(const char *path);
int mz_bg_loaded(void);
int mz_lifting_set(int zc);              /* set index of Zc, -1 if not a lifting size */
int mz_bg_rows(int bg);                  /* bg 1 or 2: 46 or 42 */
int mz_bg_cols(int bg);                  /* 68 or 52 */
int mz_bg_kb(int bg);                    /* 22 or 10 */
int mz_bg_degree(int bg, int row);
int mz_bg_edge_col(int bg, int row, int edge);
int mz_bg_edge_shift(int bg, int row, int edge, int zc); /* V(set of Zc) mod Zc */
int mz_bg_read_order(int bg, int row, int k);  /* edge read at position k */
int mz_bg_write_order(int bg, int row, int k); /* edge written at position k */

/* CRC
 * Bit-serial register starting at zero over bits[0..n-1] (one bit per byte).
 * Over a message followed by its CRC bits the remainder is zero. */
int mz_crc_len(int sel);
uint32_t mz_crc(int sel, const uint8_t *bits, int n);

/* RATE RECOVERY AND COMBINING (one code block) */
/* Circular-buffer position carrying f_j, for j < E (bit selection with laps, then
 * the Qm interleave). Returns 0 or MZ_ERR_ARG. */
int mz_select_positions(int bg, int zc, int kp, int k, int ncb, int rv, int e, int qm, int *position);

typedef struct {
    int bg;       /* 1 or 2 */
    int zc;
    int kp;       /* K' */
    int k;        /* K */
    int ncb;
    int e;
    int qm;
    int rv;
    int llr_w;
    int harq_w;
    int harq_en;
    int new_data;
    int rd_err;   /* stored buffer read failed: stored values are zero */
} mz_rr_cfg;

int mz_k0(int bg, int zc, int ncb, int rv);
int mz_harq_stride(int ncb);
int mz_sat(int value, int width);        /* symmetric to +-(2^(width-1) - 1) */

/* llr: E received bytes (f order). stored: NCB bytes or NULL when not read.
 * Outputs (any may be NULL): combined[NCB] and covered[NCB], harq_image[stride]
 * (the write-back bytes, filler and tail zero), dec_in[cols * Zc]. */
int mz_rate_recover(const mz_rr_cfg *cfg, const int8_t *llr, const int8_t *stored,
                    int16_t *combined, uint8_t *covered, int8_t *harq_image, int16_t *dec_in);

/* DECODER (one code block) */
typedef struct {
    int bg;          /* 1 or 2 */
    int zc;
    int kp;
    int crc_sel;
    int max_iter;
    int term_en;
    int ed_en;
    int ed_limit;
    int t0;
    int td;
    int offset;
    int cover_cols;
    int harq_w;
    int lanes;
} mz_dec_cfg;

typedef struct {
    int pass;
    int crc_ok;
    int syn_zero;
    int fallback;
    int iterations;     /* both passes */
    int ed_iterations;
    uint32_t crc_rem;
    uint32_t app_writes;
    uint32_t decided_sum;
    int layers;         /* decoded rows */
    uint8_t hard[MZ_MAX_BITS];
    int16_t app[MZ_MAX_BITS];   /* final APP values, +-A for a bit still decided */
    /* schedule figures; a reload fallback is timed from a start of its own */
    int sched_iters;
    int iter_start[MZ_MAX_ITER];
    int iter_cycles[MZ_MAX_ITER];
    int iter_last_write[MZ_MAX_ITER];
    int iter_reads[MZ_MAX_ITER];
    int iter_passed[MZ_MAX_ITER];     /* iteration rule met */
    uint32_t iter_writes[MZ_MAX_ITER]; /* APP lane writes of the iteration */
    uint32_t iter_decided[MZ_MAX_ITER];/* decided bits at its end (early-decision pass) */
    /* statistics of the early-decision pass, read only by the testbenches */
    uint32_t reenables;     /* decided bits re-enabled by an unsatisfied check */
    uint32_t overturned;    /* re-enabled bits whose hard decision at the end of the pass
                               differs from the value they were decided with */
    int ed_end;             /* how the pass ended: 0 pass or cap, 1 CRC mismatch, 2 ED_LIMIT */
    uint32_t fallback_reenables; /* decided bits carried into a continued fallback */
} mz_dec_result;

int mz_dec_layers(int bg, int cover_cols);
int mz_dec_passes(int zc, int lanes);    /* P, or MZ_ERR_ARG when Zc exceeds 4 LANES */
int mz_dec_check_cfg(const mz_dec_cfg *cfg);

/* llr: decoder input of codeword bits 0..cols*Zc-1 at HARQ_W bits */
int mz_decode(const mz_dec_cfg *cfg, const int16_t *llr, mz_dec_result *res);

/* Cycle figures of one pass of n iterations (gated: termination or early
 * decision on), with the read and write orders of the table. Arrays take n
 * entries. Returns 0 or an error. */
int mz_schedule(int bg, int zc, int lanes, int layers, int n, int gated,
                int *start, int *cycles, int *last_write, int *reads);

/* Syndrome of rows 0..layers-1 over hard bits: number of unsatisfied checks */
int mz_syndrome(int bg, int zc, int layers, const uint8_t *hard);

/* Systematic encoder over all rows: msg[K] (filler as 0) to cw[cols * Zc] */
int mz_ldpc_encode(int bg, int zc, const uint8_t *msg, uint8_t *cw);

/* JOB LEVEL
 * A job is given by its 64-byte descriptor, the LLR packets of its code blocks,
 * the bytes of its HARQ area (code block r at offset r S, S the stride) and the
 * error injections that the memory model applies. mz_job_run gives the
 * transport block bytes, the CB status records, the HARQ write-back image and
 * the completion record. */
typedef struct {
    uint64_t harq_addr, in_addr, out_addr, cbs_addr;
    int op, bg, new_data, harq_en, harq_keep, soft_en, term_en, ed_en;
    int tag, max_iter, ed_limit, zc, cover_cols, c;
    int kp, k, f, ncb, tbs, ea_count, ea, eb, qm, rv, offset, t0, td, cookie;
    int cbg_en, cbg_max, cbgti;
} mz_desc;

/* CODE-BLOCK GROUPS
 * Groups of C blocks under CBG_MAX = n (TS 38.214 section 6.1.5.1): M = min(n, C) groups, group m
 * holding size[m] blocks from first[m]. Returns M, or MZ_ERR_ARG. */
int mz_cbg_groups(int c, int n, int *first, int *size);
/* Scheduled blocks of a descriptor (every block without CBG_EN): sched[r] is 1 for a scheduled
 * block, j_of[r] its index j among them (-1 otherwise). Returns C'. Either array may be NULL. */
int mz_cbg_schedule(const mz_desc *d, uint8_t *sched, int *j_of);
/* TB CRC term of a block: its remainder p (over its K' - L bits) times x^(zeros) mod g */
uint32_t mz_crc_shift(int sel, uint32_t p, long long zeros);

typedef struct {
    int llr_w;            /* 6 to 8 */
    int harq_w;           /* 6 to 8 */
    int lanes;            /* P of the cycle figures and of APP_WRITES */
    int encoder_present;  /* OP = 1 passes check 1 only when set */
} mz_params;

typedef struct {
    /* inputs */
    mz_params params;
    uint8_t desc_bytes[64];
    int tag_in_use;         /* a live uplink job or drain entry holds TAG (check 9) */
    int queue;
    int sq_index;
    int data_wr_err;        /* a data or CB status write was answered with an error */
    uint8_t *harq_rd_err;   /* per code block, 256 entries */
    uint8_t *harq_wr_err;
    int8_t *packet[256];    /* LLR bytes of code block r */
    int packet_len[256];
    int packet_cap[256];
    int8_t *stored;         /* HARQ area bytes, stored_len of them, zero beyond */
    int stored_len;
    uint8_t ctx_in[64];     /* bytes at the context address when the job reads them */
    int ctx_rd_err;         /* the context read is answered with an error */
    int aborted;            /* the job is aborted after its context read (status 3) */

    /* outputs */
    mz_desc desc;
    int desc_err;
    int c;                  /* code blocks with records, 0 on a descriptor error */
    int stride;
    uint8_t *tb;            /* TBS / 8 bytes */
    int tb_len;
    uint8_t *cbs;           /* 16 bytes per code block */
    int8_t *harq_image;     /* C S bytes when HARQ_EN without HARQ_KEEP, else none */
    int harq_len;
    uint8_t *soft;          /* G bytes at IN_ADDR when SOFT_EN, else none */
    int soft_len;
    uint8_t cpl[64];
    /* code-block groups; without CBG_EN every block is scheduled and no context is touched */
    int cprime;             /* scheduled blocks */
    uint8_t scheduled[256]; /* per r: packet, HARQ area, hard bits, CB status record written */
    uint8_t *tb_written;    /* per TB byte: written by the job */
    int groups;             /* M */
    int ctx_read;           /* the job reads its context */
    int ctx_err;            /* the read failed or its header did not match */
    int ctx_written;        /* the job writes its context (last write, after any rewrite) */
    uint64_t ctx_addr;      /* CBS_ADDR + 64 ceil(C/4) */
    uint8_t ctx_out[64];
} mz_job;

void mz_desc_parse(const uint8_t bytes[64], mz_desc *d);
int mz_desc_check(const mz_desc *d, const mz_params *p, int tag_in_use); /* 0 or code 1..16 */
void mz_put_field(uint8_t *bytes, int lsb, int width, uint64_t value); /* bit lsb of byte lsb/8 up */
/* STATUS, TAG, COOKIE, SQ_INDEX, QUEUE and DESC_ERR of a record, every other bit zero */
void mz_completion_head(uint8_t cpl[64], const mz_desc *d, int sq_index, int queue, int desc_err, int status);
void mz_job_init(mz_job *job);
void mz_job_free(mz_job *job);
int mz_job_push_llr(mz_job *job, int r, int value);
int mz_job_set_stored(mz_job *job, int offset, int value);
int mz_job_run(mz_job *job);  /* completion STATUS, or a negative error */
/* The packet of code block r is pushed as packet r, also in a CBG job. A CBG job that reads its
 * context takes ctx_in (or a read error), and ctx_out is the context left in memory. A data write
 * error empties the carried groups of that context and clears them in CBG_ACK. An aborted job
 * gives the status-3 record and the context with its carried groups emptied. */

/* DPI-C, ENGINE LEVEL (scalar arguments, int results; errors are negative)
 *  mz_dpi_dec_reset()                      clear the engine-level state
 *  mz_dpi_dec_cfg(bg, zc, kp, crc_sel, max_iter, term_en, ed_en, ed_limit,
 *                 t0, td, offset, cover_cols, harq_w, lanes)
 *                                          set up one decode (bg 0 BG1, 1 BG2)
 *  mz_dpi_dec_set_llr(n, value)            decoder input of bit n at HARQ_W bits
 *  mz_dpi_dec_run()                        decode
 *  mz_dpi_dec_hard(n)                      hard decision of bit n < K' (any n < cols Zc is taken)
 *  mz_dpi_dec_result(field)                0 pass, 1 crc_ok, 2 syn_zero, 3 fallback,
 *                                          4 iterations, 5 ed_iterations, 6 CRC remainder,
 *                                          7 app_writes, 8 decided_sum, 9 iterations with
 *                                          cycle figures, 10 decoded rows, 11 re-enables,
 *                                          12 overturned decisions, 13 end of the early-decision
 *                                          pass (0 pass or cap, 1 CRC mismatch, 2 ED_LIMIT),
 *                                          14 bits re-enabled by a continued fallback
 *  mz_dpi_dec_iter_start(i)                first read issue of iteration i from S_0 of its pass
 *  mz_dpi_dec_iter_cycles(i)               cycle count of iteration i
 *  mz_dpi_dec_iter_last_write(i)           last write issue of iteration i from S_0 of its pass
 *  mz_dpi_dec_iter_app_writes(i)           APP lane writes of iteration i
 *  mz_dpi_dec_iter_passed(i)               1 when iteration i met the iteration rule
 *  mz_dpi_dec_soft(k, llr_w)               soft value of circular-buffer position k < (cols - 2) Zc,
 *                                          sat_W(APP(2Zc + k) - D(2Zc + k)) at W = llr_w (2 to 8),
 *                                          D as given by mz_dpi_dec_set_llr, returned as the byte
 *                                          of its 8-bit sign extension (0 to 255)
 */
int mz_dpi_dec_reset(void);
int mz_dpi_dec_cfg(int bg, int zc, int kp, int crc_sel, int max_iter, int term_en, int ed_en,
                   int ed_limit, int t0, int td, int offset, int cover_cols, int harq_w, int lanes);
int mz_dpi_dec_set_llr(int n, int value);
int mz_dpi_dec_run(void);
int mz_dpi_dec_hard(int n);
int mz_dpi_dec_result(int field);
int mz_dpi_dec_iter_start(int i);
int mz_dpi_dec_iter_cycles(int i);
int mz_dpi_dec_iter_last_write(int i);
int mz_dpi_dec_iter_app_writes(int i);
int mz_dpi_dec_iter_passed(int i);
int mz_dpi_dec_soft(int k, int llr_w);

/* DPI-C, JOB LEVEL
 *  mz_dpi_job_reset()                      drop every input and output of the job
 *  mz_dpi_job_params(llr_w, harq_w, lanes, encoder_present)  build parameters (defaults 8, 8, 384, 1)
 *  mz_dpi_job_set_desc(i, word)            descriptor bytes 4i to 4i+3, little-endian, i < 16
 *  mz_dpi_job_set_ring(queue, sq_index)    QUEUE and SQ_INDEX of the completion record
 *  mz_dpi_job_set_tag_in_use(flag)         TAG is held by a live uplink job or drain entry
 *  mz_dpi_job_push_llr(r, value)           append LLR byte (-128..127) to the packet of code block r
 *  mz_dpi_job_set_stored(offset, value)    HARQ area byte at HARQ_ADDR + offset (unset bytes are 0)
 *  mz_dpi_job_set_harq_rd_err(r)           the stored-buffer read of code block r fails
 *  mz_dpi_job_set_harq_wr_err(r)           a write-back burst of code block r fails
 *  mz_dpi_job_set_data_wr_err()            a data or CB status write fails
 *  mz_dpi_job_run()                        run; returns STATUS or a negative error
 *  mz_dpi_job_desc_err()                   descriptor error code, 0 if none
 *  mz_dpi_job_out_len()                    bytes written at OUT_ADDR (TBS/8, 0 on an error)
 *  mz_dpi_job_out_byte(i)                  byte i of the decoded transport block (0 to 255)
 *  mz_dpi_job_num_cbs()                    CB status records written
 *  mz_dpi_job_cbs_word(r, w)               word w (< 4) of the CB status record of code block r
 *  mz_dpi_job_harq_len()                   bytes written at HARQ_ADDR (C S, 0 without HARQ_EN or
 *                                          with HARQ_KEEP)
 *  mz_dpi_job_harq_byte(i)                 write-back byte at HARQ_ADDR + i (0 to 255)
 *  mz_dpi_job_cpl_word(w)                  word w (< 16) of the completion record
 *  mz_dpi_job_soft_len()                   bytes written at IN_ADDR (G with SOFT_EN, else 0, and 0
 *                                          on a descriptor error)
 *  mz_dpi_job_soft_byte(i)                 soft output byte at IN_ADDR + i (0 to 255)
 *  mz_dpi_job_set_ctx(i, word)             context bytes 4i to 4i+3 as read from memory, i < 16
 *  mz_dpi_job_set_ctx_rd_err()             the context read fails
 *  mz_dpi_job_set_abort()                  the job is aborted after its context read
 *  mz_dpi_job_scheduled(r)                 1 when code block r is scheduled (packet, HARQ area,
 *                                          hard bits and CB status record)
 *  mz_dpi_job_cprime()                     scheduled blocks C'
 *  mz_dpi_job_out_written(i)               1 when the job writes transport block byte i
 *  mz_dpi_job_ctx_read()                   1 when the job reads its context
 *  mz_dpi_job_ctx_written()                1 when the job writes its context
 *  mz_dpi_job_ctx_word(w)                  word w (< 16) of the context left in memory
 *  mz_dpi_cbg_group_of(c, n, r)            group of code block r under CBG_MAX n, C = c
 *  mz_dpi_cbg_groups(c, n)                 M
 */
int mz_dpi_job_reset(void);
int mz_dpi_job_params(int llr_w, int harq_w, int lanes, int encoder_present);
int mz_dpi_job_set_desc(int i, int word);
int mz_dpi_job_set_ring(int queue, int sq_index);
int mz_dpi_job_set_tag_in_use(int flag);
int mz_dpi_job_push_llr(int r, int value);
int mz_dpi_job_set_stored(int offset, int value);
int mz_dpi_job_set_harq_rd_err(int r);
int mz_dpi_job_set_harq_wr_err(int r);
int mz_dpi_job_set_data_wr_err(void);
int mz_dpi_job_run(void);
int mz_dpi_job_desc_err(void);
int mz_dpi_job_out_len(void);
int mz_dpi_job_out_byte(int i);
int mz_dpi_job_num_cbs(void);
int mz_dpi_job_cbs_word(int r, int w);
int mz_dpi_job_harq_len(void);
int mz_dpi_job_harq_byte(int i);
int mz_dpi_job_cpl_word(int w);
int mz_dpi_job_soft_len(void);
int mz_dpi_job_soft_byte(int i);
int mz_dpi_job_set_ctx(int i, int word);
int mz_dpi_job_set_ctx_rd_err(void);
int mz_dpi_job_set_abort(void);
int mz_dpi_job_scheduled(int r);
int mz_dpi_job_cprime(void);
int mz_dpi_job_out_written(int i);
int mz_dpi_job_ctx_read(void);
int mz_dpi_job_ctx_written(void);
int mz_dpi_job_ctx_word(int w);
int mz_dpi_cbg_group_of(int c, int n, int r);
int mz_dpi_cbg_groups(int c, int n);

/* JOB WITH GIVEN BLOCK RESULTS
 * mz_job_run without rate recovery or decoding, for a bench that drives each block's result
 * itself: a scheduled block r has given[r] set, its pass flag, its iterations and partial[r], the
 * remainder of the TB CRC over its K' - L payload bits. Grouping, the context read, the merge,
 * the context left in memory and the record follow mz_job_run. The record's HARQ and FALLBACK
 * flags are zero, and no buffer or CB status record is written. Returns STATUS or a negative
 * error. */
int mz_job_tally(mz_job *job, const uint8_t *given, const int *pass, const int *iter, const uint32_t *partial);

/* DPI-C, JOB WITH GIVEN BLOCK RESULTS
 *  mz_dpi_job_set_block(r, pass, iter, partial)  result of scheduled block r
 *  mz_dpi_job_tally()                      mz_job_tally over the job and the results given since the
 *                                          last tally; returns STATUS or a negative error. The job's
 *                                          outputs are then read as after mz_dpi_job_run
 *  mz_dpi_job_block_e(j)                   E of scheduled block j (after a run or tally)
 *  mz_dpi_job_soft_offset(j)               byte offset of the soft output of scheduled block j from
 *                                          IN_ADDR, the sum of E over scheduled blocks 0 to j - 1
 *  mz_dpi_cbg_block_of(c, n, cbgti, j)     r of the j-th scheduled block, C = c, CBG_MAX n (0 for a
 *                                          job without CBG_EN), or MZ_ERR_ARG when j is not below C'
 */
int mz_dpi_job_set_block(int r, int pass, int iter, int partial);
int mz_dpi_job_tally(void);
int mz_dpi_job_block_e(int j);
int mz_dpi_job_soft_offset(int j);
int mz_dpi_cbg_block_of(int c, int n, int cbgti, int j);

#ifdef __cplusplus
}
#endif

#endif
