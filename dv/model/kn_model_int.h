/* Kennet-FMI reference model internals */
#ifndef KN_MODEL_INT_H
#define KN_MODEL_INT_H

#include <stdint.h>
#include <stddef.h>

#define KN_BUCKET_ROWS 128
#define KN_BUCKET_BYTES 64
#define KN_SAMPLE_BYTES 5
#define KN_KMER_LEN 12
#define KN_KMER_ENTRIES (1u << 24)
#define KN_KMER_BYTES 16
#define KN_KMER_PREFIX_BITS 20
#define KN_MAX_LEN 320
#define KN_LIST_DEPTH 64
#define KN_RESEED_DEPTH 4
#define KN_RESEED_MAX_LEN 320
#define KN_SMEM_LIMIT 4096
#define KN_MAX_CONTIGS 16384
#define KN_ROW_MASK 0xFFFFFFFFFFull

/* base codes; the complement of c is 3 - c */
#define KN_BASE_N 4

/* random numbers */
typedef struct {
    uint64_t state;
} kn_rng;

uint64_t kn_mix64(uint64_t x);
void kn_rng_seed(kn_rng *rng, uint64_t seed);
uint64_t kn_rng_next(kn_rng *rng);
uint64_t kn_rng_below(kn_rng *rng, uint64_t bound);
double kn_rng_unit(kn_rng *rng);

/* genome */
typedef struct {
    uint64_t length;
    uint8_t *base;
    int contig_count;
    int contig_capacity;
    uint64_t *contig_start;
} kn_genome;

int kn_genome_make(kn_genome *genome, uint64_t seed, uint64_t length, int options);
void kn_genome_free(kn_genome *genome);
uint8_t kn_n_replacement(uint64_t seed, uint64_t position);

/* bi-interval */
typedef struct {
    uint64_t k;
    uint64_t l;
    uint64_t s;
} kn_intv;

/* index and its DRAM image */
typedef struct {
    uint32_t code;
    uint32_t pad;
    kn_intv intv;
} kn_kmer_entry;

typedef struct {
    uint64_t seed;
    int options;
    int sample_shift;
    kn_genome genome;
    uint8_t *text;
    uint64_t fwd_length;
    uint64_t text_length;
    uint64_t primary;
    uint64_t count[4];
    uint64_t count_offset[4];

    uint64_t bucket_base;
    uint64_t sample_base;
    uint64_t kmer_base;
    uint64_t bucket_count;
    uint8_t *bucket;
    uint64_t sample_count;
    uint8_t *sample;
    uint64_t kmer_present;
    kn_kmer_entry *kmer;
    uint32_t *kmer_bucket;

    int32_t *suffix_array;
} kn_index;

int kn_index_build(kn_index *index, uint64_t seed, uint64_t length, int sample_shift,
                   int options, int keep_suffix_array);
void kn_index_free(kn_index *index);
int kn_index_rebuild(kn_index *index);
uint8_t kn_text_at(const kn_index *index, uint64_t position);
void kn_index_line(const kn_index *index, uint64_t address, uint8_t line[64]);
void kn_kmer_prefix_table(kn_index *index);
void kn_suffix_array(const int32_t *text, int32_t *sa, int32_t length, int32_t alphabet);

/* field access in little-endian byte images */
uint64_t kn_get_bits(const uint8_t *bytes, unsigned low, unsigned width);
void kn_put_bits(uint8_t *bytes, unsigned low, unsigned width, uint64_t value);

/* index arithmetic */
uint64_t kn_occ(const kn_index *index, int symbol, int64_t row);
void kn_occ4(const kn_index *index, int64_t row, uint64_t count[4]);
int kn_bwt_symbol(const kn_index *index, uint64_t row);
void kn_extend(const kn_index *index, const kn_intv *in, kn_intv out[4], int backward);
kn_intv kn_base_intv(const kn_index *index, int base);
kn_intv kn_kmer_lookup(const kn_index *index, uint32_t code);
uint64_t kn_lf(const kn_index *index, uint64_t row);
uint64_t kn_sa_value(const kn_index *index, uint64_t row, int *steps);

/* jobs */
#define KN_JOB_COUNT 0
#define KN_JOB_SMEM 1
#define KN_JOB_LOCATE 2

#define KN_ST_OK 0x00
#define KN_ST_N_IN_PATTERN 0x01
#define KN_ST_LENGTH_ERROR 0x02
#define KN_ST_MEM_ERROR 0x03
#define KN_ST_FORMAT_ERROR 0x04
#define KN_ST_HOST_ERROR 0x05
#define KN_ST_ABORTED 0x06
#define KN_ST_DESC_FAULT 0x07
#define KN_ST_WRITE_ERROR 0x08
#define KN_ST_RING_FAULT 0x09

#define KN_FLAG_LIST_OVERFLOW 0x01
#define KN_FLAG_RESULT_OVERFLOW 0x02
#define KN_FLAG_CAPPED 0x04
#define KN_FLAG_RESEED_OVERFLOW 0x08

#define KN_REC_FLAG_CAPPED 0x04
#define KN_REC_FLAG_RESEED 0x08

typedef struct {
    int start;
    int end;
    kn_intv intv;
    int reseed;
} kn_smem;

typedef struct {
    uint64_t row;
    uint64_t text_position;
    int steps;
    int strand;
    int boundary;
    int contig;
    uint64_t offset;
    uint64_t coordinate;
} kn_position;

typedef struct {
    int smem_count;
    kn_smem smem[KN_SMEM_LIMIT];
    int list_overflow;
    int reseed_overflow;
    int reseeds;
    int steps;
    int table_seeds;
} kn_smem_result;

int kn_decode_base(uint8_t byte);
int kn_count(const kn_index *index, const uint8_t *codes, int length, kn_intv *result,
             int *steps);
void kn_smem_search(const kn_index *index, const uint8_t *codes, int length, int min_len,
                    int use_kmer, kn_smem_result *result);
void kn_smem_reseed(const kn_index *index, const uint8_t *codes, int length, int min_len,
                    int reseed_len, int reseed_width, int use_kmer, kn_smem_result *result);
int kn_smem_anchor(const kn_index *index, const uint8_t *codes, int anchor, int fragment_start,
                   int fragment_end, uint64_t min_size, int min_len, int use_kmer, int reseed,
                   kn_smem_result *result);
void kn_smem_clear(kn_smem_result *result);
void kn_smem_plain(const kn_index *index, const uint8_t *codes, int length, int min_len,
                   kn_smem_result *result);
int kn_locate_rows(const kn_intv *intv, int cap, uint64_t *rows);
void kn_locate_row(const kn_index *index, uint64_t row, int seed_length, kn_position *position);
int kn_contig_of(const kn_index *index, uint64_t coordinate);

#endif
