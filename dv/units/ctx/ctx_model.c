/* Text, index and expected results for the context unit test */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Also built as C++ by Verilator, so the DPI functions keep C names */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_READS 4096
#define MAX_LEN 320
#define SENTINEL 4

static int text_len;
static uint8_t *text;
static int32_t *suffix_array;
static uint8_t *bwt;
static int32_t *prefix_counts; /* 4 counts of real symbols in rows below i */
static int64_t counts[5];
static int64_t primary;

static uint8_t patterns[MAX_READS][MAX_LEN];
static uint8_t nmasks[MAX_READS][MAX_LEN];
static int pattern_len[MAX_READS];

/* Expected SMEM records of the last read searched */
#define MAX_RECORDS 8192
typedef struct {
    int64_t k, l, s;
    int start, end, flags;
} record_t;
static record_t records[MAX_RECORDS];
static int record_count;
static int record_flags;

static int seeded_anchors;

/* Summary and record flags */
#define FLAG_LIST_OVERFLOW 1
#define FLAG_CAPPED 4
#define FLAG_RESEED_OVERFLOW 8
#define RECORD_RESEED 8
#define RESEED_DEPTH 4

/* Re-seed figures of the last search, and of all expectation searches */
#define MAX_RESEEDS 1024
static int reseed_plant;
static int64_t search_steps;
static int reseed_searches, reseed_records, reseed_list_overflow, reseed_error, reseed_dropped;
static int64_t reseed_range[MAX_RESEEDS][2];
static int reseed_table_starts, reseed_table_refused, reseed_rule_breaks;
static int plain_checked, plain_mismatches, plain_first_mismatch = -1;
static int a_run_len = 100;
static int step_error_rate;
static int line_error_rate;
static int64_t last[3];
static uint64_t rng;

static uint32_t next_random(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (uint32_t)(rng >> 11);
}

static uint64_t mix(uint64_t x)
{
    x ^= x >> 31;
    x *= 0x7fb5d329728ea185ULL;
    x ^= x >> 27;
    x *= 0x81dadef4bc2dd44dULL;
    x ^= x >> 33;
    return x;
}

/* Suffix order by prefix doubling, the sentinel below every symbol. We
   sort by rank pairs because comparing whole suffixes takes quadratic time
   on a long run of one base, which the widest-size texts hold. */
static int32_t *sort_rank;
static int sort_step;

static int compare_ranks(const void *a, const void *b)
{
    int i = *(const int32_t *)a;
    int j = *(const int32_t *)b;
    int next_i, next_j;
    if (sort_rank[i] != sort_rank[j]) return sort_rank[i] < sort_rank[j] ? -1 : 1;
    next_i = i + sort_step < text_len ? sort_rank[i + sort_step] : -1;
    next_j = j + sort_step < text_len ? sort_rank[j + sort_step] : -1;
    return next_i < next_j ? -1 : next_i > next_j;
}

static void sort_suffixes(int32_t *order, int n)
{
    int32_t *rank = (int32_t *)malloc(sizeof(int32_t) * n);
    int i;
    sort_rank = (int32_t *)malloc(sizeof(int32_t) * n);
    for (i = 0; i < n; i++) {
        order[i] = i;
        sort_rank[i] = text[i];
    }
    for (sort_step = 1;; sort_step *= 2) {
        qsort(order, n, sizeof(int32_t), compare_ranks);
        rank[order[0]] = 0;
        for (i = 1; i < n; i++) rank[order[i]] = rank[order[i - 1]] + (compare_ranks(&order[i - 1], &order[i]) < 0);
        memcpy(sort_rank, rank, sizeof(int32_t) * n);
        if (rank[order[n - 1]] == n - 1) break;
    }
    free(rank);
    free(sort_rank);
}

static int64_t occ(int c, int64_t row)
{
    if (row < 0) return 0;
    return prefix_counts[(row + 1) * 4 + c];
}

/* Bidirectional extension, written from the index arithmetic of the interface */
static void extend(int64_t k, int64_t l, int64_t s, int dir, int c, int64_t *out)
{
    int64_t tk[4], tl[4], sum;
    int a;
    if (dir) {
        int64_t t = k;
        k = l;
        l = t;
        c = 3 - c;
    }
    for (a = 0; a < 4; a++) {
        tk[a] = occ(a, k - 1);
        tl[a] = occ(a, k + s - 1);
    }
    out[0] = counts[c] + 1 + tk[c];
    out[2] = tl[c] - tk[c];
    sum = (k <= primary && primary <= k + s - 1) ? 1 : 0;
    for (a = c + 1; a < 4; a++) sum += tl[a] - tk[a];
    out[1] = l + sum;
    if (dir) {
        int64_t t = out[0];
        out[0] = out[1];
        out[1] = t;
    }
}

/* Naive scan: rows before the pattern's block, and rows in it */
static void scan_one(const uint8_t *p, int m, int64_t *below, int64_t *size)
{
    int64_t lo = 0, hit = 0;
    int i, t;
    for (i = 0; i <= text_len; i++) {
        int order = 0;
        for (t = 0; t < m; t++) {
            if (i + t >= text_len) {
                order = -1;
                break;
            }
            if (text[i + t] != p[t]) {
                order = text[i + t] < p[t] ? -1 : 1;
                break;
            }
        }
        if (order < 0) lo++;
        else if (order == 0) hit++;
    }
    *below = lo;
    *size = hit;
}

static void naive_interval(const uint8_t *p, int m, int64_t *out)
{
    uint8_t reverse[MAX_LEN];
    int64_t k, l, s, s2;
    int t;
    for (t = 0; t < m; t++) reverse[t] = 3 - p[m - 1 - t];
    scan_one(p, m, &k, &s);
    scan_one(reverse, m, &l, &s2);
    out[0] = k;
    out[1] = l;
    out[2] = s;
}

int ctx_model_line_error(int line)
{
    uint32_t r;
    if (!line_error_rate) return 0;
    r = (uint32_t)(mix((uint64_t)line * 0x9e3779b97f4a7c15ULL + 77) % (uint64_t)line_error_rate);
    return r == 0 ? 1 : r == 1 ? 2 : 0;
}

static int step_error(int64_t k, int64_t l, int64_t s, int sym)
{
    if (!step_error_rate) return 0;
    return mix((uint64_t)k * 1000003ULL + (uint64_t)l * 7919ULL + (uint64_t)s * 31ULL +
               (uint64_t)sym) % (uint64_t)step_error_rate == 0;
}

/* Staggered tiles: copy i holds tile bases [step * i, first + step * i)
   between changed flanks, so a read of the tile has several long and rare
   SMEMs around one anchor. The core is planted once and its bases 60 to 89
   twice more, so its re-seed finds them. */
#define TILE_LEN 120
#define CORE_LEN 150
static uint8_t tile[TILE_LEN], core[CORE_LEN];
static int tile_first, tile_step, tile_copies, planted;

static int other_base(int c) { return (c + 1 + next_random() % 3) & 3; }

static void plant_copy(uint8_t *forward, int at, const uint8_t *source, int source_len, int begin, int end)
{
    if (begin > 0) forward[at - 1] = other_base(source[begin - 1]);
    memcpy(forward + at, source + begin, end - begin);
    if (end < source_len) forward[at + end - begin] = other_base(source[end]);
}

static void plant_reseed(uint8_t *forward)
{
    int i, copy;
    for (i = 0; i < TILE_LEN; i++) tile[i] = next_random() & 3;
    for (i = 0; i < CORE_LEN; i++) core[i] = next_random() & 3;
    tile_first = 40 + next_random() % 15;
    tile_step = 5 + next_random() % 4;
    tile_copies = 6 + next_random() % 2;
    for (copy = 0; copy < tile_copies; copy++)
        plant_copy(forward, 1101 + 130 * copy, tile, TILE_LEN, tile_step * copy, tile_first + tile_step * copy);
    plant_copy(forward, 2050, core, CORE_LEN, 0, CORE_LEN);
    plant_copy(forward, 2250, core, CORE_LEN, 60, 90);
    plant_copy(forward, 2320, core, CORE_LEN, 60, 90);
    planted = 1;
}

/* Special texts, set before ctx_model_init. 1: A and T with one C in the
   middle of the forward strand, 2: A with its last run bases C, 3: A and T
   only */
static int text_kind, text_run;

void ctx_model_set_text(int kind, int run)
{
    text_kind = kind;
    text_run = run;
}

/* Tiles and core in the text, set before ctx_model_init */
void ctx_model_set_reseed_text(int on) { reseed_plant = on; }

/* Length of the planted run of A, set before ctx_model_init */
void ctx_model_set_a_run(int length)
{
    a_run_len = length < 1 ? 1 : length > 360 ? 360 : length;
}

int ctx_model_init(int seed, int forward_len, int step_rate, int line_rate)
{
    int n, i, c, trials, mismatches = 0;
    uint8_t *forward;
    if (forward_len < 64) forward_len = 64;
    if (forward_len > 1000000) forward_len = 1000000;
    rng = 0x2545f4914f6cdd1dULL ^ ((uint64_t)(unsigned)seed * 0x9e3779b97f4a7c15ULL);
    if (!rng) rng = 1;
    step_error_rate = step_rate;
    line_error_rate = line_rate;

    /* Forward text with a planted repeat, a tandem repeat and a low-complexity run */
    forward = (uint8_t *)malloc(forward_len);
    for (i = 0; i < forward_len; i++) forward[i] = next_random() & 3;
    if (forward_len >= 1200) {
        memcpy(forward + forward_len - 420, forward + 100, 400);
        for (i = 600; i < 690; i++) forward[i] = forward[600 + (i - 600) % 5];
        for (i = 700; i < 700 + a_run_len; i++) forward[i] = 0;
    }
    if (text_kind == 1 || text_kind == 3) {
        for (i = 0; i < forward_len; i++) forward[i] = (next_random() & 1) ? 3 : 0;
        if (text_kind == 1) forward[forward_len / 2] = 1;
    } else if (text_kind == 2) {
        for (i = 0; i < forward_len; i++) forward[i] = i < forward_len - text_run ? 0 : 1;
    }
    planted = 0;
    if (reseed_plant && forward_len >= 3000) plant_reseed(forward);
    n = 2 * forward_len;
    text_len = n;
    text = (uint8_t *)malloc(n + 1);
    memcpy(text, forward, forward_len);
    for (i = 0; i < forward_len; i++) text[forward_len + i] = 3 - forward[forward_len - 1 - i];
    text[n] = SENTINEL;
    free(forward);

    /* Suffix array and BWT */
    suffix_array = (int32_t *)malloc(sizeof(int32_t) * (n + 1));
    suffix_array[0] = n;
    for (i = 0; i < n; i++) suffix_array[i + 1] = i;
    sort_suffixes(suffix_array + 1, n);
    bwt = (uint8_t *)malloc(n + 1);
    prefix_counts = (int32_t *)calloc((size_t)(n + 2) * 4, sizeof(int32_t));
    for (i = 0; i <= n; i++) {
        bwt[i] = suffix_array[i] == 0 ? SENTINEL : text[suffix_array[i] - 1];
        if (suffix_array[i] == 0) primary = i;
        for (c = 0; c < 4; c++) prefix_counts[(i + 1) * 4 + c] = prefix_counts[i * 4 + c];
        if (bwt[i] < 4) prefix_counts[(i + 1) * 4 + bwt[i]]++;
    }
    for (c = 0; c < 5; c++) counts[c] = 0;
    for (i = 0; i < n; i++)
        for (c = text[i] + 1; c < 5; c++) counts[c]++;

    /* Self-check: chained backward and forward steps against the naive scan */
    for (trials = 0; trials < 200; trials++) {
        uint8_t p[24];
        int m = 1 + next_random() % 24, start = next_random() % (n - 24);
        int64_t ivl[3], step[3], want[3];
        for (i = 0; i < m; i++) p[i] = (trials & 1) ? text[start + i] : next_random() & 3;
        ivl[0] = counts[p[m - 1]] + 1;
        ivl[1] = counts[3 - p[m - 1]] + 1;
        ivl[2] = counts[p[m - 1] + 1] - counts[p[m - 1]];
        for (i = m - 2; i >= 0 && ivl[2] > 0; i--) {
            extend(ivl[0], ivl[1], ivl[2], 0, p[i], step);
            memcpy(ivl, step, sizeof(ivl));
        }
        naive_interval(p, m, want);
        if (ivl[2] != want[2] || (want[2] && (ivl[0] != want[0] || ivl[1] != want[1]))) mismatches++;
        ivl[0] = counts[p[0]] + 1;
        ivl[1] = counts[3 - p[0]] + 1;
        ivl[2] = counts[p[0] + 1] - counts[p[0]];
        for (i = 1; i < m && ivl[2] > 0; i++) {
            extend(ivl[0], ivl[1], ivl[2], 1, p[i], step);
            memcpy(ivl, step, sizeof(ivl));
        }
        if (ivl[2] != want[2] || (want[2] && (ivl[0] != want[0] || ivl[1] != want[1]))) mismatches++;
    }
    return mismatches;
}

long long ctx_model_count(int c) { return counts[c]; }
long long ctx_model_primary(void) { return primary; }
long long ctx_model_last(int field) { return last[field]; }

/* kind 0: taken from the text, 1: random, 2: taken from the text with one change */
void ctx_model_make_read(int id, int len, int kind)
{
    int i, start;
    pattern_len[id] = len;
    memset(nmasks[id], 0, MAX_LEN);
    start = next_random() % (text_len - len + 1);
    for (i = 0; i < len; i++) patterns[id][i] = kind == 1 ? next_random() & 3 : text[start + i];
    if (kind == 2) {
        i = next_random() % len;
        patterns[id][i] = (patterns[id][i] + 1 + next_random() % 3) & 3;
    }
}

int ctx_model_read_base(int id, int index) { return patterns[id][index]; }

/* Expected count result with the same error rules as the responders */
int ctx_model_expect(int id)
{
    const uint8_t *p = patterns[id];
    int m = pattern_len[id], i, value = 0;
    int64_t ivl[3];
    if (m >= 12) {
        int line_error;
        for (i = m - 12; i < m; i++) value = (value << 2) | p[i];
        line_error = ctx_model_line_error(value >> 2);
        last[0] = last[1] = last[2] = 0;
        if (line_error == 1) return 3;
        if (line_error == 2) return 4;
        naive_interval(p + m - 12, 12, ivl);
        i = m - 13;
    } else {
        naive_interval(p + m - 1, 1, ivl);
        i = m - 2;
    }
    for (;; i--) {
        if (ivl[2] == 0) {
            last[0] = last[1] = last[2] = 0;
            return 0;
        }
        if (i < 0) break;
        if (step_error(ivl[0], ivl[1], ivl[2], p[i])) {
            last[0] = last[1] = last[2] = 0;
            return 3;
        }
        naive_interval(p + i, m - i, ivl);
    }
    memcpy(last, ivl, sizeof(last));
    return 0;
}

/* Step responder: the extension, or MEM_ERROR by the error rule. An
   interval outside the text is counted and answered with MEM_ERROR, because
   the occurrence table would be read out of its bounds. */
static int bad_steps;

int ctx_model_bad_steps(void) { return bad_steps; }

int ctx_model_step(long long k, long long l, long long s, int dir, int sym)
{
    int64_t out[3];
    if (k < 0 || l < 0 || s < 0 || k + s > (long long)text_len + 1 || l + s > (long long)text_len + 1) {
        bad_steps++;
        last[0] = last[1] = last[2] = 0;
        return 3;
    }
    if (step_error(k, l, s, sym)) {
        last[0] = mix(k) & 0xffffffffffLL;
        last[1] = mix(l) & 0xffffffffffLL;
        last[2] = 1 + (mix(s) & 0xffff);
        return 3;
    }
    extend(k, l, s, dir, sym, out);
    memcpy(last, out, sizeof(last));
    return 0;
}

/* 12-mer table entry; an absent 12-mer gets junk k and l with s = 0 */
int ctx_model_kmer(int value)
{
    uint8_t p[12];
    int i;
    int64_t ivl[3];
    for (i = 0; i < 12; i++) p[i] = (value >> (2 * (11 - i))) & 3;
    naive_interval(p, 12, ivl);
    if (ivl[2] == 0) {
        ivl[0] = mix(value) & 0xffffffffffLL;
        ivl[1] = mix(value + 1) & 0xffffffffffLL;
    }
    memcpy(last, ivl, sizeof(last));
    return ctx_model_line_error(value >> 2) == 2 ? 0x5a : 0;
}

/* Reads for the special texts and for re-seed length 320. kind 10: centred
   on the middle of the forward strand, with a C there on the text without
   one, 11: a run of A, 12: a run of C, 13: exact, its middle near the end of
   the planted repeat and its end past it, 14: exact from any start, 15 and
   16: a C before a run of A and a G before a run of C, which the run text
   never holds, so the run's SMEM is found by a backward step that fails */
static void make_special_read(int id, int len, int kind)
{
    int i, forward_len = text_len / 2, start;
    if (kind == 10) {
        start = forward_len / 2 - len / 2;
        if (start < 0) start = 0;
        for (i = 0; i < len; i++) patterns[id][i] = text[start + i];
        if (text_kind == 3 && forward_len / 2 - start < len) patterns[id][forward_len / 2 - start] = 1;
    } else if (kind == 11 || kind == 12) {
        for (i = 0; i < len; i++) patterns[id][i] = kind == 11 ? 0 : 1;
    } else if (kind == 15 || kind == 16) {
        for (i = 0; i < len; i++) patterns[id][i] = kind == 15 ? 0 : 1;
        patterns[id][0] = kind == 15 ? 1 : 2;
    } else {
        start = next_random() % (text_len - len + 1);
        if (kind == 13 && forward_len >= 1200 && len >= 42) start = 480 - len / 2 + next_random() % 20;
        for (i = 0; i < len; i++) patterns[id][i] = text[start + i];
    }
}

/* SMEM reads. kind 0: from the text with up to three changes, 1: random,
   2: from the text with runs of N, 3: a run of A longer than the list,
   4: from the planted repeat, 5: A only, 6: sixty bases of the text, then A,
   7: the staggered tile, 8: the core (7 and 8 with random bases past the
   source, sometimes one change, half of them reverse complemented),
   9: the core from base 0 or 45 with a change at 40 to 55, so that with a
   minimum length of 40 the SMEM before the change is re-seeded within
   eleven bases of the minimum length from the read start, from a 12-mer
   that is rare (from base 0) or repeated (from base 45) */
void ctx_model_make_smem_read(int id, int len, int kind)
{
    int i, start, changes, runs;
    pattern_len[id] = len;
    memset(nmasks[id], 0, MAX_LEN);
    start = next_random() % (text_len - len + 1);
    if (kind == 4 && text_len / 2 >= 600 && len <= 300) start = 100 + next_random() % (500 - len > 0 ? 500 - len : 1);
    if (kind == 6 && text_len / 2 >= 1200 && (next_random() & 1)) start = 640;
    for (i = 0; i < len; i++) patterns[id][i] = kind == 1 ? next_random() & 3 : text[start + i];
    if (kind == 3)
        for (i = 0; i < len; i++) patterns[id][i] = (i < 3 || i >= len - 3) ? next_random() & 3 : 0;
    if (kind == 5 || kind == 6)
        for (i = kind == 6 ? 60 : 0; i < len; i++) patterns[id][i] = 0;
    if (kind == 0 || kind == 4) {
        changes = next_random() % 4;
        while (changes--) {
            i = next_random() % len;
            patterns[id][i] = (patterns[id][i] + 1 + next_random() % 3) & 3;
        }
    }
    if ((kind == 7 || kind == 8) && planted) {
        const uint8_t *source = kind == 7 ? tile : core;
        int source_len = kind == 7 ? TILE_LEN : CORE_LEN;
        uint8_t turned[MAX_LEN];
        for (i = 0; i < len; i++) patterns[id][i] = i < source_len ? source[i] : next_random() & 3;
        if (next_random() % 3 == 0) {
            i = next_random() % len;
            patterns[id][i] = (patterns[id][i] + 1 + next_random() % 3) & 3;
        }
        if (next_random() & 1) {
            for (i = 0; i < len; i++) turned[i] = 3 - patterns[id][len - 1 - i];
            memcpy(patterns[id], turned, len);
        }
    }
    if (kind == 9 && planted) {
        int from = (next_random() & 1) ? 45 : 0, change = 40 + next_random() % 16;
        for (i = 0; i < len; i++) patterns[id][i] = from + i < CORE_LEN ? core[from + i] : next_random() & 3;
        if (change < len) patterns[id][change] = (patterns[id][change] + 1 + next_random() % 3) & 3;
    }
    if (kind >= 10) make_special_read(id, len, kind);
    if (kind == 2) {
        runs = 1 + next_random() % 3;
        while (runs--) {
            int at = next_random() % len, run = 1 + next_random() % 5;
            for (i = at; i < len && i < at + run; i++) {
                nmasks[id][i] = 1;
                patterns[id][i] = 0;
            }
        }
    }
}

int ctx_model_read_n(int id, int index) { return nmasks[id][index]; }

static int push_entry(record_t *list, int *n, int64_t *ivl, int end, int *next_anchor)
{
    if (*n == 64) {
        record_flags |= FLAG_LIST_OVERFLOW;
        return 0;
    }
    list[*n].k = ivl[0];
    list[*n].l = ivl[1];
    list[*n].s = ivl[2];
    list[*n].end = end;
    list[*n].flags = 0;
    (*n)++;
    *next_anchor = end;
    return 1;
}

static void emit(const record_t *p, int start, int job, int cap, int flags)
{
    if (record_count < MAX_RECORDS) {
        records[record_count] = *p;
        records[record_count].start = start;
        records[record_count].flags = flags;
    }
    record_count++;
    if (flags & RECORD_RESEED) reseed_records++;
    if (job == 2 && p->s > cap) record_flags |= FLAG_CAPPED;
}

typedef struct {
    const uint8_t *p, *nm;
    int len, minimum, job, cap, seed, errors, reseed_len, reseed_width, stats;
} search_t;

typedef struct {
    int anchor;
    int64_t size;
} pending_t;

/* A re-seed record must hold its anchor, reach the search's minimum size
   (unless the start interval was already below it, as on a base rarer than
   the minimum size, when BWA-MEM keeps the smaller interval too),
   carry the interval of its bases, and lose that size one base to its left */
static void check_reseed_record(const search_t *q, const record_t *r, int start, int anchor, int fragment,
                                int64_t min_size, int start_size_met)
{
    int64_t want[3];
    naive_interval(q->p + start, r->end - start, want);
    if (start > anchor || r->end <= anchor || (start_size_met && r->s < min_size) || want[0] != r->k || want[1] != r->l ||
        want[2] != r->s)
        reseed_rule_breaks++;
    if (start > fragment) {
        naive_interval(q->p + start - 1, r->end - start + 1, want);
        if (want[2] >= min_size) reseed_rule_breaks++;
    }
}

/* One anchor's forward and backward pass with the minimum interval size
   min_size. A first-round anchor files its qualifying SMEMs in the pending
   store. Returns 0 or the read's error status. */
static int anchor_search(const search_t *q, int x, int fragment, int64_t min_size, int reseed, int *next_anchor,
                         pending_t *pending, int *pending_count)
{
    const uint8_t *p = q->p;
    const uint8_t *nm = q->nm;
    int m = q->len, n = 0, i = x + 1, seeded = 0, t, emitted = 0, last_start = 0, np, ib;
    int64_t ik[3], ok[3];
    int start_size_met;
    record_t list[64], prev[64], curr[64];
    *next_anchor = x + 1;

    /* Table start */
    if (q->seed && x + 12 <= m && x + 11 - fragment < q->minimum) {
        int clean = 1, value = 0;
        for (t = x; t < x + 12; t++) {
            clean &= !nm[t];
            value = (value << 2) | p[t];
        }
        if (clean) {
            int line_error = q->errors ? ctx_model_line_error(value >> 2) : 0;
            if (line_error) {
                if (reseed) reseed_error = 2;
                return line_error == 1 ? 3 : 4;
            }
            naive_interval(p + x, 12, ik);
            if (ik[2] > 0 && ik[2] >= min_size) {
                seeded = 1;
                i = x + 12;
                if (!q->errors) seeded_anchors++;
                if (reseed && q->stats) reseed_table_starts++;
            } else if (ik[2] > 0 && reseed && q->stats) {
                reseed_table_refused++;
            }
        }
    }
    if (!seeded) {
        ik[0] = counts[p[x]] + 1;
        ik[1] = counts[3 - p[x]] + 1;
        ik[2] = counts[p[x] + 1] - counts[p[x]];
        i = x + 1;
    }
    start_size_met = ik[2] >= min_size;

    /* Forward pass */
    for (;;) {
        if (i == m || nm[i]) {
            if (!push_entry(list, &n, ik, i, next_anchor) && reseed) reseed_list_overflow = 1;
            break;
        }
        search_steps++;
        if (q->errors && step_error(ik[0], ik[1], ik[2], p[i])) {
            if (reseed) reseed_error = 1;
            return 3;
        }
        extend(ik[0], ik[1], ik[2], 1, p[i], ok);
        if (ok[2] != ik[2]) {
            if (!push_entry(list, &n, ik, i, next_anchor)) {
                if (reseed) reseed_list_overflow = 1;
                break;
            }
            if (ok[2] < min_size) break;
        }
        memcpy(ik, ok, sizeof(ik));
        i++;
    }

    /* Backward pass, longest first */
    for (t = 0; t < n; t++) prev[t] = list[n - 1 - t];
    np = n;
    for (ib = x - 1; ib >= -1; ib--) {
        int c = (ib < 0 || nm[ib]) ? -1 : p[ib], nc = 0, j;
        for (j = 0; j < np; j++) {
            if (c >= 0) {
                search_steps++;
                if (q->errors && step_error(prev[j].k, prev[j].l, prev[j].s, c)) {
                    if (reseed) reseed_error = 1;
                    return 3;
                }
                extend(prev[j].k, prev[j].l, prev[j].s, 0, c, ok);
            }
            if (c < 0 || ok[2] < min_size) {
                if (nc == 0 && (!emitted || ib + 1 < last_start)) {
                    int start = ib + 1, length = prev[j].end - start;
                    emitted = 1;
                    last_start = start;
                    if (length >= q->minimum) {
                        emit(&prev[j], start, q->job, q->cap, reseed ? RECORD_RESEED : 0);
                        if (reseed && q->stats) check_reseed_record(q, &prev[j], start, x, fragment, min_size, start_size_met);
                        if (!reseed && q->reseed_len && length >= q->reseed_len && prev[j].s <= q->reseed_width) {
                            if (*pending_count < RESEED_DEPTH) {
                                pending[*pending_count].anchor = (start + prev[j].end) / 2;
                                pending[*pending_count].size = prev[j].s;
                                (*pending_count)++;
                            } else {
                                record_flags |= FLAG_RESEED_OVERFLOW;
                                reseed_dropped++;
                            }
                        }
                    }
                }
            } else if (nc == 0 || ok[2] != curr[nc - 1].s) {
                curr[nc].k = ok[0];
                curr[nc].l = ok[1];
                curr[nc].s = ok[2];
                curr[nc].end = prev[j].end;
                curr[nc].flags = 0;
                nc++;
            }
        }
        if (nc == 0) break;
        memcpy(prev, curr, sizeof(record_t) * nc);
        np = nc;
    }
    return 0;
}

/* The anchor loop of the SMEM search, with each first-round anchor's
   re-seeds after its backward pass. With seed set, anchors start from the
   12-mer table where the rule allows it. */
static int smem_search(int id, int minimum, int job, int cap, int seed, int errors, int reseed_len,
                       int reseed_width, int stats)
{
    search_t q;
    pending_t pending[RESEED_DEPTH];
    int x = 0, fragment = 0, next_anchor, unused, pending_count, r, status;
    q.p = patterns[id];
    q.nm = nmasks[id];
    q.len = pattern_len[id];
    q.minimum = minimum;
    q.job = job;
    q.cap = cap;
    q.seed = seed;
    q.errors = errors;
    q.reseed_len = reseed_len;
    q.reseed_width = reseed_width;
    q.stats = stats;
    record_count = 0;
    record_flags = 0;
    search_steps = 0;
    reseed_searches = 0;
    reseed_records = 0;
    reseed_list_overflow = 0;
    reseed_error = 0;
    reseed_dropped = 0;
    while (x < q.len) {
        if (q.nm[x]) {
            x++;
            fragment = x;
            continue;
        }
        pending_count = 0;
        status = anchor_search(&q, x, fragment, 1, 0, &next_anchor, pending, &pending_count);
        if (status) return status;
        for (r = 0; r < pending_count; r++) {
            int64_t first_step = search_steps;
            status = anchor_search(&q, pending[r].anchor, fragment, pending[r].size + 1, 1, &unused, 0, 0);
            if (reseed_searches < MAX_RESEEDS) {
                reseed_range[reseed_searches][0] = first_step;
                reseed_range[reseed_searches][1] = search_steps;
            }
            reseed_searches++;
            if (status) return status;
        }
        x = next_anchor;
    }
    return 0;
}

/* Plain BWA-MEM seeding for the multiset check, kept apart from the search
   above: bwt_smem1a's two passes with an unbounded list, then the two
   rounds of mem_collect_intv. No 12-mer start and no pending store. */
#define MAX_PLAIN 16384
typedef struct {
    int64_t k, l, s;
    int start, end, round;
} plain_t;

static int plain_smem1(const uint8_t *q, int len, int x, int64_t min_intv, plain_t *mem, int *mem_n)
{
    static plain_t forward[MAX_LEN + 1], prev[MAX_LEN + 1], curr[MAX_LEN + 1];
    plain_t ik;
    int64_t ok[3];
    int i, j, n = 0, np, nc, c, ret;
    *mem_n = 0;
    if (q[x] > 3) return x + 1;
    ik.k = counts[q[x]] + 1;
    ik.l = counts[3 - q[x]] + 1;
    ik.s = counts[q[x] + 1] - counts[q[x]];
    ik.start = 0;
    ik.end = x + 1;
    ik.round = 0;
    for (i = x + 1; i < len; i++) {
        if (q[i] < 4) {
            extend(ik.k, ik.l, ik.s, 1, q[i], ok);
            if (ok[2] != ik.s) {
                forward[n++] = ik;
                if (ok[2] < min_intv) break;
            }
            ik.k = ok[0];
            ik.l = ok[1];
            ik.s = ok[2];
            ik.end = i + 1;
        } else {
            forward[n++] = ik;
            break;
        }
    }
    if (i == len) forward[n++] = ik;
    for (j = 0; j < n; j++) prev[j] = forward[n - 1 - j];
    ret = prev[0].end;
    np = n;
    for (i = x - 1; i >= -1; i--) {
        c = i < 0 ? -1 : q[i] < 4 ? q[i] : -1;
        for (j = 0, nc = 0; j < np; j++) {
            if (c >= 0) extend(prev[j].k, prev[j].l, prev[j].s, 0, c, ok);
            if (c < 0 || ok[2] < min_intv) {
                if (nc == 0 && (*mem_n == 0 || i + 1 < mem[*mem_n - 1].start)) {
                    mem[*mem_n] = prev[j];
                    mem[*mem_n].start = i + 1;
                    (*mem_n)++;
                }
            } else if (nc == 0 || ok[2] != curr[nc - 1].s) {
                curr[nc] = prev[j];
                curr[nc].k = ok[0];
                curr[nc].l = ok[1];
                curr[nc].s = ok[2];
                nc++;
            }
        }
        if (nc == 0) break;
        memcpy(prev, curr, sizeof(plain_t) * nc);
        np = nc;
    }
    return ret;
}

/* Returns the number of outputs, or -1 past the output store */
static int plain_collect(int id, int minimum, int split_len, int split_width, plain_t *out)
{
    static plain_t mem[MAX_LEN + 1];
    uint8_t q[MAX_LEN];
    int len = pattern_len[id], x = 0, n = 0, i, k, old_n, mem_n;
    for (i = 0; i < len; i++) q[i] = nmasks[id][i] ? 4 : patterns[id][i];
    while (x < len) {
        if (q[x] > 3) {
            x++;
            continue;
        }
        x = plain_smem1(q, len, x, 1, mem, &mem_n);
        for (i = 0; i < mem_n; i++)
            if (mem[i].end - mem[i].start >= minimum) out[n++] = mem[i];
    }
    old_n = n;
    for (k = 0; split_len && k < old_n; k++) {
        if (out[k].end - out[k].start < split_len || out[k].s > split_width) continue;
        plain_smem1(q, len, (out[k].start + out[k].end) >> 1, out[k].s + 1, mem, &mem_n);
        for (i = 0; i < mem_n; i++) {
            if (mem[i].end - mem[i].start < minimum) continue;
            if (n == MAX_PLAIN) return -1;
            out[n] = mem[i];
            out[n++].round = 1;
        }
    }
    return n;
}

static int compare_plain(const void *a, const void *b)
{
    const plain_t *x = (const plain_t *)a, *y = (const plain_t *)b;
    if (x->start != y->start) return x->start - y->start;
    if (x->end != y->end) return x->end - y->end;
    if (x->round != y->round) return x->round - y->round;
    if (x->s != y->s) return x->s < y->s ? -1 : 1;
    if (x->k != y->k) return x->k < y->k ? -1 : 1;
    return x->l < y->l ? -1 : x->l > y->l;
}

/* The last search's records against the plain seeding, as multisets */
static void check_plain(int id, int minimum, int reseed_len, int reseed_width)
{
    static plain_t want[MAX_PLAIN], seen[MAX_RECORDS];
    int n, i;
    if (record_flags & (FLAG_LIST_OVERFLOW | FLAG_RESEED_OVERFLOW) || record_count > MAX_RECORDS) return;
    n = plain_collect(id, minimum, reseed_len, reseed_width, want);
    plain_checked++;
    for (i = 0; i < record_count; i++) {
        seen[i].k = records[i].k;
        seen[i].l = records[i].l;
        seen[i].s = records[i].s;
        seen[i].start = records[i].start;
        seen[i].end = records[i].end;
        seen[i].round = (records[i].flags & RECORD_RESEED) != 0;
    }
    if (n >= 0) qsort(want, n, sizeof(plain_t), compare_plain);
    qsort(seen, record_count, sizeof(plain_t), compare_plain);
    for (i = 0; n == record_count && i < n; i++)
        if (compare_plain(&want[i], &seen[i])) break;
    if (n != record_count || i != n) {
        plain_mismatches++;
        if (plain_first_mismatch < 0) plain_first_mismatch = id;
    }
}

/* Expected SMEM result; without errors the seeded search is also checked
   against the search from one base, which must give the same records, and
   against the plain seeding. With re-seeding on, the error-free searches
   run also for reads with errors, for these checks. */
static int seed_mismatches;

static int same_records(const record_t *a, const record_t *b, int n)
{
    int i;
    for (i = 0; i < n; i++)
        if (a[i].k != b[i].k || a[i].l != b[i].l || a[i].s != b[i].s || a[i].start != b[i].start ||
            a[i].end != b[i].end || a[i].flags != b[i].flags)
            return 0;
    return 1;
}

int ctx_model_expect_smem(int id, int minimum, int job, int cap, int errors, int reseed_len, int reseed_width)
{
    static record_t plain[MAX_RECORDS];
    int plain_count, plain_flags, status;
    if (!errors || reseed_len) {
        int counted = seeded_anchors;
        smem_search(id, minimum, job, cap, 0, 0, reseed_len, reseed_width, 0);
        plain_count = record_count < MAX_RECORDS ? record_count : MAX_RECORDS;
        memcpy(plain, records, sizeof(record_t) * plain_count);
        plain_flags = record_flags;
        smem_search(id, minimum, job, cap, 1, 0, reseed_len, reseed_width, !errors);
        /* A list overflow stops the forward pass at a push count, and seeding
           skips the pushes below twelve bases, so only reads without overflow
           must agree */
        if (!((plain_flags | record_flags) & FLAG_LIST_OVERFLOW) &&
            (plain_count != record_count || (plain_flags & ~FLAG_LIST_OVERFLOW) != (record_flags & ~FLAG_LIST_OVERFLOW) ||
             !same_records(plain, records, plain_count)))
            seed_mismatches++;
        check_plain(id, minimum, reseed_len, reseed_width);
        if (errors) seeded_anchors = counted;
    }
    if (errors) {
        int counted = seeded_anchors;
        status = smem_search(id, minimum, job, cap, 1, errors, reseed_len, reseed_width, 1);
        seeded_anchors = counted;
    } else {
        status = 0;
    }
    return status;
}

int ctx_model_seed_mismatches(void) { return seed_mismatches; }
int ctx_model_plain_checked(void) { return plain_checked; }
int ctx_model_plain_mismatches(void) { return plain_mismatches; }
int ctx_model_plain_first_mismatch(void) { return plain_first_mismatch; }
int ctx_model_planted(void) { return planted; }

/* Re-seed figures of the last search. 0: re-seed searches, 1: records they
   wrote, 2: list overflow in one of them, 3: its error (1 step, 2 12-mer
   line), 4: qualifying SMEMs that found the store full, 5: steps in all,
   6: records that broke a re-seed rule, 7: re-seeds from the table,
   8: table starts refused for size, 9: re-seed ranges kept */
long long ctx_model_reseed_stat(int field)
{
    switch (field) {
    case 0: return reseed_searches;
    case 1: return reseed_records;
    case 2: return reseed_list_overflow;
    case 3: return reseed_error;
    case 4: return reseed_dropped;
    case 5: return search_steps;
    case 6: return reseed_rule_breaks;
    case 7: return reseed_table_starts;
    case 8: return reseed_table_refused;
    default: return reseed_searches < MAX_RESEEDS ? reseed_searches : MAX_RESEEDS;
    }
}

/* Steps of the read issued before re-seed search i (end 0) and after it */
long long ctx_model_reseed_range(int index, int end) { return reseed_range[index][end ? 1 : 0]; }
int ctx_model_seeded_anchors(void) { return seeded_anchors; }
int ctx_model_record_count(void) { return record_count; }
int ctx_model_record_flags(void) { return record_flags; }
long long ctx_model_record(int index, int field)
{
    const record_t *r = &records[index];
    switch (field) {
    case 0: return r->k;
    case 1: return r->l;
    case 2: return r->s;
    case 3: return r->start;
    case 4: return r->end;
    default: return r->flags;
    }
}

#ifdef __cplusplus
}
#endif
