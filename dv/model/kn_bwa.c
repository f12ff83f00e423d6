/* BWA-MEM's first two seeding rounds, kept apart from the engine-order search */
#define _GNU_SOURCE
#include <stdlib.h>
#include <string.h>
#include "kn_bwa.h"

typedef struct {
    kn_intv x;
    int start;
    int end;
} bwa_intv;

typedef struct {
    int count;
    int capacity;
    bwa_intv *item;
} bwa_vector;

typedef struct {
    const kn_index *index;
    const uint8_t *codes;
    int length;
    bwa_vector found;
    bwa_vector work[2];
    int last_start;
} bwa_state;

static void push(bwa_vector *vector, const bwa_intv *item)
{
    if (vector->count == vector->capacity) {
        int capacity = vector->capacity ? 2 * vector->capacity : 64;
        bwa_intv *grown = realloc(vector->item, sizeof(bwa_intv) * (size_t)capacity);
        if (!grown)
            abort();
        vector->item = grown;
        vector->capacity = capacity;
    }
    vector->item[vector->count++] = *item;
}

static void reverse(bwa_vector *vector)
{
    int i;
    for (i = 0; i < vector->count / 2; i++) {
        bwa_intv swap = vector->item[i];
        vector->item[i] = vector->item[vector->count - 1 - i];
        vector->item[vector->count - 1 - i] = swap;
    }
}

/* bwt_smem1a without the third round's maximum: the matches through base x
 * whose intervals hold at least min_intv rows, and the end of the longest */
static int smem1a(bwa_state *state, int x, uint64_t min_intv)
{
    const kn_index *index = state->index;
    const uint8_t *q = state->codes;
    bwa_vector *mem = &state->found;
    bwa_vector *prev = &state->work[0];
    bwa_vector *curr = &state->work[1];
    bwa_vector *swap;
    bwa_intv ik;
    kn_intv ok[4];
    int ret;
    int i;
    int j;

    mem->count = 0;
    state->last_start = KN_MAX_LEN + 1;
    if (q[x] > 3)
        return x + 1;
    if (min_intv < 1)
        min_intv = 1;

    /* forward search */
    ik.x = kn_base_intv(index, q[x]);
    ik.start = 0;
    ik.end = x + 1;
    curr->count = 0;
    for (i = x + 1; i < state->length; i++) {
        if (q[i] < 4) {
            int c = 3 - q[i];
            kn_extend(index, &ik.x, ok, 0);
            if (ok[c].s != ik.x.s) {
                push(curr, &ik);
                if (ok[c].s < min_intv)
                    break;
            }
            ik.x = ok[c];
            ik.end = i + 1;
        } else {
            push(curr, &ik);
            break;
        }
    }
    if (i == state->length)
        push(curr, &ik);
    reverse(curr);
    ret = curr->item[0].end;
    swap = curr;
    curr = prev;
    prev = swap;

    /* backward search for matches */
    for (i = x - 1; i >= -1; i--) {
        int c = i < 0 ? -1 : q[i] < 4 ? q[i] : -1;
        curr->count = 0;
        for (j = 0; j < prev->count; j++) {
            bwa_intv *p = &prev->item[j];
            if (c >= 0)
                kn_extend(index, &p->x, ok, 1);
            if (c < 0 || ok[c].s < min_intv) {
                if (curr->count == 0 && i + 1 < state->last_start) {
                    bwa_intv hit = *p;
                    hit.start = i + 1;
                    push(mem, &hit);
                    state->last_start = hit.start;
                }
            } else if (curr->count == 0 || ok[c].s != curr->item[curr->count - 1].x.s) {
                bwa_intv next;
                next.x = ok[c];
                next.start = 0;
                next.end = p->end;
                push(curr, &next);
            }
        }
        if (curr->count == 0)
            break;
        swap = curr;
        curr = prev;
        prev = swap;
    }
    return ret;
}

static void keep(kn_bwa_result *result, const bwa_intv *hit, int reseed)
{
    kn_bwa_match *match;
    if (result->count == result->capacity) {
        int capacity = result->capacity ? 2 * result->capacity : 64;
        kn_bwa_match *grown = realloc(result->match, sizeof(kn_bwa_match) * (size_t)capacity);
        if (!grown)
            abort();
        result->match = grown;
        result->capacity = capacity;
    }
    match = &result->match[result->count++];
    match->start = hit->start;
    match->end = hit->end;
    match->intv = hit->x;
    match->reseed = reseed;
}

/* mem_collect_intv's first two passes */
void kn_bwa_collect(const kn_index *index, const uint8_t *codes, int length, int min_len,
                    int reseed_len, int reseed_width, kn_bwa_result *result)
{
    bwa_state state;
    int x = 0;
    int k;
    int i;

    memset(&state, 0, sizeof(state));
    state.index = index;
    state.codes = codes;
    state.length = length;
    state.last_start = KN_MAX_LEN + 1;
    result->count = 0;
    result->first_round = 0;
    result->searches = 0;

    /* first pass */
    while (x < length) {
        if (codes[x] < 4) {
            x = smem1a(&state, x, 1);
            for (i = 0; i < state.found.count; i++)
                if (state.found.item[i].end - state.found.item[i].start >= min_len)
                    keep(result, &state.found.item[i], 0);
        } else {
            x++;
        }
    }
    result->first_round = result->count;

    /* second pass over the reported SMEMs */
    for (k = 0; reseed_len > 0 && k < result->first_round; k++) {
        kn_bwa_match source = result->match[k];
        if (source.end - source.start < reseed_len || source.intv.s > (uint64_t)reseed_width)
            continue;
        smem1a(&state, (source.start + source.end) >> 1, source.intv.s + 1);
        result->searches++;
        for (i = 0; i < state.found.count; i++)
            if (state.found.item[i].end - state.found.item[i].start >= min_len)
                keep(result, &state.found.item[i], 1);
    }

    free(state.found.item);
    free(state.work[0].item);
    free(state.work[1].item);
}

void kn_bwa_result_free(kn_bwa_result *result)
{
    free(result->match);
    memset(result, 0, sizeof(*result));
}

/* Both strands, and the junction between them, as one array of codes. The
 * last index's text is kept, since the testbench asks many times per batch. */
static const kn_index *text_index;
static uint64_t text_seed;
static uint64_t text_length;
static uint8_t *text_codes;

static const uint8_t *whole_text(const kn_index *index)
{
    uint64_t p;
    if (text_codes && text_index == index && text_seed == index->seed &&
        text_length == index->text_length)
        return text_codes;
    free(text_codes);
    text_codes = malloc((size_t)index->text_length + 1);
    if (!text_codes)
        abort();
    for (p = 0; p < index->text_length; p++)
        text_codes[p] = kn_text_at(index, p);
    text_index = index;
    text_seed = index->seed;
    text_length = index->text_length;
    return text_codes;
}

uint64_t kn_bwa_naive_count(const kn_index *index, const uint8_t *pattern, int length)
{
    const uint8_t *text = whole_text(index);
    const uint8_t *at = text;
    const uint8_t *end = text + index->text_length;
    uint64_t count = 0;
    int i;

    if (length < 1 || (uint64_t)length > index->text_length)
        return 0;
    for (i = 0; i < length; i++)
        if (pattern[i] > 3)
            return 0;
    while (at < end) {
        at = memmem(at, (size_t)(end - at), pattern, (size_t)length);
        if (!at)
            break;
        count++;
        at++;
    }
    return count;
}

/* DPI-C */
static kn_bwa_result dpi_result;

static int read_codes(void *batch, int read, uint8_t *codes)
{
    int length = kn_model_batch_length(batch, read);
    int i;
    if (length < 1 || length > KN_MAX_LEN)
        return 0;
    for (i = 0; i < length; i++) {
        switch (kn_model_batch_byte(batch, read, i)) {
        case 'A':
        case 'a':
            codes[i] = 0;
            break;
        case 'C':
        case 'c':
            codes[i] = 1;
            break;
        case 'G':
        case 'g':
            codes[i] = 2;
            break;
        case 'T':
        case 't':
            codes[i] = 3;
            break;
        default:
            codes[i] = KN_BASE_N;
        }
    }
    return length;
}

int kn_bwa_two_rounds(void *index, void *batch, int read, int min_len, int reseed_len,
                      int reseed_width)
{
    uint8_t codes[KN_MAX_LEN];
    int length;

    dpi_result.count = 0;
    if (!index || !batch)
        return -1;
    length = read_codes(batch, read, codes);
    if (length == 0)
        return 0;
    kn_bwa_collect((const kn_index *)index, codes, length, min_len, reseed_len, reseed_width,
                   &dpi_result);
    return dpi_result.count;
}

void kn_bwa_match_fields(int number, long long *k, long long *l, long long *s, int *start,
                         int *end, int *reseed)
{
    kn_bwa_match none;
    const kn_bwa_match *match = &none;
    memset(&none, 0, sizeof(none));
    if (number >= 0 && number < dpi_result.count)
        match = &dpi_result.match[number];
    *k = (long long)match->intv.k;
    *l = (long long)match->intv.l;
    *s = (long long)match->intv.s;
    *start = match->start;
    *end = match->end;
    *reseed = match->reseed;
}

/* Occurrences of read bases [start, end) in the text, or -1 for a range
 * outside the read or one that holds an N */
long long kn_bwa_count(void *index, void *batch, int read, int start, int end)
{
    uint8_t codes[KN_MAX_LEN];
    int length;
    int i;
    if (!index || !batch)
        return -1;
    length = read_codes(batch, read, codes);
    if (start < 0 || end > length || start >= end)
        return -1;
    for (i = start; i < end; i++)
        if (codes[i] > 3)
            return -1;
    return (long long)kn_bwa_naive_count((const kn_index *)index, codes + start, end - start);
}
