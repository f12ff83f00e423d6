/* Index builder and DRAM image */
#define _POSIX_C_SOURCE 200809L
#include <unistd.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>
#include "kn_model_int.h"
#include "kn_model.h"

/* Bump this whenever the image format or the genome generator changes, so
 * stale cache files are never read back. */
#define KN_CACHE_VERSION 5

uint64_t kn_get_bits(const uint8_t *bytes, unsigned low, unsigned width)
{
    uint64_t value = 0;
    unsigned i;
    for (i = 0; i < width; i++) {
        unsigned bit = low + i;
        value |= (uint64_t)((bytes[bit >> 3] >> (bit & 7)) & 1) << i;
    }
    return value;
}

void kn_put_bits(uint8_t *bytes, unsigned low, unsigned width, uint64_t value)
{
    unsigned i;
    for (i = 0; i < width; i++) {
        unsigned bit = low + i;
        uint8_t mask = (uint8_t)(1u << (bit & 7));
        if ((value >> i) & 1)
            bytes[bit >> 3] |= mask;
        else
            bytes[bit >> 3] &= (uint8_t)~mask;
    }
}

uint8_t kn_text_at(const kn_index *index, uint64_t position)
{
    uint64_t length = index->fwd_length;
    if (position < length)
        return index->text[position];
    return (uint8_t)(3 - index->text[2 * length - 1 - position]);
}

static uint64_t align_up(uint64_t value, uint64_t alignment)
{
    return (value + alignment - 1) & ~(alignment - 1);
}

static void place_image(kn_index *index)
{
    uint64_t bucket_bytes = index->bucket_count * KN_BUCKET_BYTES;
    uint64_t sample_bytes = align_up(index->sample_count * KN_SAMPLE_BYTES, KN_BUCKET_BYTES);

    /* The high layout puts the bucket area across the 4 GiB line, starts the
     * samples one byte below a page end so sample 0 straddles a page, and puts
     * the 12-mer table near the top of the 40-bit space. */
    if (index->options & KN_OPT_HIGH_BASES) {
        index->bucket_base = 0x00FFFFF000ull - align_up(bucket_bytes / 2, 4096);
        index->sample_base = 0x0123456FFFull;
        index->kmer_base = 0xF000000000ull;
    } else {
        index->bucket_base = 0;
        index->sample_base = align_up(bucket_bytes, 4096);
        index->kmer_base = align_up(index->sample_base + sample_bytes, 1ull << 20);
    }
}

static int compare_kmer(const void *a, const void *b)
{
    uint32_t x = ((const kn_kmer_entry *)a)->code;
    uint32_t y = ((const kn_kmer_entry *)b)->code;
    return x < y ? -1 : x > y;
}

static uint32_t kmer_reverse_complement(uint32_t code)
{
    uint32_t result = 0;
    int i;
    for (i = 0; i < KN_KMER_LEN; i++) {
        result = (result << 2) | (3 - (code & 3));
        code >>= 2;
    }
    return result;
}

/* 12-mer intervals straight from the suffix array */
static int build_kmer_table(kn_index *index, const int32_t *sa)
{
    uint64_t n = index->text_length;
    uint64_t row;
    uint64_t present = 0;
    uint64_t capacity = 1024;
    kn_kmer_entry *table = malloc(sizeof(kn_kmer_entry) * capacity);
    uint64_t i;

    if (!table)
        return -1;
    for (row = 0; row <= n; row++) {
        uint64_t position = (uint64_t)sa[row];
        uint32_t code = 0;
        int j;
        if (position + KN_KMER_LEN > n)
            continue;
        for (j = 0; j < KN_KMER_LEN; j++)
            code = (code << 2) | kn_text_at(index, position + (uint64_t)j);
        if (present > 0 && table[present - 1].code == code &&
            table[present - 1].intv.k + table[present - 1].intv.s == row) {
            table[present - 1].intv.s++;
            continue;
        }
        if (present == capacity) {
            kn_kmer_entry *grown;
            capacity *= 2;
            grown = realloc(table, sizeof(kn_kmer_entry) * capacity);
            if (!grown) {
                free(table);
                return -1;
            }
            table = grown;
        }
        table[present].code = code;
        table[present].pad = 0;
        table[present].intv.k = row;
        table[present].intv.l = 0;
        table[present].intv.s = 1;
        present++;
    }
    qsort(table, (size_t)present, sizeof(kn_kmer_entry), compare_kmer);
    index->kmer = table;
    index->kmer_present = present;
    kn_kmer_prefix_table(index);

    /* the opposite start is the start of the reverse complement */
    for (i = 0; i < present; i++) {
        kn_intv rc = kn_kmer_lookup(index, kmer_reverse_complement(table[i].code));
        table[i].intv.l = rc.k;
        if (rc.s != table[i].intv.s)
            return -1;
    }
    return 0;
}

static int build_from_text(kn_index *index, int keep_suffix_array)
{
    uint64_t length = index->fwd_length;
    uint64_t n = 2 * length;
    int32_t *text;
    int32_t *sa;
    uint64_t row;
    uint64_t total[4] = {0, 0, 0, 0};
    uint64_t running[4] = {0, 0, 0, 0};
    uint64_t i;
    int c;

    if (n + 1 >= (1ull << 31))
        return -1;
    text = malloc(sizeof(int32_t) * (size_t)(n + 1));
    sa = malloc(sizeof(int32_t) * (size_t)(n + 1));
    if (!text || !sa) {
        free(text);
        free(sa);
        return -1;
    }
    for (i = 0; i < n; i++)
        text[i] = kn_text_at(index, i) + 1;
    text[n] = 0;
    kn_suffix_array(text, sa, (int32_t)(n + 1), 4);
    free(text);

    /* buckets */
    index->bucket_count = (n + 1 + KN_BUCKET_ROWS - 1) / KN_BUCKET_ROWS;
    index->bucket = calloc((size_t)index->bucket_count, KN_BUCKET_BYTES);
    if (!index->bucket) {
        free(sa);
        return -1;
    }
    for (row = 0; row <= n; row++) {
        uint8_t *line = index->bucket + (row / KN_BUCKET_ROWS) * KN_BUCKET_BYTES;
        int symbol;
        if (row % KN_BUCKET_ROWS == 0)
            for (c = 0; c < 4; c++)
                kn_put_bits(line, 40 * (unsigned)c, 40, running[c]);
        if (sa[row] == 0) {
            index->primary = row;
            symbol = 0;
        } else {
            symbol = (int)kn_text_at(index, (uint64_t)sa[row] - 1);
            running[symbol]++;
        }
        kn_put_bits(line, 160 + 2 * (unsigned)(row % KN_BUCKET_ROWS), 2, (uint64_t)symbol);
    }
    for (c = 0; c < 4; c++)
        total[c] = running[c];
    index->count[0] = 0;
    for (c = 1; c < 4; c++)
        index->count[c] = index->count[c - 1] + total[c - 1];

    /* Counts are shifted per symbol so that they cross 2^32 in the middle
     * of the image; only the occ unit test uses such an image. */
    if (index->options & KN_OPT_COUNT_OFFSET) {
        uint64_t middle = index->bucket_count / 2;
        for (c = 0; c < 4; c++) {
            uint8_t *line = index->bucket + middle * KN_BUCKET_BYTES;
            uint64_t at_middle = kn_get_bits(line, 40 * (unsigned)c, 40);
            index->count_offset[c] = (1ull << 32) - at_middle - 1;
        }
        for (i = 0; i < index->bucket_count; i++) {
            uint8_t *line = index->bucket + i * KN_BUCKET_BYTES;
            for (c = 0; c < 4; c++) {
                uint64_t value = kn_get_bits(line, 40 * (unsigned)c, 40);
                kn_put_bits(line, 40 * (unsigned)c, 40,
                            (value + index->count_offset[c]) & KN_ROW_MASK);
            }
        }
    }

    /* samples */
    index->sample_count = (n >> index->sample_shift) + 1;
    index->sample = calloc((size_t)align_up(index->sample_count * KN_SAMPLE_BYTES, 64), 1);
    if (!index->sample) {
        free(sa);
        return -1;
    }
    for (i = 0; i < index->sample_count; i++)
        kn_put_bits(index->sample + i * KN_SAMPLE_BYTES, 0, 40,
                    (uint64_t)sa[i << index->sample_shift]);

    if (build_kmer_table(index, sa) != 0) {
        free(sa);
        return -1;
    }
    if (keep_suffix_array)
        index->suffix_array = sa;
    else
        free(sa);
    return 0;
}

/* cache of built images */
static const char *cache_folder(void)
{
    const char *folder = getenv("KN_MODEL_CACHE");
    return folder && *folder ? folder : "build/model/cache";
}

static void make_folders(const char *path)
{
    char buffer[1024];
    size_t i;
    snprintf(buffer, sizeof(buffer), "%s", path);
    for (i = 1; buffer[i]; i++) {
        if (buffer[i] == '/') {
            buffer[i] = 0;
            mkdir(buffer, 0777);
            buffer[i] = '/';
        }
    }
    mkdir(buffer, 0777);
}

static void cache_name(const kn_index *index, char *name, size_t size)
{
    snprintf(name, size, "%s/kn_v%d_seed%llu_len%llu_shift%d_opt%d.img", cache_folder(),
             KN_CACHE_VERSION, (unsigned long long)index->seed,
             (unsigned long long)index->fwd_length, index->sample_shift, index->options);
}

static int write_all(FILE *file, const void *data, size_t size)
{
    return fwrite(data, 1, size, file) == size ? 0 : -1;
}

static int read_all(FILE *file, void *data, size_t size)
{
    return fread(data, 1, size, file) == size ? 0 : -1;
}

static void cache_store(const kn_index *index)
{
    char name[1100];
    char temporary[1200];
    FILE *file;
    int bad = 0;

    make_folders(cache_folder());
    cache_name(index, name, sizeof(name));
    snprintf(temporary, sizeof(temporary), "%s.%ld.tmp", name, (long)getpid());
    file = fopen(temporary, "wb");
    if (!file)
        return;
    bad |= write_all(file, &index->primary, sizeof(index->primary));
    bad |= write_all(file, index->count, sizeof(index->count));
    bad |= write_all(file, index->count_offset, sizeof(index->count_offset));
    bad |= write_all(file, index->bucket, (size_t)(index->bucket_count * KN_BUCKET_BYTES));
    bad |= write_all(file, index->sample,
                     (size_t)align_up(index->sample_count * KN_SAMPLE_BYTES, 64));
    bad |= write_all(file, &index->kmer_present, sizeof(index->kmer_present));
    bad |= write_all(file, index->kmer, sizeof(kn_kmer_entry) * (size_t)index->kmer_present);
    bad |= fclose(file);
    if (bad || rename(temporary, name) != 0)
        remove(temporary);
}

static int cache_load(kn_index *index)
{
    char name[1100];
    FILE *file;
    int bad = 0;
    uint64_t n = index->text_length;

    cache_name(index, name, sizeof(name));
    file = fopen(name, "rb");
    if (!file)
        return -1;
    index->bucket_count = (n + 1 + KN_BUCKET_ROWS - 1) / KN_BUCKET_ROWS;
    index->sample_count = (n >> index->sample_shift) + 1;
    index->bucket = malloc((size_t)(index->bucket_count * KN_BUCKET_BYTES));
    index->sample = malloc((size_t)align_up(index->sample_count * KN_SAMPLE_BYTES, 64));
    bad |= !index->bucket || !index->sample;
    if (!bad) {
        bad |= read_all(file, &index->primary, sizeof(index->primary));
        bad |= read_all(file, index->count, sizeof(index->count));
        bad |= read_all(file, index->count_offset, sizeof(index->count_offset));
        bad |= read_all(file, index->bucket, (size_t)(index->bucket_count * KN_BUCKET_BYTES));
        bad |= read_all(file, index->sample,
                        (size_t)align_up(index->sample_count * KN_SAMPLE_BYTES, 64));
        bad |= read_all(file, &index->kmer_present, sizeof(index->kmer_present));
    }
    if (!bad && index->kmer_present <= KN_KMER_ENTRIES) {
        index->kmer = malloc(sizeof(kn_kmer_entry) * (size_t)(index->kmer_present + 1));
        bad |= !index->kmer;
        if (!bad)
            bad |= read_all(file, index->kmer,
                            sizeof(kn_kmer_entry) * (size_t)index->kmer_present);
    } else {
        bad = 1;
    }
    fclose(file);
    if (!bad)
        kn_kmer_prefix_table(index);
    if (bad) {
        free(index->bucket);
        free(index->sample);
        free(index->kmer);
        index->bucket = NULL;
        index->sample = NULL;
        index->kmer = NULL;
        return -1;
    }
    return 0;
}

int kn_index_build(kn_index *index, uint64_t seed, uint64_t length, int sample_shift,
                   int options, int keep_suffix_array)
{
    uint64_t i;

    memset(index, 0, sizeof(*index));
    if (sample_shift < 0 || sample_shift > 7)
        return -1;
    index->seed = seed;
    index->options = options;
    index->sample_shift = sample_shift;
    if (kn_genome_make(&index->genome, seed, length, options) != 0)
        return -1;
    index->fwd_length = length;
    index->text_length = 2 * length;

    /* Ns become seeded random bases */
    index->text = malloc((size_t)length);
    if (!index->text) {
        kn_index_free(index);
        return -1;
    }
    for (i = 0; i < length; i++) {
        uint8_t b = index->genome.base[i];
        index->text[i] = b < 4 ? b : kn_n_replacement(seed, i);
    }

    if (!keep_suffix_array && !(options & KN_OPT_NO_CACHE) && cache_load(index) == 0) {
        place_image(index);
        return 0;
    }
    if (build_from_text(index, keep_suffix_array) != 0) {
        kn_index_free(index);
        return -1;
    }
    place_image(index);
    if (!(options & KN_OPT_NO_CACHE))
        cache_store(index);
    return 0;
}

/* Rebuilds the image after the test has written bases into the genome. The
 * edited image is never cached, because the cache key knows only the seed. */
int kn_index_rebuild(kn_index *index)
{
    int keep_suffix_array = index->suffix_array != NULL;
    uint64_t i;

    free(index->bucket);
    free(index->sample);
    free(index->kmer);
    free(index->kmer_bucket);
    free(index->suffix_array);
    index->bucket = NULL;
    index->sample = NULL;
    index->kmer = NULL;
    index->kmer_bucket = NULL;
    index->suffix_array = NULL;
    for (i = 0; i < index->fwd_length; i++) {
        uint8_t b = index->genome.base[i];
        index->text[i] = b < 4 ? b : kn_n_replacement(index->seed, i);
    }
    if (build_from_text(index, keep_suffix_array) != 0)
        return -1;
    place_image(index);
    return 0;
}

void kn_index_free(kn_index *index)
{
    kn_genome_free(&index->genome);
    free(index->text);
    free(index->bucket);
    free(index->sample);
    free(index->kmer);
    free(index->kmer_bucket);
    free(index->suffix_array);
    memset(index, 0, sizeof(*index));
}

/* one 64-byte line of the image; unmapped addresses read as zeros */
void kn_index_line(const kn_index *index, uint64_t address, uint8_t line[64])
{
    uint64_t base = address & ~63ull;
    uint64_t bucket_end = index->bucket_base + index->bucket_count * KN_BUCKET_BYTES;
    uint64_t sample_end = index->sample_base + index->sample_count * KN_SAMPLE_BYTES;
    uint64_t kmer_end = index->kmer_base + (uint64_t)KN_KMER_ENTRIES * KN_KMER_BYTES;

    memset(line, 0, 64);
    if (base >= index->bucket_base && base < bucket_end) {
        memcpy(line, index->bucket + (base - index->bucket_base), 64);
    } else if (base + 64 > index->sample_base && base < sample_end) {
        uint64_t address;
        for (address = base; address < base + 64; address++)
            if (address >= index->sample_base && address < sample_end)
                line[address - base] = index->sample[address - index->sample_base];
    } else if (base >= index->kmer_base && base < kmer_end) {
        uint32_t first = (uint32_t)((base - index->kmer_base) / KN_KMER_BYTES);
        int j;
        for (j = 0; j < 4; j++) {
            kn_intv intv = kn_kmer_lookup(index, first + (uint32_t)j);
            uint8_t *entry = line + 16 * j;
            kn_put_bits(entry, 0, 40, intv.k);
            kn_put_bits(entry, 40, 40, intv.l);
            kn_put_bits(entry, 80, 40, intv.s);
        }
    }
}
