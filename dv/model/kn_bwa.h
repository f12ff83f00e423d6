/* Plain BWA-MEM seeding, first and second round */
#ifndef KN_BWA_H
#define KN_BWA_H

#include "kn_model_int.h"
#include "kn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
    int start;
    int end;
    kn_intv intv;
    int reseed;
} kn_bwa_match;

typedef struct {
    int count;
    int capacity;
    kn_bwa_match *match;
    int first_round;
    int searches;
} kn_bwa_result;

/* A re-seed length of 0 runs the first round only */
void kn_bwa_collect(const kn_index *index, const uint8_t *codes, int length, int min_len,
                    int reseed_len, int reseed_width, kn_bwa_result *result);
void kn_bwa_result_free(kn_bwa_result *result);
uint64_t kn_bwa_naive_count(const kn_index *index, const uint8_t *pattern, int length);

/* DPI-C: one read of a model batch at a time */
int kn_bwa_two_rounds(void *index, void *batch, int read, int min_len, int reseed_len,
                      int reseed_width);
void kn_bwa_match_fields(int number, long long *k, long long *l, long long *s, int *start,
                         int *end, int *reseed);
long long kn_bwa_count(void *index, void *batch, int read, int start, int end);

#ifdef __cplusplus
}
#endif

#endif
