#include "mz_model.h"

#include <string.h>

/* ENGINE LEVEL */

static mz_dec_cfg engine_cfg;
static int engine_configured;
static int engine_ran;
static int16_t engine_llr[MZ_MAX_BITS];
static mz_dec_result engine_result;

int mz_dpi_dec_reset(void)
{
    memset(&engine_cfg, 0, sizeof engine_cfg);
    memset(engine_llr, 0, sizeof engine_llr);
    engine_configured = 0;
    engine_ran = 0;
    return 0;
}

int mz_dpi_dec_cfg(int bg, int zc, int kp, int crc_sel, int max_iter, int term_en, int ed_en,
                   int ed_limit, int t0, int td, int offset, int cover_cols, int harq_w, int lanes)
{
    mz_dec_cfg cfg;
    int status;

    cfg.bg = bg + 1;
    cfg.zc = zc;
    cfg.kp = kp;
    cfg.crc_sel = crc_sel;
    cfg.max_iter = max_iter;
    cfg.term_en = term_en != 0;
    cfg.ed_en = ed_en != 0;
    cfg.ed_limit = ed_limit;
    cfg.t0 = t0;
    cfg.td = td;
    cfg.offset = offset;
    cfg.cover_cols = cover_cols;
    cfg.harq_w = harq_w;
    cfg.lanes = lanes;
    if (bg < 0 || bg > 1)
        return MZ_ERR_ARG;
    status = mz_dec_check_cfg(&cfg);
    if (status)
        return status;
    engine_cfg = cfg;
    engine_configured = 1;
    engine_ran = 0;
    return 0;
}

int mz_dpi_dec_set_llr(int n, int value)
{
    int limit;
    if (!engine_configured)
        return MZ_ERR_STATE;
    limit = 1 << (engine_cfg.harq_w - 1);
    if (n < 0 || n >= mz_bg_cols(engine_cfg.bg) * engine_cfg.zc || value < -limit || value >= limit)
        return MZ_ERR_ARG;
    engine_llr[n] = (int16_t)value;
    return 0;
}

int mz_dpi_dec_run(void)
{
    int status;
    if (!engine_configured)
        return MZ_ERR_STATE;
    status = mz_decode(&engine_cfg, engine_llr, &engine_result);
    engine_ran = status == 0;
    return status;
}

int mz_dpi_dec_hard(int n)
{
    if (!engine_ran)
        return MZ_ERR_STATE;
    if (n < 0 || n >= mz_bg_cols(engine_cfg.bg) * engine_cfg.zc)
        return MZ_ERR_ARG;
    return engine_result.hard[n];
}

int mz_dpi_dec_result(int field)
{
    const mz_dec_result *r = &engine_result;
    if (!engine_ran)
        return MZ_ERR_STATE;
    switch (field) {
    case 0: return r->pass;
    case 1: return r->crc_ok;
    case 2: return r->syn_zero;
    case 3: return r->fallback;
    case 4: return r->iterations;
    case 5: return r->ed_iterations;
    case 6: return (int)r->crc_rem;
    case 7: return (int)r->app_writes;
    case 8: return (int)r->decided_sum;
    case 9: return r->sched_iters;
    case 10: return r->layers;
    case 11: return (int)r->reenables;
    case 12: return (int)r->overturned;
    case 13: return r->ed_end;
    case 14: return (int)r->fallback_reenables;
    default: return MZ_ERR_ARG;
    }
}

static int iteration_ok(int i)
{
    if (!engine_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= engine_result.sched_iters) ? MZ_ERR_ARG : 0;
}

int mz_dpi_dec_iter_start(int i)
{
    int status = iteration_ok(i);
    return status ? status : engine_result.iter_start[i];
}

int mz_dpi_dec_iter_cycles(int i)
{
    int status = iteration_ok(i);
    return status ? status : engine_result.iter_cycles[i];
}

int mz_dpi_dec_iter_last_write(int i)
{
    int status = iteration_ok(i);
    return status ? status : engine_result.iter_last_write[i];
}

int mz_dpi_dec_iter_app_writes(int i)
{
    int status = iteration_ok(i);
    return status ? status : (int)engine_result.iter_writes[i];
}

int mz_dpi_dec_iter_passed(int i)
{
    int status = iteration_ok(i);
    return status ? status : engine_result.iter_passed[i];
}

int mz_dpi_dec_soft(int k, int llr_w)
{
    int n;
    if (!engine_ran)
        return MZ_ERR_STATE;
    n = 2 * engine_cfg.zc + k;
    if (k < 0 || n >= mz_bg_cols(engine_cfg.bg) * engine_cfg.zc || llr_w < 2 || llr_w > 8)
        return MZ_ERR_ARG;
    return (uint8_t)mz_sat(engine_result.app[n] - engine_llr[n], llr_w);
}

/* JOB LEVEL */

static mz_job job;
static int job_ready;
static int job_ran;

static mz_job *current_job(void)
{
    if (!job_ready) {
        mz_job_init(&job);
        job_ready = 1;
    }
    return &job;
}

int mz_dpi_job_reset(void)
{
    mz_params params = current_job()->params;
    mz_job_free(&job);
    mz_job_init(&job);
    job.params = params;
    job_ran = 0;
    return 0;
}

int mz_dpi_job_params(int llr_w, int harq_w, int lanes, int encoder_present)
{
    mz_job *j = current_job();
    if (llr_w < 6 || llr_w > 8 || harq_w < 6 || harq_w > 8 || lanes < 1)
        return MZ_ERR_ARG;
    j->params.llr_w = llr_w;
    j->params.harq_w = harq_w;
    j->params.lanes = lanes;
    j->params.encoder_present = encoder_present != 0;
    return 0;
}

int mz_dpi_job_set_desc(int i, int word)
{
    mz_job *j = current_job();
    if (i < 0 || i >= 16)
        return MZ_ERR_ARG;
    for (int b = 0; b < 4; b++)
        j->desc_bytes[4 * i + b] = (uint8_t)((uint32_t)word >> (8 * b));
    return 0;
}

int mz_dpi_job_set_ring(int queue, int sq_index)
{
    mz_job *j = current_job();
    if (queue < 0 || queue > 7 || sq_index < 0 || sq_index > 65535)
        return MZ_ERR_ARG;
    j->queue = queue;
    j->sq_index = sq_index;
    return 0;
}

int mz_dpi_job_set_tag_in_use(int flag)
{
    current_job()->tag_in_use = flag != 0;
    return 0;
}

int mz_dpi_job_push_llr(int r, int value) { return mz_job_push_llr(current_job(), r, value); }

int mz_dpi_job_set_stored(int offset, int value) { return mz_job_set_stored(current_job(), offset, value); }

int mz_dpi_job_set_harq_rd_err(int r)
{
    if (r < 0 || r > 255)
        return MZ_ERR_ARG;
    current_job()->harq_rd_err[r] = 1;
    return 0;
}

int mz_dpi_job_set_harq_wr_err(int r)
{
    if (r < 0 || r > 255)
        return MZ_ERR_ARG;
    current_job()->harq_wr_err[r] = 1;
    return 0;
}

int mz_dpi_job_set_data_wr_err(void)
{
    current_job()->data_wr_err = 1;
    return 0;
}

int mz_dpi_job_run(void)
{
    int status = mz_job_run(current_job());
    job_ran = status >= 0;
    return status;
}

int mz_dpi_job_desc_err(void) { return job_ran ? job.desc_err : MZ_ERR_STATE; }

int mz_dpi_job_out_len(void) { return job_ran ? job.tb_len : MZ_ERR_STATE; }

int mz_dpi_job_out_byte(int i)
{
    if (!job_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= job.tb_len) ? MZ_ERR_ARG : job.tb[i];
}

int mz_dpi_job_num_cbs(void) { return job_ran ? job.c : MZ_ERR_STATE; }

int mz_dpi_job_cbs_word(int r, int w)
{
    const uint8_t *b;
    if (!job_ran)
        return MZ_ERR_STATE;
    if (r < 0 || r >= job.c || w < 0 || w > 3)
        return MZ_ERR_ARG;
    b = job.cbs + 16 * r + 4 * w;
    return (int)((uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24);
}

int mz_dpi_job_harq_len(void) { return job_ran ? job.harq_len : MZ_ERR_STATE; }

int mz_dpi_job_harq_byte(int i)
{
    if (!job_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= job.harq_len) ? MZ_ERR_ARG : (uint8_t)job.harq_image[i];
}

int mz_dpi_job_cpl_word(int w)
{
    const uint8_t *b;
    if (!job_ran)
        return MZ_ERR_STATE;
    if (w < 0 || w > 15)
        return MZ_ERR_ARG;
    b = job.cpl + 4 * w;
    return (int)((uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24);
}

int mz_dpi_job_soft_len(void) { return job_ran ? job.soft_len : MZ_ERR_STATE; }

int mz_dpi_job_soft_byte(int i)
{
    if (!job_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= job.soft_len) ? MZ_ERR_ARG : job.soft[i];
}

/* CODE-BLOCK GROUPS */

int mz_dpi_job_set_ctx(int i, int word)
{
    mz_job *j = current_job();
    if (i < 0 || i >= 16)
        return MZ_ERR_ARG;
    for (int b = 0; b < 4; b++)
        j->ctx_in[4 * i + b] = (uint8_t)((uint32_t)word >> (8 * b));
    return 0;
}

int mz_dpi_job_set_ctx_rd_err(void)
{
    current_job()->ctx_rd_err = 1;
    return 0;
}

int mz_dpi_job_set_abort(void)
{
    current_job()->aborted = 1;
    return 0;
}

int mz_dpi_job_scheduled(int r)
{
    if (!job_ran)
        return MZ_ERR_STATE;
    return (r < 0 || r > 255) ? MZ_ERR_ARG : job.scheduled[r];
}

int mz_dpi_job_cprime(void) { return job_ran ? job.cprime : MZ_ERR_STATE; }

int mz_dpi_job_out_written(int i)
{
    if (!job_ran)
        return MZ_ERR_STATE;
    return (i < 0 || i >= job.tb_len) ? MZ_ERR_ARG : job.tb_written[i];
}

int mz_dpi_job_ctx_read(void) { return job_ran ? job.ctx_read : MZ_ERR_STATE; }

int mz_dpi_job_ctx_written(void) { return job_ran ? job.ctx_written : MZ_ERR_STATE; }

int mz_dpi_job_ctx_word(int w)
{
    const uint8_t *b;
    if (!job_ran)
        return MZ_ERR_STATE;
    if (w < 0 || w > 15)
        return MZ_ERR_ARG;
    b = job.ctx_out + 4 * w;
    return (int)((uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24);
}

int mz_dpi_cbg_group_of(int c, int n, int r)
{
    int first[8], size[8], count;
    if (n > 8 || r < 0 || r >= c)
        return MZ_ERR_ARG;
    count = mz_cbg_groups(c, n, first, size);
    if (count < 0)
        return MZ_ERR_ARG;
    for (int m = 0; m < count; m++)
        if (r < first[m] + size[m])
            return m;
    return MZ_ERR_ARG;
}

int mz_dpi_cbg_groups(int c, int n) { return (n < 1 || n > 8) ? MZ_ERR_ARG : mz_cbg_groups(c, n, NULL, NULL); }

/* JOB WITH GIVEN BLOCK RESULTS */

static uint8_t block_given[256];
static int block_pass[256];
static int block_iter[256];
static uint32_t block_partial[256];

int mz_dpi_job_set_block(int r, int pass, int iter, int partial)
{
    if (r < 0 || r > 255 || iter < 0 || iter > 255)
        return MZ_ERR_ARG;
    block_given[r] = 1;
    block_pass[r] = pass != 0;
    block_iter[r] = iter;
    block_partial[r] = (uint32_t)partial & 0xFFFFFFu;
    return 0;
}

int mz_dpi_job_tally(void)
{
    int status = mz_job_tally(current_job(), block_given, block_pass, block_iter, block_partial);
    memset(block_given, 0, sizeof block_given);
    job_ran = status >= 0;
    return status;
}

/* r of scheduled block j of the job that last ran, or -1 */
static int scheduled_block(int j)
{
    for (int r = 0, count = 0; r < job.desc.c && r < 256; r++)
        if (job.scheduled[r] && count++ == j)
            return r;
    return -1;
}

int mz_dpi_job_block_e(int j)
{
    if (!job_ran)
        return MZ_ERR_STATE;
    if (scheduled_block(j) < 0)
        return MZ_ERR_ARG;
    return j < job.desc.ea_count ? job.desc.ea : job.desc.eb;
}

int mz_dpi_job_soft_offset(int j)
{
    int offset = 0;
    if (!job_ran)
        return MZ_ERR_STATE;
    if (scheduled_block(j) < 0)
        return MZ_ERR_ARG;
    for (int before = 0; before < j; before++)
        offset += before < job.desc.ea_count ? job.desc.ea : job.desc.eb;
    return offset;
}

int mz_dpi_cbg_block_of(int c, int n, int cbgti, int j)
{
    mz_desc d;
    uint8_t sched[256];
    if (c < 1 || c > 255 || n < 0 || n > 8 || j < 0)
        return MZ_ERR_ARG;
    memset(&d, 0, sizeof d);
    d.c = c;
    d.cbg_en = n != 0;
    d.cbg_max = n;
    d.cbgti = cbgti & 0xFF;
    mz_cbg_schedule(&d, sched, NULL);
    for (int r = 0, count = 0; r < c; r++)
        if (sched[r] && count++ == j)
            return r;
    return MZ_ERR_ARG;
}
