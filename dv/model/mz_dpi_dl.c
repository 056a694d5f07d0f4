#include "mz_model_dl.h"

#include <stdlib.h>
#include <string.h>

/* ENCODE JOBS */

static mz_enc_job enc_job;
static int enc_ready;
static int enc_ran;

static mz_enc_job *current_job(void)
{
    if (!enc_ready) {
        mz_enc_job_init(&enc_job);
        enc_ready = 1;
    }
    return &enc_job;
}

int mz_dpi_enc_reset(void)
{
    current_job();
    mz_enc_job_free(&enc_job);
    mz_enc_job_init(&enc_job);
    enc_ran = 0;
    return 0;
}

int mz_dpi_enc_set_desc(int i, int word)
{
    mz_enc_job *job = current_job();
    if (i < 0 || i > 15)
        return MZ_ERR_ARG;
    for (int b = 0; b < 4; b++)
        job->desc_bytes[4 * i + b] = (uint8_t)((unsigned)word >> (8 * b));
    return 0;
}

int mz_dpi_enc_set_ring(int queue, int sq_index)
{
    mz_enc_job *job = current_job();
    if (queue < 0 || queue > 7 || sq_index < 0 || sq_index > 65535)
        return MZ_ERR_ARG;
    job->queue = queue;
    job->sq_index = sq_index;
    return 0;
}

int mz_dpi_enc_set_tb(int offset, int value) { return mz_enc_job_set_tb(current_job(), offset, value); }

int mz_dpi_enc_set_in_rd_err(void)
{
    current_job()->in_rd_err = 1;
    return 0;
}

int mz_dpi_enc_set_data_wr_err(void)
{
    current_job()->data_wr_err = 1;
    return 0;
}

int mz_dpi_enc_run(void)
{
    int status = mz_enc_job_run(current_job());
    enc_ran = status >= 0;
    return status;
}

int mz_dpi_enc_desc_err(void) { return enc_ran ? enc_job.desc_err : MZ_ERR_STATE; }

int mz_dpi_enc_g(void) { return enc_ran ? (int)enc_job.g : MZ_ERR_STATE; }

int mz_dpi_enc_out_len(void) { return enc_ran ? enc_job.out_len : MZ_ERR_STATE; }

int mz_dpi_enc_out_byte(int i)
{
    if (!enc_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= enc_job.out_len) ? MZ_ERR_ARG : enc_job.out[i];
}

int mz_dpi_enc_cover_cols(void) { return enc_ran ? enc_job.cover_cols : MZ_ERR_STATE; }

int mz_dpi_enc_cpl_word(int w)
{
    uint32_t word = 0;
    if (!enc_ran)
        return MZ_ERR_STATE;
    if (w < 0 || w > 15)
        return MZ_ERR_ARG;
    for (int b = 0; b < 4; b++)
        word |= (uint32_t)enc_job.cpl[4 * w + b] << (8 * b);
    return (int)word;
}

int mz_dpi_enc_scheduled(void) { return enc_ran ? enc_job.scheduled : MZ_ERR_STATE; }

int mz_dpi_enc_block_first_bit(int r)
{
    if (!enc_ran)
        return MZ_ERR_STATE;
    return (r < 0 || r > 255) ? MZ_ERR_ARG : (int)enc_job.block_first_bit[r];
}

int mz_dpi_cbg_group(int c, int n, int r) { return mz_cbg_group(c, n, r); }

int mz_dpi_segment(int tbs, int bg, int field)
{
    mz_seg seg;
    int status = mz_segment(tbs, bg + 1, &seg);
    if (status)
        return status;
    switch (field) {
    case 0: return seg.c;
    case 1: return seg.kp;
    case 2: return seg.k;
    case 3: return seg.zc;
    case 4: return seg.f;
    default: return MZ_ERR_ARG;
    }
}

/* CODE-WORD SYNDROME */

static mz_enc_job cw_job;
static int cw_job_ready;
static uint8_t cw_bits[MZ_MAX_BITS];
static uint8_t cw_model[MZ_MAX_BITS];
static int cw_bg;
static int cw_zc;

int mz_dpi_cw_job_reset(void)
{
    if (cw_job_ready)
        mz_enc_job_free(&cw_job);
    mz_enc_job_init(&cw_job);
    cw_job_ready = 1;
    cw_bg = 0;
    return 0;
}

int mz_dpi_cw_job_desc(int i, int word)
{
    if (!cw_job_ready)
        return MZ_ERR_STATE;
    if (i < 0 || i > 15)
        return MZ_ERR_ARG;
    for (int b = 0; b < 4; b++)
        cw_job.desc_bytes[4 * i + b] = (uint8_t)((unsigned)word >> (8 * b));
    return 0;
}

int mz_dpi_cw_job_tb(int offset, int value)
{
    if (!cw_job_ready)
        return MZ_ERR_STATE;
    return mz_enc_job_set_tb(&cw_job, offset, value);
}

int mz_dpi_cw_begin(int r)
{
    mz_desc *d = &cw_job.desc;
    int status, code;
    if (!cw_job_ready)
        return MZ_ERR_STATE;
    if (!mz_bg_loaded() && mz_bg_load(NULL))
        return MZ_ERR_TABLE;
    mz_desc_parse(cw_job.desc_bytes, d);
    code = mz_desc_check(d, &cw_job.params, 0);
    if (d->op != 1 || (code != 0 && code != 11))
        return MZ_ERR_ARG;
    if (cw_job.tb_len < d->tbs / 8 && mz_enc_job_set_tb(&cw_job, d->tbs / 8 - 1, 0))
        return MZ_ERR_MEMORY;
    status = mz_enc_codeword(d, cw_job.tb, r, cw_model);
    if (status)
        return status;
    cw_bg = d->bg;
    cw_zc = d->zc;
    memset(cw_bits, 0, sizeof cw_bits);
    memcpy(cw_bits, cw_model, (size_t)2 * cw_zc);
    return 0;
}

int mz_dpi_cw_put(int col, int chunk, int value)
{
    if (!cw_bg)
        return MZ_ERR_STATE;
    if (col < 0 || col >= mz_bg_cols(cw_bg) - 2 || chunk < 0 || 32 * chunk >= cw_zc)
        return MZ_ERR_ARG;
    for (int b = 0; b < 32 && 32 * chunk + b < cw_zc; b++)
        cw_bits[(col + 2) * cw_zc + 32 * chunk + b] = ((unsigned)value >> b) & 1;
    return 0;
}

int mz_dpi_cw_syndrome(void)
{
    if (!cw_bg)
        return MZ_ERR_STATE;
    return mz_syndrome(cw_bg, cw_zc, mz_bg_rows(cw_bg), cw_bits);
}

int mz_dpi_cw_differences(void)
{
    int count = 0;
    if (!cw_bg)
        return MZ_ERR_STATE;
    for (int n = 2 * cw_zc; n < mz_bg_cols(cw_bg) * cw_zc; n++)
        count += cw_bits[n] != cw_model[n];
    return count;
}

/* CHANNEL */

static uint8_t *chan_bits;
static int8_t *chan_llr;
static int chan_len;
static int chan_cap;
static int chan_ran;

int mz_dpi_chan_reset(void)
{
    chan_len = 0;
    chan_ran = 0;
    return 0;
}

int mz_dpi_chan_push(int bit)
{
    if (chan_len == chan_cap) {
        int cap = chan_cap ? 2 * chan_cap : 65536;
        uint8_t *bits = realloc(chan_bits, cap);
        if (!bits)
            return MZ_ERR_MEMORY;
        chan_bits = bits;
        int8_t *llr = realloc(chan_llr, cap);
        if (!llr)
            return MZ_ERR_MEMORY;
        chan_llr = llr;
        chan_cap = cap;
    }
    chan_bits[chan_len++] = (uint8_t)(bit & 1);
    chan_ran = 0;
    return 0;
}

int mz_dpi_chan_run(int qm, int snr_centi_db, int amplitude, int seed)
{
    int status = mz_channel_llr(chan_bits, chan_len, qm, snr_centi_db / 100.0, amplitude,
                                (uint32_t)seed, chan_llr);
    chan_ran = status == 0;
    return status;
}

int mz_dpi_chan_llr(int i)
{
    if (!chan_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= chan_len) ? MZ_ERR_ARG : chan_llr[i];
}
