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
#define MAX_RECORDS 1024
typedef struct {
    int64_t k, l, s;
    int start, end;
} record_t;
static record_t records[MAX_RECORDS];
static int record_count;
static int record_flags;

static int seeded_anchors;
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

/* Suffix order, the sentinel below every symbol */
static int compare_suffixes(const void *a, const void *b)
{
    int i = *(const int32_t *)a;
    int j = *(const int32_t *)b;
    while (i < text_len && j < text_len && text[i] == text[j]) {
        i++;
        j++;
    }
    if (i == text_len) return -1;
    if (j == text_len) return 1;
    return (int)text[i] - (int)text[j];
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
    qsort(suffix_array + 1, n, sizeof(int32_t), compare_suffixes);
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

/* SMEM reads. kind 0: from the text with up to three changes, 1: random,
   2: from the text with runs of N, 3: a run of A longer than the list,
   4: from the planted repeat, 5: A only, 6: sixty bases of the text, then A */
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
        record_flags |= 1;
        return 0;
    }
    list[*n].k = ivl[0];
    list[*n].l = ivl[1];
    list[*n].s = ivl[2];
    list[*n].end = end;
    (*n)++;
    *next_anchor = end;
    return 1;
}

static void emit(const record_t *p, int start, int job, int cap)
{
    if (record_count < MAX_RECORDS) {
        records[record_count] = *p;
        records[record_count].start = start;
    }
    record_count++;
    if (job == 2 && p->s > cap) record_flags |= 4;
}

/* The anchor loop of the SMEM search, as the interface specifies it. With
   seed set, anchors start from the 12-mer table where the rule allows it. */
static int smem_search(int id, int minimum, int job, int cap, int seed, int errors)
{
    const uint8_t *p = patterns[id];
    const uint8_t *nm = nmasks[id];
    int m = pattern_len[id], x = 0, fragment = 0;
    record_t list[64], prev[64], curr[64];
    record_count = 0;
    record_flags = 0;
    while (x < m) {
        int n = 0, i, next_anchor = x + 1, seeded = 0, t, emitted = 0, last_start = 0, np, ib;
        int64_t ik[3], ok[3];
        if (nm[x]) {
            x++;
            fragment = x;
            continue;
        }
        if (seed && x + 12 <= m && x + 11 - fragment < minimum) {
            int clean = 1, value = 0;
            for (t = x; t < x + 12; t++) {
                clean &= !nm[t];
                value = (value << 2) | p[t];
            }
            if (clean) {
                int line_error = errors ? ctx_model_line_error(value >> 2) : 0;
                if (line_error == 1) return 3;
                if (line_error == 2) return 4;
                naive_interval(p + x, 12, ik);
                if (ik[2] > 0) {
                    seeded = 1;
                    i = x + 12;
                    if (!errors) seeded_anchors++;
                }
            }
        }
        if (!seeded) {
            ik[0] = counts[p[x]] + 1;
            ik[1] = counts[3 - p[x]] + 1;
            ik[2] = counts[p[x] + 1] - counts[p[x]];
            i = x + 1;
        }
        for (;;) {
            if (i == m || nm[i]) {
                push_entry(list, &n, ik, i, &next_anchor);
                break;
            }
            if (errors && step_error(ik[0], ik[1], ik[2], p[i])) return 3;
            extend(ik[0], ik[1], ik[2], 1, p[i], ok);
            if (ok[2] != ik[2] && !push_entry(list, &n, ik, i, &next_anchor)) break;
            if (ok[2] == 0) break;
            memcpy(ik, ok, sizeof(ik));
            i++;
        }
        for (t = 0; t < n; t++) prev[t] = list[n - 1 - t];
        np = n;
        for (ib = x - 1; ib >= -1; ib--) {
            int c = (ib < 0 || nm[ib]) ? -1 : p[ib], nc = 0, j;
            for (j = 0; j < np; j++) {
                if (c >= 0) {
                    if (errors && step_error(prev[j].k, prev[j].l, prev[j].s, c)) return 3;
                    extend(prev[j].k, prev[j].l, prev[j].s, 0, c, ok);
                }
                if (c < 0 || ok[2] == 0) {
                    if (nc == 0 && (!emitted || ib + 1 < last_start)) {
                        emitted = 1;
                        last_start = ib + 1;
                        if (prev[j].end - (ib + 1) >= minimum) emit(&prev[j], ib + 1, job, cap);
                    }
                } else if (nc == 0 || ok[2] != curr[nc - 1].s) {
                    curr[nc].k = ok[0];
                    curr[nc].l = ok[1];
                    curr[nc].s = ok[2];
                    curr[nc].end = prev[j].end;
                    nc++;
                }
            }
            if (nc == 0) break;
            memcpy(prev, curr, sizeof(record_t) * nc);
            np = nc;
        }
        x = next_anchor;
    }
    return 0;
}

/* Expected SMEM result; without errors the seeded search is also checked
   against the search from one base, which must give the same records */
static int seed_mismatches;

int ctx_model_expect_smem(int id, int minimum, int job, int cap, int errors)
{
    static record_t plain[MAX_RECORDS];
    int plain_count, plain_flags, status;
    if (!errors) {
        smem_search(id, minimum, job, cap, 0, 0);
        plain_count = record_count < MAX_RECORDS ? record_count : MAX_RECORDS;
        memcpy(plain, records, sizeof(record_t) * plain_count);
        plain_flags = record_flags;
        smem_search(id, minimum, job, cap, 1, 0);
        /* A list overflow stops the forward pass at a push count, and seeding
           skips the pushes below twelve bases, so only reads without overflow
           must agree */
        if (!((plain_flags | record_flags) & 1) && (plain_count != record_count || (plain_flags & 4) != (record_flags & 4) ||
            memcmp(plain, records, sizeof(record_t) * plain_count)))
            seed_mismatches++;
    }
    {
        int counted = seeded_anchors;
        status = smem_search(id, minimum, job, cap, 1, errors);
        seeded_anchors = counted;
    }
    return status;
}

int ctx_model_seed_mismatches(void) { return seed_mismatches; }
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
    default: return r->end;
    }
}

#ifdef __cplusplus
}
#endif
