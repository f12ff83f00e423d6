/* Read batches, result encodings and the DPI-C entry points */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "kn_model_int.h"
#include "kn_model.h"

#define KN_READ_STRIDE 320
#define KN_REC_TYPE_SMEM 1
#define KN_REC_TYPE_POS 2

typedef struct {
    kn_index *index;
    int job;
    int count;
    int *length;
    uint8_t *data;
    int min_len;
    int cap;
    int reseed_len;
    int reseed_width;
    int params_set;
    int ran;

    uint8_t *status;
    uint8_t *flags;
    kn_intv *intv;
    int *smem_count;
    kn_smem **smem;
    long long *record_count;
    int *steps;
    int *reseeds;

    int cached_read;
    long long cached_count;
    uint8_t *cached_records;
} kn_batch;

static void pack(const uint8_t *bytes, int count, kn_bitvec *vector)
{
    int i;
    for (i = 0; i < count / 4; i++)
        vector[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 |
                    (uint32_t)bytes[4 * i + 2] << 16 | (uint32_t)bytes[4 * i + 3] << 24;
}

static void put(uint8_t *bytes, int offset, int size, uint64_t value)
{
    int i;
    for (i = 0; i < size; i++)
        bytes[offset + i] = (uint8_t)(value >> (8 * i));
}

/* index */
void *kn_model_index_build(int seed, long long genome_length, int sample_shift, int options)
{
    kn_index *index = malloc(sizeof(kn_index));
    if (!index)
        return NULL;
    if (genome_length < 1 ||
        kn_index_build(index, (uint64_t)(uint32_t)seed, (uint64_t)genome_length, sample_shift,
                       options, 0) != 0) {
        free(index);
        return NULL;
    }
    return index;
}

void kn_model_index_free(void *handle)
{
    if (!handle)
        return;
    kn_index_free((kn_index *)handle);
    free(handle);
}

long long kn_model_index_value(void *handle, int address)
{
    const kn_index *index = (const kn_index *)handle;
    if (!index)
        return 0;
    switch (address) {
    case 0x0100:
        return (long long)index->bucket_base;
    case 0x0108:
        return (long long)index->sample_base;
    case 0x0110:
        return (long long)index->kmer_base;
    case 0x0118:
        return (long long)index->primary;
    case 0x0120:
        return (long long)index->count[0];
    case 0x0128:
        return (long long)index->count[1];
    case 0x0130:
        return (long long)index->count[2];
    case 0x0138:
        return (long long)index->count[3];
    case 0x0140:
        return (long long)index->text_length;
    case 0x0148:
        return (long long)index->fwd_length;
    case 0x0150:
        return index->sample_shift;
    case 0x0154:
        return index->genome.contig_count;
    default:
        return 0;
    }
}

long long kn_model_index_reg(void *handle, int address)
{
    if (address >= 0x0100 && address < 0x0150) {
        uint64_t value = (uint64_t)kn_model_index_value(handle, address & ~7);
        return (long long)((address & 4) ? value >> 32 : value & 0xFFFFFFFFull);
    }
    if (address == 0x0150 || address == 0x0154)
        return kn_model_index_value(handle, address);
    return 0;
}

int kn_model_contig_count(void *handle)
{
    if (!handle)
        return 0;
    return ((const kn_index *)handle)->genome.contig_count;
}

long long kn_model_contig_start(void *handle, int contig)
{
    const kn_index *index = (const kn_index *)handle;
    if (!index || contig < 0 || contig >= index->genome.contig_count)
        return 0;
    return (long long)index->genome.contig_start[contig];
}

long long kn_model_genome_length(void *handle)
{
    if (!handle)
        return 0;
    return (long long)((const kn_index *)handle)->fwd_length;
}

int kn_model_genome_base(void *handle, long long position)
{
    const kn_index *index = (const kn_index *)handle;
    if (!index)
        return 'N';
    if (position < 0 || (uint64_t)position >= index->fwd_length)
        return 'N';
    return "ACGTN"[index->genome.base[position]];
}

int kn_model_text_base(void *handle, long long position)
{
    const kn_index *index = (const kn_index *)handle;
    if (!index || position < 0 || (uint64_t)position >= index->text_length)
        return 'N';
    return "ACGT"[kn_text_at(index, (uint64_t)position)];
}

/* The host may load any table. The array grows to its full size on the first
 * change, and entries at or above the count are kept but never used. */
static int contig_grow(kn_index *index)
{
    kn_genome *genome = &index->genome;
    uint64_t *grown;
    if (genome->contig_capacity >= KN_MAX_CONTIGS)
        return 0;
    grown = realloc(genome->contig_start, sizeof(uint64_t) * KN_MAX_CONTIGS);
    if (!grown)
        return -1;
    memset(grown + genome->contig_capacity, 0,
           sizeof(uint64_t) * (size_t)(KN_MAX_CONTIGS - genome->contig_capacity));
    genome->contig_start = grown;
    genome->contig_capacity = KN_MAX_CONTIGS;
    return 0;
}

int kn_model_contig_set(void *handle, int contig, long long start)
{
    kn_index *index = (kn_index *)handle;
    if (!index || contig < 0 || contig >= KN_MAX_CONTIGS || start < 0 || contig_grow(index) != 0)
        return -1;
    index->genome.contig_start[contig] = (uint64_t)start;
    return 0;
}

int kn_model_contig_set_count(void *handle, int count)
{
    kn_index *index = (kn_index *)handle;
    if (!index || count < 1 || count > KN_MAX_CONTIGS || contig_grow(index) != 0)
        return -1;
    index->genome.contig_count = count;
    return 0;
}

/* Writes bases (ACGT in either case, anything else N) into the forward
 * reference. The index image is stale until kn_model_index_rebuild. */
int kn_model_genome_write(void *handle, long long position, const char *bases)
{
    kn_index *index = (kn_index *)handle;
    size_t length;
    size_t i;
    if (!index || !bases || position < 0)
        return -1;
    length = strlen(bases);
    if ((uint64_t)position + length > index->fwd_length)
        return -1;
    for (i = 0; i < length; i++)
        index->genome.base[(uint64_t)position + i] = (uint8_t)kn_decode_base((uint8_t)bases[i]);
    return 0;
}

int kn_model_index_rebuild(void *handle)
{
    if (!handle)
        return -1;
    return kn_index_rebuild((kn_index *)handle);
}

void kn_model_dram_line(void *handle, long long address, kn_bitvec *line)
{
    uint8_t bytes[64];
    memset(bytes, 0, sizeof(bytes));
    if (handle)
        kn_index_line((const kn_index *)handle, (uint64_t)address, bytes);
    pack(bytes, 64, line);
}

/* Overwrite one byte of the bucket area, such as a reserved byte. Gives the old
 * byte, or -1 for an address outside the buckets. The model's own counts never
 * read the reserved bytes, so its results stay those of the clean index. */
int kn_model_bucket_poke(void *handle, long long address, int value)
{
    kn_index *index = (kn_index *)handle;
    uint64_t offset;
    int old;
    if (!index || address < 0 || (uint64_t)address < index->bucket_base)
        return -1;
    offset = (uint64_t)address - index->bucket_base;
    if (offset >= index->bucket_count * KN_BUCKET_BYTES)
        return -1;
    old = index->bucket[offset];
    index->bucket[offset] = (uint8_t)value;
    return old;
}

long long kn_model_occ(void *handle, int symbol, long long row)
{
    if (!handle)
        return 0;
    return (long long)kn_occ((const kn_index *)handle, symbol & 3, row);
}

void kn_model_extend(void *handle, long long k, long long l, long long s, int symbol,
                     int backward, kn_bitvec *interval)
{
    kn_intv in;
    kn_intv out[4];
    kn_intv result;
    uint8_t bytes[16];
    if (!handle) {
        memset(interval, 0, 4 * sizeof(kn_bitvec));
        return;
    }
    in.k = (uint64_t)k;
    in.l = (uint64_t)l;
    in.s = (uint64_t)s;
    kn_extend((const kn_index *)handle, &in, out, backward);
    result = backward ? out[symbol & 3] : out[3 - (symbol & 3)];
    memset(bytes, 0, sizeof(bytes));
    put(bytes, 0, 5, result.k);
    put(bytes, 5, 5, result.l);
    put(bytes, 10, 5, result.s);
    pack(bytes, 16, interval);
}

long long kn_model_lf(void *handle, long long row)
{
    const kn_index *index = (const kn_index *)handle;
    if (!index)
        return -1;
    if ((uint64_t)row == index->primary)
        return -1;
    return (long long)kn_lf(index, (uint64_t)row);
}

long long kn_model_sa(void *handle, long long row)
{
    if (!handle)
        return 0;
    return (long long)kn_sa_value((const kn_index *)handle, (uint64_t)row, NULL);
}

/* read generation */
static uint8_t reference_base(const kn_index *index, uint64_t p)
{
    uint64_t length = index->fwd_length;
    uint8_t b;
    if (p < length)
        return index->genome.base[p];
    b = index->genome.base[2 * length - 1 - p];
    return b > 3 ? b : (uint8_t)(3 - b);
}

static const char n_bytes[] = {'N', 'n', 'R', '.', 0, '-', 'x'};

static int pick_length(kn_rng *rng, int job)
{
    unsigned r = (unsigned)kn_rng_below(rng, 100);
    if (r < 3)
        return 1;
    if (r < 6)
        return (int)(2 + kn_rng_below(rng, 10));
    if (r < 9)
        return 12;
    if (r < 11)
        return 13;
    if (r < 14)
        return 320;
    if (job == KN_JOB_COUNT)
        return r < 60 ? (int)(14 + kn_rng_below(rng, 30)) : (int)(44 + kn_rng_below(rng, 277));
    return r < 30 ? (int)(20 + kn_rng_below(rng, 80)) : (int)(100 + kn_rng_below(rng, 221));
}

static void random_read(kn_batch *batch, int read, kn_rng *rng, int options)
{
    const kn_index *index = batch->index;
    uint8_t *bytes = batch->data + (size_t)read * KN_READ_STRIDE;
    uint64_t n = index->text_length;
    int length = pick_length(rng, batch->job);
    unsigned source = (unsigned)kn_rng_below(rng, 100);
    double rate = 0.0;
    int i;

    if (!(options & KN_READS_EXACT)) {
        static const double rates[] = {0.0, 0.0, 0.0, 0.005, 0.01, 0.03};
        rate = rates[kn_rng_below(rng, 6)];
    }

    if (source < 4) {
        for (i = 0; i < KN_READ_STRIDE; i++)
            bytes[i] = (uint8_t)"ACGT"[kn_rng_below(rng, 4)];
    } else {
        uint64_t p;
        if ((options & KN_READS_REPEATS) && (source & 1) && index->kmer_present) {
            const kn_kmer_entry *entry = NULL;
            int tries;
            for (tries = 0; tries < 64; tries++) {
                entry = &index->kmer[kn_rng_below(rng, index->kmer_present)];
                if (entry->intv.s >= 16)
                    break;
            }
            p = kn_sa_value(index, entry->intv.k + kn_rng_below(rng, entry->intv.s), NULL);
        } else {
            p = kn_rng_below(rng, n);
        }
        for (i = 0; i < KN_READ_STRIDE; i++) {
            uint8_t b = p + (uint64_t)i < n ? reference_base(index, p + (uint64_t)i)
                                             : (uint8_t)kn_rng_below(rng, 4);
            if (b < 4 && rate > 0.0 && kn_rng_unit(rng) < rate)
                b = (uint8_t)((b + 1 + kn_rng_below(rng, 3)) & 3);
            bytes[i] = b < 4 ? (uint8_t)"ACGT"[b] : (uint8_t)'N';
        }
    }

    /* Ns, runs of N and other bytes that read as N */
    if (!(options & KN_READS_NO_N)) {
        unsigned r = (unsigned)kn_rng_below(rng, 100);
        if (r < 10) {
            int count = 1 + (int)kn_rng_below(rng, 3);
            for (i = 0; i < count; i++)
                bytes[kn_rng_below(rng, (uint64_t)length)] =
                    (uint8_t)n_bytes[kn_rng_below(rng, sizeof(n_bytes))];
        } else if (r < 13) {
            int run = 2 + (int)kn_rng_below(rng, 29);
            int at = (int)kn_rng_below(rng, (uint64_t)length);
            for (i = at; i < at + run && i < length; i++)
                bytes[i] = 'N';
        }
    } else {
        for (i = 0; i < KN_READ_STRIDE; i++)
            if (kn_decode_base(bytes[i]) > 3)
                bytes[i] = (uint8_t)"ACGT"[kn_rng_below(rng, 4)];
    }

    /* lower case */
    {
        unsigned r = (unsigned)kn_rng_below(rng, 100);
        for (i = 0; i < KN_READ_STRIDE; i++) {
            int lower = r < 10 || (r < 15 && (kn_rng_next(rng) & 1));
            if (lower && bytes[i] >= 'A' && bytes[i] <= 'Z')
                bytes[i] = (uint8_t)(bytes[i] + 32);
        }
    }
    batch->length[read] = length;
}

/* 10-mers of the forward reference, for building R4 reads */
typedef struct {
    uint32_t code;
    uint32_t position;
} kn_tenmer;

static int compare_tenmer(const void *a, const void *b)
{
    const kn_tenmer *x = (const kn_tenmer *)a;
    const kn_tenmer *y = (const kn_tenmer *)b;
    if (x->code != y->code)
        return x->code < y->code ? -1 : 1;
    return x->position < y->position ? -1 : x->position > y->position;
}

static int tenmer_at(const kn_index *index, uint64_t p, uint32_t *code)
{
    int i;
    *code = 0;
    if (p + 10 > index->fwd_length)
        return 0;
    for (i = 0; i < 10; i++) {
        uint8_t b = index->genome.base[p + (uint64_t)i];
        if (b > 3)
            return 0;
        *code = (*code << 2) | b;
    }
    return 1;
}

static kn_tenmer *tenmer_table(const kn_index *index, uint64_t *count)
{
    uint64_t length = index->fwd_length;
    kn_tenmer *table = malloc(sizeof(kn_tenmer) * (size_t)(length + 1));
    uint64_t p;
    *count = 0;
    if (!table)
        return NULL;
    for (p = 0; p + 10 <= length; p++) {
        uint32_t code;
        if (tenmer_at(index, p, &code)) {
            table[*count].code = code;
            table[*count].position = (uint32_t)p;
            (*count)++;
        }
    }
    qsort(table, (size_t)*count, sizeof(kn_tenmer), compare_tenmer);
    return table;
}

static int n_free(const kn_index *index, int64_t from, int64_t to)
{
    int64_t p;
    if (from < 0 || (uint64_t)to > index->fwd_length)
        return 0;
    for (p = from; p < to; p++)
        if (index->genome.base[p] > 3)
            return 0;
    return 1;
}

/* another occurrence of the 10-mer at p that differs from p's next base */
static int64_t other_occurrence(const kn_index *index, const kn_tenmer *table, uint64_t count,
                                uint64_t p, kn_rng *rng, int64_t lead, int64_t trail)
{
    uint32_t code;
    uint64_t low = 0;
    uint64_t high = count;
    uint64_t first;
    uint64_t last;
    uint64_t tries;
    const uint8_t *base = index->genome.base;

    if (!tenmer_at(index, p, &code) || p + 10 >= index->fwd_length)
        return -1;
    while (low < high) {
        uint64_t middle = (low + high) / 2;
        if (table[middle].code < code)
            low = middle + 1;
        else
            high = middle;
    }
    first = low;
    for (last = first; last < count && table[last].code == code; last++)
        ;
    /* stay out of high-copy repeats, where [40, 60) would extend elsewhere */
    if (last - first < 2 || last - first > 6)
        return -1;
    for (tries = 0; tries < 8; tries++) {
        int64_t q = table[first + kn_rng_below(rng, last - first)].position;
        if ((uint64_t)q == p || !n_free(index, q - lead, q + 10 + trail))
            continue;
        if (base[q + 10] != base[p + 10])
            return q;
    }
    return -1;
}

static int r4_read(kn_batch *batch, int read, kn_rng *rng, const kn_tenmer *table,
                   uint64_t count, kn_smem_result *scratch)
{
    uint8_t codes[KN_MAX_LEN];
    const kn_index *index = batch->index;
    const uint8_t *base = index->genome.base;
    uint8_t *bytes = batch->data + (size_t)read * KN_READ_STRIDE;
    int attempt;

    if (index->fwd_length < 200)
        return 0;
    for (attempt = 0; attempt < 100000; attempt++) {
        const kn_tenmer *entry = &table[kn_rng_below(rng, count)];
        int64_t b = (int64_t)entry->position;
        int64_t c;
        int64_t a;
        int i;
        if ((entry == table || entry[-1].code != entry->code) &&
            (entry + 1 == table + count || entry[1].code != entry->code))
            continue;
        if (b < 1 || (uint64_t)b + 100 > index->fwd_length || !n_free(index, b - 1, b + 21))
            continue;
        /* the 12-mer at 50 occurs at c but [40, 61) does not match at b */
        c = other_occurrence(index, table, count, (uint64_t)(b + 10), rng, 0, 22);
        if (c < 0)
            continue;
        /* read[0, 50) matches at a and ends where read[50] differs */
        a = other_occurrence(index, table, count, (uint64_t)b, rng, 40, 1);
        if (a < 0 || base[a - 1] == base[b - 1])
            continue;
        for (i = 0; i < 50; i++)
            bytes[i] = (uint8_t)"ACGT"[base[a - 40 + i]];
        for (i = 50; i < 60; i++)
            bytes[i] = (uint8_t)"ACGT"[base[b - 40 + i]];
        for (i = 60; i < 82; i++)
            bytes[i] = (uint8_t)"ACGT"[base[c - 50 + i]];
        for (i = 82; i < KN_READ_STRIDE; i++)
            bytes[i] = (uint8_t)"ACGT"[kn_rng_below(rng, 4)];
        batch->length[read] = 100 + (int)kn_rng_below(rng, 51);

        /* keep the read only if [40, 60) really is an SMEM */
        for (i = 0; i < batch->length[read]; i++)
            codes[i] = (uint8_t)kn_decode_base(bytes[i]);
        kn_smem_plain(index, codes, batch->length[read], 15, scratch);
        for (i = 0; i < scratch->smem_count; i++)
            if (scratch->smem[i].start == 40 && scratch->smem[i].end == 60)
                return 1;
    }
    return 0;
}

static kn_batch *batch_alloc(kn_index *index, int job, int read_count)
{
    kn_batch *batch;
    if (!index || read_count < 1 || read_count > 65536 || job < 0 || job > 2)
        return NULL;
    batch = calloc(1, sizeof(kn_batch));
    if (!batch)
        return NULL;
    batch->index = index;
    batch->job = job;
    batch->count = read_count;
    batch->length = calloc((size_t)read_count, sizeof(int));
    batch->data = calloc((size_t)read_count, KN_READ_STRIDE);
    batch->cached_read = -1;
    batch->min_len = job == KN_JOB_COUNT ? 0 : 19;
    batch->cap = job == KN_JOB_LOCATE ? 64 : 0;
    if (!batch->length || !batch->data) {
        free(batch->length);
        free(batch->data);
        free(batch);
        return NULL;
    }
    return batch;
}

void *kn_model_batch_new(void *index, int job, int read_count)
{
    return batch_alloc((kn_index *)index, job, read_count);
}

void *kn_model_batch_make(void *index, int job, int read_count, int seed, int options)
{
    kn_batch *batch = batch_alloc((kn_index *)index, job, read_count);
    kn_tenmer *table = NULL;
    uint64_t table_count = 0;
    kn_smem_result *scratch = NULL;
    kn_rng rng;
    int i;

    if (!batch)
        return NULL;
    kn_rng_seed(&rng, (uint64_t)(uint32_t)seed ^ 0x726561647300ull);
    if (options & KN_READS_R4) {
        table = tenmer_table(batch->index, &table_count);
        scratch = malloc(sizeof(kn_smem_result));
    }
    for (i = 0; i < read_count; i++) {
        if (table && scratch && r4_read(batch, i, &rng, table, table_count, scratch))
            continue;
        random_read(batch, i, &rng, options);
    }
    free(table);
    free(scratch);

    if (options & KN_READS_LENGTH_ERRORS) {
        static const int lengths[8] = {1, 0, 12, 321, 320, 400, 13, 65535};
        for (i = 0; i < 8 && i < read_count; i++)
            batch->length[i] = lengths[i];
    }
    return batch;
}

static void clear_results(kn_batch *batch)
{
    int i;
    if (batch->smem)
        for (i = 0; i < batch->count; i++)
            free(batch->smem[i]);
    free(batch->smem);
    free(batch->status);
    free(batch->flags);
    free(batch->intv);
    free(batch->smem_count);
    free(batch->record_count);
    free(batch->steps);
    free(batch->reseeds);
    free(batch->cached_records);
    batch->smem = NULL;
    batch->status = NULL;
    batch->flags = NULL;
    batch->intv = NULL;
    batch->smem_count = NULL;
    batch->record_count = NULL;
    batch->steps = NULL;
    batch->reseeds = NULL;
    batch->cached_records = NULL;
    batch->cached_read = -1;
    batch->ran = 0;
}

void kn_model_batch_free(void *handle)
{
    kn_batch *batch = (kn_batch *)handle;
    if (!batch)
        return;
    clear_results(batch);
    free(batch->length);
    free(batch->data);
    free(batch);
}

static int valid_read(const kn_batch *batch, int read)
{
    return batch && read >= 0 && read < batch->count;
}

void kn_model_batch_set_length(void *handle, int read, int length)
{
    kn_batch *batch = (kn_batch *)handle;
    if (!valid_read(batch, read))
        return;
    batch->length[read] = length & 0xFFFF;
    clear_results(batch);
}

void kn_model_batch_set_byte(void *handle, int read, int offset, int value)
{
    kn_batch *batch = (kn_batch *)handle;
    if (!valid_read(batch, read) || offset < 0 || offset >= KN_READ_STRIDE)
        return;
    batch->data[(size_t)read * KN_READ_STRIDE + (size_t)offset] = (uint8_t)value;
    clear_results(batch);
}

void kn_model_batch_set_read(void *handle, int read, const char *bases)
{
    kn_batch *batch = (kn_batch *)handle;
    size_t length;
    if (!valid_read(batch, read) || !bases)
        return;
    length = strlen(bases);
    if (length > KN_READ_STRIDE)
        length = KN_READ_STRIDE;
    memset(batch->data + (size_t)read * KN_READ_STRIDE, 0, KN_READ_STRIDE);
    memcpy(batch->data + (size_t)read * KN_READ_STRIDE, bases, length);
    batch->length[read] = (int)strlen(bases) & 0xFFFF;
    clear_results(batch);
}

int kn_model_batch_read_count(void *handle)
{
    return handle ? ((kn_batch *)handle)->count : 0;
}

int kn_model_batch_length(void *handle, int read)
{
    kn_batch *batch = (kn_batch *)handle;
    return valid_read(batch, read) ? batch->length[read] : 0;
}

int kn_model_batch_byte(void *handle, int read, int offset)
{
    kn_batch *batch = (kn_batch *)handle;
    if (!valid_read(batch, read) || offset < 0 || offset >= KN_READ_STRIDE)
        return 0;
    return batch->data[(size_t)read * KN_READ_STRIDE + (size_t)offset];
}

/* 32-byte beats of the read data region and the length table */
void kn_model_batch_read_beat(void *handle, long long offset, kn_bitvec *beat)
{
    kn_batch *batch = (kn_batch *)handle;
    uint8_t bytes[32];
    long long first = offset & ~31ll;
    long long size = batch ? (long long)batch->count * KN_READ_STRIDE : 0;
    int i;
    for (i = 0; i < 32; i++)
        bytes[i] = first + i >= 0 && first + i < size ? batch->data[first + i] : 0;
    pack(bytes, 32, beat);
}

void kn_model_batch_length_beat(void *handle, long long offset, kn_bitvec *beat)
{
    kn_batch *batch = (kn_batch *)handle;
    uint8_t bytes[32];
    long long first = offset & ~31ll;
    int i;
    for (i = 0; i < 32; i++) {
        long long read = (first + i) / 2;
        int length = batch && first + i >= 0 && read < batch->count ? batch->length[read] : 0;
        bytes[i] = (uint8_t)(((first + i) & 1) ? length >> 8 : length);
    }
    pack(bytes, 32, beat);
}

void kn_model_batch_descriptor(void *handle, long long read_address, long long length_address,
                               long long result_address, int result_size, long long tag,
                               kn_bitvec *descriptor)
{
    kn_batch *batch = (kn_batch *)handle;
    uint8_t bytes[64];
    memset(bytes, 0, sizeof(bytes));
    if (!batch) {
        pack(bytes, 64, descriptor);
        return;
    }
    put(bytes, 0x00, 1, (uint64_t)batch->job);
    put(bytes, 0x02, 2, batch->job == KN_JOB_COUNT ? 0 : (uint64_t)batch->min_len);
    put(bytes, 0x04, 2, (uint64_t)batch->count);
    put(bytes, 0x06, 2, batch->job == KN_JOB_LOCATE ? (uint64_t)batch->cap : 0);
    put(bytes, 0x08, 8, (uint64_t)read_address);
    put(bytes, 0x10, 8, (uint64_t)length_address);
    put(bytes, 0x18, 8, (uint64_t)result_address);
    put(bytes, 0x20, 4, (uint64_t)(uint32_t)result_size);
    put(bytes, 0x24, 2, (uint64_t)batch->reseed_len);
    put(bytes, 0x26, 2, (uint64_t)batch->reseed_width);
    put(bytes, 0x28, 8, (uint64_t)tag);
    pack(bytes, 64, descriptor);
}

/* the model run */
static void run_read(kn_batch *batch, int read, kn_smem_result *scratch)
{
    const kn_index *index = batch->index;
    const uint8_t *bytes = batch->data + (size_t)read * KN_READ_STRIDE;
    int length = batch->length[read];
    uint8_t codes[KN_MAX_LEN];
    int i;

    batch->status[read] = KN_ST_OK;
    batch->flags[read] = 0;
    batch->record_count[read] = 0;
    batch->steps[read] = 0;
    batch->reseeds[read] = 0;
    if (length < 1 || length > KN_MAX_LEN) {
        batch->status[read] = KN_ST_LENGTH_ERROR;
        return;
    }
    for (i = 0; i < length; i++)
        codes[i] = (uint8_t)kn_decode_base(bytes[i]);

    if (batch->job == KN_JOB_COUNT) {
        batch->status[read] =
            (uint8_t)kn_count(index, codes, length, &batch->intv[read], &batch->steps[read]);
        return;
    }

    kn_smem_reseed(index, codes, length, batch->min_len, batch->reseed_len, batch->reseed_width, 1,
                   scratch);
    batch->smem_count[read] = scratch->smem_count;
    batch->steps[read] = scratch->steps;
    batch->reseeds[read] = scratch->reseeds;
    if (scratch->smem_count) {
        batch->smem[read] = malloc(sizeof(kn_smem) * (size_t)scratch->smem_count);
        if (!batch->smem[read])
            abort();
        memcpy(batch->smem[read], scratch->smem, sizeof(kn_smem) * (size_t)scratch->smem_count);
    }
    if (scratch->list_overflow)
        batch->flags[read] |= KN_FLAG_LIST_OVERFLOW;
    if (scratch->reseed_overflow)
        batch->flags[read] |= KN_FLAG_RESEED_OVERFLOW;
    batch->record_count[read] = scratch->smem_count;
    if (batch->job == KN_JOB_LOCATE) {
        for (i = 0; i < scratch->smem_count; i++) {
            uint64_t s = scratch->smem[i].intv.s;
            uint64_t cap = (uint64_t)batch->cap;
            if (s > cap)
                batch->flags[read] |= KN_FLAG_CAPPED;
            batch->record_count[read] += (long long)(s < cap ? s : cap);
        }
    }
}

static void run_batch(kn_batch *batch)
{
    kn_smem_result *scratch;
    int i;

    clear_results(batch);
    batch->status = calloc((size_t)batch->count, 1);
    batch->flags = calloc((size_t)batch->count, 1);
    batch->intv = calloc((size_t)batch->count, sizeof(kn_intv));
    batch->smem_count = calloc((size_t)batch->count, sizeof(int));
    batch->smem = calloc((size_t)batch->count, sizeof(kn_smem *));
    batch->record_count = calloc((size_t)batch->count, sizeof(long long));
    batch->steps = calloc((size_t)batch->count, sizeof(int));
    batch->reseeds = calloc((size_t)batch->count, sizeof(int));
    scratch = malloc(sizeof(kn_smem_result));
    if (!batch->status || !batch->flags || !batch->intv || !batch->smem_count || !batch->smem ||
        !batch->record_count || !batch->steps || !batch->reseeds || !scratch)
        abort();
    for (i = 0; i < batch->count; i++)
        run_read(batch, i, scratch);
    free(scratch);
    batch->ran = 1;
}

void kn_model_batch_params(void *handle, int min_len, int cap)
{
    kn_batch *batch = (kn_batch *)handle;

    if (!batch)
        return;
    batch->min_len = min_len;
    batch->cap = cap;
    batch->params_set = 1;
    if (batch->job != KN_JOB_COUNT && (min_len < 1 || min_len > KN_MAX_LEN))
        fprintf(stderr, "kn_model: minimum length %d is outside 1 to 320\n", min_len);
    if (batch->job == KN_JOB_LOCATE && (cap < 1 || cap > 1023))
        fprintf(stderr, "kn_model: locate cap %d is outside 1 to 1023\n", cap);
    run_batch(batch);
}

/* The fields are kept as given, so a test can build a faulty descriptor. The
 * results are computed again at the next expect call. */
void kn_model_batch_reseed(void *handle, int reseed_len, int reseed_width)
{
    kn_batch *batch = (kn_batch *)handle;

    if (!batch)
        return;
    batch->reseed_len = reseed_len & 0xFFFF;
    batch->reseed_width = reseed_width & 0xFFFF;
    clear_results(batch);
}

static kn_batch *ran_batch(void *handle, int read)
{
    kn_batch *batch = (kn_batch *)handle;
    if (!valid_read(batch, read))
        return NULL;
    if (!batch->ran && batch->params_set)
        run_batch(batch);
    if (!batch->ran) {
        fprintf(stderr, "kn_model: kn_model_batch_params must run before the expect calls\n");
        return NULL;
    }
    return batch;
}

int kn_model_expect_status(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? batch->status[read] : -1;
}

int kn_model_expect_flags(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? batch->flags[read] : -1;
}

int kn_model_expect_smem_count(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? batch->smem_count[read] : -1;
}

int kn_model_expect_record_count(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? (int)batch->record_count[read] : -1;
}

int kn_model_expect_steps(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? batch->steps[read] : -1;
}

int kn_model_expect_reseeds(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? batch->reseeds[read] : -1;
}

int kn_model_expect_reseed_overflow(void *handle, int read)
{
    kn_batch *batch = ran_batch(handle, read);
    return batch ? (batch->flags[read] & KN_FLAG_RESEED_OVERFLOW) != 0 : -1;
}

long long kn_model_expect_total_records(void *handle)
{
    kn_batch *batch = ran_batch(handle, 0);
    long long total = 0;
    int i;
    if (!batch)
        return -1;
    for (i = 0; i < batch->count; i++)
        total += batch->record_count[i];
    return total;
}

static long long positions_of(const kn_batch *batch, int read)
{
    return batch->job == KN_JOB_LOCATE ? batch->record_count[read] - batch->smem_count[read] : 0;
}

static void summary_bytes(const kn_batch *batch, int read, int smems_written,
                          long long positions_reserved, uint8_t bytes[16])
{
    memset(bytes, 0, 16);
    bytes[15] = batch->status[read];
    if (batch->job == KN_JOB_COUNT) {
        put(bytes, 0, 5, batch->intv[read].k);
        put(bytes, 5, 5, batch->intv[read].l);
        put(bytes, 10, 5, batch->intv[read].s);
        return;
    }
    put(bytes, 0, 2, (uint64_t)smems_written);
    put(bytes, 2, 4, (uint64_t)positions_reserved);
    bytes[14] = batch->flags[read];
    if (smems_written < batch->smem_count[read])
        bytes[14] |= KN_FLAG_RESULT_OVERFLOW;
}

void kn_model_expect_summary(void *handle, int read, kn_bitvec *entry)
{
    kn_batch *batch = ran_batch(handle, read);
    uint8_t bytes[16];
    if (!batch)
        return;
    summary_bytes(batch, read, batch->smem_count[read], positions_of(batch, read), bytes);
    pack(bytes, 16, entry);
}

void kn_model_expect_summary_written(void *handle, int read, int smems_written,
                                     int positions_reserved, kn_bitvec *entry)
{
    kn_batch *batch = ran_batch(handle, read);
    uint8_t bytes[16];
    if (!batch)
        return;
    summary_bytes(batch, read, smems_written, positions_reserved, bytes);
    pack(bytes, 16, entry);
}

/* records of one read, built when first asked for */
static void build_records(kn_batch *batch, int read)
{
    const kn_index *index = batch->index;
    long long count = batch->record_count[read];
    uint8_t *records;
    uint64_t *rows;
    long long at = 0;
    int i;

    if (batch->cached_read == read)
        return;
    free(batch->cached_records);
    batch->cached_records = NULL;
    batch->cached_read = read;
    batch->cached_count = count;
    if (count == 0)
        return;
    records = calloc((size_t)count, 32);
    rows = malloc(sizeof(uint64_t) * 1024);
    if (!records || !rows)
        abort();

    for (i = 0; i < batch->smem_count[read]; i++) {
        const kn_smem *smem = &batch->smem[read][i];
        uint8_t *record = records + 32 * at++;
        int positions = 0;
        int j;
        if (batch->job == KN_JOB_LOCATE)
            positions = kn_locate_rows(&smem->intv, batch->cap, rows);
        put(record, 0x00, 5, smem->intv.k);
        put(record, 0x05, 5, smem->intv.l);
        put(record, 0x0A, 5, smem->intv.s);
        record[0x0F] = KN_REC_TYPE_SMEM;
        put(record, 0x10, 2, (uint64_t)read);
        put(record, 0x12, 2, (uint64_t)smem->start);
        put(record, 0x14, 2, (uint64_t)smem->end);
        put(record, 0x16, 2, (uint64_t)positions);
        if (batch->job == KN_JOB_LOCATE && smem->intv.s > (uint64_t)batch->cap)
            record[0x18] |= KN_REC_FLAG_CAPPED;
        if (smem->reseed)
            record[0x18] |= KN_REC_FLAG_RESEED;

        for (j = 0; j < positions; j++) {
            kn_position position;
            uint8_t *slot = records + 32 * at++;
            kn_locate_row(index, rows[j], smem->end - smem->start, &position);
            if (!position.boundary) {
                put(slot, 0x00, 5, position.offset);
                put(slot, 0x08, 2, (uint64_t)position.contig);
            }
            slot[0x0A] = (uint8_t)position.strand;
            slot[0x0B] = (uint8_t)position.boundary;
            slot[0x0C] = KN_ST_OK;
            put(slot, 0x0D, 2, (uint64_t)j);
            slot[0x0F] = KN_REC_TYPE_POS;
            put(slot, 0x10, 2, (uint64_t)read);
            put(slot, 0x12, 5, position.text_position);
        }
    }
    free(rows);
    batch->cached_records = records;
}

void kn_model_expect_record(void *handle, int read, int record, kn_bitvec *entry)
{
    kn_batch *batch = ran_batch(handle, read);
    uint8_t zero[32];
    if (!batch)
        return;
    build_records(batch, read);
    if (record < 0 || record >= batch->cached_count) {
        memset(zero, 0, sizeof(zero));
        pack(zero, 32, entry);
        return;
    }
    pack(batch->cached_records + 32 * (size_t)record, 32, entry);
}

void kn_model_expect_completion(void *handle, long long tag, int sequence_number,
                                int batch_status, long long records_written, kn_bitvec *entry)
{
    kn_batch *batch = ran_batch(handle, 0);
    uint8_t bytes[32];
    int ok = 0;
    int other = 0;
    int i;
    if (!batch)
        return;
    for (i = 0; i < batch->count && batch_status != KN_ST_DESC_FAULT; i++) {
        if (batch->status[i] == KN_ST_OK)
            ok++;
        else
            other++;
    }
    memset(bytes, 0, sizeof(bytes));
    put(bytes, 0x00, 8, (uint64_t)tag);
    put(bytes, 0x08, 2, (uint64_t)sequence_number);
    bytes[0x0A] = (uint8_t)batch_status;
    bytes[0x0B] = (uint8_t)batch->job;
    put(bytes, 0x0C, 4, (uint64_t)records_written);
    put(bytes, 0x10, 2, (uint64_t)ok);
    put(bytes, 0x12, 2, (uint64_t)other);
    pack(bytes, 32, entry);
}

/* descriptor checks of the interface specification */
static uint64_t unpack(const kn_bitvec *vector, int offset, int size)
{
    uint64_t value = 0;
    int i;
    for (i = 0; i < size; i++)
        value |= (uint64_t)((vector[(offset + i) / 4] >> (8 * ((offset + i) % 4))) & 0xFF)
                 << (8 * i);
    return value;
}

int kn_model_descriptor_check(const kn_bitvec *descriptor, long long window_base,
                              long long window_limit)
{
    uint64_t job = unpack(descriptor, 0x00, 1);
    uint64_t min_len = unpack(descriptor, 0x02, 2);
    uint64_t count = unpack(descriptor, 0x04, 2);
    uint64_t cap = unpack(descriptor, 0x06, 2);
    uint64_t read_address = unpack(descriptor, 0x08, 8);
    uint64_t length_address = unpack(descriptor, 0x10, 8);
    uint64_t result_address = unpack(descriptor, 0x18, 8);
    uint64_t result_size = unpack(descriptor, 0x20, 4);
    uint64_t reseed_len = unpack(descriptor, 0x24, 2);
    uint64_t reseed_width = unpack(descriptor, 0x26, 2);
    int fault = 0;

    fault |= unpack(descriptor, 0x01, 1) != 0;
    fault |= unpack(descriptor, 0x30, 8) != 0 || unpack(descriptor, 0x38, 8) != 0;
    fault |= job > 2 || count == 0 || count > 4096;
    if (job == KN_JOB_COUNT)
        fault |= min_len != 0 || cap != 0 || reseed_len != 0 || reseed_width != 0;
    if (job == KN_JOB_SMEM || job == KN_JOB_LOCATE)
        fault |= min_len < 1 || min_len > KN_MAX_LEN || reseed_len > KN_RESEED_MAX_LEN;
    fault |= (reseed_len == 0) != (reseed_width == 0);
    if (job == KN_JOB_SMEM)
        fault |= cap != 0;
    if (job == KN_JOB_LOCATE)
        fault |= cap < 1 || cap > 1023;
    fault |= ((read_address | length_address | result_address) & 31) != 0;
    fault |= (result_size & 31) != 0 || result_size < 16 * count;
    fault |= result_address < (uint64_t)window_base ||
             result_address + result_size > (uint64_t)window_limit ||
             result_address + result_size < result_address;
    return fault ? KN_ST_DESC_FAULT : KN_ST_OK;
}
