/* Plain BWA-MEM rounds against the plain first round and the engine-order model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "kn_bwa.h"

static int failures;
static int checks;

#define CHECK(condition, ...)                                                                  \
    do {                                                                                       \
        checks++;                                                                              \
        if (!(condition)) {                                                                    \
            failures++;                                                                        \
            if (failures <= 20) {                                                              \
                printf("ERROR %s:%d: ", __FILE__, __LINE__);                                   \
                printf(__VA_ARGS__);                                                           \
                printf("\n");                                                                  \
            }                                                                                  \
        }                                                                                      \
    } while (0)

#define FLAG_RESEED 0x08
#define FLAG_RESEED_OVERFLOW 0x08
#define SKIP_FLAGS (KN_FLAG_LIST_OVERFLOW | KN_FLAG_RESULT_OVERFLOW | FLAG_RESEED_OVERFLOW)

/* multisets of matches */
typedef struct {
    int start;
    int end;
    uint64_t k;
    uint64_t l;
    uint64_t s;
    int reseed;
} match_key;

typedef struct {
    int count;
    match_key key[4 * KN_MAX_LEN * KN_MAX_LEN / 8];
} match_set;

static int compare_key(const void *a, const void *b)
{
    const match_key *x = (const match_key *)a;
    const match_key *y = (const match_key *)b;
    if (x->start != y->start)
        return x->start < y->start ? -1 : 1;
    if (x->end != y->end)
        return x->end < y->end ? -1 : 1;
    if (x->reseed != y->reseed)
        return x->reseed < y->reseed ? -1 : 1;
    if (x->s != y->s)
        return x->s < y->s ? -1 : 1;
    if (x->k != y->k)
        return x->k < y->k ? -1 : 1;
    if (x->l != y->l)
        return x->l < y->l ? -1 : 1;
    return 0;
}

static void add_key(match_set *set, int start, int end, const kn_intv *intv, int reseed)
{
    match_key *key;
    if (set->count >= (int)(sizeof(set->key) / sizeof(set->key[0])))
        abort();
    key = &set->key[set->count++];
    key->start = start;
    key->end = end;
    key->k = intv->k;
    key->l = intv->l;
    key->s = intv->s;
    key->reseed = reseed;
}

static void from_bwa(match_set *set, const kn_bwa_result *result)
{
    int i;
    set->count = 0;
    for (i = 0; i < result->count; i++)
        add_key(set, result->match[i].start, result->match[i].end, &result->match[i].intv,
                result->match[i].reseed);
    qsort(set->key, (size_t)set->count, sizeof(match_key), compare_key);
}

static uint64_t byte_field(const kn_bitvec *vector, int offset, int size)
{
    uint64_t value = 0;
    int i;
    for (i = 0; i < size; i++)
        value |= (uint64_t)((vector[(offset + i) / 4] >> (8 * ((offset + i) % 4))) & 0xFF)
                 << (8 * i);
    return value;
}

static void from_model(match_set *set, void *batch, int read)
{
    int count = kn_model_expect_record_count(batch, read);
    int j;
    set->count = 0;
    for (j = 0; j < count; j++) {
        kn_bitvec record[8];
        kn_intv intv;
        kn_model_expect_record(batch, read, j, record);
        if (byte_field(record, 0x0F, 1) != 1)
            continue;
        intv.k = byte_field(record, 0x00, 5);
        intv.l = byte_field(record, 0x05, 5);
        intv.s = byte_field(record, 0x0A, 5);
        add_key(set, (int)byte_field(record, 0x12, 2), (int)byte_field(record, 0x14, 2), &intv,
                (byte_field(record, 0x18, 1) & FLAG_RESEED) != 0);
    }
    qsort(set->key, (size_t)set->count, sizeof(match_key), compare_key);
}

static int same_set(const match_set *a, const match_set *b)
{
    int i;
    if (a->count != b->count)
        return 0;
    for (i = 0; i < a->count; i++)
        if (compare_key(&a->key[i], &b->key[i]) != 0)
            return 0;
    return 1;
}

static void print_set(const char *name, const match_set *set)
{
    int i;
    printf("  %s:", name);
    for (i = 0; i < set->count; i++)
        printf(" [%d,%d) s=%llu%s", set->key[i].start, set->key[i].end,
               (unsigned long long)set->key[i].s, set->key[i].reseed ? " RESEED" : "");
    printf("\n");
}

static int read_codes(void *batch, int read, uint8_t *codes)
{
    int length = kn_model_batch_length(batch, read);
    int i;
    if (length < 1 || length > KN_MAX_LEN)
        return 0;
    for (i = 0; i < length; i++)
        codes[i] = (uint8_t)kn_decode_base((uint8_t)kn_model_batch_byte(batch, read, i));
    return length;
}

/* re-seeding off: the plain first round of the model */
static void test_first_round(kn_index *index)
{
    static kn_smem_result plain;
    static match_set expected;
    static match_set seen;
    kn_bwa_result bwa;
    void *batch = kn_model_batch_make(index, KN_JOB_SMEM, 3000, 91, KN_READS_REPEATS);
    int compared = 0;
    int matches = 0;
    int read;

    memset(&bwa, 0, sizeof(bwa));
    CHECK(batch != NULL, "batch");
    if (!batch)
        return;
    for (read = 0; read < 3000; read++) {
        uint8_t codes[KN_MAX_LEN];
        int length = read_codes(batch, read, codes);
        int min_len = 1 + read % 40;
        int i;
        if (length == 0)
            continue;
        kn_smem_plain(index, codes, length, min_len, &plain);
        expected.count = 0;
        for (i = 0; i < plain.smem_count; i++)
            add_key(&expected, plain.smem[i].start, plain.smem[i].end, &plain.smem[i].intv, 0);
        qsort(expected.key, (size_t)expected.count, sizeof(match_key), compare_key);

        kn_bwa_collect(index, codes, length, min_len, 0, 0, &bwa);
        from_bwa(&seen, &bwa);
        CHECK(same_set(&expected, &seen), "first round differs from the plain search (read %d)",
              read);
        kn_bwa_collect(index, codes, length, min_len, KN_MAX_LEN + 1, 65535, &bwa);
        from_bwa(&seen, &bwa);
        CHECK(same_set(&expected, &seen) && bwa.searches == 0,
              "a re-seed length above the read changed the first round (read %d)", read);
        compared++;
        matches += expected.count;
    }
    printf("first round: %d reads, %d SMEMs equal to the plain search\n", compared, matches);
    CHECK(compared > 2500 && matches > 2000, "too few reads or SMEMs compared");
    kn_bwa_result_free(&bwa);
    kn_model_batch_free(batch);
}

/* Reads of 100 to 200 bases that match once and hold a repeated stretch near
 * their middle, so that the first round qualifies and the re-seed finds it */
static int repeat_read(kn_index *index, kn_rng *rng, char *bases, int *length)
{
    int attempt;
    for (attempt = 0; attempt < 5000; attempt++) {
        int size = 100 + (int)kn_rng_below(rng, 101);
        uint64_t p = kn_rng_below(rng, index->fwd_length - (uint64_t)size);
        uint8_t codes[KN_MAX_LEN];
        uint64_t middle;
        int i;
        for (i = 0; i < size; i++)
            codes[i] = index->text[p + (uint64_t)i];
        middle = kn_bwa_naive_count(index, codes + size / 2 - 15, 30);
        if (middle < 2 || middle > 10 || kn_bwa_naive_count(index, codes, size) != 1)
            continue;
        for (i = 0; i < size; i++)
            bases[i] = "ACGT"[codes[i]];
        bases[size] = 0;
        *length = size;
        return 1;
    }
    return 0;
}

/* Every match counts its own text, and every re-seed match has a qualifying
 * source whose middle it holds, a larger size, and a left end where one more
 * base drops the size below the source's plus one. A search whose one-base
 * start is already below its minimum size emits that start, at the middle,
 * with a size no larger than the source's. */
static void check_matches(kn_index *index, const uint8_t *codes, int length, int min_len,
                          int reseed_len, int reseed_width, const kn_bwa_result *bwa,
                          int *sourced)
{
    int i;
    for (i = 0; i < bwa->count; i++) {
        const kn_bwa_match *match = &bwa->match[i];
        uint64_t count = kn_bwa_naive_count(index, codes + match->start, match->end - match->start);
        int found = 0;
        int j;
        CHECK(match->intv.s == count, "[%d,%d) has s %llu, the text holds it %llu times",
              match->start, match->end, (unsigned long long)match->intv.s,
              (unsigned long long)count);
        CHECK(match->start >= 0 && match->end <= length &&
                  match->end - match->start >= min_len,
              "[%d,%d) is outside the read or below the minimum length %d", match->start,
              match->end, min_len);
        if (!match->reseed)
            continue;
        for (j = 0; j < bwa->first_round && !found; j++) {
            const kn_bwa_match *source = &bwa->match[j];
            int middle = (source->start + source->end) / 2;
            uint64_t left;
            if (source->end - source->start < reseed_len ||
                source->intv.s > (uint64_t)reseed_width || middle < match->start ||
                middle >= match->end ||
                (match->intv.s <= source->intv.s && match->start != middle))
                continue;
            left = match->start > 0 && codes[match->start - 1] < 4
                       ? kn_bwa_naive_count(index, codes + match->start - 1,
                                            match->end - match->start + 1)
                       : 0;
            found = left < source->intv.s + 1;
        }
        CHECK(found, "re-seed match [%d,%d) s %llu has no source", match->start, match->end,
              (unsigned long long)match->intv.s);
        *sourced += found;
    }
}

/* the plain rounds on their own, before any comparison */
static void test_reseed_self(kn_index *index)
{
    kn_bwa_result bwa;
    kn_rng rng;
    int reads = 0;
    int sourced = 0;
    int read;

    memset(&bwa, 0, sizeof(bwa));
    kn_rng_seed(&rng, 31);
    for (read = 0; read < 400; read++) {
        char bases[KN_MAX_LEN + 1];
        uint8_t codes[KN_MAX_LEN];
        int length;
        int extremes = read & 1;
        int i;
        if (!repeat_read(index, &rng, bases, &length))
            break;
        for (i = 0; i < length; i++)
            codes[i] = (uint8_t)kn_decode_base((uint8_t)bases[i]);
        if (read % 5 == 4)
            codes[kn_rng_below(&rng, (uint64_t)length)] = KN_BASE_N;
        kn_bwa_collect(index, codes, length, 19, extremes ? 1 : 28, extremes ? 65535 : 10, &bwa);
        check_matches(index, codes, length, 19, extremes ? 1 : 28, extremes ? 65535 : 10, &bwa,
                      &sourced);
        reads++;
    }
    printf("plain rounds: %d repeat reads, %d re-seed matches checked against their source and "
           "the text\n",
           reads, sourced);
    CHECK(reads == 400 && sourced >= 200, "too few re-seed matches checked (%d)", sourced);
    kn_bwa_result_free(&bwa);
}

typedef struct {
    const char *name;
    int min_len;
    int reseed_len;
    int reseed_width;
} reseed_case;

/* re-seeding on: the engine-order model, as a multiset, on reads without an overflow */
static void test_against_model(kn_index *index)
{
    static const reseed_case cases[] = {
        {"defaults", 19, 28, 10},
        {"extremes", 19, 1, 65535},
        {"below minimum length", 19, 10, 10},
        {"short seeds", 12, 20, 3},
        {"minimum 1", 1, 5, 50},
        {"random", 0, 0, 0},
    };
    static const int options[] = {0, KN_READS_REPEATS, KN_READS_EXACT,
                                  KN_READS_EXACT | KN_READS_NO_N};
    static match_set expected;
    static match_set seen;
    kn_bwa_result bwa;
    kn_rng rng;
    unsigned c;

    memset(&bwa, 0, sizeof(bwa));
    kn_rng_seed(&rng, 57);
    for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
        int compared = 0;
        int skipped = 0;
        int records = 0;
        int reseed_records = 0;
        int searches = 0;
        int differ = 0;
        int round;
        for (round = 0; round < 8; round++) {
            int reads = 200;
            void *batch;
            int min_len = cases[c].min_len;
            int reseed_len = cases[c].reseed_len;
            int reseed_width = cases[c].reseed_width;
            int read;
            if (cases[c].min_len == 0) {
                min_len = 8 + (int)kn_rng_below(&rng, 33);
                reseed_len = 1 + (int)kn_rng_below(&rng, 80);
                reseed_width = 1 + (int)kn_rng_below(&rng, 300);
            }
            if (round < 4) {
                batch = kn_model_batch_make(index, KN_JOB_SMEM, reads, 300 + 10 * (int)c + round,
                                            options[round]);
            } else {
                char bases[KN_MAX_LEN + 1];
                batch = kn_model_batch_new(index, KN_JOB_SMEM, reads);
                for (read = 0; batch && read < reads; read++) {
                    int length;
                    if (!repeat_read(index, &rng, bases, &length))
                        break;
                    kn_model_batch_set_read(batch, read, bases);
                }
                CHECK(read == reads, "only %d repeat reads of %d", read, reads);
            }
            CHECK(batch != NULL, "batch");
            if (!batch)
                return;
            kn_model_batch_reseed(batch, reseed_len, reseed_width);
            kn_model_batch_params(batch, min_len, 0);
            for (read = 0; read < reads; read++) {
                uint8_t codes[KN_MAX_LEN];
                int length = read_codes(batch, read, codes);
                if (kn_model_expect_status(batch, read) != KN_ST_OK ||
                    (kn_model_expect_flags(batch, read) & SKIP_FLAGS)) {
                    skipped++;
                    continue;
                }
                kn_bwa_collect(index, codes, length, min_len, reseed_len, reseed_width, &bwa);
                from_bwa(&expected, &bwa);
                from_model(&seen, batch, read);
                if (!same_set(&expected, &seen)) {
                    differ++;
                    if (differ <= 3) {
                        printf("%s: read %d of batch %d (minimum %d, re-seed %d, width %d) "
                               "differs\n",
                               cases[c].name, read, round, min_len, reseed_len, reseed_width);
                        print_set("plain", &expected);
                        print_set("model", &seen);
                    }
                }
                compared++;
                records += bwa.count;
                reseed_records += bwa.count - bwa.first_round;
                searches += bwa.searches;
            }
            kn_model_batch_free(batch);
        }
        printf("%s: %d reads compared, %d skipped for a status or an overflow flag, %d records, "
               "%d from %d re-seed searches\n",
               cases[c].name, compared, skipped, records, reseed_records, searches);
        CHECK(differ == 0, "%s: %d reads differ from the model", cases[c].name, differ);
        CHECK(compared >= 1000, "%s: only %d reads compared", cases[c].name, compared);
        CHECK(searches >= 100 && reseed_records >= 50, "%s: only %d re-seed records", cases[c].name,
              reseed_records);
    }
    kn_bwa_result_free(&bwa);
}

/* The specification's example: a read that matches once, with a repeated
 * stretch of 30 bases around its middle that only the re-seed finds, always
 * inside the first-round SMEM. Every read that
 * repeat_read gives is of this kind, so both builds take the first one.
 * Gives 1 when the plain rounds and the model differ on it. */
static int repeat_middle_read(kn_index *index, int keep_last)
{
    static match_set expected;
    static match_set seen;
    char bases[KN_MAX_LEN + 1];
    kn_bwa_result bwa;
    kn_rng rng;
    void *batch;
    uint8_t codes[KN_MAX_LEN];
    int length;
    int differ = 0;
    int whole = 0;
    int reseeded = 0;
    int j;

    memset(&bwa, 0, sizeof(bwa));
    kn_rng_seed(&rng, 150);
    if (!repeat_read(index, &rng, bases, &length)) {
        CHECK(0, "no read that matches once with a repeated middle");
        return 0;
    }
    for (j = 0; j < length; j++)
        codes[j] = (uint8_t)kn_decode_base((uint8_t)bases[j]);
    kn_bwa_collect(index, codes, length, 19, 28, 10, &bwa);
    for (j = 0; j < bwa.count; j++) {
        whole += !bwa.match[j].reseed && bwa.match[j].start == 0 && bwa.match[j].end == length &&
                 bwa.match[j].intv.s == 1;
        reseeded += bwa.match[j].reseed;
    }
    CHECK(whole == 1, "repeat-middle read: no first-round SMEM over the whole read");
    CHECK(keep_last || reseeded > 0, "repeat-middle read: no re-seed record");

    batch = kn_model_batch_new(index, KN_JOB_SMEM, 1);
    kn_model_batch_set_read(batch, 0, bases);
    kn_model_batch_reseed(batch, 28, 10);
    kn_model_batch_params(batch, 19, 0);
    from_bwa(&expected, &bwa);
    from_model(&seen, batch, 0);
    printf("repeat-middle read of %d bases, flags 0x%02x\n", length, kn_model_expect_flags(batch, 0));
    print_set("plain", &expected);
    print_set("model", &seen);
    differ = !same_set(&expected, &seen);
    kn_model_batch_free(batch);
    kn_bwa_result_free(&bwa);
    return differ;
}

int main(int argc, char **argv)
{
    kn_index index;
    int keep_last = argc > 1 && strcmp(argv[1], "keep-last") == 0;

    if (kn_index_build(&index, 23, 100000, 5, 0, 0) != 0) {
        printf("ERROR: index build\n");
        return 1;
    }

    /* The copy whose containment test keeps the read's last output must lose
     * the re-seed record of the repeat-middle read */
    if (keep_last) {
        int differ = repeat_middle_read(&index, 1);
        CHECK(differ, "the keep-last copy agrees with the model on the repeat-middle read");
        printf("keep-last copy: repeat-middle read %s\n", differ ? "differs from the model, as it must"
                                                      : "agrees with the model");
    } else {
        test_first_round(&index);
        test_reseed_self(&index);
        test_against_model(&index);
        CHECK(repeat_middle_read(&index, 0) == 0, "the repeat-middle read differs from the model");
    }

    kn_index_free(&index);
    printf("%d checks, %d failures\n", checks, failures);
    if (failures) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
