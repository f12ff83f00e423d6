/* Index arithmetic and the count, SMEM and locate searches */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "kn_model_int.h"

/* occ and extension */
static int bucket_symbol(const uint8_t *line, unsigned offset)
{
    return (line[20 + (offset >> 2)] >> (2 * (offset & 3))) & 3;
}

int kn_bwt_symbol(const kn_index *index, uint64_t row)
{
    const uint8_t *line = index->bucket + (row / KN_BUCKET_ROWS) * KN_BUCKET_BYTES;
    return bucket_symbol(line, (unsigned)(row % KN_BUCKET_ROWS));
}

uint64_t kn_occ(const kn_index *index, int symbol, int64_t row)
{
    const uint8_t *line;
    uint64_t bucket_start;
    uint64_t count;
    unsigned offset;
    unsigned j;

    if (row < 0)
        return 0;
    bucket_start = (uint64_t)row & ~(uint64_t)(KN_BUCKET_ROWS - 1);
    line = index->bucket + (bucket_start / KN_BUCKET_ROWS) * KN_BUCKET_BYTES;
    count = kn_get_bits(line, 40 * (unsigned)symbol, 40);
    offset = (unsigned)((uint64_t)row - bucket_start);
    for (j = 0; j <= offset; j++)
        if (bucket_symbol(line, j) == symbol)
            count++;
    if (symbol == 0 && index->primary >= bucket_start && index->primary <= (uint64_t)row)
        count--;
    return count & KN_ROW_MASK;
}

void kn_occ4(const kn_index *index, int64_t row, uint64_t count[4])
{
    int c;
    for (c = 0; c < 4; c++)
        count[c] = kn_occ(index, c, row);
}

void kn_extend(const kn_index *index, const kn_intv *in, kn_intv out[4], int backward)
{
    uint64_t x = backward ? in->k : in->l;
    uint64_t other = backward ? in->l : in->k;
    uint64_t tk[4];
    uint64_t tl[4];
    uint64_t start[4];
    uint64_t size[4];
    uint64_t sentinel;
    uint64_t opposite;
    int c;

    kn_occ4(index, (int64_t)x - 1, tk);
    kn_occ4(index, (int64_t)(x + in->s) - 1, tl);
    for (c = 0; c < 4; c++) {
        start[c] = (index->count[c] + 1 + tk[c]) & KN_ROW_MASK;
        size[c] = (tl[c] - tk[c]) & KN_ROW_MASK;
    }
    sentinel = (in->s > 0 && x <= index->primary && index->primary <= x + in->s - 1) ? 1 : 0;

    /* opposite starts in complement order */
    opposite = other + sentinel;
    for (c = 3; c >= 0; c--) {
        if (backward) {
            out[c].k = start[c];
            out[c].l = opposite & KN_ROW_MASK;
        } else {
            out[c].l = start[c];
            out[c].k = opposite & KN_ROW_MASK;
        }
        out[c].s = size[c];
        opposite += size[c];
    }
}

static uint64_t c_register(const kn_index *index, int symbol)
{
    return symbol >= 4 ? index->text_length : index->count[symbol];
}

kn_intv kn_base_intv(const kn_index *index, int base)
{
    kn_intv intv;
    base &= 3;
    intv.k = c_register(index, base) + 1;
    intv.l = c_register(index, 3 - base) + 1;
    intv.s = c_register(index, base + 1) - c_register(index, base);
    return intv;
}

/* Lookups narrow the search by the first ten bases, which the sorted table
 * of present 12-mers indexes in kmer_bucket. */
void kn_kmer_prefix_table(kn_index *index)
{
    uint64_t entries = 1ull << KN_KMER_PREFIX_BITS;
    uint64_t prefix;
    uint64_t i = 0;

    index->kmer_bucket = malloc(sizeof(uint32_t) * (size_t)(entries + 1));
    if (!index->kmer_bucket)
        abort();
    for (prefix = 0; prefix <= entries; prefix++) {
        while (i < index->kmer_present &&
               (index->kmer[i].code >> (2 * KN_KMER_LEN - KN_KMER_PREFIX_BITS)) < prefix)
            i++;
        index->kmer_bucket[prefix] = (uint32_t)i;
    }
}

kn_intv kn_kmer_lookup(const kn_index *index, uint32_t code)
{
    kn_intv none = {0, 0, 0};
    uint32_t prefix = (code & (KN_KMER_ENTRIES - 1)) >> (2 * KN_KMER_LEN - KN_KMER_PREFIX_BITS);
    uint64_t low = index->kmer_bucket[prefix];
    uint64_t high = index->kmer_bucket[prefix + 1];
    while (low < high) {
        uint64_t middle = (low + high) / 2;
        if (index->kmer[middle].code < code)
            low = middle + 1;
        else
            high = middle;
    }
    if (low < index->kmer_present && index->kmer[low].code == code)
        return index->kmer[low].intv;
    return none;
}

static kn_intv step(const kn_index *index, const kn_intv *in, int base, int backward)
{
    kn_intv out[4];
    kn_extend(index, in, out, backward);
    return backward ? out[base] : out[3 - base];
}

/* LF and sampling */
uint64_t kn_lf(const kn_index *index, uint64_t row)
{
    int symbol = kn_bwt_symbol(index, row);
    return (index->count[symbol] + kn_occ(index, symbol, (int64_t)row)) & KN_ROW_MASK;
}

uint64_t kn_sa_value(const kn_index *index, uint64_t row, int *steps)
{
    uint64_t mask = (1ull << index->sample_shift) - 1;
    int t = 0;
    uint64_t value;

    for (;;) {
        if ((row & mask) == 0) {
            uint64_t j = row >> index->sample_shift;
            value = kn_get_bits(index->sample + j * KN_SAMPLE_BYTES, 0, 40) + (uint64_t)t;
            break;
        }
        if (row == index->primary) {
            value = (uint64_t)t;
            break;
        }
        row = kn_lf(index, row);
        t++;
    }
    if (steps)
        *steps = t;
    return value & KN_ROW_MASK;
}

int kn_contig_of(const kn_index *index, uint64_t coordinate)
{
    int low = 0;
    int high = index->genome.contig_count - 1;
    while (low < high) {
        int middle = (low + high + 1) / 2;
        if (index->genome.contig_start[middle] <= coordinate)
            low = middle;
        else
            high = middle - 1;
    }
    return low;
}

void kn_locate_row(const kn_index *index, uint64_t row, int seed_length, kn_position *position)
{
    uint64_t length = index->fwd_length;
    uint64_t p;
    uint64_t coordinate;
    uint64_t next_start;
    int contig;

    memset(position, 0, sizeof(*position));
    position->row = row;
    p = kn_sa_value(index, row, &position->steps);
    position->text_position = p;

    /* strand conversion, then the contig and boundary checks */
    if (p < length) {
        position->strand = 0;
        coordinate = p;
    } else {
        position->strand = 1;
        coordinate = 2 * length - p - (uint64_t)seed_length;
    }
    if (p < length && p + (uint64_t)seed_length > length) {
        position->boundary = 1;
        return;
    }
    if (p >= length && p + (uint64_t)seed_length > 2 * length) {
        position->boundary = 1;
        return;
    }
    contig = kn_contig_of(index, coordinate);
    next_start = contig + 1 < index->genome.contig_count
                     ? index->genome.contig_start[contig + 1]
                     : length;
    if (coordinate + (uint64_t)seed_length > next_start) {
        position->boundary = 1;
        return;
    }
    position->contig = contig;
    position->coordinate = coordinate;
    position->offset = coordinate - index->genome.contig_start[contig];
}

int kn_locate_rows(const kn_intv *intv, int cap, uint64_t *rows)
{
    uint64_t j;
    if (intv->s <= (uint64_t)cap) {
        for (j = 0; j < intv->s; j++)
            rows[j] = intv->k + j;
        return (int)intv->s;
    }
    for (j = 0; j < (uint64_t)cap; j++)
        rows[j] = intv->k + j * (intv->s / (uint64_t)cap);
    return cap;
}

/* count */
int kn_decode_base(uint8_t byte)
{
    switch (byte) {
    case 'A':
    case 'a':
        return 0;
    case 'C':
    case 'c':
        return 1;
    case 'G':
    case 'g':
        return 2;
    case 'T':
    case 't':
        return 3;
    default:
        return KN_BASE_N;
    }
}

int kn_count(const kn_index *index, const uint8_t *codes, int length, kn_intv *result,
             int *steps)
{
    kn_intv intv;
    int i;

    memset(result, 0, sizeof(*result));
    if (steps)
        *steps = 0;
    for (i = 0; i < length; i++)
        if (codes[i] > 3)
            return KN_ST_N_IN_PATTERN;

    if (length >= KN_KMER_LEN) {
        uint32_t code = 0;
        for (i = length - KN_KMER_LEN; i < length; i++)
            code = (code << 2) | codes[i];
        intv = kn_kmer_lookup(index, code);
        i = length - KN_KMER_LEN - 1;
    } else {
        intv = kn_base_intv(index, codes[length - 1]);
        i = length - 2;
    }
    for (; i >= 0 && intv.s > 0; i--) {
        intv = step(index, &intv, codes[i], 1);
        if (steps)
            (*steps)++;
    }
    if (intv.s > 0)
        *result = intv;
    return KN_ST_OK;
}

/* SMEM search as the engine runs it: fragments, 12-mer seeding, 64-entry list */
typedef struct {
    kn_intv intv;
    int end;
} kn_candidate;

void kn_smem_clear(kn_smem_result *result)
{
    result->smem_count = 0;
    result->list_overflow = 0;
    result->reseed_overflow = 0;
    result->reseeds = 0;
    result->steps = 0;
    result->table_seeds = 0;
}

static void emit(kn_smem_result *result, int start, int end, const kn_intv *intv, int min_len,
                 int reseed)
{
    kn_smem *smem;
    if (end - start < min_len)
        return;
    if (result->smem_count == KN_SMEM_LIMIT) {
        fprintf(stderr, "kn_model: more than %d SMEM records in one read\n", KN_SMEM_LIMIT);
        abort();
    }
    smem = &result->smem[result->smem_count++];
    smem->start = start;
    smem->end = end;
    smem->intv = *intv;
    smem->reseed = reseed;
}

static int table_seed(const kn_index *index, const uint8_t *codes, int anchor,
                      int fragment_start, int fragment_end, uint64_t min_size, int min_len,
                      int use_kmer, kn_intv *intv)
{
    uint32_t code = 0;
    int i;

    if (!use_kmer || anchor + KN_KMER_LEN > fragment_end)
        return 0;
    if (use_kmer == 1 && anchor + KN_KMER_LEN - 1 - fragment_start >= min_len)
        return 0;
    for (i = anchor; i < anchor + KN_KMER_LEN; i++)
        code = (code << 2) | codes[i];
    *intv = kn_kmer_lookup(index, code);
    return intv->s >= min_size;
}

int kn_smem_anchor(const kn_index *index, const uint8_t *codes, int anchor, int fragment_start,
                   int fragment_end, uint64_t min_size, int min_len, int use_kmer, int reseed,
                   kn_smem_result *result)
{
    kn_candidate list[KN_LIST_DEPTH];
    kn_candidate next[KN_LIST_DEPTH];
    int count = 0;
    kn_intv ik;
    int end;
    int i;
    int emitted = 0;
    int last_start = 0;

    /* forward pass */
    if (table_seed(index, codes, anchor, fragment_start, fragment_end, min_size, min_len,
                   use_kmer, &ik)) {
        end = anchor + KN_KMER_LEN;
        result->table_seeds++;
    } else {
        ik = kn_base_intv(index, codes[anchor]);
        end = anchor + 1;
    }
    for (i = end; i < fragment_end; i++) {
        kn_intv ok = step(index, &ik, codes[i], 0);
        result->steps++;
        if (ok.s != ik.s) {
            if (count == KN_LIST_DEPTH) {
                result->list_overflow = 1;
                break;
            }
            list[count].intv = ik;
            list[count].end = i;
            count++;
            if (ok.s < min_size)
                break;
        }
        ik = ok;
    }
    if (i == fragment_end) {
        if (count == KN_LIST_DEPTH) {
            result->list_overflow = 1;
        } else {
            list[count].intv = ik;
            list[count].end = fragment_end;
            count++;
        }
    }

    /* longest first */
    for (i = 0; i < count / 2; i++) {
        kn_candidate t = list[i];
        list[i] = list[count - 1 - i];
        list[count - 1 - i] = t;
    }
    end = list[0].end;

    /* backward pass */
    for (i = anchor - 1; i >= fragment_start - 1; i--) {
        int survivors = 0;
        int j;
        for (j = 0; j < count; j++) {
            kn_intv ok;
            int dies = i < fragment_start;
            if (!dies) {
                ok = step(index, &list[j].intv, codes[i], 1);
                result->steps++;
                dies = ok.s < min_size;
            }
            if (dies) {
                if (survivors == 0 && (!emitted || i + 1 < last_start)) {
                    emit(result, i + 1, list[j].end, &list[j].intv, min_len, reseed);
                    emitted = 1;
                    last_start = i + 1;
                }
            } else if (survivors == 0 || ok.s != next[survivors - 1].intv.s) {
                next[survivors].intv = ok;
                next[survivors].end = list[j].end;
                survivors++;
            }
        }
        if (survivors == 0)
            break;
        memcpy(list, next, sizeof(kn_candidate) * (size_t)survivors);
        count = survivors;
    }
    return end;
}

/* The pending store is filled from the anchor's records in emission order,
 * which is the order in which the backward pass finds them. */
void kn_smem_reseed(const kn_index *index, const uint8_t *codes, int length, int min_len,
                    int reseed_len, int reseed_width, int use_kmer, kn_smem_result *result)
{
    int fragment_start = 0;

    kn_smem_clear(result);
    while (fragment_start < length) {
        int fragment_end;
        int anchor;
        if (codes[fragment_start] > 3) {
            fragment_start++;
            continue;
        }
        fragment_end = fragment_start;
        while (fragment_end < length && codes[fragment_end] <= 3)
            fragment_end++;
        anchor = fragment_start;
        while (fragment_end - fragment_start >= min_len && anchor < fragment_end) {
            int first = result->smem_count;
            int middle[KN_RESEED_DEPTH];
            uint64_t size[KN_RESEED_DEPTH];
            int pending = 0;
            int i;

            anchor = kn_smem_anchor(index, codes, anchor, fragment_start, fragment_end, 1,
                                    min_len, use_kmer, 0, result);
            if (reseed_len == 0)
                continue;

            for (i = first; i < result->smem_count; i++) {
                const kn_smem *smem = &result->smem[i];
                if (smem->end - smem->start < reseed_len ||
                    smem->intv.s > (uint64_t)reseed_width)
                    continue;
                if (pending == KN_RESEED_DEPTH) {
                    result->reseed_overflow = 1;
                    continue;
                }
                middle[pending] = (smem->start + smem->end) / 2;
                size[pending] = smem->intv.s;
                pending++;
            }
            for (i = 0; i < pending; i++) {
                kn_smem_anchor(index, codes, middle[i], fragment_start, fragment_end,
                               size[i] + 1, min_len, use_kmer, 1, result);
                result->reseeds++;
            }
        }
        fragment_start = fragment_end;
    }
}

void kn_smem_search(const kn_index *index, const uint8_t *codes, int length, int min_len,
                    int use_kmer, kn_smem_result *result)
{
    kn_smem_reseed(index, codes, length, min_len, 0, 0, use_kmer, result);
}

/* BWA-MEM's bwt_smem1a and mem_collect_intv, kept plain for comparison */
typedef struct {
    kn_intv x;
    uint64_t info;
} bwa_intv;

static int bwa_smem1a(const kn_index *index, int len, const uint8_t *q, int x, bwa_intv *mem,
                      int *mem_n, bwa_intv *prev, bwa_intv *curr, int *steps)
{
    int i;
    int j;
    int c;
    int ret;
    int prev_n;
    int curr_n = 0;
    bwa_intv ik;
    bwa_intv *swap;
    kn_intv ok[4];

    *mem_n = 0;
    if (q[x] > 3)
        return x + 1;
    ik.x = kn_base_intv(index, q[x]);
    ik.info = (uint64_t)(x + 1);

    for (i = x + 1; i < len; ++i) {
        if (q[i] < 4) {
            c = 3 - q[i];
            kn_extend(index, &ik.x, ok, 0);
            (*steps)++;
            if (ok[c].s != ik.x.s) {
                curr[curr_n++] = ik;
                if (ok[c].s < 1)
                    break;
            }
            ik.x = ok[c];
            ik.info = (uint64_t)(i + 1);
        } else {
            curr[curr_n++] = ik;
            break;
        }
    }
    if (i == len)
        curr[curr_n++] = ik;
    for (j = 0; j < curr_n / 2; j++) {
        bwa_intv t = curr[j];
        curr[j] = curr[curr_n - 1 - j];
        curr[curr_n - 1 - j] = t;
    }
    ret = (int)curr[0].info;
    swap = curr;
    curr = prev;
    prev = swap;
    prev_n = curr_n;

    for (i = x - 1; i >= -1; --i) {
        c = i < 0 ? -1 : q[i] < 4 ? q[i] : -1;
        for (j = 0, curr_n = 0; j < prev_n; ++j) {
            bwa_intv *p = &prev[j];
            if (c >= 0) {
                kn_extend(index, &p->x, ok, 1);
                (*steps)++;
            }
            if (c < 0 || ok[c].s < 1) {
                if (curr_n == 0) {
                    if (*mem_n == 0 || (uint64_t)(i + 1) < mem[*mem_n - 1].info >> 32) {
                        ik = *p;
                        ik.info |= (uint64_t)(i + 1) << 32;
                        mem[(*mem_n)++] = ik;
                    }
                }
            } else if (curr_n == 0 || ok[c].s != curr[curr_n - 1].x.s) {
                curr[curr_n].x = ok[c];
                curr[curr_n].info = p->info;
                curr_n++;
            }
        }
        if (curr_n == 0)
            break;
        swap = curr;
        curr = prev;
        prev = swap;
        prev_n = curr_n;
    }
    return ret;
}

void kn_smem_plain(const kn_index *index, const uint8_t *codes, int length, int min_len,
                   kn_smem_result *result)
{
    bwa_intv *mem = malloc(sizeof(bwa_intv) * (size_t)(length + 2) * 2);
    bwa_intv *prev = malloc(sizeof(bwa_intv) * (size_t)(length + 2));
    bwa_intv *curr = malloc(sizeof(bwa_intv) * (size_t)(length + 2));
    int x = 0;

    kn_smem_clear(result);
    if (!mem || !prev || !curr)
        abort();
    while (x < length) {
        if (codes[x] < 4) {
            int mem_n = 0;
            int i;
            x = bwa_smem1a(index, length, codes, x, mem, &mem_n, prev, curr, &result->steps);
            for (i = 0; i < mem_n; i++) {
                int start = (int)(mem[i].info >> 32);
                int end = (int)(uint32_t)mem[i].info;
                emit(result, start, end, &mem[i].x, min_len, 0);
            }
        } else {
            ++x;
        }
    }
    free(mem);
    free(prev);
    free(curr);
}
