/* Kennet-FMI reference model, C and DPI-C interface */
#ifndef KN_MODEL_H
#define KN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* One 32-bit chunk of an SV packed bit vector (svBitVecVal); chunk 0 holds
 * bits 31:0, so byte 0 of a line or record is bits 7:0. */
typedef uint32_t kn_bitvec;

/* index build options */
#define KN_OPT_COUNT_OFFSET 0x01
#define KN_OPT_HIGH_BASES 0x02
#define KN_OPT_SINGLE_CONTIG 0x04
#define KN_OPT_RANDOM_GENOME 0x08
#define KN_OPT_NO_CACHE 0x10

/* read batch options */
#define KN_READS_LENGTH_ERRORS 0x01
#define KN_READS_R4 0x02
#define KN_READS_NO_N 0x04
#define KN_READS_REPEATS 0x08
#define KN_READS_EXACT 0x10

/* index */
void *kn_model_index_build(int seed, long long genome_length, int sample_shift, int options);
void kn_model_index_free(void *index);
long long kn_model_index_reg(void *index, int address);
long long kn_model_index_value(void *index, int address);
int kn_model_contig_count(void *index);
long long kn_model_contig_start(void *index, int contig);
long long kn_model_genome_length(void *index);
int kn_model_genome_base(void *index, long long position);
int kn_model_text_base(void *index, long long position);
int kn_model_contig_set(void *index, int contig, long long start);
int kn_model_contig_set_count(void *index, int count);
int kn_model_genome_write(void *index, long long position, const char *bases);
int kn_model_index_rebuild(void *index);
void kn_model_dram_line(void *index, long long address, kn_bitvec *line);
int kn_model_bucket_poke(void *index, long long address, int value);

/* index arithmetic, for unit tests */
long long kn_model_occ(void *index, int symbol, long long row);
void kn_model_extend(void *index, long long k, long long l, long long s, int symbol,
                     int backward, kn_bitvec *interval);
long long kn_model_lf(void *index, long long row);
long long kn_model_sa(void *index, long long row);

/* read batches */
void *kn_model_batch_make(void *index, int job, int read_count, int seed, int options);
void *kn_model_batch_new(void *index, int job, int read_count);
void kn_model_batch_free(void *batch);
void kn_model_batch_set_length(void *batch, int read, int length);
void kn_model_batch_set_byte(void *batch, int read, int offset, int value);
void kn_model_batch_set_read(void *batch, int read, const char *bases);
void kn_model_batch_params(void *batch, int min_len, int cap);
void kn_model_batch_reseed(void *batch, int reseed_len, int reseed_width);
int kn_model_batch_read_count(void *batch);
int kn_model_batch_length(void *batch, int read);
int kn_model_batch_byte(void *batch, int read, int offset);
void kn_model_batch_read_beat(void *batch, long long offset, kn_bitvec *beat);
void kn_model_batch_length_beat(void *batch, long long offset, kn_bitvec *beat);
void kn_model_batch_descriptor(void *batch, long long read_address, long long length_address,
                               long long result_address, int result_size, long long tag,
                               kn_bitvec *descriptor);

/* expected results */
int kn_model_expect_status(void *batch, int read);
int kn_model_expect_flags(void *batch, int read);
void kn_model_expect_summary(void *batch, int read, kn_bitvec *entry);
void kn_model_expect_summary_written(void *batch, int read, int smems_written,
                                     int positions_reserved, kn_bitvec *entry);
int kn_model_expect_smem_count(void *batch, int read);
int kn_model_expect_record_count(void *batch, int read);
int kn_model_expect_steps(void *batch, int read);
int kn_model_expect_reseeds(void *batch, int read);
int kn_model_expect_reseed_overflow(void *batch, int read);
void kn_model_expect_record(void *batch, int read, int record, kn_bitvec *entry);
long long kn_model_expect_total_records(void *batch);
void kn_model_expect_completion(void *batch, long long tag, int sequence_number,
                                int batch_status, long long records_written, kn_bitvec *entry);
int kn_model_descriptor_check(const kn_bitvec *descriptor, long long window_base,
                              long long window_limit);

#ifdef __cplusplus
}
#endif

#endif
