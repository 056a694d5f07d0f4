#include "mz_model_dl.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

static int imax(int a, int b) { return a > b ? a : b; }
static int imin(int a, int b) { return a < b ? a : b; }

/* SEGMENTATION */

int mz_segment(int tbs, int bg, mz_seg *seg)
{
    int crc_tb = tbs > 3824 ? 24 : 16;
    int b = tbs + crc_tb, kcb = bg == 1 ? 8448 : 3840;
    int crc_cb = 0, c = 1, kb, kp, zc = 0;
    if (tbs <= 0 || bg < 1 || bg > 2)
        return MZ_ERR_ARG;
    if (b > kcb) {
        crc_cb = 24;
        c = (b + kcb - crc_cb - 1) / (kcb - crc_cb);
    }
    kp = (b + c * crc_cb + c - 1) / c;
    if (bg == 1)
        kb = 22;
    else
        kb = b > 640 ? 10 : b > 560 ? 9 : b > 192 ? 8 : 6;
    for (int z = 2; z <= MZ_MAX_ZC; z++)
        if (mz_lifting_set(z) >= 0 && kb * z >= kp) {
            zc = z;
            break;
        }
    if (!zc || c * (kp - crc_cb) != b || (kp - crc_cb) % 8)
        return MZ_ERR_ARG;
    seg->c = c;
    seg->kp = kp;
    seg->zc = zc;
    seg->k = mz_bg_kb(bg) * zc;
    seg->f = seg->k - kp;
    return 0;
}

/* RATE MATCHING */

static int rm_check(const mz_rm_cfg *cfg)
{
    int cols, filler_start, filler_end;
    if (cfg->bg < 1 || cfg->bg > 2 || mz_lifting_set(cfg->zc) < 0)
        return MZ_ERR_ARG;
    cols = mz_bg_cols(cfg->bg);
    filler_start = imax(cfg->kp - 2 * cfg->zc, 0);
    filler_end = cfg->k - 2 * cfg->zc;
    if (cfg->qm < 1 || cfg->e < cfg->qm || cfg->e % cfg->qm || cfg->rv < 0 || cfg->rv > 3 ||
        cfg->kp > cfg->k || filler_end <= 0 || cfg->ncb < filler_end ||
        cfg->ncb > (cols - 2) * cfg->zc)
        return MZ_ERR_ARG;
    if (cfg->ncb - (filler_end - filler_start) <= 0)
        return MZ_ERR_ARG;
    return 0;
}

int mz_rm_positions(const mz_rm_cfg *cfg, int *positions)
{
    int status = rm_check(cfg);
    int filler_start = imax(cfg->kp - 2 * cfg->zc, 0);
    int filler_end = cfg->k - 2 * cfg->zc;
    int k;
    if (status)
        return status;
    k = mz_k0(cfg->bg, cfg->zc, cfg->ncb, cfg->rv);
    for (int t = 0; t < cfg->e; t++) {
        while (k >= filler_start && k < filler_end)
            k = (k + 1) % cfg->ncb;
        positions[t] = k;
        k = (k + 1) % cfg->ncb;
    }
    return 0;
}

int mz_rate_match(const mz_rm_cfg *cfg, const uint8_t *cw, uint8_t *f)
{
    int rows = cfg->e / (cfg->qm > 0 ? cfg->qm : 1);
    int *positions = malloc(sizeof(int) * (size_t)imax(cfg->e, 1));
    int status;
    if (!positions)
        return MZ_ERR_MEMORY;
    status = mz_rm_positions(cfg, positions);
    if (!status) {
        /* e_(i E/Qm + j) goes to f_(i + j Qm) */
        for (int t = 0; t < cfg->e; t++)
            f[(t / rows) + (t % rows) * cfg->qm] = cw[positions[t] + 2 * cfg->zc] & 1;
    }
    free(positions);
    return status;
}

/* ENCODE JOB */

void mz_enc_job_init(mz_enc_job *job)
{
    memset(job, 0, sizeof *job);
    job->params.llr_w = 8;
    job->params.harq_w = 8;
    job->params.lanes = 384;
    job->params.encoder_present = 1;
}

void mz_enc_job_free(mz_enc_job *job)
{
    free(job->tb);
    free(job->out);
    memset(job, 0, sizeof *job);
}

int mz_enc_job_set_tb(mz_enc_job *job, int offset, int value)
{
    if (offset < 0 || offset >= (1 << 21) || value < -128 || value > 255)
        return MZ_ERR_ARG;
    if (offset >= job->tb_len) {
        int len = imax(offset + 1, 2 * job->tb_len);
        uint8_t *grown = realloc(job->tb, len);
        if (!grown)
            return MZ_ERR_MEMORY;
        memset(grown + job->tb_len, 0, len - job->tb_len);
        job->tb = grown;
        job->tb_len = len;
    }
    job->tb[offset] = (uint8_t)value;
    return 0;
}

static int tb_bit(const uint8_t *tb, int j) { return (tb[j / 8] >> (j % 8)) & 1; }

/* Transport block bits followed by the transport block CRC (TS 38.212 section 5.1) */
static uint8_t *tb_with_crc(const mz_desc *d, const uint8_t *tb, uint32_t *crc)
{
    int crc_tb = d->tbs > 3824 ? 24 : 16;
    uint8_t *bits = calloc((size_t)d->tbs + crc_tb, 1);
    if (!bits)
        return NULL;
    for (int j = 0; j < d->tbs; j++)
        bits[j] = (uint8_t)tb_bit(tb, j);
    *crc = mz_crc(crc_tb == 24 ? MZ_CRC24A : MZ_CRC16, bits, d->tbs);
    for (int j = 0; j < crc_tb; j++)
        bits[d->tbs + j] = (*crc >> (crc_tb - 1 - j)) & 1;
    return bits;
}

/* Message of code block r (K bits, filler as 0) from the bits with the TB CRC */
static void block_message(const mz_desc *d, const uint8_t *bits, int r, uint8_t *msg)
{
    int crc_cb = d->c > 1 ? 24 : 0;
    int payload = d->kp - crc_cb;
    memset(msg, 0, (size_t)d->k);
    memcpy(msg, bits + (size_t)r * payload, payload);
    if (crc_cb) {
        uint32_t parity = mz_crc(MZ_CRC24B, msg, payload);
        for (int j = 0; j < 24; j++)
            msg[payload + j] = (parity >> (23 - j)) & 1;
    }
}

int mz_enc_codeword(const mz_desc *d, const uint8_t *tb, int r, uint8_t *cw)
{
    static uint8_t msg[MZ_MAX_BITS];
    uint32_t crc;
    uint8_t *bits;
    int status;
    if (!mz_bg_loaded() && mz_bg_load(NULL))
        return MZ_ERR_TABLE;
    if (r < 0 || r >= d->c)
        return MZ_ERR_ARG;
    bits = tb_with_crc(d, tb, &crc);
    if (!bits)
        return MZ_ERR_MEMORY;
    block_message(d, bits, r, msg);
    free(bits);
    status = mz_ldpc_encode(d->bg, d->zc, msg, cw);
    return status;
}

static void completion_head(mz_enc_job *job, int status)
{
    mz_completion_head(job->cpl, &job->desc, job->sq_index, job->queue, job->desc_err, status);
}

/* CODE-BLOCK GROUPS */

static int desc_field(const uint8_t *bytes, int lsb, int width)
{
    int value = 0;
    for (int b = 0; b < width; b++)
        value |= ((bytes[(lsb + b) / 8] >> ((lsb + b) % 8)) & 1) << b;
    return value;
}

int mz_cbg_group(int c, int n, int r)
{
    int m = imin(n, c);
    int k1, k2, m1;
    if (c < 1 || n < 1 || r < 0 || r >= c)
        return MZ_ERR_ARG;
    k1 = (c + m - 1) / m;
    k2 = c / m;
    m1 = c % m;
    if (r < m1 * k1)
        return r / k1;
    return m1 + (r - m1 * k1) / k2;
}

static int scheduled_blocks(const mz_desc *d, int cbg_en, int cbg_max, int cbgti, uint8_t *scheduled)
{
    int count = 0;
    for (int r = 0; r < d->c; r++) {
        scheduled[r] = !cbg_en || ((cbgti >> mz_cbg_group(d->c, cbg_max, r)) & 1);
        count += scheduled[r];
    }
    return count;
}

int mz_cbg_check(const mz_desc *d, int cbg_en, int cbg_max, int cbgti)
{
    uint8_t scheduled[256];
    if (!cbg_en)
        return 0;
    if (cbg_max != 2 && cbg_max != 4 && cbg_max != 6 && cbg_max != 8)
        return 13;
    if (!cbgti)
        return 14;
    if (cbgti >> imin(cbg_max, d->c))
        return 15;
    if (d->ea_count > scheduled_blocks(d, cbg_en, cbg_max, cbgti, scheduled))
        return 16;
    return 0;
}

/* ENCODE JOB RUN */

int mz_enc_job_run(mz_enc_job *job)
{
    static uint8_t msg[MZ_MAX_BITS];
    static uint8_t cw[MZ_MAX_BITS];
    static uint8_t f[MZ_MAX_E];
    static int positions[MZ_MAX_E];
    const mz_desc *d = &job->desc;
    uint8_t *bits;
    long offset = 0;
    int status, last = 0, j = 0;

    free(job->out);
    job->out = NULL;
    job->out_len = 0;
    job->c = 0;
    job->g = 0;
    job->tb_crc = 0;
    job->cover_cols = 0;
    job->scheduled = 0;
    memset(job->block_scheduled, 0, sizeof job->block_scheduled);
    for (int r = 0; r < 256; r++)
        job->block_first_bit[r] = -1;
    if (!mz_bg_loaded() && mz_bg_load(NULL))
        return MZ_ERR_TABLE;

    /* descriptor; TAG (check 9) and the iteration fields (check 11) are decode only */
    mz_desc_parse(job->desc_bytes, &job->desc);
    job->cbg_en = desc_field(job->desc_bytes, 298, 1);
    job->cbg_max = desc_field(job->desc_bytes, 300, 4);
    job->cbgti = desc_field(job->desc_bytes, 488, 8);
    if (d->op != 1)
        return MZ_ERR_ARG;
    job->desc_err = mz_desc_check(d, &job->params, 0);
    if (job->desc_err == 11)
        job->desc_err = 0;

    /* codes 13 to 16 sit between 5 and 6 */
    if (job->desc_err == 0 || (job->desc_err >= 6 && job->desc_err <= 12)) {
        int cbg_err = mz_cbg_check(d, job->cbg_en, job->cbg_max, job->cbgti);
        if (cbg_err)
            job->desc_err = cbg_err;
    }
    if (job->desc_err) {
        completion_head(job, MZ_ST_DESC_ERR);
        return MZ_ST_DESC_ERR;
    }
    /* bytes never placed read as zero */
    if (job->tb_len < d->tbs / 8 && mz_enc_job_set_tb(job, d->tbs / 8 - 1, 0))
        return MZ_ERR_MEMORY;

    job->c = d->c;
    job->scheduled = scheduled_blocks(d, job->cbg_en, job->cbg_max, job->cbgti, job->block_scheduled);
    for (int i = 0; i < job->scheduled; i++)
        job->g += i < d->ea_count ? d->ea : d->eb;
    job->out_len = (int)((job->g + 7) / 8);
    job->out = calloc((size_t)imax(job->out_len, 1), 1);
    bits = tb_with_crc(d, job->tb, &job->tb_crc);
    if (!job->out || !bits) {
        free(bits);
        return MZ_ERR_MEMORY;
    }

    /* every block is formed for its CRC; the j-th scheduled one is rate matched with E of j */
    for (int r = 0; r < d->c; r++) {
        mz_rm_cfg rm;
        block_message(d, bits, r, msg);
        if (!job->block_scheduled[r])
            continue;
        status = mz_ldpc_encode(d->bg, d->zc, msg, cw);
        if (status) {
            free(bits);
            return status;
        }
        rm.bg = d->bg;
        rm.zc = d->zc;
        rm.kp = d->kp;
        rm.k = d->k;
        rm.ncb = d->ncb;
        rm.e = j < d->ea_count ? d->ea : d->eb;
        rm.qm = d->qm;
        rm.rv = d->rv;
        status = mz_rate_match(&rm, cw, f);
        if (!status)
            status = mz_rm_positions(&rm, positions);
        if (status) {
            free(bits);
            return status;
        }
        job->block_first_bit[r] = offset;
        for (int t = 0; t < rm.e; t++) {
            long bit_index = offset + t;
            job->out[bit_index / 8] |= (uint8_t)(f[t] << (bit_index % 8));
            last = imax(last, positions[t]);
        }
        offset += rm.e;
        j++;
    }
    free(bits);
    job->cover_cols = imin((last + 2 * d->zc) / d->zc + 1, mz_bg_cols(d->bg));

    status = job->data_wr_err ? MZ_ST_WRITE_ERR : job->in_rd_err ? MZ_ST_IN_RD_ERR : MZ_ST_OK;
    completion_head(job, status);
    mz_put_field(job->cpl, 64, 8, d->c);
    mz_put_field(job->cpl, 72, 8, job->scheduled);
    mz_put_field(job->cpl, 92, 1, job->data_wr_err != 0);
    mz_put_field(job->cpl, 93, 1, job->in_rd_err != 0);
    mz_put_field(job->cpl, 96, 24, job->tb_crc);
    return status;
}

/* CHANNEL */

static uint64_t channel_state;

static double uniform(void)
{
    channel_state ^= channel_state << 13;
    channel_state ^= channel_state >> 7;
    channel_state ^= channel_state << 17;
    return ((channel_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(void)
{
    double u = uniform(), v = uniform();
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

static int8_t llr_byte(double value)
{
    long q = lround(value);
    return (int8_t)(q > 127 ? 127 : q < -128 ? -128 : q);
}

int mz_channel_llr(const uint8_t *bits, int n, int qm, double snr_db, int amplitude, uint32_t seed,
                   int8_t *llr)
{
    /* unit symbol energy, so each axis carries +-a with noise of variance N0 / 2 */
    double a = sqrt(0.5);
    double sigma = snr_db < 0 ? 0.0 : sqrt(pow(10.0, -snr_db / 10.0) / 2.0);
    if ((qm != 1 && qm != 2) || n < 0 || (qm == 2 && n % 2) || amplitude < 1 || amplitude > 127)
        return MZ_ERR_ARG;
    channel_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 17) ^ seed;
    if (!channel_state)
        channel_state = 1;
    for (int i = 0; i < n; i++) {
        double level = bits[i] ? -a : a;
        double axis_i = level + sigma * gaussian();
        if (qm == 1) {
            /* both axes carry the bit */
            double axis_q = level + sigma * gaussian();
            llr[i] = llr_byte((axis_i + axis_q) / (2.0 * a) * amplitude);
        } else {
            llr[i] = llr_byte(axis_i / a * amplitude);
        }
    }
    return 0;
}
