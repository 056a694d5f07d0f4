#include "mz_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int failures;
static int checks;
static uint64_t random_state = 0x9E3779B97F4A7C15ull;

#define CHECK(condition, ...)                                                                      \
    do {                                                                                           \
        checks++;                                                                                  \
        if (!(condition)) {                                                                        \
            failures++;                                                                            \
            printf("FAIL %s:%d: ", __FILE__, __LINE__);                                            \
            printf(__VA_ARGS__);                                                                   \
            printf("\n");                                                                          \
        }                                                                                          \
    } while (0)

static uint32_t next_random(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return (uint32_t)(random_state >> 11);
}

/* Gaussian by the sum of twelve uniforms */
static double noise(void)
{
    double sum = 0;
    for (int i = 0; i < 12; i++)
        sum += next_random() / 2097152.0 / 2048.0;
    return sum - 6.0;
}

static const int lifting_sizes[] = {2,   3,   4,   5,   6,   7,   8,   9,   10,  11,  12,  13,  14,
                                    15,  16,  18,  20,  22,  24,  26,  28,  30,  32,  36,  40,  44,
                                    48,  52,  56,  60,  64,  72,  80,  88,  96,  104, 112, 120, 128,
                                    144, 160, 176, 192, 208, 224, 240, 256, 288, 320, 352, 384};

/* CRC */

/* Polynomial long division over the message followed by zeros. */
static uint32_t crc_by_division(const char *poly, const uint8_t *bits, int n)
{
    int width = (int)strlen(poly) - 1;
    uint8_t *work = calloc(n + width, 1);
    uint32_t value = 0;
    memcpy(work, bits, n);
    for (int i = 0; i < n; i++)
        if (work[i])
            for (int j = 0; j <= width; j++)
                work[i + j] ^= (uint8_t)(poly[j] - '0');
    for (int j = 0; j < width; j++)
        value = value << 1 | work[n + j];
    free(work);
    return value;
}

static void test_crc(void)
{
    static const char *polys[3] = {"1100001100100110011111011", "1100000000000000001100011",
                                   "10001000000100001"};
    uint8_t bits[2100];
    for (int sel = 0; sel < 3; sel++)
        for (int trial = 0; trial < 20; trial++) {
            int n = 1 + next_random() % 2000;
            int width = mz_crc_len(sel);
            uint32_t parity;
            for (int i = 0; i < n; i++)
                bits[i] = next_random() & 1;
            parity = mz_crc(sel, bits, n);
            CHECK(parity == crc_by_division(polys[sel], bits, n), "CRC %d over %d bits", sel, n);
            for (int j = 0; j < width; j++)
                bits[n + j] = (parity >> (width - 1 - j)) & 1;
            CHECK(mz_crc(sel, bits, n + width) == 0, "CRC %d remainder not zero", sel);
            bits[next_random() % (n + width)] ^= 1;
            CHECK(mz_crc(sel, bits, n + width) != 0, "CRC %d missed a bit error", sel);
        }
}

/* ENCODER AND SYNDROME */

static void test_encoder(void)
{
    static uint8_t msg[MZ_MAX_BITS], cw[MZ_MAX_BITS];
    for (int bg = 1; bg <= 2; bg++)
        for (unsigned s = 0; s < sizeof lifting_sizes / sizeof *lifting_sizes; s++) {
            int zc = lifting_sizes[s], cols = mz_bg_cols(bg), n;
            for (int i = 0; i < mz_bg_kb(bg) * zc; i++)
                msg[i] = next_random() & 1;
            CHECK(mz_ldpc_encode(bg, zc, msg, cw) == 0, "encode BG%d Zc %d", bg, zc);
            CHECK(memcmp(msg, cw, mz_bg_kb(bg) * zc) == 0, "systematic part BG%d Zc %d", bg, zc);
            CHECK(mz_syndrome(bg, zc, mz_bg_rows(bg), cw) == 0, "syndrome BG%d Zc %d", bg, zc);
            n = next_random() % (cols * zc);
            cw[n] ^= 1;
            CHECK(mz_syndrome(bg, zc, mz_bg_rows(bg), cw) > 0, "flip of bit %d unseen", n);
        }
}

/* DECODER */

typedef struct {
    int bg, zc, kp, max_iter, term_en, ed_en, ed_limit, t0, td, offset, harq_w, lanes;
    double sigma;
} decode_case;

static void make_block(const decode_case *c, uint8_t *cw, int16_t *llr)
{
    static uint8_t msg[MZ_MAX_BITS];
    int k = mz_bg_kb(c->bg) * c->zc, cols = mz_bg_cols(c->bg);
    int limit = (1 << (c->harq_w - 1)) - 1;
    uint32_t parity;

    for (int i = 0; i < c->kp - 24; i++)
        msg[i] = next_random() & 1;
    parity = mz_crc(MZ_CRC24B, msg, c->kp - 24);
    for (int j = 0; j < 24; j++)
        msg[c->kp - 24 + j] = (parity >> (23 - j)) & 1;
    memset(msg + c->kp, 0, k - c->kp);
    mz_ldpc_encode(c->bg, c->zc, msg, cw);
    for (int n = 0; n < cols * c->zc; n++) {
        double value = (cw[n] ? -1.0 : 1.0) * 12.0 + 12.0 * c->sigma * noise();
        int q = (int)(value < 0 ? value - 0.5 : value + 0.5);
        llr[n] = (int16_t)(q > limit ? limit : q < -limit ? -limit : q);
        if (n < 2 * c->zc)
            llr[n] = 0;
        else if (n >= c->kp && n < k)
            llr[n] = (int16_t)limit;
    }
}

static void test_decoder(void)
{
    static const decode_case cases[] = {
        {1, 384, 8448, 8, 1, 0, 0, 0, 0, 1, 8, 384, 0.0},
        {1, 2, 30, 4, 1, 0, 0, 0, 0, 1, 8, 96, 0.0},
        {2, 40, 304, 8, 1, 0, 0, 0, 0, 1, 8, 384, 0.0},
        {2, 104, 1000, 10, 1, 0, 0, 0, 0, 2, 7, 96, 0.5},
        {1, 208, 4200, 10, 0, 0, 0, 0, 0, 1, 8, 96, 0.5},
        {1, 96, 2000, 10, 1, 0, 0, 0, 0, 1, 6, 96, 0.3},
        {1, 64, 1408, 12, 1, 1, 4, 120, 20, 1, 8, 384, 0.6},
        {2, 64, 640, 6, 0, 1, 2, 30, 0, 1, 8, 192, 1.0},
    };
    static uint8_t cw[MZ_MAX_BITS];
    static int16_t llr[MZ_MAX_BITS];
    static mz_dec_result res;

    for (unsigned i = 0; i < sizeof cases / sizeof *cases; i++) {
        const decode_case *c = &cases[i];
        mz_dec_cfg cfg = {c->bg,     c->zc,       c->kp, MZ_CRC24B, c->max_iter, c->term_en,
                          c->ed_en,  c->ed_limit, c->t0, c->td,     c->offset,   127,
                          c->harq_w, c->lanes};
        int passes = mz_dec_passes(c->zc, c->lanes), degrees = 0, status;

        for (int r = 0; r < mz_dec_layers(c->bg, 127); r++)
            degrees += mz_bg_degree(c->bg, r);
        make_block(c, cw, llr);
        status = mz_decode(&cfg, llr, &res);
        CHECK(status == 0, "case %u: decode returned %d", i, status);
        CHECK(res.iterations >= 1 && res.iterations <= c->max_iter, "case %u: %d iterations", i,
              res.iterations);
        CHECK(!res.pass || (res.syn_zero && res.crc_ok), "case %u: pass without its conditions", i);
        CHECK(res.crc_ok == (res.crc_rem == 0), "case %u: CRC flag", i);
        if (res.pass)
            CHECK(memcmp(res.hard, cw, c->kp) == 0 && mz_syndrome(c->bg, c->zc, res.layers, res.hard) == 0,
                  "case %u: passed with wrong bits", i);
        {
            int consistent = 1, max_app = (1 << (c->harq_w + 1)) - 1;
            for (int n = 0; n < mz_bg_cols(c->bg) * c->zc; n++)
                consistent &= res.hard[n] == (res.app[n] < 0) && res.app[n] <= max_app &&
                              res.app[n] >= -max_app;
            CHECK(consistent, "case %u: final APP values disagree with the hard bits", i);
        }
        if (c->sigma <= 0.5)
            CHECK(res.pass, "case %u: BG%d Zc %d did not decode (iter %d syn %d crc %d)", i, c->bg, c->zc, res.iterations, res.syn_zero, res.crc_ok);
        if (!c->ed_en) {
            CHECK(res.app_writes == (uint32_t)(res.iterations * degrees * c->zc), "case %u: APP writes", i);
            CHECK(res.decided_sum == 0 && res.ed_iterations == 0, "case %u: decided bits", i);
            if (c->term_en && res.iterations < c->max_iter)
                CHECK(res.iter_passed[res.iterations - 1], "case %u: stopped without a pass", i);
        } else {
            CHECK(res.ed_iterations <= c->ed_limit && res.ed_iterations <= res.iterations,
                  "case %u: early-decision iterations %d", i, res.ed_iterations);
            CHECK(res.fallback == (res.ed_iterations < res.iterations), "case %u: fallback flag", i);
        }

        /* schedule figures */
        CHECK(res.sched_iters == res.iterations, "case %u: figures of %d iterations", i, res.sched_iters);
        for (int it = 0; it < res.sched_iters; it++) {
            CHECK(res.iter_reads[it] == passes * degrees, "case %u: reads", i);
            CHECK(res.iter_cycles[it] >= res.iter_reads[it], "case %u: iteration %d shorter than its reads",
                  i, it);
            if (it + 1 < res.sched_iters && (c->term_en || c->ed_en) &&
                !(res.ed_end == 1 && it + 1 == res.ed_iterations))
                CHECK(res.iter_start[it + 1] >= res.iter_last_write[it] + MZ_DRAIN_GAP,
                      "case %u: drain gap before iteration %d", i, it + 1);
        }
    }
}

/* A pass ended at ED_LIMIT continues from its APP values. Every bit still
 * decided is re-enabled by the first fallback iteration, which writes every
 * lane, and the decode is timed as one run. */
static void test_continued_fallback(void)
{
    static const decode_case block = {1, 64, 1408, 8, 1, 1, 2, 60, 10, 1, 8, 384, 0.75};
    static uint8_t cw[MZ_MAX_BITS];
    static int16_t llr[MZ_MAX_BITS];
    static mz_dec_result res;
    int start[MZ_MAX_ITER], cycles[MZ_MAX_ITER], last[MZ_MAX_ITER], reads[MZ_MAX_ITER];
    int layers = mz_dec_layers(block.bg, 127), degrees = 0, passed = 0, exhausted = 0;
    mz_dec_cfg cfg = {block.bg,  block.zc, block.kp,     MZ_CRC24B, block.max_iter, block.term_en,
                      block.ed_en, block.ed_limit, block.t0, block.td, block.offset, 127,
                      block.harq_w, block.lanes};

    for (int r = 0; r < layers; r++)
        degrees += mz_bg_degree(block.bg, r);
    for (int i = 0; i < 40; i++) {
        int ed, same = 1;
        make_block(&block, cw, llr);
        CHECK(mz_decode(&cfg, llr, &res) == 0, "block %d: decode", i);
        if (res.ed_end != 2 || !res.fallback)
            continue;
        ed = res.ed_iterations;
        CHECK(ed == block.ed_limit && res.iterations > ed, "block %d: %d of %d iterations in the pass", i, ed,
              res.iterations);
        CHECK(res.fallback_reenables == res.iter_decided[ed - 1],
              "block %d: %u decided bits carried, %u re-enabled", i, res.iter_decided[ed - 1],
              res.fallback_reenables);
        CHECK(res.iter_writes[ed] == (uint32_t)(degrees * block.zc), "block %d: first fallback writes %u", i,
              res.iter_writes[ed]);
        CHECK(mz_schedule(block.bg, block.zc, block.lanes, layers, res.iterations, 1, start, cycles, last,
                          reads) == 0,
              "block %d: schedule", i);
        for (int it = 0; it < res.iterations; it++)
            same &= start[it] == res.iter_start[it] && cycles[it] == res.iter_cycles[it] &&
                    last[it] == res.iter_last_write[it];
        CHECK(same, "block %d: a continued decode is not timed as one run", i);
        passed += res.pass && res.fallback_reenables > 0;
        exhausted += !res.pass && res.iterations == block.max_iter && res.fallback_reenables > 0;
    }
    CHECK(passed > 0 && exhausted > 0, "continued fallbacks with carried bits: %d passed, %d exhausted the cap",
          passed, exhausted);
}

static void test_schedule(void)
{
    int start[2][3], cycles[2][3], last[2][3], reads[2][3];
    for (int bg = 1; bg <= 2; bg++)
        for (int lanes = 96; lanes <= 384; lanes *= 2) {
            int zc = 384, passes = mz_dec_passes(zc, lanes), degrees = 0;
            for (int r = 0; r < mz_bg_rows(bg); r++)
                degrees += mz_bg_degree(bg, r);
            for (int gated = 0; gated < 2; gated++)
                CHECK(mz_schedule(bg, zc, lanes, mz_bg_rows(bg), 3, gated, start[gated], cycles[gated],
                                  last[gated], reads[gated]) == 0,
                      "schedule BG%d", bg);
            CHECK(reads[0][0] == passes * degrees, "BG%d lanes %d reads %d", bg, lanes, reads[0][0]);
            for (int gated = 0; gated < 2; gated++)
                CHECK(start[gated][0] == 0 && start[gated][1] == cycles[gated][0] &&
                          cycles[gated][2] == last[gated][2] + 1 - start[gated][2] &&
                          cycles[gated][1] >= reads[gated][1],
                      "BG%d lanes %d figures", bg, lanes);
            CHECK(start[1][1] >= last[1][0] + MZ_DRAIN_GAP && start[0][1] <= start[1][1],
                  "BG%d lanes %d iteration boundary", bg, lanes);
        }
    CHECK(mz_dec_passes(384, 96) == 4 && mz_dec_passes(192, 96) == 2 && mz_dec_passes(96, 96) == 1,
          "passes");
    CHECK(mz_dec_passes(388, 96) < 0, "Zc above 4 LANES");
}

/* RATE RECOVERY AND JOB */

static void put(uint8_t *bytes, int lsb, int width, uint64_t value)
{
    for (int b = 0; b < width; b++)
        if ((value >> b) & 1)
            bytes[(lsb + b) / 8] |= (uint8_t)(1 << ((lsb + b) % 8));
}

/* A one-code-block transport block (TBS 512, CRC16, BG2, Zc 72, F 192) sent over
 * rv 0 then rv 2 with HARQ combining, checked end to end. */
static void test_job(void)
{
    enum { TBS = 512, ZC = 72, K = 720, KP = 528, NCB = 3600, E = 1500, QM = 4 };
    static uint8_t tb[TBS + 16], msg[MZ_MAX_BITS], cw[MZ_MAX_BITS];
    mz_job job;
    uint32_t parity;
    int8_t *image = NULL;
    int image_len = 0;

    for (int i = 0; i < TBS; i++)
        tb[i] = next_random() & 1;
    parity = mz_crc(MZ_CRC16, tb, TBS);
    for (int j = 0; j < 16; j++)
        tb[TBS + j] = (parity >> (15 - j)) & 1;
    memset(msg, 0, sizeof msg);
    memcpy(msg, tb, KP);
    CHECK(mz_ldpc_encode(2, ZC, msg, cw) == 0, "encode");

    for (int tx = 0; tx < 2; tx++) {
        int rv = tx ? 2 : 0;
        int k = mz_k0(2, ZC, NCB, rv), status, ok = 1;
        int e_bits[E];
        mz_desc d;

        mz_job_init(&job);
        put(job.desc_bytes, 128, 64, 0x2000);
        put(job.desc_bytes, 258, 1, 1);
        put(job.desc_bytes, 259, 1, tx == 0);
        put(job.desc_bytes, 260, 1, 1);
        put(job.desc_bytes, 261, 1, 1);
        put(job.desc_bytes, 264, 8, 5);
        put(job.desc_bytes, 272, 8, 10);
        put(job.desc_bytes, 288, 9, ZC);
        put(job.desc_bytes, 304, 7, 52);
        put(job.desc_bytes, 312, 8, 1);
        put(job.desc_bytes, 320, 16, KP);
        put(job.desc_bytes, 336, 16, K);
        put(job.desc_bytes, 352, 16, K - KP);
        put(job.desc_bytes, 368, 16, NCB);
        put(job.desc_bytes, 384, 24, TBS);
        put(job.desc_bytes, 408, 8, 1);
        put(job.desc_bytes, 416, 16, E);
        put(job.desc_bytes, 432, 16, E);
        put(job.desc_bytes, 448, 4, QM);
        put(job.desc_bytes, 452, 2, rv);
        put(job.desc_bytes, 456, 3, 1);
        put(job.desc_bytes, 496, 16, 0xBEEF);
        mz_desc_parse(job.desc_bytes, &d);
        CHECK(d.bg == 2 && d.zc == ZC && d.kp == KP && d.ncb == NCB && d.tbs == TBS && d.rv == rv &&
                  d.cookie == 0xBEEF && d.out_addr == 0x2000 && d.new_data == (tx == 0),
              "descriptor fields");

        /* bit selection and interleaving written out directly */
        for (int t = 0; t < E; t++) {
            while (k >= KP - 2 * ZC && k < K - 2 * ZC)
                k = (k + 1) % NCB;
            e_bits[t] = cw[2 * ZC + k];
            k = (k + 1) % NCB;
        }
        for (int f = 0; f < E; f++) {
            int bit = e_bits[(f % QM) * (E / QM) + f / QM];
            double value = (bit ? -20.0 : 20.0) + 14.0 * noise();
            int q = (int)value;
            mz_job_push_llr(&job, 0, q > 127 ? 127 : q < -128 ? -128 : q);
        }
        for (int i = 0; i < image_len; i++)
            mz_job_set_stored(&job, i, image[i]);

        status = mz_job_run(&job);
        CHECK(status == MZ_ST_OK, "transmission %d status %d", tx, status);
        CHECK(job.harq_len == mz_harq_stride(NCB) && job.tb_len == TBS / 8, "output lengths");
        for (int i = 0; i < TBS; i++)
            ok &= ((job.tb[i / 8] >> (i % 8)) & 1) == tb[i];
        CHECK(ok, "transmission %d transport block", tx);
        for (int k2 = KP - 2 * ZC; k2 < K - 2 * ZC; k2++)
            ok &= job.harq_image[k2] == 0;
        for (int k2 = NCB; k2 < job.harq_len; k2++)
            ok &= job.harq_image[k2] == 0;
        CHECK(ok, "filler and tail of the write-back image are zero");
        CHECK(job.cpl[0] == MZ_ST_OK && job.cpl[1] == 5 && job.cpl[2] == 0xEF && job.cpl[3] == 0xBE &&
                  job.cpl[8] == 1 && job.cpl[9] == 1 && (job.cpl[11] & 1),
              "completion record");
        CHECK(job.cbs[0] == 7 && job.cbs[1] >= 1, "CB status record");

        free(image);
        image_len = job.harq_len;
        image = malloc(image_len);
        memcpy(image, job.harq_image, image_len);
        mz_job_free(&job);
    }
    free(image);
}

/* SOFT OUTPUT AND HARQ_KEEP */

/* BG1, Zc 2, K' 24 (filler 20 to 39), NCB 48, rv 2, E 32, Qm 2. k0 = 24 falls in the
 * filler, so e_0..e_7 take 40..47, e_8..e_27 take 0..19 and a second lap gives
 * e_28..e_31 40..43. With f_(i + 2j) = e_(16i + j) the bytes carry these positions. */
static const int soft_positions[32] = {40, 8,  41, 9,  42, 10, 43, 11, 44, 12, 45, 13, 46, 14, 47, 15,
                                       0,  16, 1,  17, 2,  18, 3,  19, 4,  40, 5,  41, 6,  42, 7,  43};

static void soft_job(mz_job *job, const int8_t *llr, int harq_en, int keep, int soft_en)
{
    mz_job_init(job);
    job->params.llr_w = 6;
    put(job->desc_bytes, 260, 1, harq_en);
    put(job->desc_bytes, 263, 1, soft_en);
    put(job->desc_bytes, 272, 8, 4);
    put(job->desc_bytes, 288, 9, 2);
    put(job->desc_bytes, 297, 1, keep);
    put(job->desc_bytes, 304, 7, 26);
    put(job->desc_bytes, 312, 8, 1);
    put(job->desc_bytes, 320, 16, 24);
    put(job->desc_bytes, 336, 16, 44);
    put(job->desc_bytes, 352, 16, 20);
    put(job->desc_bytes, 368, 16, 48);
    put(job->desc_bytes, 384, 24, 8);
    put(job->desc_bytes, 408, 8, 1);
    put(job->desc_bytes, 416, 16, 32);
    put(job->desc_bytes, 432, 16, 32);
    put(job->desc_bytes, 448, 4, 2);
    put(job->desc_bytes, 452, 2, 2);
    for (int j = 0; j < 32; j++)
        mz_job_push_llr(job, 0, llr[j]);
    for (int k = 0; k < 48; k++)
        mz_job_set_stored(job, k, (k * 7) % 23 - 11);
}

static void test_soft(void)
{
    static int16_t dec_in[MZ_MAX_BITS];
    static mz_dec_result res;
    int8_t llr[32];
    int8_t stored[48];
    mz_job plain, keep, refused;
    mz_rr_cfg rr = {1, 2, 24, 44, 48, 32, 2, 2, 6, 8, 1, 0, 0};
    mz_dec_cfg dc = {1, 2, 24, MZ_CRC16, 4, 0, 0, 0, 0, 0, 0, 26, 8, 96};
    int positions[32], ok = 1, distinct = 0, status;

    /* four core rows and offset 0, and no combined value of zero, which would hold every message
     * at zero */
    for (int k = 0; k < 48; k++)
        stored[k] = (int8_t)((k * 7) % 23 - 11);
    for (int tries = 0, zero = 1; zero && tries < 100; tries++) {
        for (int j = 0; j < 32; j++)
            llr[j] = (int8_t)((int)(next_random() % 41) - 20);
        mz_rate_recover(&rr, llr, stored, NULL, NULL, NULL, dec_in);
        zero = 0;
        for (int k = 0; k < 48; k++)
            zero |= (k < 20 || k >= 40) && dec_in[4 + k] == 0;
    }
    CHECK(mz_select_positions(1, 2, 24, 44, 48, 2, 32, 2, positions) == 0, "positions");
    CHECK(memcmp(positions, soft_positions, sizeof positions) == 0, "positions of the hand-worked case");

    /* combined stored buffer; byte j must be soft(k) of its hand-worked position */
    soft_job(&plain, llr, 1, 0, 1);
    status = mz_job_run(&plain);
    CHECK(status >= 0 && plain.desc_err == 0, "soft job status %d", status);
    CHECK(plain.soft_len == 32 && plain.harq_len == 64, "soft job lengths %d %d", plain.soft_len,
          plain.harq_len);
    CHECK(mz_rate_recover(&rr, llr, stored, NULL, NULL, NULL, dec_in) == 0, "soft rate recovery");
    CHECK(mz_decode(&dc, dec_in, &res) == 0, "soft decode");
    for (int j = 0; j < 32 && plain.soft; j++) {
        int n = 4 + soft_positions[j];
        ok &= plain.soft[j] == (uint8_t)mz_sat(res.app[n] - dec_in[n], 6);
        distinct += j > 0 && plain.soft[j] != plain.soft[j - 1];
    }
    CHECK(ok, "soft bytes differ from soft(k) at the hand-worked positions");
    CHECK(distinct >= 8, "soft bytes too uniform (%d changes) to check the positions", distinct);

    /* HARQ_KEEP combines the same and writes nothing back */
    soft_job(&keep, llr, 1, 1, 1);
    status = mz_job_run(&keep);
    CHECK(status >= 0 && keep.desc_err == 0 && keep.harq_len == 0 && keep.soft_len == 32,
          "HARQ_KEEP job: status %d, HARQ bytes %d", status, keep.harq_len);
    CHECK(plain.soft && keep.soft && memcmp(plain.soft, keep.soft, 32) == 0 &&
              memcmp(plain.cbs, keep.cbs, 16) == 0 && memcmp(plain.tb, keep.tb, 1) == 0,
          "HARQ_KEEP changed the decode");
    mz_job_free(&keep);

    /* check 12, and no soft output without SOFT_EN */
    soft_job(&refused, llr, 0, 1, 1);
    status = mz_job_run(&refused);
    CHECK(status == MZ_ST_DESC_ERR && refused.desc_err == 12 && refused.soft_len == 0 &&
              refused.cpl[7] == 12,
          "HARQ_KEEP without HARQ_EN: status %d, code %d", status, refused.desc_err);
    mz_job_free(&refused);
    soft_job(&refused, llr, 1, 0, 0);
    status = mz_job_run(&refused);
    CHECK(status >= 0 && refused.soft_len == 0 && refused.harq_len == 64 &&
              memcmp(plain.cbs, refused.cbs, 16) == 0,
          "job without SOFT_EN: soft bytes %d", refused.soft_len);
    mz_job_free(&refused);
    mz_job_free(&plain);
}

/* CODE-BLOCK GROUPS */

static void test_cbg(void)
{
    static const int expect_8_4[8] = {0, 0, 1, 1, 2, 2, 3, 3};
    static const int expect_10_4[4][2] = {{0, 3}, {3, 3}, {6, 2}, {8, 2}};
    int first[8], size[8];
    uint8_t bits[3000];

    /* groupings worked by hand */
    CHECK(mz_cbg_groups(8, 4, first, size) == 4, "C 8 N 4: M");
    for (int r = 0; r < 8; r++)
        CHECK(r >= first[expect_8_4[r]] && r < first[expect_8_4[r]] + size[expect_8_4[r]],
              "C 8 N 4: block %d", r);
    CHECK(mz_cbg_groups(10, 4, first, size) == 4, "C 10 N 4: M");
    for (int m = 0; m < 4; m++)
        CHECK(first[m] == expect_10_4[m][0] && size[m] == expect_10_4[m][1], "C 10 N 4: group %d", m);
    CHECK(mz_cbg_groups(3, 8, first, size) == 3 && size[0] == 1 && size[2] == 1 && first[2] == 2, "C 3 N 8");
    CHECK(mz_cbg_groups(1, 2, first, size) == 1 && size[0] == 1, "C 1 N 2");

    /* the shifted remainder against a CRC over the block followed by zeros */
    for (int trial = 0; trial < 12; trial++) {
        int sel = trial % 3, n = 8 + (int)(next_random() % 200), zeros = (int)(next_random() % 2500);
        memset(bits, 0, sizeof bits);
        for (int i = 0; i < n; i++)
            bits[i] = next_random() & 1;
        CHECK(mz_crc_shift(sel, mz_crc(sel, bits, n), zeros) == mz_crc(sel, bits, n + zeros),
              "CRC %d over %d bits and %d zeros", sel, n, zeros);
    }
}

int main(int argc, char **argv)
{
    int status = mz_bg_load(argc > 1 ? argv[1] : NULL);
    if (status) {
        printf("model_selftest FAIL: base-graph table not loaded (%d)\n", status);
        return 1;
    }
    test_crc();
    test_encoder();
    test_decoder();
    test_continued_fallback();
    test_schedule();
    test_job();
    test_soft();
    test_cbg();
    printf("%d checks, %d failed\n", checks, failures);
    printf("model_selftest %s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
