#include "mz_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_DEGREE 32

static int imax(int a, int b) { return a > b ? a : b; }
static int imin(int a, int b) { return a < b ? a : b; }

/* BASE GRAPH */

static const int set_bases[MZ_SETS] = {2, 3, 5, 7, 9, 11, 13, 15};
static const int graph_rows[2] = {46, 42};
static const int graph_cols[2] = {68, 52};
static const int graph_kb[2] = {22, 10};

static int table_loaded;
static int row_degree[2][MZ_MAX_ROWS];
static int edge_col[2][MZ_MAX_ROWS][MAX_DEGREE];
static int edge_v[2][MZ_MAX_ROWS][MAX_DEGREE][MZ_SETS];
static int edge_order[2][2][MZ_MAX_ROWS][MAX_DEGREE]; /* [read, write][bg][row][position] */
static int order_given[2][2][MZ_MAX_ROWS];

int mz_lifting_set(int zc)
{
    for (int s = 0; s < MZ_SETS; s++)
        for (int z = set_bases[s]; z <= MZ_MAX_ZC; z *= 2)
            if (z == zc)
                return s;
    return -1;
}

int mz_bg_rows(int bg) { return graph_rows[bg - 1]; }
int mz_bg_cols(int bg) { return graph_cols[bg - 1]; }
int mz_bg_kb(int bg) { return graph_kb[bg - 1]; }
int mz_bg_loaded(void) { return table_loaded; }
int mz_bg_degree(int bg, int row) { return row_degree[bg - 1][row]; }
int mz_bg_edge_col(int bg, int row, int edge) { return edge_col[bg - 1][row][edge]; }

int mz_bg_edge_shift(int bg, int row, int edge, int zc)
{
    return edge_v[bg - 1][row][edge][mz_lifting_set(zc)] % zc;
}

int mz_bg_read_order(int bg, int row, int k) { return edge_order[0][bg - 1][row][k]; }
int mz_bg_write_order(int bg, int row, int k) { return edge_order[1][bg - 1][row][k]; }

static int table_fail(FILE *file, const char *path, int line, const char *why)
{
    fprintf(stderr, "mz_model: base-graph table %s line %d: %s\n", path, line, why);
    if (file)
        fclose(file);
    memset(row_degree, 0, sizeof row_degree);
    memset(order_given, 0, sizeof order_given);
    return MZ_ERR_TABLE;
}

/* "rd bg row e0 .. e(d-1)" or "wr ...": the in-row edge at each read or write position */
static int parse_order(const char *text, int *kind, int *bg, int *row, int *edges)
{
    int used, count = 0;

    if (!strncmp(text, "rd ", 3))
        *kind = 0;
    else if (!strncmp(text, "wr ", 3))
        *kind = 1;
    else
        return -1;
    text += 3;
    if (sscanf(text, "%d %d%n", bg, row, &used) != 2)
        return -1;
    text += used;
    while (count < MAX_DEGREE && sscanf(text, "%d%n", &edges[count], &used) == 1) {
        text += used;
        count++;
    }
    while (*text == ' ' || *text == '\t' || *text == '\r' || *text == '\n')
        text++;
    return *text ? -1 : count;
}

int mz_bg_load(const char *path)
{
    char text[512];
    int line = 0;
    int last_col[2][MZ_MAX_ROWS];

    if (table_loaded)
        return 0;
    if (!path || !*path)
        path = getenv("MZ_BG_TABLES");
    if (!path || !*path)
        path = "build/model/mz_bg_tables.txt";
    FILE *file = fopen(path, "r");
    if (!file)
        return table_fail(NULL, path, 0, "cannot open (write it with mz_vectors.py tables)");

    memset(row_degree, 0, sizeof row_degree);
    memset(order_given, 0, sizeof order_given);
    for (int g = 0; g < 2; g++)
        for (int r = 0; r < MZ_MAX_ROWS; r++)
            last_col[g][r] = -1;
    while (fgets(text, sizeof text, file)) {
        int bg, row, col, v[MZ_SETS], n, kind;
        line++;
        if (text[0] == '#' || text[0] == '\n')
            continue;
        if (text[0] == 'r' || text[0] == 'w') {
            int edges[MAX_DEGREE];
            n = parse_order(text, &kind, &bg, &row, edges);
            if (n < 0)
                return table_fail(file, path, line, "expected rd or wr, bg, row and the edges");
            if (bg < 1 || bg > 2 || row < 0 || row >= graph_rows[bg - 1])
                return table_fail(file, path, line, "position out of range");
            if (order_given[kind][bg - 1][row])
                return table_fail(file, path, line, "order given twice");
            for (int k = 0; k < n; k++) {
                if (edges[k] < 0 || edges[k] >= n)
                    return table_fail(file, path, line, "edge index out of range");
                edge_order[kind][bg - 1][row][k] = edges[k];
            }
            order_given[kind][bg - 1][row] = n;
            continue;
        }
        n = sscanf(text, "%d %d %d %d %d %d %d %d %d %d %d", &bg, &row, &col, &v[0], &v[1], &v[2],
                   &v[3], &v[4], &v[5], &v[6], &v[7]);
        if (n != 11)
            return table_fail(file, path, line, "expected 11 numbers");
        if (bg < 1 || bg > 2 || row < 0 || row >= graph_rows[bg - 1] || col < 0 ||
            col >= graph_cols[bg - 1])
            return table_fail(file, path, line, "position out of range");
        if (col <= last_col[bg - 1][row] || row_degree[bg - 1][row] >= MAX_DEGREE)
            return table_fail(file, path, line, "columns of a row must increase");
        for (int s = 0; s < MZ_SETS; s++)
            if (v[s] < 0 || v[s] >= 384)
                return table_fail(file, path, line, "shift out of range");
        n = row_degree[bg - 1][row]++;
        last_col[bg - 1][row] = col;
        edge_col[bg - 1][row][n] = col;
        memcpy(edge_v[bg - 1][row][n], v, sizeof v);
    }
    fclose(file);

    /* every row must hold its parity structure (at least two edges) and both orders, each a
     * permutation of its edges */
    for (int g = 0; g < 2; g++)
        for (int r = 0; r < graph_rows[g]; r++) {
            if (row_degree[g][r] < 2)
                return table_fail(NULL, path, line, "a row has fewer than two edges");
            for (int kind = 0; kind < 2; kind++) {
                int seen[MAX_DEGREE] = {0};
                if (order_given[kind][g][r] != row_degree[g][r])
                    return table_fail(NULL, path, line, "an order is missing or has the wrong length");
                for (int k = 0; k < row_degree[g][r]; k++)
                    if (seen[edge_order[kind][g][r][k]]++)
                        return table_fail(NULL, path, line, "an order repeats an edge");
            }
        }
    table_loaded = 1;
    return 0;
}

/* CRC */

static const uint32_t crc_poly[3] = {0x864CFB, 0x800063, 0x1021};
static const int crc_bits[3] = {24, 24, 16};

int mz_crc_len(int sel) { return (sel >= 0 && sel <= 2) ? crc_bits[sel] : 0; }

uint32_t mz_crc(int sel, const uint8_t *bits, int n)
{
    int width = crc_bits[sel];
    uint32_t mask = (1u << width) - 1;
    uint32_t reg = 0;

    for (int i = 0; i < n; i++) {
        uint32_t feedback = ((reg >> (width - 1)) ^ bits[i]) & 1;
        reg = (reg << 1) & mask;
        if (feedback)
            reg ^= crc_poly[sel];
    }
    return reg;
}

/* RATE RECOVERY AND COMBINING */

int mz_sat(int value, int width)
{
    int limit = (1 << (width - 1)) - 1;
    return value > limit ? limit : value < -limit ? -limit : value;
}

int mz_k0(int bg, int zc, int ncb, int rv)
{
    static const int a[2][4] = {{0, 17, 33, 56}, {0, 13, 25, 43}};
    int n = (bg == 1 ? 66 : 50) * zc;
    return (int)(((long long)a[bg - 1][rv & 3] * ncb) / n) * zc;
}

int mz_harq_stride(int ncb) { return (ncb + 63) / 64 * 64; }

int mz_select_positions(int bg, int zc, int kp, int k, int ncb, int rv, int e, int qm, int *position)
{
    int filler_start = imax(kp - 2 * zc, 0), filler_end = k - 2 * zc;
    int rows, p;

    if (bg < 1 || bg > 2 || qm < 1 || e < qm || e % qm || ncb <= filler_end - filler_start ||
        filler_end <= 0 || ncb < filler_end)
        return MZ_ERR_ARG;
    rows = e / qm;
    p = mz_k0(bg, zc, ncb, rv);
    for (int t = 0; t < e; t++) {
        while (p >= filler_start && p < filler_end)
            p = (p + 1) % ncb;
        position[(t / rows) + (t % rows) * qm] = p;
        p = (p + 1) % ncb;
    }
    return 0;
}

int mz_rate_recover(const mz_rr_cfg *cfg, const int8_t *llr, const int8_t *stored,
                    int16_t *combined, uint8_t *covered, int8_t *harq_image, int16_t *dec_in)
{
    int zc = cfg->zc, ncb = cfg->ncb, e = cfg->e, qm = cfg->qm;
    int cols = graph_cols[cfg->bg - 1];
    int filler_start = imax(cfg->kp - 2 * zc, 0);
    int filler_end = cfg->k - 2 * zc;
    int filler_max = (1 << (cfg->harq_w - 1)) - 1;
    int read_stored = cfg->harq_en && !cfg->new_data;
    int16_t *sum;
    uint8_t *hit;

    if (cfg->bg < 1 || cfg->bg > 2 || mz_lifting_set(zc) < 0 || qm < 1 || e < qm || e % qm ||
        ncb < filler_end || ncb > (cols - 2) * zc || cfg->rv < 0 || cfg->rv > 3 ||
        cfg->kp > cfg->k || cfg->llr_w < 2 || cfg->harq_w < 2 || cfg->harq_w > 8 || filler_end <= 0)
        return MZ_ERR_ARG;
    if (ncb - (filler_end - filler_start) <= 0)
        return MZ_ERR_ARG;
    sum = calloc(ncb, sizeof *sum);
    hit = calloc(ncb, 1);
    if (!sum || !hit) {
        free(sum);
        free(hit);
        return MZ_ERR_MEMORY;
    }

    /* de-interleave and select */
    int rows = e / qm;
    int k = mz_k0(cfg->bg, zc, ncb, cfg->rv);
    for (int t = 0; t < e; t++) {
        int value = mz_sat(llr[(t / rows) + (t % rows) * qm], cfg->llr_w);
        while (k >= filler_start && k < filler_end)
            k = (k + 1) % ncb;
        sum[k] = (int16_t)mz_sat(sum[k] + value, cfg->harq_w);
        hit[k] = 1;
        k = (k + 1) % ncb;
    }

    /* combine */
    for (k = 0; k < ncb; k++) {
        int value;
        int filler = k >= filler_start && k < filler_end;
        if (filler) {
            value = 0;
        } else if (!read_stored) {
            value = sum[k];
        } else {
            int old = (cfg->rd_err || !stored) ? 0 : mz_sat(stored[k], cfg->harq_w);
            value = hit[k] ? mz_sat(old + sum[k], cfg->harq_w) : old;
        }
        sum[k] = (int16_t)value;
        if (combined)
            combined[k] = (int16_t)value;
        if (covered)
            covered[k] = hit[k];
        if (harq_image)
            harq_image[k] = (int8_t)value;
    }
    if (harq_image)
        memset(harq_image + ncb, 0, mz_harq_stride(ncb) - ncb);

    /* decoder input; the punctured columns come first, so a filler bit inside them reads 0 */
    if (dec_in) {
        for (int n = 0; n < cols * zc; n++) {
            int m = n - 2 * zc;
            if (n < 2 * zc)
                dec_in[n] = 0;
            else if (n >= cfg->kp && n < cfg->k)
                dec_in[n] = (int16_t)filler_max;
            else if (m < ncb)
                dec_in[n] = sum[m];
            else
                dec_in[n] = 0;
        }
    }
    free(sum);
    free(hit);
    return 0;
}

/* LAYERED DECODER */

int mz_dec_layers(int bg, int cover_cols)
{
    int rows = graph_rows[bg - 1], kb = graph_kb[bg - 1];
    return 4 + imin(rows - 4, imax(0, cover_cols - kb - 4));
}

int mz_dec_passes(int zc, int lanes)
{
    for (int p = 1; p <= 4; p *= 2)
        if (zc <= p * lanes && zc % p == 0)
            return p;
    return MZ_ERR_ARG;
}

int mz_dec_check_cfg(const mz_dec_cfg *cfg)
{
    if (!table_loaded && mz_bg_load(NULL))
        return MZ_ERR_TABLE;
    if (cfg->bg < 1 || cfg->bg > 2 || mz_lifting_set(cfg->zc) < 0)
        return MZ_ERR_ARG;
    if (cfg->kp < 1 || cfg->kp > graph_kb[cfg->bg - 1] * cfg->zc)
        return MZ_ERR_ARG;
    if (cfg->crc_sel < 0 || cfg->crc_sel > 2 || cfg->max_iter < 1 || cfg->max_iter > MZ_MAX_ITER)
        return MZ_ERR_ARG;
    if (cfg->ed_en && (cfg->ed_limit < 1 || cfg->ed_limit > 255))
        return MZ_ERR_ARG;
    if (cfg->t0 < 0 || cfg->t0 > 1023 || cfg->td < 0 || cfg->td > 255 || cfg->offset < 0 ||
        cfg->offset > 7 || cfg->cover_cols < 0 || cfg->cover_cols > 127)
        return MZ_ERR_ARG;
    if (cfg->harq_w < 6 || cfg->harq_w > 8 || cfg->lanes < 1 ||
        mz_dec_passes(cfg->zc, cfg->lanes) < 0)
        return MZ_ERR_ARG;
    return 0;
}

int mz_syndrome(int bg, int zc, int layers, const uint8_t *hard)
{
    int unsatisfied = 0;
    for (int r = 0; r < layers; r++) {
        int degree = row_degree[bg - 1][r];
        for (int z = 0; z < zc; z++) {
            int parity = 0;
            for (int e = 0; e < degree; e++)
                parity ^= hard[edge_col[bg - 1][r][e] * zc + (z + mz_bg_edge_shift(bg, r, e, zc)) % zc];
            unsatisfied += parity;
        }
    }
    return unsatisfied;
}

typedef struct {
    const mz_dec_cfg *cfg;
    int cols, layers, zc, max_app, max_msg;
    int shift[MZ_MAX_ROWS][MAX_DEGREE];
    int msg_base[MZ_MAX_ROWS + 1];
    int16_t app[MZ_MAX_BITS];
    uint8_t decided[MZ_MAX_BITS];
    int8_t reenabled_sign[MZ_MAX_BITS]; /* statistics only: sign a re-enabled bit was decided with */
    uint32_t reenables;
    int16_t *msg;
    int passes, word_bits;
    int16_t rotation[MZ_MAX_COLS][4]; /* stored rotation of each APP word */
} decoder;

static int sat_app(const decoder *d, int value)
{
    return value > d->max_app ? d->max_app : value < -d->max_app ? -d->max_app : value;
}

static void decoder_restart(decoder *d, const int16_t *llr)
{
    for (int n = 0; n < d->cols * d->zc; n++)
        d->app[n] = llr[n];
    memset(d->decided, 0, sizeof d->decided);
    memset(d->reenabled_sign, 0, sizeof d->reenabled_sign);
    memset(d->msg, 0, sizeof(int16_t) * (size_t)d->msg_base[d->layers] * d->zc);
    memset(d->rotation, 0, sizeof d->rotation);
}

/* APP lane writes of one decoded edge. Its P word writes each store a
 * rotation, and only a word that keeps its rotation leaves lanes unwritten
 * (kept[w] of them, the bits of word w that stay decided). */
static uint32_t edge_writes(decoder *d, int col, int shift, const int *kept)
{
    uint32_t writes = 0;
    for (int k = 0; k < d->passes; k++) {
        int word = (shift + k) % d->passes;
        int rotation = (shift + k) / d->passes;
        if (rotation == d->word_bits)
            rotation = 0;
        writes += (uint32_t)(d->word_bits - (rotation == d->rotation[col][word] ? kept[word] : 0));
        d->rotation[col][word] = (int16_t)rotation;
    }
    return writes;
}

/* One iteration over the decoded rows. Returns 1 when every check was
 * satisfied when evaluated and no hard decision changed. A bit still decided
 * when early decision is off (a continued fallback) is re-enabled by its
 * first write, satisfied or not. */
static int decoder_iteration(decoder *d, int early, int threshold, uint32_t *writes)
{
    const mz_dec_cfg *cfg = d->cfg;
    int bg = cfg->bg, zc = d->zc;
    int all_satisfied = 1, changed = 0;

    for (int r = 0; r < d->layers; r++) {
        int degree = row_degree[bg - 1][r];
        int kept[MAX_DEGREE][4] = {{0}};
        for (int z = 0; z < zc; z++) {
            int bit[MAX_DEGREE], read[MAX_DEGREE], q[MAX_DEGREE];
            int16_t *message = d->msg + (size_t)(d->msg_base[r]) * zc;
            int min1 = d->max_msg + 1, min2 = d->max_msg + 1, first = -1, negatives = 0, parity = 0;

            /* phase 1 */
            for (int e = 0; e < degree; e++) {
                int magnitude;
                bit[e] = edge_col[bg - 1][r][e] * zc + (z + d->shift[r][e]) % zc;
                read[e] = d->app[bit[e]];
                q[e] = sat_app(d, read[e] - message[e * zc + z]);
                parity ^= read[e] < 0;
                negatives += q[e] < 0;
                magnitude = imin(q[e] < 0 ? -q[e] : q[e], d->max_msg);
                if (magnitude < min1) {
                    min2 = min1;
                    min1 = magnitude;
                    first = e;
                } else if (magnitude < min2) {
                    min2 = magnitude;
                }
            }
            if (parity)
                all_satisfied = 0;

            /* phase 2 */
            for (int e = 0; e < degree; e++) {
                int magnitude = imax((e == first ? min2 : min1) - cfg->offset, 0);
                int negative = (negatives - (q[e] < 0)) & 1;
                int r_new = negative ? -magnitude : magnitude;
                int value;
                message[e * zc + z] = (int16_t)r_new;
                if (d->decided[bit[e]]) {
                    if (early && !parity) {
                        kept[e][(z + d->shift[r][e]) % zc % d->passes]++;
                        continue;
                    }
                    d->decided[bit[e]] = 0;
                    d->reenabled_sign[bit[e]] = read[e] < 0 ? -1 : 1;
                    d->reenables++;
                    value = sat_app(d, (read[e] < 0 ? -cfg->t0 : cfg->t0) + r_new);
                } else {
                    value = sat_app(d, q[e] + r_new);
                    if (early && (value < 0 ? -value : value) > threshold) {
                        d->decided[bit[e]] = 1;
                        value = value < 0 ? -d->max_app : d->max_app;
                    }
                }
                d->app[bit[e]] = (int16_t)value;
                if ((value < 0) != (read[e] < 0))
                    changed = 1;
            }
        }

        for (int e = 0; e < degree; e++)
            *writes += edge_writes(d, edge_col[bg - 1][r][e], d->shift[r][e], kept[e]);
    }
    return all_satisfied && !changed;
}

static uint32_t decided_count(const decoder *d)
{
    uint32_t count = 0;
    for (int n = 0; n < d->cols * d->zc; n++)
        count += d->decided[n];
    return count;
}

/* Statistics of the early-decision pass, taken before a restart clears them */
static void ed_statistics(const decoder *d, mz_dec_result *res)
{
    res->reenables = d->reenables;
    res->overturned = 0;
    for (int n = 0; n < d->cols * d->zc; n++)
        if (d->reenabled_sign[n] && (d->reenabled_sign[n] < 0) != (d->app[n] < 0))
            res->overturned++;
}

static void hard_bits(const decoder *d, uint8_t *hard)
{
    for (int n = 0; n < d->cols * d->zc; n++)
        hard[n] = d->app[n] < 0;
}

int mz_decode(const mz_dec_cfg *cfg, const int16_t *llr, mz_dec_result *res)
{
    static decoder d;
    int status = mz_dec_check_cfg(cfg);
    int bg = cfg->bg, zc = cfg->zc;
    int early, iteration, ed_iterations = 0, fallback = 0, last_passed = 0;
    int input_limit = 1 << (cfg->harq_w - 1);

    if (status)
        return status;
    for (int n = 0; n < graph_cols[bg - 1] * zc; n++)
        if (llr[n] < -input_limit || llr[n] >= input_limit)
            return MZ_ERR_ARG;

    memset(res, 0, sizeof *res);
    d.cfg = cfg;
    d.zc = zc;
    d.cols = graph_cols[bg - 1];
    d.layers = mz_dec_layers(bg, cfg->cover_cols);
    d.max_app = (1 << (cfg->harq_w + 1)) - 1;
    d.max_msg = (1 << (cfg->harq_w - 1)) - 1;
    d.passes = mz_dec_passes(zc, cfg->lanes);
    d.word_bits = zc / d.passes;
    d.msg_base[0] = 0;
    for (int r = 0; r < d.layers; r++) {
        for (int e = 0; e < row_degree[bg - 1][r]; e++)
            d.shift[r][e] = mz_bg_edge_shift(bg, r, e, zc);
        d.msg_base[r + 1] = d.msg_base[r] + row_degree[bg - 1][r];
    }
    d.msg = calloc((size_t)d.msg_base[d.layers] * zc, sizeof(int16_t));
    if (!d.msg)
        return MZ_ERR_MEMORY;
    decoder_restart(&d, llr);
    d.reenables = 0;

    /* iterations */
    early = cfg->ed_en;
    for (iteration = 0; iteration < cfg->max_iter;) {
        uint32_t writes = 0;
        int passed = decoder_iteration(&d, early, cfg->t0 + cfg->td * iteration, &writes);
        res->iter_passed[iteration] = passed;
        res->iter_writes[iteration] = writes;
        res->app_writes += writes;
        last_passed = passed;
        iteration++;
        if (early) {
            int end_pass = 0;
            ed_iterations++;
            res->iter_decided[iteration - 1] = decided_count(&d);
            res->decided_sum += res->iter_decided[iteration - 1];
            if (passed) {
                hard_bits(&d, res->hard);
                if (mz_crc(cfg->crc_sel, res->hard, cfg->kp) == 0) {
                    ed_statistics(&d, res);
                    break;
                }
                end_pass = 1;
                res->ed_end = 1;
            } else if (ed_iterations == cfg->ed_limit) {
                end_pass = 2;
                res->ed_end = 2;
            }
            if (end_pass || iteration == cfg->max_iter)
                ed_statistics(&d, res);
            if (end_pass) {
                if (iteration == cfg->max_iter)
                    break;
                early = 0;
                fallback = 1;
                if (end_pass == 1)
                    decoder_restart(&d, llr);
            }
        } else if (cfg->term_en && passed) {
            break;
        }
    }

    /* decision */
    hard_bits(&d, res->hard);
    memcpy(res->app, d.app, sizeof(int16_t) * (size_t)d.cols * zc);
    res->iterations = iteration;
    res->ed_iterations = ed_iterations;
    res->fallback = fallback;
    res->fallback_reenables = fallback ? d.reenables - res->reenables : 0;
    res->layers = d.layers;
    res->syn_zero = last_passed || mz_syndrome(bg, zc, d.layers, res->hard) == 0;
    res->crc_rem = mz_crc(cfg->crc_sel, res->hard, cfg->kp);
    res->crc_ok = res->crc_rem == 0;
    res->pass = res->syn_zero && res->crc_ok;
    free(d.msg);
    d.msg = NULL;

    /* cycle figures */
    {
        int gated = cfg->term_en || cfg->ed_en;
        int first = fallback && res->ed_end == 1 ? ed_iterations : iteration;
        res->sched_iters = iteration;
        status = mz_schedule(bg, zc, cfg->lanes, d.layers, first, gated, res->iter_start,
                             res->iter_cycles, res->iter_last_write, res->iter_reads);
        if (!status && fallback)
            status = mz_schedule(bg, zc, cfg->lanes, d.layers, iteration - first, gated,
                                 res->iter_start + first, res->iter_cycles + first,
                                 res->iter_last_write + first, res->iter_reads + first);
    }
    return status;
}

/* SCHEDULE MODEL */

int mz_schedule(int bg, int zc, int lanes, int layers, int n, int gated, int *start, int *cycles,
                int *last_write, int *reads)
{
    static int ready[MZ_MAX_COLS * 4];
    int passes = mz_dec_passes(zc, lanes);
    int last_read = -1, units = 0;
    int write_end[MZ_Q_BANKS] = {0}; /* last write issue of sub-layers u - 1, u - 2, ... */
    int first_start = 0;

    if (!table_loaded && mz_bg_load(NULL))
        return MZ_ERR_TABLE;
    if (passes < 0 || layers < 4 || layers > graph_rows[bg - 1])
        return MZ_ERR_ARG;
    memset(ready, 0, sizeof ready);

    for (int i = 0; i < n; i++) {
        int begin = -1;
        reads[i] = 0;
        for (int r = 0; r < layers; r++) {
            int degree = row_degree[bg - 1][r];
            for (int p = 0; p < passes; p++) {
                int word[MAX_DEGREE];
                int cycle = last_read + 1;
                int write_first;

                /* reads */
                if (units >= MZ_Q_BANKS)
                    cycle = imax(cycle, write_end[MZ_Q_BANKS - 1] + 1);
                if (gated && i > 0 && r == 0 && p == 0)
                    cycle = imax(cycle, write_end[0] + MZ_DRAIN_GAP);
                for (int e = 0; e < degree; e++) {
                    int shift = mz_bg_edge_shift(bg, r, e, zc);
                    word[e] = edge_col[bg - 1][r][e] * passes + (p + shift) % passes;
                }
                for (int k = 0; k < degree; k++) {
                    if (k > 0)
                        cycle = last_read + 1;
                    cycle = imax(cycle, ready[word[edge_order[0][bg - 1][r][k]]]);
                    if (begin < 0)
                        begin = cycle;
                    last_read = cycle;
                }

                /* writes */
                write_first = last_read + MZ_DEPTH;
                if (units >= 1)
                    write_first = imax(write_first, write_end[0] + 1);
                for (int k = 0; k < degree; k++)
                    ready[word[edge_order[1][bg - 1][r][k]]] = write_first + k + 1;
                memmove(write_end + 1, write_end, sizeof(int) * (MZ_Q_BANKS - 1));
                write_end[0] = write_first + degree - 1;
                units++;
                reads[i] += degree;
            }
        }
        if (i == 0)
            first_start = begin;
        start[i] = begin - first_start;
        last_write[i] = write_end[0] - first_start;
    }
    for (int i = 0; i < n; i++)
        cycles[i] = (i + 1 < n ? start[i + 1] : last_write[i] + 1) - start[i];
    return 0;
}

/* ENCODER */

static void rotate_add(uint8_t *out, const uint8_t *in, int shift, int zc)
{
    for (int z = 0; z < zc; z++)
        out[z] ^= in[(z + shift) % zc];
}

/* Solves P^shift x = sum for x. */
static void unrotate(uint8_t *x, const uint8_t *sum, int shift, int zc)
{
    for (int z = 0; z < zc; z++)
        x[(z + shift) % zc] = sum[z];
}

int mz_ldpc_encode(int bg, int zc, const uint8_t *msg, uint8_t *cw)
{
    int rows, cols, kb;
    uint8_t known[MZ_MAX_COLS] = {0};
    uint8_t sum[MZ_MAX_ZC];

    if (!table_loaded && mz_bg_load(NULL))
        return MZ_ERR_TABLE;
    if (bg < 1 || bg > 2 || mz_lifting_set(zc) < 0)
        return MZ_ERR_ARG;
    rows = graph_rows[bg - 1];
    cols = graph_cols[bg - 1];
    kb = graph_kb[bg - 1];
    memset(cw, 0, (size_t)cols * zc);
    memcpy(cw, msg, (size_t)kb * zc);
    for (int c = 0; c < kb; c++)
        known[c] = 1;

    /* first core parity from the sum of the core rows */
    {
        int count[MZ_MAX_ZC] = {0}, odd = -1;
        memset(sum, 0, sizeof sum);
        for (int r = 0; r < 4; r++)
            for (int e = 0; e < row_degree[bg - 1][r]; e++) {
                int c = edge_col[bg - 1][r][e], s = mz_bg_edge_shift(bg, r, e, zc);
                if (c < kb)
                    rotate_add(sum, cw + c * zc, s, zc);
                else if (c == kb)
                    count[s]++;
            }
        for (int s = 0; s < zc; s++)
            if (count[s] & 1)
                odd = s;
        if (odd < 0)
            return MZ_ERR_TABLE;
        unrotate(cw + kb * zc, sum, odd, zc);
        known[kb] = 1;
    }

    /* remaining parity: any row with a single unknown column solves it */
    for (int progress = 1; progress;) {
        progress = 0;
        for (int r = 0; r < rows; r++) {
            int unknown = -1, shift = 0, count = 0;
            for (int e = 0; e < row_degree[bg - 1][r]; e++)
                if (!known[edge_col[bg - 1][r][e]]) {
                    unknown = edge_col[bg - 1][r][e];
                    shift = mz_bg_edge_shift(bg, r, e, zc);
                    count++;
                }
            if (count != 1)
                continue;
            memset(sum, 0, sizeof sum);
            for (int e = 0; e < row_degree[bg - 1][r]; e++) {
                int c = edge_col[bg - 1][r][e];
                if (c != unknown)
                    rotate_add(sum, cw + c * zc, mz_bg_edge_shift(bg, r, e, zc), zc);
            }
            unrotate(cw + unknown * zc, sum, shift, zc);
            known[unknown] = 1;
            progress = 1;
        }
    }
    for (int c = 0; c < cols; c++)
        if (!known[c])
            return MZ_ERR_TABLE;
    return mz_syndrome(bg, zc, rows, cw) ? MZ_ERR_TABLE : 0;
}

/* DESCRIPTOR */

static uint64_t field(const uint8_t *bytes, int lsb, int width)
{
    uint64_t value = 0;
    for (int b = 0; b < width; b++)
        value |= (uint64_t)((bytes[(lsb + b) / 8] >> ((lsb + b) % 8)) & 1) << b;
    return value;
}

void mz_put_field(uint8_t *bytes, int lsb, int width, uint64_t value)
{
    for (int b = 0; b < width; b++) {
        int bit = lsb + b;
        bytes[bit / 8] = (uint8_t)((bytes[bit / 8] & ~(1 << (bit % 8))) |
                                   (((value >> b) & 1) << (bit % 8)));
    }
}

void mz_desc_parse(const uint8_t bytes[64], mz_desc *d)
{
    d->harq_addr = field(bytes, 0, 64);
    d->in_addr = field(bytes, 64, 64);
    d->out_addr = field(bytes, 128, 64);
    d->cbs_addr = field(bytes, 192, 64);
    d->op = (int)field(bytes, 256, 2);
    d->bg = (int)field(bytes, 258, 1) + 1;
    d->new_data = (int)field(bytes, 259, 1);
    d->harq_en = (int)field(bytes, 260, 1);
    d->term_en = (int)field(bytes, 261, 1);
    d->ed_en = (int)field(bytes, 262, 1);
    d->soft_en = (int)field(bytes, 263, 1);
    d->harq_keep = (int)field(bytes, 297, 1);
    d->tag = (int)field(bytes, 264, 8);
    d->max_iter = (int)field(bytes, 272, 8);
    d->ed_limit = (int)field(bytes, 280, 8);
    d->zc = (int)field(bytes, 288, 9);
    d->cover_cols = (int)field(bytes, 304, 7);
    d->c = (int)field(bytes, 312, 8);
    d->kp = (int)field(bytes, 320, 16);
    d->k = (int)field(bytes, 336, 16);
    d->f = (int)field(bytes, 352, 16);
    d->ncb = (int)field(bytes, 368, 16);
    d->tbs = (int)field(bytes, 384, 24);
    d->ea_count = (int)field(bytes, 408, 8);
    d->ea = (int)field(bytes, 416, 16);
    d->eb = (int)field(bytes, 432, 16);
    d->qm = (int)field(bytes, 448, 4);
    d->rv = (int)field(bytes, 452, 2);
    d->offset = (int)field(bytes, 456, 3);
    d->t0 = (int)field(bytes, 464, 10);
    d->td = (int)field(bytes, 480, 8);
    d->cookie = (int)field(bytes, 496, 16);
    d->cbg_en = (int)field(bytes, 298, 1);
    d->cbg_max = (int)field(bytes, 300, 4);
    d->cbgti = (int)field(bytes, 488, 8);
}

/* CODE-BLOCK GROUPS */

int mz_cbg_groups(int c, int n, int *first, int *size)
{
    int m_count, k1, k2, m1;

    if (c < 1 || n < 1)
        return MZ_ERR_ARG;
    m_count = imin(n, c);
    k1 = (c + m_count - 1) / m_count;
    k2 = c / m_count;
    m1 = c % m_count;
    for (int m = 0; m < m_count; m++) {
        if (first)
            first[m] = m < m1 ? m * k1 : m1 * k1 + (m - m1) * k2;
        if (size)
            size[m] = m < m1 ? k1 : k2;
    }
    return m_count;
}

int mz_cbg_schedule(const mz_desc *d, uint8_t *sched, int *j_of)
{
    int first[16], size[16], m_count, count = 0;

    if (d->c < 1)
        return 0;
    for (int r = 0; r < d->c; r++) {
        if (sched)
            sched[r] = !d->cbg_en;
        if (j_of)
            j_of[r] = d->cbg_en ? -1 : r;
    }
    if (!d->cbg_en)
        return d->c;
    m_count = mz_cbg_groups(d->c, imin(d->cbg_max, 16), first, size);
    if (m_count < 0)
        return 0;
    for (int m = 0; m < m_count; m++)
        if ((d->cbgti >> m) & 1)
            for (int r = first[m]; r < first[m] + size[m]; r++) {
                if (sched)
                    sched[r] = 1;
                if (j_of)
                    j_of[r] = count;
                count++;
            }
    /* groups are consecutive and in order, so j follows r */
    return count;
}

static uint32_t crc_times_x(int sel, uint32_t value)
{
    int width = crc_bits[sel];
    uint32_t carry = (value >> (width - 1)) & 1;
    value = (value << 1) & ((1u << width) - 1);
    return carry ? value ^ crc_poly[sel] : value;
}

static uint32_t crc_mulmod(int sel, uint32_t a, uint32_t b)
{
    uint32_t product = 0;
    for (int i = crc_bits[sel] - 1; i >= 0; i--) {
        product = crc_times_x(sel, product);
        if ((b >> i) & 1)
            product ^= a;
    }
    return product;
}

uint32_t mz_crc_shift(int sel, uint32_t p, long long zeros)
{
    uint32_t power = 1, square = crc_times_x(sel, 1);

    /* x^zeros mod g by squaring */
    while (zeros > 0) {
        if (zeros & 1)
            power = crc_mulmod(sel, power, square);
        square = crc_mulmod(sel, square, square);
        zeros >>= 1;
    }
    return crc_mulmod(sel, p, power);
}

static int multiple_of(int value, int qm) { return qm ? value % qm == 0 : value == 0; }

static int e_ok(int e, int qm) { return e >= qm && e <= MZ_MAX_E && multiple_of(e, qm); }

int mz_desc_check(const mz_desc *d, const mz_params *p, int tag_in_use)
{
    int kb = graph_kb[d->bg - 1];
    long long crc_cb = d->c > 1 ? 24 : 0;
    long long crc_tb = d->tbs > 3824 ? 24 : 16;
    int n = (d->bg == 1 ? 66 : 50) * d->zc;

    if (d->op > 1 || (d->op == 1 && !p->encoder_present))
        return 1;
    if (mz_lifting_set(d->zc) < 0)
        return 2;
    if (d->k != kb * d->zc)
        return 3;
    if (d->kp > d->k || d->f != d->k - d->kp)
        return 4;
    if (d->c < 1 || d->tbs <= 0 || d->tbs % 8 || (d->kp - crc_cb) % 8 ||
        (long long)d->c * (d->kp - crc_cb) != (long long)d->tbs + crc_tb ||
        (d->c > 1 && d->kp - crc_cb < crc_tb))
        return 5;
    if (d->cbg_en) {
        if (d->cbg_max != 2 && d->cbg_max != 4 && d->cbg_max != 6 && d->cbg_max != 8)
            return 13;
        if (!d->cbgti)
            return 14;
        if (d->cbgti >> imin(d->cbg_max, d->c))
            return 15;
        if (d->ea_count > mz_cbg_schedule(d, NULL, NULL))
            return 16;
    }
    if (!e_ok(d->ea, d->qm) || !e_ok(d->eb, d->qm) || d->ea_count > mz_cbg_schedule(d, NULL, NULL))
        return 6;
    if (d->qm != 1 && d->qm != 2 && d->qm != 4 && d->qm != 6 && d->qm != 8)
        return 7;
    if ((d->harq_addr | d->in_addr | d->out_addr | d->cbs_addr) & 63)
        return 8;
    if (d->op == 0 && tag_in_use)
        return 9;
    if (d->ncb < d->k - 2 * d->zc || d->ncb > n || (d->kp <= 2 * d->zc && d->ncb == d->k - 2 * d->zc))
        return 10;
    if (d->op == 0 && (d->max_iter < 1 || (d->ed_en && d->ed_limit < 1)))
        return 11;
    if (d->op == 0 && d->harq_keep && !d->harq_en)
        return 12;
    return 0;
}

/* JOB LEVEL */

void mz_job_init(mz_job *job)
{
    memset(job, 0, sizeof *job);
    job->params.llr_w = 8;
    job->params.harq_w = 8;
    job->params.lanes = 384;
    job->params.encoder_present = 1;
    job->harq_rd_err = calloc(256, 1);
    job->harq_wr_err = calloc(256, 1);
}

static void job_free_outputs(mz_job *job)
{
    free(job->tb);
    free(job->cbs);
    free(job->harq_image);
    free(job->soft);
    free(job->tb_written);
    job->tb_written = NULL;
    job->tb = NULL;
    job->cbs = NULL;
    job->harq_image = NULL;
    job->soft = NULL;
    job->tb_len = job->harq_len = job->soft_len = job->c = 0;
    job->cprime = job->groups = job->ctx_read = job->ctx_err = job->ctx_written = 0;
    job->ctx_addr = 0;
    memset(job->scheduled, 0, sizeof job->scheduled);
    memset(job->cpl, 0, sizeof job->cpl);
    memset(job->ctx_out, 0, sizeof job->ctx_out);
}

void mz_job_free(mz_job *job)
{
    job_free_outputs(job);
    for (int r = 0; r < 256; r++)
        free(job->packet[r]);
    free(job->stored);
    free(job->harq_rd_err);
    free(job->harq_wr_err);
    memset(job, 0, sizeof *job);
}

int mz_job_push_llr(mz_job *job, int r, int value)
{
    if (r < 0 || r > 255 || value < -128 || value > 127)
        return MZ_ERR_ARG;
    if (job->packet_len[r] == job->packet_cap[r]) {
        int cap = job->packet_cap[r] ? 2 * job->packet_cap[r] : 4096;
        int8_t *grown = realloc(job->packet[r], cap);
        if (!grown)
            return MZ_ERR_MEMORY;
        job->packet[r] = grown;
        job->packet_cap[r] = cap;
    }
    job->packet[r][job->packet_len[r]++] = (int8_t)value;
    return 0;
}

int mz_job_set_stored(mz_job *job, int offset, int value)
{
    if (offset < 0 || value < -128 || value > 255)
        return MZ_ERR_ARG;
    if (offset >= job->stored_len) {
        int len = imax(offset + 1, 2 * job->stored_len);
        int8_t *grown = realloc(job->stored, len);
        if (!grown)
            return MZ_ERR_MEMORY;
        memset(grown + job->stored_len, 0, len - job->stored_len);
        job->stored = grown;
        job->stored_len = len;
    }
    job->stored[offset] = (int8_t)value;
    return 0;
}

void mz_completion_head(uint8_t cpl[64], const mz_desc *d, int sq_index, int queue, int desc_err, int status)
{
    memset(cpl, 0, 64);
    mz_put_field(cpl, 0, 8, (uint64_t)status);
    mz_put_field(cpl, 8, 8, d->tag);
    mz_put_field(cpl, 16, 16, d->cookie);
    mz_put_field(cpl, 32, 16, (uint64_t)sq_index);
    mz_put_field(cpl, 48, 3, (uint64_t)queue);
    mz_put_field(cpl, 56, 8, (uint64_t)desc_err);
}

static void completion_head(mz_job *job, int status)
{
    mz_completion_head(job->cpl, &job->desc, job->sq_index, job->queue, job->desc_err, status);
}

/* Context of a CBG job: the header, then the groups carried from this job and the others from the
 * read, zero after a failed or mismatched read. */
static void context_record(uint8_t ctx[64], const mz_desc *d, int groups, const uint32_t *term,
                           const int *count)
{
    memset(ctx, 0, 64);
    mz_put_field(ctx, 0, 8, (uint64_t)d->c);
    mz_put_field(ctx, 8, 4, (uint64_t)groups);
    mz_put_field(ctx, 32, 24, (uint64_t)d->tbs);
    for (int m = 0; m < groups; m++) {
        mz_put_field(ctx, 64 + 32 * m, 24, term[m]);
        mz_put_field(ctx, 64 + 32 * m + 24, 8, (uint64_t)count[m]);
    }
}

/* Groups left out of the job, from the context read */
static void context_merge(mz_job *job, int groups, uint32_t *term, int *count)
{
    const mz_desc *d = &job->desc;
    int full = (1 << groups) - 1;

    job->ctx_read = (d->cbgti & full) != full;
    job->ctx_err = job->ctx_read &&
                   (job->ctx_rd_err || field(job->ctx_in, 0, 8) != (uint64_t)d->c ||
                    field(job->ctx_in, 8, 4) != (uint64_t)groups ||
                    field(job->ctx_in, 32, 24) != (uint64_t)d->tbs);
    for (int m = 0; m < groups; m++) {
        if ((d->cbgti >> m) & 1)
            continue;
        term[m] = job->ctx_err ? 0 : (uint32_t)field(job->ctx_in, 64 + 32 * m, 24);
        count[m] = job->ctx_err ? 0 : (int)field(job->ctx_in, 64 + 32 * m + 24, 8);
    }
}

/* Merge of the groups and the completion record of a decode job. A CBG job reports on the whole
 * transport block from its groups, and a data write error empties the groups it carried. */
static int decode_record(mz_job *job, const int *size, int carried, uint32_t *group_term, int *group_count,
                         int passed, int max_iter, uint32_t iter_sum, uint32_t tb_rem, int rd_any, int wr_any,
                         int fallback)
{
    const mz_desc *d = &job->desc;
    int ack = 0, status;

    if (d->cbg_en) {
        tb_rem = 0;
        passed = 0;
        for (int m = 0; m < job->groups; m++) {
            tb_rem ^= group_term[m];
            passed += group_count[m];
            if (group_count[m] == size[m])
                ack |= 1 << m;
        }
        status = (ack == (1 << job->groups) - 1 && tb_rem == 0) ? MZ_ST_OK : MZ_ST_DECODE_FAIL;
    } else {
        status = (passed == d->c && tb_rem == 0) ? MZ_ST_OK : MZ_ST_DECODE_FAIL;
    }
    if (job->data_wr_err) {
        status = MZ_ST_WRITE_ERR;
        ack &= ~carried;
        for (int m = 0; m < job->groups; m++)
            if ((carried >> m) & 1)
                group_term[m] = 0, group_count[m] = 0;
    }
    if (d->cbg_en)
        context_record(job->ctx_out, d, job->groups, group_term, group_count);
    completion_head(job, status);
    mz_put_field(job->cpl, 64, 8, d->c);
    mz_put_field(job->cpl, 72, 8, (uint64_t)passed);
    mz_put_field(job->cpl, 80, 8, (uint64_t)max_iter);
    mz_put_field(job->cpl, 88, 1, tb_rem == 0);
    mz_put_field(job->cpl, 89, 1, (uint64_t)rd_any);
    mz_put_field(job->cpl, 90, 1, (uint64_t)wr_any);
    mz_put_field(job->cpl, 91, 1, (uint64_t)fallback);
    mz_put_field(job->cpl, 92, 1, job->data_wr_err != 0);
    mz_put_field(job->cpl, 94, 1, job->ctx_err);
    mz_put_field(job->cpl, 96, 24, tb_rem);
    mz_put_field(job->cpl, 120, 8, (uint64_t)ack);
    mz_put_field(job->cpl, 128, 32, iter_sum);
    return status;
}

int mz_job_run(mz_job *job)
{
    static int16_t dec_in[MZ_MAX_BITS];
    static mz_dec_result result;
    const mz_desc *d = &job->desc;
    const mz_params *p = &job->params;
    int crc_cb, crc_tb, payload, status, tb_sel;
    int passed = 0, max_iter = 0, fallback = 0, rd_any = 0, wr_any = 0;
    uint32_t iter_sum = 0, tb_rem;
    uint8_t *tb_bits;
    int *position = NULL;
    int write_back, soft_offset = 0;
    int j_of[256], first[8], size[8];
    int group_count[8] = {0}, group_of[256];
    uint32_t group_term[8] = {0};
    int carried = 0;

    job_free_outputs(job);
    if (p->llr_w < 6 || p->llr_w > 8 || p->harq_w < 6 || p->harq_w > 8 || p->lanes < 1)
        return MZ_ERR_ARG;
    if (!table_loaded && mz_bg_load(NULL))
        return MZ_ERR_TABLE;

    /* descriptor */
    mz_desc_parse(job->desc_bytes, &job->desc);
    job->desc_err = mz_desc_check(d, p, job->tag_in_use);
    if (job->desc_err) {
        completion_head(job, job->aborted ? 3 : MZ_ST_DESC_ERR);
        return job->aborted ? 3 : MZ_ST_DESC_ERR;
    }
    if (d->op == 1)
        return MZ_ERR_UNSUPPORTED;
    if (mz_dec_passes(d->zc, p->lanes) < 0)
        return MZ_ERR_ARG;
    job->cprime = mz_cbg_schedule(d, job->scheduled, j_of);
    for (int r = 0; r < d->c; r++)
        if (job->scheduled[r] && job->packet_len[r] < (j_of[r] < d->ea_count ? d->ea : d->eb))
            return MZ_ERR_NODATA;

    crc_cb = d->c > 1 ? 24 : 0;
    crc_tb = d->tbs > 3824 ? 24 : 16;
    tb_sel = crc_tb == 24 ? MZ_CRC24A : MZ_CRC16;
    payload = d->kp - crc_cb;
    job->c = d->c;
    job->stride = mz_harq_stride(d->ncb);
    job->tb_len = d->tbs / 8;
    job->tb = calloc(job->tb_len, 1);
    job->tb_written = calloc(job->tb_len, 1);
    job->cbs = calloc((size_t)d->c * 16, 1);
    tb_bits = calloc((size_t)d->c * payload, 1);
    write_back = d->harq_en && !d->harq_keep;
    if (write_back) {
        job->harq_len = d->c * job->stride;
        job->harq_image = calloc(job->harq_len, 1);
    }
    if (d->soft_en) {
        job->soft_len = d->ea_count * d->ea + (job->cprime - d->ea_count) * d->eb;
        job->soft = calloc(job->soft_len, 1);
        position = malloc(sizeof(int) * (size_t)imax(d->ea, d->eb));
    }
    if (!job->tb || !job->tb_written || !job->cbs || !tb_bits || (write_back && !job->harq_image) ||
        (d->soft_en && (!job->soft || !position))) {
        free(tb_bits);
        free(position);
        return MZ_ERR_MEMORY;
    }

    /* groups and context */
    if (d->cbg_en) {
        job->groups = mz_cbg_groups(d->c, d->cbg_max, first, size);
        for (int m = 0; m < job->groups; m++)
            for (int r = first[m]; r < first[m] + size[m]; r++)
                group_of[r] = m;
        carried = d->cbgti & ((1 << job->groups) - 1);
        context_merge(job, job->groups, group_term, group_count);
        job->ctx_addr = d->cbs_addr + 64 * (uint64_t)((d->c + 3) / 4);
        job->ctx_written = 1;
    }
    if (job->aborted) {
        free(tb_bits);
        free(position);
        for (int m = 0; m < job->groups; m++)
            if ((carried >> m) & 1)
                group_term[m] = 0, group_count[m] = 0;
        if (d->cbg_en)
            context_record(job->ctx_out, d, job->groups, group_term, group_count);
        job->tb_len = job->harq_len = job->soft_len = job->c = 0;
        completion_head(job, 3);
        return 3;
    }

    for (int r = 0; r < d->c; r++) {
        mz_rr_cfg rr;
        mz_dec_cfg dc;
        int8_t *stored = NULL;
        int reads = d->harq_en && !d->new_data;
        int rd_err = reads && job->harq_rd_err[r];
        int wr_err = write_back && job->harq_wr_err[r];
        uint8_t *rec = job->cbs + 16 * r;

        if (!job->scheduled[r])
            continue;

        /* rate recovery and combining */
        rr.bg = d->bg;
        rr.zc = d->zc;
        rr.kp = d->kp;
        rr.k = d->k;
        rr.ncb = d->ncb;
        rr.e = j_of[r] < d->ea_count ? d->ea : d->eb;
        rr.qm = d->qm;
        rr.rv = d->rv;
        rr.llr_w = p->llr_w;
        rr.harq_w = p->harq_w;
        rr.harq_en = d->harq_en;
        rr.new_data = d->new_data;
        rr.rd_err = rd_err;
        if (reads && !rd_err) {
            stored = calloc(d->ncb, 1);
            if (!stored) {
                free(tb_bits);
                free(position);
                return MZ_ERR_MEMORY;
            }
            for (int k = 0; k < d->ncb; k++) {
                long offset = (long)r * job->stride + k;
                stored[k] = offset < job->stored_len ? job->stored[offset] : 0;
            }
        }
        status = mz_rate_recover(&rr, job->packet[r], stored,
                                 NULL, NULL,
                                 write_back ? job->harq_image + (size_t)r * job->stride : NULL,
                                 dec_in);
        free(stored);
        if (status) {
            free(tb_bits);
            free(position);
            return status;
        }

        /* decode */
        dc.bg = d->bg;
        dc.zc = d->zc;
        dc.kp = d->kp;
        dc.crc_sel = d->c > 1 ? MZ_CRC24B : (d->tbs > 3824 ? MZ_CRC24A : MZ_CRC16);
        dc.max_iter = d->max_iter;
        dc.term_en = d->term_en;
        dc.ed_en = d->ed_en;
        dc.ed_limit = d->ed_limit;
        dc.t0 = d->t0;
        dc.td = d->td;
        dc.offset = d->offset;
        dc.cover_cols = d->cover_cols;
        dc.harq_w = p->harq_w;
        dc.lanes = p->lanes;
        status = mz_decode(&dc, dec_in, &result);
        if (status) {
            free(tb_bits);
            free(position);
            return status;
        }
        memcpy(tb_bits + (size_t)r * payload, result.hard, payload);
        for (long bit = (long)r * payload; bit < (long)(r + 1) * payload && bit < d->tbs; bit += 8)
            job->tb_written[bit / 8] = 1;

        /* TB CRC term of the block and its group */
        if (d->cbg_en) {
            int m = group_of[r];
            uint32_t p_r = mz_crc(tb_sel, tb_bits + (size_t)r * payload, payload);
            group_term[m] ^= mz_crc_shift(tb_sel, p_r, (long long)payload * (d->c - 1 - r));
            group_count[m] += result.pass;
        }

        /* soft output, in j order */
        if (d->soft_en) {
            int n;
            mz_select_positions(d->bg, d->zc, d->kp, d->k, d->ncb, d->rv, rr.e, d->qm, position);
            for (int j = 0; j < rr.e; j++) {
                n = 2 * d->zc + position[j];
                job->soft[soft_offset + j] = (uint8_t)mz_sat(result.app[n] - dec_in[n], p->llr_w);
            }
            soft_offset += rr.e;
        }

        /* CB status record */
        mz_put_field(rec, 0, 1, result.pass);
        mz_put_field(rec, 1, 1, result.crc_ok);
        mz_put_field(rec, 2, 1, result.syn_zero);
        mz_put_field(rec, 3, 1, result.fallback);
        mz_put_field(rec, 4, 1, rd_err);
        mz_put_field(rec, 5, 1, wr_err);
        mz_put_field(rec, 8, 8, result.iterations);
        mz_put_field(rec, 16, 16, r);
        mz_put_field(rec, 32, 32, result.decided_sum);
        mz_put_field(rec, 64, 32, result.app_writes);
        mz_put_field(rec, 96, 24, result.crc_rem);
        mz_put_field(rec, 120, 8, result.ed_iterations);

        passed += result.pass;
        max_iter = imax(max_iter, result.iterations);
        iter_sum += result.iterations;
        fallback |= result.fallback;
        rd_any |= rd_err;
        wr_any |= wr_err;
    }

    /* transport block */
    for (int j = 0; j < d->tbs; j++)
        job->tb[j / 8] |= (uint8_t)(tb_bits[j] << (j % 8));
    tb_rem = mz_crc(tb_sel, tb_bits, d->tbs + crc_tb);
    free(tb_bits);
    free(position);

    return decode_record(job, size, carried, group_term, group_count, passed, max_iter, iter_sum, tb_rem,
                         rd_any, wr_any, fallback);
}

/* JOB WITH GIVEN BLOCK RESULTS */

int mz_job_tally(mz_job *job, const uint8_t *given, const int *pass, const int *iter, const uint32_t *partial)
{
    const mz_desc *d = &job->desc;
    int first[8], size[8], group_of[256], j_of[256];
    int group_count[8] = {0};
    uint32_t group_term[8] = {0};
    int payload, tb_sel;
    int passed = 0, max_iter = 0, carried = 0;
    uint32_t iter_sum = 0, tb_rem = 0;

    job_free_outputs(job);
    mz_desc_parse(job->desc_bytes, &job->desc);
    job->desc_err = mz_desc_check(d, &job->params, job->tag_in_use);
    if (job->desc_err) {
        completion_head(job, job->aborted ? 3 : MZ_ST_DESC_ERR);
        return job->aborted ? 3 : MZ_ST_DESC_ERR;
    }
    if (d->op == 1)
        return MZ_ERR_UNSUPPORTED;
    job->cprime = mz_cbg_schedule(d, job->scheduled, j_of);
    for (int r = 0; r < d->c; r++)
        if (job->scheduled[r] && !job->aborted && !given[r])
            return MZ_ERR_NODATA;
    payload = d->kp - (d->c > 1 ? 24 : 0);
    tb_sel = d->tbs > 3824 ? MZ_CRC24A : MZ_CRC16;

    /* groups and context, as in mz_job_run */
    if (d->cbg_en) {
        job->groups = mz_cbg_groups(d->c, d->cbg_max, first, size);
        for (int m = 0; m < job->groups; m++)
            for (int r = first[m]; r < first[m] + size[m]; r++)
                group_of[r] = m;
        carried = d->cbgti & ((1 << job->groups) - 1);
        context_merge(job, job->groups, group_term, group_count);
        job->ctx_addr = d->cbs_addr + 64 * (uint64_t)((d->c + 3) / 4);
        job->ctx_written = 1;
    }
    if (job->aborted) {
        for (int m = 0; m < job->groups; m++)
            if ((carried >> m) & 1)
                group_term[m] = 0, group_count[m] = 0;
        if (d->cbg_en)
            context_record(job->ctx_out, d, job->groups, group_term, group_count);
        completion_head(job, 3);
        return 3;
    }

    /* terms of the scheduled blocks */
    for (int r = 0; r < d->c; r++) {
        uint32_t term;
        if (!job->scheduled[r])
            continue;
        term = mz_crc_shift(tb_sel, partial[r], (long long)payload * (d->c - 1 - r));
        if (d->cbg_en) {
            group_term[group_of[r]] ^= term;
            group_count[group_of[r]] += pass[r] != 0;
        } else {
            tb_rem ^= term;
        }
        passed += pass[r] != 0;
        max_iter = imax(max_iter, iter[r]);
        iter_sum += (uint32_t)iter[r];
    }

    return decode_record(job, size, carried, group_term, group_count, passed, max_iter, iter_sum, tb_rem, 0, 0,
                         0);
}
