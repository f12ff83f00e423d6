/* Reference model self-test against brute-force scans of the text */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include "kn_model_int.h"
#include "kn_model.h"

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

static double seconds(void)
{
    return (double)clock() / CLOCKS_PER_SEC;
}

/* brute force over the whole text, both strands and the junction between them */
static uint64_t naive_count(const kn_index *index, const uint8_t *pattern, int length,
                            uint64_t *positions, uint64_t limit)
{
    uint64_t n = index->text_length;
    uint64_t found = 0;
    uint64_t p;
    if ((uint64_t)length > n)
        return 0;
    for (p = 0; p + (uint64_t)length <= n; p++) {
        int i;
        for (i = 0; i < length; i++)
            if (kn_text_at(index, p + (uint64_t)i) != pattern[i])
                break;
        if (i == length) {
            if (positions && found < limit)
                positions[found] = p;
            found++;
        }
    }
    return found;
}

static int compare_u64(const void *a, const void *b)
{
    uint64_t x = *(const uint64_t *)a;
    uint64_t y = *(const uint64_t *)b;
    return x < y ? -1 : x > y;
}

/* suffix array against a plain sort on small texts */
static const int32_t *sort_text;
static int32_t sort_length;

static int compare_suffix(const void *a, const void *b)
{
    int32_t x = *(const int32_t *)a;
    int32_t y = *(const int32_t *)b;
    while (x < sort_length && y < sort_length) {
        if (sort_text[x] != sort_text[y])
            return sort_text[x] < sort_text[y] ? -1 : 1;
        x++;
        y++;
    }
    return x < y ? 1 : -1;
}

static void test_suffix_array(void)
{
    kn_rng rng;
    int round;
    kn_rng_seed(&rng, 11);
    for (round = 0; round < 300; round++) {
        int32_t length = 1 + (int32_t)kn_rng_below(&rng, 400);
        int32_t alphabet = 1 + (int32_t)kn_rng_below(&rng, 4);
        int32_t *text = malloc(sizeof(int32_t) * (size_t)(length + 1));
        int32_t *sa = malloc(sizeof(int32_t) * (size_t)(length + 1));
        int32_t *expected = malloc(sizeof(int32_t) * (size_t)(length + 1));
        int32_t i;
        int bad = 0;
        for (i = 0; i < length; i++)
            text[i] = 1 + (int32_t)kn_rng_below(&rng, (uint64_t)alphabet);
        text[length] = 0;
        kn_suffix_array(text, sa, length + 1, 4);
        for (i = 0; i <= length; i++)
            expected[i] = i;
        sort_text = text;
        sort_length = length + 1;
        qsort(expected, (size_t)(length + 1), sizeof(int32_t), compare_suffix);
        for (i = 0; i <= length; i++)
            bad |= sa[i] != expected[i];
        CHECK(!bad, "suffix array differs from a plain sort (round %d, length %d)", round,
              (int)length);
        free(text);
        free(sa);
        free(expected);
    }
}

/* a few megabases build in seconds, and the 12-mer table agrees with search */
static void test_large_build(void)
{
    kn_index index;
    double start = seconds();
    kn_rng rng;
    int i;
    int ok = kn_index_build(&index, 7, 3000000, 5, KN_OPT_NO_CACHE, 0);
    double elapsed = seconds() - start;

    CHECK(ok == 0, "3 Mb index did not build");
    if (ok != 0)
        return;
    printf("3 Mb index: %.2f s, %llu buckets, %d contigs, %llu 12-mers present\n", elapsed,
           (unsigned long long)index.bucket_count, index.genome.contig_count,
           (unsigned long long)index.kmer_present);
    CHECK(elapsed < 30.0, "3 Mb index took %.1f s", elapsed);

    kn_rng_seed(&rng, 5);
    for (i = 0; i < 20000; i++) {
        uint32_t code = (i & 1) ? index.kmer[kn_rng_below(&rng, index.kmer_present)].code
                                : (uint32_t)kn_rng_below(&rng, KN_KMER_ENTRIES);
        kn_intv table = kn_kmer_lookup(&index, code);
        kn_intv search;
        int j;
        search = kn_base_intv(&index, (int)(code & 3));
        for (j = 1; j < KN_KMER_LEN && search.s > 0; j++) {
            kn_intv out[4];
            kn_extend(&index, &search, out, 1);
            search = out[(code >> (2 * j)) & 3];
        }
        if (search.s == 0)
            search.k = search.l = 0;
        CHECK(table.k == search.k && table.l == search.l && table.s == search.s,
              "12-mer %06x: table (%llu %llu %llu) search (%llu %llu %llu)", code,
              (unsigned long long)table.k, (unsigned long long)table.l,
              (unsigned long long)table.s, (unsigned long long)search.k,
              (unsigned long long)search.l, (unsigned long long)search.s);
    }
    kn_index_free(&index);
}

static void random_pattern(const kn_index *index, kn_rng *rng, uint8_t *pattern, int length)
{
    uint64_t n = index->text_length;
    uint64_t p = kn_rng_below(rng, n - (uint64_t)length + 1);
    int i;
    int mutate = (int)kn_rng_below(rng, 4) == 0;
    for (i = 0; i < length; i++) {
        pattern[i] = kn_text_at(index, p + (uint64_t)i);
        if (mutate && kn_rng_below(rng, 20) == 0)
            pattern[i] = (uint8_t)kn_rng_below(rng, 4);
    }
}

/* count against the naive scan, both strands, forward search and revcomp */
static void test_count(const kn_index *index)
{
    kn_rng rng;
    int round;
    int nonzero = 0;
    int large = 0;
    kn_rng_seed(&rng, 21);
    for (round = 0; round < 400; round++) {
        uint8_t pattern[KN_MAX_LEN];
        uint8_t reverse[KN_MAX_LEN];
        int longest = round < 300 ? 40 : 320;
        int length = round < 40 ? 1 + round % 14 : 1 + (int)kn_rng_below(&rng, (uint64_t)longest);
        kn_intv result;
        kn_intv rc;
        kn_intv forward;
        uint64_t expected;
        int steps;
        int i;

        random_pattern(index, &rng, pattern, length);

        /* text start (the sentinel row), text end, and palindromes */
        if (round % 10 == 1 || round % 10 == 2) {
            uint64_t p = round % 10 == 1 ? 0 : index->text_length - (uint64_t)length;
            for (i = 0; i < length; i++)
                pattern[i] = kn_text_at(index, p + (uint64_t)i);
        } else if (round % 10 == 3) {
            length &= ~1;
            length = length < 2 ? 2 : length;
            for (i = 0; i < length / 2; i++)
                pattern[length - 1 - i] = (uint8_t)(3 - pattern[i]);
        }
        CHECK(kn_count(index, pattern, length, &result, &steps) == KN_ST_OK, "count status");
        expected = naive_count(index, pattern, length, NULL, 0);
        if (expected > 0)
            CHECK(steps == (length >= KN_KMER_LEN ? length - KN_KMER_LEN : length - 1),
                  "count of an occurring %d-base pattern took %d steps", length, steps);
        else
            CHECK(steps < length, "count of a %d-base pattern took %d steps", length, steps);
        CHECK(result.s == expected, "count of a %d-base pattern: model %llu, scan %llu", length,
              (unsigned long long)result.s, (unsigned long long)expected);
        if (expected > 0)
            nonzero++;
        if (expected >= 128)
            large++;

        for (i = 0; i < length; i++)
            reverse[i] = (uint8_t)(3 - pattern[length - 1 - i]);
        kn_count(index, reverse, length, &rc, NULL);
        CHECK(rc.s == result.s && rc.k == result.l && rc.l == result.k,
              "revcomp interval does not swap k and l (length %d)", length);
        if (round % 10 == 3)
            CHECK(result.k == result.l, "palindrome with k != l");
        if (round % 10 == 1)
            CHECK(result.k <= index->primary && index->primary < result.k + result.s,
                  "text prefix interval misses PRIMARY");

        /* the same interval by forward extension from the first base */
        forward = kn_base_intv(index, pattern[0]);
        for (i = 1; i < length && forward.s > 0; i++) {
            kn_intv out[4];
            kn_extend(index, &forward, out, 0);
            forward = out[3 - pattern[i]];
        }
        if (forward.s == 0)
            forward.k = forward.l = 0;
        CHECK(forward.k == result.k && forward.l == result.l && forward.s == result.s,
              "forward and backward search differ (length %d)", length);
    }
    CHECK(nonzero > 200 && large > 5, "count patterns too rarely occur (%d, %d)", nonzero,
          large);
    printf("count: 400 patterns, %d occurring, %d with s >= 128\n", nonzero, large);

    /* N anywhere */
    {
        uint8_t pattern[20];
        kn_intv result;
        memset(pattern, 0, sizeof(pattern));
        pattern[7] = KN_BASE_N;
        CHECK(kn_count(index, pattern, 20, &result, NULL) == KN_ST_N_IN_PATTERN && result.s == 0,
              "N_IN_PATTERN");
    }
}

/* every sampled walk lands on the suffix array, every position holds its seed */
static void test_locate(const kn_index *index)
{
    kn_rng rng;
    int round;
    int boundary = 0;
    kn_rng_seed(&rng, 31);

    for (round = 0; round < 5000; round++) {
        uint64_t row = round == 0 ? index->primary : kn_rng_below(&rng, index->text_length + 1);
        uint64_t value = kn_sa_value(index, row, NULL);
        CHECK(value == (uint64_t)index->suffix_array[row], "SA(%llu): walk %llu, array %d",
              (unsigned long long)row, (unsigned long long)value, index->suffix_array[row]);
    }

    for (round = 0; round < 300; round++) {
        uint8_t pattern[64];
        int length = 8 + (int)kn_rng_below(&rng, 40);
        kn_intv result;
        uint64_t rows[1024];
        uint64_t located[1024];
        uint64_t expected[4096];
        uint64_t count;
        int cap = (int)(1 + kn_rng_below(&rng, 200));
        int positions;
        int j;

        random_pattern(index, &rng, pattern, length);
        kn_count(index, pattern, length, &result, NULL);
        if (result.s == 0)
            continue;
        positions = kn_locate_rows(&result, cap, rows);
        for (j = 0; j < positions; j++) {
            kn_position position;
            int i;
            int match = 1;
            kn_locate_row(index, rows[j], length, &position);
            located[j] = position.text_position;
            for (i = 0; i < length; i++)
                match &= kn_text_at(index, position.text_position + (uint64_t)i) == pattern[i];
            CHECK(match, "located position %llu does not hold the seed",
                  (unsigned long long)position.text_position);

            /* strand and contig against a linear scan */
            {
                uint64_t L = index->fwd_length;
                uint64_t p = position.text_position;
                uint64_t x = p < L ? p : 2 * L - p - (uint64_t)length;
                int crosses = p < L ? p + (uint64_t)length > L : 0;
                int contig = 0;
                int c;
                for (c = 0; c < index->genome.contig_count; c++)
                    if (index->genome.contig_start[c] <= x)
                        contig = c;
                if (!crosses) {
                    uint64_t end = contig + 1 < index->genome.contig_count
                                       ? index->genome.contig_start[contig + 1]
                                       : L;
                    crosses = x + (uint64_t)length > end;
                }
                boundary += crosses;
                CHECK(position.boundary == crosses, "boundary flag at %llu",
                      (unsigned long long)p);
                if (!crosses) {
                    int same = 1;
                    CHECK(position.contig == contig && position.strand == (p >= L) &&
                              position.offset == x - index->genome.contig_start[contig],
                          "coordinate of %llu", (unsigned long long)p);
                    for (i = 0; i < length; i++) {
                        uint64_t at = p < L ? x + (uint64_t)i : x + (uint64_t)(length - 1 - i);
                        uint8_t b = p < L ? index->text[at] : (uint8_t)(3 - index->text[at]);
                        same &= b == pattern[i];
                    }
                    CHECK(same, "forward coordinate %llu does not hold the seed",
                          (unsigned long long)x);
                }
            }
        }

        /* uncapped: the located set is every occurrence */
        if (result.s <= (uint64_t)cap && result.s <= 4096) {
            int same = 1;
            count = naive_count(index, pattern, length, expected, 4096);
            qsort(located, (size_t)positions, sizeof(uint64_t), compare_u64);
            same = count == (uint64_t)positions;
            for (j = 0; same && j < positions; j++)
                same = located[j] == expected[j];
            CHECK(same, "located set differs from the scan (s = %llu)",
                  (unsigned long long)result.s);
        }
    }
    printf("locate: 5000 walks, 300 seeds, %d boundary positions\n", boundary);
}

static void test_locate_rows(void)
{
    uint64_t rows[1024];
    kn_intv intv = {100, 0, 0};
    int cap = 500;
    int count;

    intv.s = 499;
    CHECK(kn_locate_rows(&intv, cap, rows) == 499 && rows[498] == 100 + 498, "s = cap - 1");
    intv.s = 500;
    CHECK(kn_locate_rows(&intv, cap, rows) == 500 && rows[499] == 599, "s = cap");
    intv.s = 501;
    count = kn_locate_rows(&intv, cap, rows);
    CHECK(count == 500 && rows[1] == 101 && rows[499] == 599, "s = cap + 1");
    intv.s = 1001;
    count = kn_locate_rows(&intv, cap, rows);
    CHECK(count == 500 && rows[1] == 102 && rows[499] == 100 + 998, "s = 2 cap + 1");
    intv.s = 1000;
    count = kn_locate_rows(&intv, 1, rows);
    CHECK(count == 1 && rows[0] == 100, "cap 1");
}

/* SMEMs by brute force: the longest match from every start, kept while its end grows */
static int naive_smems(const kn_index *index, const uint8_t *codes, int length, int min_len,
                       int *starts, int *ends)
{
    uint64_t n = index->text_length;
    uint16_t *match = calloc((size_t)(n + 2), sizeof(uint16_t));
    uint8_t *text = malloc((size_t)(n + 1));
    int longest[KN_MAX_LEN + 1];
    int count = 0;
    int fragment_start = 0;
    uint64_t p;

    for (p = 0; p < n; p++)
        text[p] = kn_text_at(index, p);
    text[n] = 9;
    while (fragment_start < length) {
        int fragment_end;
        int b;
        int best_end = -1;
        if (codes[fragment_start] > 3) {
            fragment_start++;
            continue;
        }
        fragment_end = fragment_start;
        while (fragment_end < length && codes[fragment_end] <= 3)
            fragment_end++;
        memset(match, 0, sizeof(uint16_t) * (size_t)(n + 2));
        for (b = fragment_end - 1; b >= fragment_start; b--) {
            uint8_t q = codes[b];
            int best = 0;
            for (p = 0; p < n; p++) {
                uint16_t value = text[p] == q ? (uint16_t)(match[p + 1] + 1) : 0;
                match[p] = value;
                if (value > best)
                    best = value;
            }
            longest[b] = best;
        }
        for (b = fragment_start; b < fragment_end; b++) {
            int end = b + longest[b];
            if (longest[b] > 0 && end > best_end) {
                if (end - b >= min_len) {
                    starts[count] = b;
                    ends[count] = end;
                    count++;
                }
                best_end = end;
            }
        }
        fragment_start = fragment_end;
    }
    free(match);
    free(text);
    return count;
}

static int compare_pair(const void *a, const void *b)
{
    const int *x = (const int *)a;
    const int *y = (const int *)b;
    if (x[0] != y[0])
        return x[0] - y[0];
    return x[1] - y[1];
}

static int same_set(const kn_smem_result *model, const int *starts, const int *ends, int count)
{
    int *a = malloc(sizeof(int) * 2 * (size_t)(model->smem_count + 1));
    int *b = malloc(sizeof(int) * 2 * (size_t)(count + 1));
    int i;
    int same = model->smem_count == count;
    for (i = 0; i < model->smem_count; i++) {
        a[2 * i] = model->smem[i].start;
        a[2 * i + 1] = model->smem[i].end;
    }
    for (i = 0; i < count; i++) {
        b[2 * i] = starts[i];
        b[2 * i + 1] = ends[i];
    }
    qsort(a, (size_t)model->smem_count, 2 * sizeof(int), compare_pair);
    qsort(b, (size_t)count, 2 * sizeof(int), compare_pair);
    for (i = 0; same && i < count; i++)
        same = a[2 * i] == b[2 * i] && a[2 * i + 1] == b[2 * i + 1];
    free(a);
    free(b);
    return same;
}

static int same_list(const kn_smem_result *x, const kn_smem_result *y)
{
    int i;
    if (x->smem_count != y->smem_count)
        return 0;
    for (i = 0; i < x->smem_count; i++) {
        const kn_smem *a = &x->smem[i];
        const kn_smem *b = &y->smem[i];
        if (a->start != b->start || a->end != b->end || a->intv.k != b->intv.k ||
            a->intv.l != b->intv.l || a->intv.s != b->intv.s)
            return 0;
    }
    return 1;
}

static void read_codes(void *batch, int read, uint8_t *codes, int *length)
{
    int i;
    *length = kn_model_batch_length(batch, read);
    for (i = 0; i < *length && i < KN_MAX_LEN; i++)
        codes[i] = (uint8_t)kn_decode_base((uint8_t)kn_model_batch_byte(batch, read, i));
}

/* Plain BWA seeds every fragment, the engine only those of the minimum length */
static int one_base_steps_comparable(const uint8_t *codes, int length, int min_len)
{
    int i;
    if (length < min_len)
        return 0;
    for (i = 0; i < length; i++)
        if (codes[i] > 3)
            return 0;
    return 1;
}

static void test_smem(kn_index *index)
{
    static kn_smem_result model;
    static kn_smem_result plain;
    static kn_smem_result one_base;
    static int starts[KN_MAX_LEN];
    static int ends[KN_MAX_LEN];
    int pass;
    int overflow = 0;
    int compared = 0;
    int r4_found = 0;
    int r4_reads = 0;
    int r4_differs = 0;
    int table_used = 0;
    int steps_compared = 0;

    for (pass = 0; pass < 2; pass++) {
        int options = pass == 0 ? KN_READS_REPEATS : KN_READS_R4;
        int reads = pass == 0 ? 80 : 60;
        void *batch = kn_model_batch_make(index, KN_JOB_SMEM, reads, 41 + pass, options);
        int read;
        CHECK(batch != NULL, "batch");
        if (!batch)
            return;
        for (read = 0; read < reads; read++) {
            uint8_t codes[KN_MAX_LEN];
            int length;
            int min_len = pass == 0 ? 1 + read % 30 : 15 + read % 6;
            int count;
            int i;

            read_codes(batch, read, codes, &length);
            if (length < 1 || length > KN_MAX_LEN)
                continue;
            kn_smem_search(index, codes, length, min_len, 1, &model);
            kn_smem_search(index, codes, length, min_len, 0, &one_base);
            kn_smem_plain(index, codes, length, min_len, &plain);
            if (model.list_overflow || one_base.list_overflow) {
                overflow++;
                continue;
            }
            CHECK(same_list(&model, &one_base), "12-mer seeding changed the SMEMs (read %d)", read);
            CHECK(same_list(&model, &plain), "engine and plain BWA SMEMs differ (pass %d read %d)",
                  pass, read);
            if (one_base_steps_comparable(codes, length, min_len)) {
                CHECK(one_base.steps == plain.steps,
                      "one-base search took %d steps, plain BWA %d (pass %d read %d)",
                      one_base.steps, plain.steps, pass, read);
                CHECK(model.steps <= one_base.steps,
                      "12-mer seeding added steps (pass %d read %d)", pass, read);
                steps_compared++;
            }
            count = naive_smems(index, codes, length, min_len, starts, ends);
            CHECK(same_set(&model, starts, ends, count),
                  "SMEMs differ from brute force (pass %d read %d: %d model, %d naive)", pass,
                  read, model.smem_count, count);
            compared++;

            /* each SMEM interval counts its own text */
            for (i = 0; i < model.smem_count; i++) {
                const kn_smem *smem = &model.smem[i];
                uint64_t expected = naive_count(index, codes + smem->start,
                                                smem->end - smem->start, NULL, 0);
                CHECK(smem->intv.s == expected, "SMEM [%d,%d) s %llu, scan %llu", smem->start,
                      smem->end, (unsigned long long)smem->intv.s,
                      (unsigned long long)expected);
            }

            if (pass == 1) {
                kn_smem_result unconditional;
                r4_reads++;
                for (i = 0; i < count; i++)
                    r4_found += starts[i] == 40 && ends[i] == 60;
                kn_smem_search(index, codes, length, min_len, 2, &unconditional);
                r4_differs += !same_list(&model, &unconditional);
            } else {
                kn_smem_result unconditional;
                kn_smem_search(index, codes, length, min_len, 2, &unconditional);
                table_used += !same_list(&one_base, &unconditional);
            }
        }
        kn_model_batch_free(batch);
    }
    printf("smem: %d reads compared with brute force, %d list overflows skipped\n", compared,
           overflow);
    printf("smem: R4 reads %d, true SMEM [40,60) in %d, unconditional 12-mer seeding wrong on "
           "%d\n",
           r4_reads, r4_found, r4_differs);
    CHECK(r4_reads >= 40 && r4_found == r4_reads, "R4 reads without the SMEM [40,60)");
    CHECK(r4_differs > 0, "no R4 read shows the unconditional 12-mer seeding fault");

    printf("smem: steps equal to plain BWA on %d reads\n", steps_compared);
    CHECK(steps_compared > 50, "too few reads for the step comparison (%d)", steps_compared);

    /* a read of A fills the interval list and comes close to the step bound */
    {
        uint8_t codes[KN_MAX_LEN];
        int bound = 0;
        int x;
        memset(codes, 0, sizeof(codes));
        kn_smem_search(index, codes, 200, 19, 1, &model);
        CHECK(model.list_overflow, "200 A did not overflow the list");
        kn_smem_search(index, codes, KN_MAX_LEN, 10, 1, &model);
        for (x = 0; x < KN_MAX_LEN; x++)
            bound += KN_LIST_DEPTH * x + (KN_MAX_LEN - 1 - x);
        printf("smem: 320 A takes %d steps\n", model.steps);
        CHECK(model.steps > 20000 && model.steps <= 42000,
              "320 A took %d steps, outside 20,000 to 42,000", model.steps);
        CHECK(model.steps <= bound, "320 A took %d steps, above %d", model.steps, bound);
    }
}

/* engine and plain BWA on many mixed reads, no brute force */
static void test_smem_bulk(kn_index *index)
{
    static kn_smem_result model;
    static kn_smem_result one_base;
    static kn_smem_result plain;
    void *batch = kn_model_batch_make(index, KN_JOB_SMEM, 3000, 77, 0);
    int read;
    int overflow = 0;
    int smems = 0;
    int compared = 0;
    int table_seeds = 0;
    uint8_t codes[KN_MAX_LEN];

    for (read = 0; read < 3000; read++) {
        int length;
        int min_len = 1 + read % 40;
        read_codes(batch, read, codes, &length);
        if (length < 1 || length > KN_MAX_LEN)
            continue;
        kn_smem_search(index, codes, length, min_len, 1, &model);
        kn_smem_search(index, codes, length, min_len, 0, &one_base);
        if (model.list_overflow || one_base.list_overflow) {
            overflow++;
            continue;
        }
        CHECK(same_list(&model, &one_base), "12-mer seeding changed the SMEMs (bulk read %d)",
              read);
        kn_smem_plain(index, codes, length, min_len, &plain);
        CHECK(same_list(&model, &plain), "engine and plain BWA SMEMs differ (bulk read %d)", read);
        smems += model.smem_count;
        table_seeds += model.table_seeds;
        compared++;
    }

    printf("smem bulk: %d reads equal to plain BWA, %d SMEMs, %d table seeds, %d list "
           "overflows\n",
           compared, smems, table_seeds, overflow);
    CHECK(table_seeds > 1000, "the 12-mer table seeded too few passes (%d)", table_seeds);
    kn_model_batch_free(batch);
}

/* occ on an image whose counts cross 2^32 */
static void test_count_offset(void)
{
    kn_index plain;
    kn_index shifted;
    kn_rng rng;
    int i;
    int crossed[4] = {0, 0, 0, 0};
    CHECK(kn_index_build(&plain, 5, 40000, 2, KN_OPT_NO_CACHE, 0) == 0, "build");
    CHECK(kn_index_build(&shifted, 5, 40000, 2, KN_OPT_NO_CACHE | KN_OPT_COUNT_OFFSET, 0) == 0,
          "build with offsets");
    kn_rng_seed(&rng, 3);
    for (i = 0; i < 20000; i++) {
        int64_t row = (int64_t)kn_rng_below(&rng, plain.text_length + 1);
        int c = i & 3;
        uint64_t a = kn_occ(&plain, c, row);
        uint64_t b = kn_occ(&shifted, c, row);
        CHECK(((b - shifted.count_offset[c]) & KN_ROW_MASK) == a, "offset occ at %lld",
              (long long)row);
        crossed[c] |= (b >> 32) != 0 ? 2 : 1;
    }
    for (i = 0; i < 4; i++)
        CHECK(crossed[i] == 3, "counts of %d do not cross 2^32", i);
    kn_index_free(&plain);
    kn_index_free(&shifted);
}

/* DPI encodings: descriptor, summaries, records and lines decode back */
static uint64_t field(const kn_bitvec *vector, int offset, int size)
{
    uint64_t value = 0;
    int i;
    for (i = 0; i < size; i++)
        value |= (uint64_t)((vector[(offset + i) / 4] >> (8 * ((offset + i) % 4))) & 0xFF)
                 << (8 * i);
    return value;
}

static void test_dpi(void)
{
    void *index = kn_model_index_build(9, 60000, 3, KN_OPT_HIGH_BASES | KN_OPT_NO_CACHE);
    void *batch;
    kn_bitvec line[16];
    kn_bitvec entry[8];
    kn_bitvec summary[4];
    int read;
    int located = 0;
    int capped = 0;
    int boundary = 0;
    long long total = 0;

    CHECK(index != NULL, "DPI index build");
    if (!index)
        return;
    {
        long long base = kn_model_index_value(index, 0x0100);
        long long primary = kn_model_index_value(index, 0x0118);
        const kn_index *model = (const kn_index *)index;
        int c;
        kn_model_dram_line(index, base + 64 * (primary >> 7), line);
        for (c = 0; c < 4; c++)
            CHECK(field(line, 5 * c, 5) == kn_get_bits(model->bucket + 64 * (primary >> 7),
                                                       40 * (unsigned)c, 40),
                  "bucket line count %d", c);
        CHECK(field(line, 52, 8) == 0 && field(line, 60, 4) == 0, "reserved bits of a bucket");
        CHECK((uint64_t)kn_model_index_reg(index, 0x011C) == ((uint64_t)primary >> 32) &&
                  (uint64_t)kn_model_index_reg(index, 0x0118) == ((uint64_t)primary & 0xFFFFFFFF),
              "PRIMARY words");
        CHECK(base < (1ll << 32) && base + 64 * (long long)model->bucket_count > (1ll << 32),
              "high bucket area crosses 4 GiB");
        kn_model_dram_line(index, 0x10, line);
        CHECK(field(line, 0, 8) == 0, "unmapped line reads zero");

        /* samples read back from lines, straddling ones included */
        {
            long long sample_base = kn_model_index_value(index, 0x0108);
            int shift = (int)kn_model_index_value(index, 0x0150);
            long long j;
            for (j = 0; j < 2000; j++) {
                long long address = sample_base + 5 * j;
                uint64_t value = 0;
                int byte;
                for (byte = 0; byte < 5; byte++) {
                    kn_model_dram_line(index, address + byte, line);
                    value |= field(line, (int)((address + byte) & 63), 1) << (8 * byte);
                }
                CHECK(value == (uint64_t)kn_model_sa(index, j << shift), "sample %lld", j);
            }
        }
    }

    batch = kn_model_batch_make(index, KN_JOB_LOCATE, 200, 3,
                                KN_READS_LENGTH_ERRORS | KN_READS_REPEATS);
    kn_model_batch_params(batch, 19, 50);
    for (read = 0; read < 200; read++) {
        int status = kn_model_expect_status(batch, read);
        int records = kn_model_expect_record_count(batch, read);
        int smems = kn_model_expect_smem_count(batch, read);
        int length = kn_model_batch_length(batch, read);
        int record;
        int expected_positions = 0;
        kn_model_expect_summary(batch, read, summary);
        CHECK((int)field(summary, 15, 1) == status, "summary status");
        CHECK((length >= 1 && length <= 320) == (status == KN_ST_OK), "length %d status %d",
              length, status);
        CHECK((int)field(summary, 0, 2) == smems, "summary SMEM count");
        CHECK(status == KN_ST_OK ? kn_model_expect_steps(batch, read) >= (smems > 0)
                                 : kn_model_expect_steps(batch, read) == 0,
              "read %d with status %d took %d steps", read, status,
              kn_model_expect_steps(batch, read));
        for (record = 0; record < records; record++) {
            kn_model_expect_record(batch, read, record, entry);
            CHECK((int)field(entry, 16, 2) == read, "record read index");
            if (field(entry, 15, 1) == 1) {
                int start = (int)field(entry, 0x12, 2);
                int end = (int)field(entry, 0x14, 2);
                expected_positions += (int)field(entry, 0x16, 2);
                CHECK(end - start >= 19 && end <= length, "SMEM record bounds");
                capped += (field(entry, 0x18, 1) & 4) != 0;
                CHECK(field(entry, 0x19, 7) == 0, "SMEM record reserved bytes");
            } else {
                CHECK(field(entry, 15, 1) == 2 && field(entry, 0x17, 8) == 0 &&
                          field(entry, 0x1F, 1) == 0 && field(entry, 5, 3) == 0,
                      "position record type and reserved bytes");
                located++;
                boundary += (int)(field(entry, 0x0B, 1) & 1);
            }
        }
        CHECK(expected_positions == (int)field(summary, 2, 4), "positions reserved");
        CHECK(expected_positions + smems == records, "record count");
        total += records;
    }
    CHECK(total == kn_model_expect_total_records(batch), "total records");
    {
        kn_bitvec beat[8];
        kn_model_batch_read_beat(batch, 320 * 5 + 40, beat);
        CHECK((int)field(beat, 8, 1) == kn_model_batch_byte(batch, 5, 40), "read beat");
        kn_model_batch_length_beat(batch, 2, beat);
        CHECK((int)field(beat, 6, 2) == kn_model_batch_length(batch, 3) &&
                  field(beat, 6, 2) == 321,
              "length beat");
    }
    kn_model_expect_completion(batch, 0x1122334455667788ll, 7, 0, total, entry);
    CHECK(field(entry, 0, 8) == 0x1122334455667788ull && field(entry, 8, 2) == 7 &&
              field(entry, 0x0B, 1) == KN_JOB_LOCATE && (long long)field(entry, 12, 4) == total &&
              field(entry, 0x10, 2) + field(entry, 0x12, 2) == 200,
          "completion record");
    CHECK(field(entry, 0x12, 2) >= 4, "length errors counted as other reads");
    printf("dpi: 200 locate reads, %lld records, %d positions, %d capped SMEMs, %d boundary\n",
           total, located, capped, boundary);
    CHECK(located > 100 && capped > 0, "locate batch too thin");

    /* descriptor checks */
    {
        kn_bitvec descriptor[16];
        kn_model_batch_descriptor(batch, 0x1000, 0x2000, 0x10000, 8192, 5, descriptor);
        CHECK(kn_model_descriptor_check(descriptor, 0x10000, 0x10000 + 8192) == 0,
              "good descriptor");
        CHECK(kn_model_descriptor_check(descriptor, 0x10000, 0x10000 + 8160) ==
                  KN_ST_DESC_FAULT,
              "result area past the window");
        descriptor[9] = 1;
        CHECK(kn_model_descriptor_check(descriptor, 0, 1ll << 40) == KN_ST_DESC_FAULT,
              "reserved field");
    }
    kn_model_batch_free(batch);

    /* count batch with directed reads */
    batch = kn_model_batch_new(index, KN_JOB_COUNT, 3);
    kn_model_batch_set_read(batch, 0, "acgtNacgt");
    kn_model_batch_set_read(batch, 1, "");
    kn_model_batch_set_read(batch, 2, "A");
    kn_model_batch_params(batch, 0, 0);
    CHECK(kn_model_expect_status(batch, 0) == KN_ST_N_IN_PATTERN, "count N");
    CHECK(kn_model_expect_status(batch, 1) == KN_ST_LENGTH_ERROR, "count length 0");
    kn_model_expect_summary(batch, 2, summary);
    CHECK((long long)field(summary, 0, 5) == kn_model_index_value(index, 0x0120) + 1 &&
              (long long)field(summary, 10, 5) == kn_model_index_value(index, 0x0128) -
                                                      kn_model_index_value(index, 0x0120),
          "one-base count summary");
    kn_model_batch_free(batch);
    kn_model_index_free(index);
}

/* A reloaded contig table: a full one, then fewer contigs over stale entries */
static void test_contig_reload(void)
{
    void *handle = kn_model_index_build(9, 20000, 3, KN_OPT_NO_CACHE);
    const kn_index *index = (const kn_index *)handle;
    int original;
    int c;
    uint64_t x;

    CHECK(handle != NULL, "20 kb index did not build");
    if (!handle)
        return;
    original = kn_model_contig_count(handle);
    CHECK(kn_model_text_base(handle, 0) == "ACGT"[index->text[0]] &&
              kn_model_text_base(handle, 2 * 20000 - 1) == "TGCA"[index->text[0]] &&
              kn_model_text_base(handle, 2 * 20000) == 'N',
          "text base at the ends of the two strands");

    /* full table: one-base contigs up to 16,000, then wider ones */
    for (c = 0; c < KN_MAX_CONTIGS; c++)
        kn_model_contig_set(handle, c, c < 16000 ? c : 16000 + (c - 16000) * 10);
    CHECK(kn_model_contig_set_count(handle, KN_MAX_CONTIGS) == 0, "full contig count refused");
    CHECK(kn_contig_of(index, 15999) == 15999 && kn_contig_of(index, 16005) == 16000 &&
              kn_contig_of(index, 19999) == KN_MAX_CONTIGS - 1,
          "contig of a position in the full table");

    /* the first entries again, over the stale ones */
    for (c = 0; c < 3; c++)
        kn_model_contig_set(handle, c, c * 5000);
    kn_model_contig_set_count(handle, 3);
    for (x = 0; x < 20000; x += 997)
        CHECK(kn_contig_of(index, x) == (int)(x / 5000 < 2 ? x / 5000 : 2),
              "stale entry used for position %llu", (unsigned long long)x);
    CHECK(kn_model_contig_set_count(handle, 0) != 0 &&
              kn_model_contig_set_count(handle, KN_MAX_CONTIGS + 1) != 0 &&
              kn_model_contig_set(handle, KN_MAX_CONTIGS, 0) != 0,
          "contig table accepted an entry or count out of range");
    CHECK(original > 1, "genome has one contig");
    kn_model_index_free(handle);
}

static uint64_t digest_bytes(uint64_t hash, const kn_bitvec *vector, int words)
{
    int i;
    for (i = 0; i < 4 * words; i++) {
        hash ^= (vector[i / 4] >> (8 * (i % 4))) & 0xFF;
        hash *= 0x100000001B3ull;
    }
    return hash;
}

static uint64_t digest_value(uint64_t hash, long long value)
{
    kn_bitvec words[2];
    words[0] = (kn_bitvec)value;
    words[1] = (kn_bitvec)((unsigned long long)value >> 32);
    return digest_bytes(hash, words, 2);
}

/* FNV-1a over every expected value of a batch, with re-seeding set to 0/0
 * explicitly when asked */
static uint64_t batch_digest(void *index, int job, int reads, int seed, int options, int min_len,
                             int cap, int set_reseed)
{
    uint64_t hash = 0xCBF29CE484222325ull;
    void *batch = kn_model_batch_make(index, job, reads, seed, options);
    kn_bitvec entry[8];
    int read;
    kn_model_batch_params(batch, min_len, cap);
    if (set_reseed)
        kn_model_batch_reseed(batch, 0, 0);
    for (read = 0; read < reads; read++) {
        int records = kn_model_expect_record_count(batch, read);
        int record;
        hash = digest_value(hash, kn_model_expect_status(batch, read));
        hash = digest_value(hash, kn_model_expect_flags(batch, read));
        hash = digest_value(hash, kn_model_expect_steps(batch, read));
        hash = digest_value(hash, records);
        kn_model_expect_summary(batch, read, entry);
        hash = digest_bytes(hash, entry, 4);
        for (record = 0; record < records; record++) {
            kn_model_expect_record(batch, read, record, entry);
            hash = digest_bytes(hash, entry, 8);
        }
    }
    kn_model_batch_free(batch);
    return hash;
}

/* The digests below were printed by the release 1.0 model (before re-seeding)
 * with this same function on these batches. */
static void test_reseed_release(void)
{
    static const struct {
        const char *name;
        int job;
        int reads;
        int seed;
        int options;
        int min_len;
        int cap;
        uint64_t digest;
    } batches[] = {
        {"smem", KN_JOB_SMEM, 400, 5, KN_READS_REPEATS, 19, 0, 0x66ab68373ccb1de7ull},
        {"smem min 1", KN_JOB_SMEM, 300, 8, KN_READS_REPEATS, 1, 0, 0x9ea57a9e669f5209ull},
        {"smem R4", KN_JOB_SMEM, 40, 9, KN_READS_R4, 17, 0, 0x6e575e0c8b3fbf0cull},
        {"locate", KN_JOB_LOCATE, 300, 6, KN_READS_REPEATS | KN_READS_LENGTH_ERRORS, 17, 20,
         0xab97caf5bcd009e8ull},
        {"count", KN_JOB_COUNT, 200, 7, KN_READS_LENGTH_ERRORS, 0, 0, 0xbd8b6ed6c77433fbull},
    };
    void *index = kn_model_index_build(13, 60000, 2, KN_OPT_NO_CACHE);
    int i;

    CHECK(index != NULL, "60 kb index did not build");
    if (!index)
        return;
    for (i = 0; i < (int)(sizeof(batches) / sizeof(batches[0])); i++) {
        int set_reseed;
        for (set_reseed = 0; set_reseed < 2; set_reseed++) {
            uint64_t digest = batch_digest(index, batches[i].job, batches[i].reads,
                                           batches[i].seed, batches[i].options,
                                           batches[i].min_len, batches[i].cap, set_reseed);
            CHECK(digest == batches[i].digest,
                  "%s batch with re-seeding off%s: digest %016llx, release %016llx",
                  batches[i].name, set_reseed ? " (set to 0/0)" : "",
                  (unsigned long long)digest, (unsigned long long)batches[i].digest);
        }
    }
    printf("reseed: 5 batches with re-seeding off equal to the release model\n");
    kn_model_index_free(index);
}

/* first round by single anchors at m = 1 against plain BWA, and the first round
 * unchanged by re-seeding */
static void test_reseed_first_round(kn_index *index)
{
    static kn_smem_result chain;
    static kn_smem_result plain;
    static kn_smem_result off;
    static kn_smem_result on;
    void *batch = kn_model_batch_make(index, KN_JOB_SMEM, 1000, 91, KN_READS_REPEATS);
    int read;
    int compared = 0;
    int reseeds = 0;

    for (read = 0; read < 1000; read++) {
        uint8_t codes[KN_MAX_LEN];
        int length;
        int min_len = 1 + read % 30;
        int fragment_start = 0;
        int i;
        int j;

        read_codes(batch, read, codes, &length);
        if (length < 1 || length > KN_MAX_LEN)
            continue;
        kn_smem_clear(&chain);
        while (fragment_start < length) {
            int fragment_end = fragment_start;
            int anchor = fragment_start;
            while (fragment_end < length && codes[fragment_end] <= 3)
                fragment_end++;
            while (fragment_end - fragment_start >= min_len && anchor < fragment_end)
                anchor = kn_smem_anchor(index, codes, anchor, fragment_start, fragment_end, 1,
                                        min_len, 1, 0, &chain);
            fragment_start = fragment_end + 1;
        }
        kn_smem_search(index, codes, length, min_len, 1, &off);
        kn_smem_reseed(index, codes, length, min_len, 1 + read % 40, 1 + read % 200, 1, &on);
        if (chain.list_overflow || on.list_overflow)
            continue;
        kn_smem_plain(index, codes, length, min_len, &plain);
        CHECK(same_list(&chain, &plain), "anchors at m = 1 and plain BWA differ (read %d)", read);
        CHECK(chain.steps == off.steps && same_list(&chain, &off),
              "anchors at m = 1 and the search differ (read %d)", read);

        /* the unflagged records of a re-seeding run are the first round */
        for (i = 0, j = 0; i < on.smem_count; i++) {
            const kn_smem *a = &on.smem[i];
            if (a->reseed)
                continue;
            CHECK(j < off.smem_count && a->start == off.smem[j].start &&
                      a->end == off.smem[j].end && a->intv.s == off.smem[j].intv.s,
                  "first-round record %d changed by re-seeding (read %d)", j, read);
            j++;
        }
        CHECK(j == off.smem_count, "re-seeding dropped first-round records (read %d)", read);
        CHECK(on.steps >= off.steps && (on.reseeds > 0 || on.steps == off.steps),
              "re-seed steps (read %d: %d on, %d off, %d re-seeds)", read, on.steps, off.steps,
              on.reseeds);
        reseeds += on.reseeds;
        compared++;
    }
    printf("reseed: %d reads, single anchors at m = 1 equal to plain BWA, first round kept "
           "through %d re-seeds\n",
           compared, reseeds);
    CHECK(compared > 800 && reseeds > 1000, "first-round comparison too thin");
    kn_model_batch_free(batch);
}

/* Counts of every substring of one fragment by a scan of the text; count[b][L]
 * is the number of occurrences of codes[b, b + L). */
typedef struct {
    int start;
    int end;
    uint32_t *count;
} kn_fragment_counts;

static uint32_t fragment_count(const kn_fragment_counts *counts, int b, int length)
{
    return counts->count[(size_t)(b - counts->start) * (KN_MAX_LEN + 1) + (size_t)length];
}

static void count_fragment(const uint8_t *text, uint64_t n, const uint8_t *codes,
                           kn_fragment_counts *counts)
{
    uint16_t *match = calloc((size_t)(n + 2), sizeof(uint16_t));
    int span = counts->end - counts->start;
    int b;
    counts->count = calloc((size_t)span * (KN_MAX_LEN + 1), sizeof(uint32_t));
    if (!match || !counts->count)
        abort();
    for (b = counts->end - 1; b >= counts->start; b--) {
        uint32_t histogram[KN_MAX_LEN + 2];
        uint32_t *row = counts->count + (size_t)(b - counts->start) * (KN_MAX_LEN + 1);
        uint64_t p;
        int length;
        memset(histogram, 0, sizeof(histogram));
        for (p = 0; p < n; p++) {
            uint16_t value = text[p] == codes[b] ? (uint16_t)(match[p + 1] + 1) : 0;
            match[p] = value;
            histogram[value]++;
        }
        row[counts->end - b] = histogram[counts->end - b];
        for (length = counts->end - b - 1; length >= 0; length--)
            row[length] = row[length + 1] + histogram[length];
    }
    free(match);
}

typedef struct {
    int count;
    kn_smem smem[KN_SMEM_LIMIT];
    int reseeds;
    int reseed_overflow;
    int steps;
} kn_brute;

static void brute_add(kn_brute *brute, int start, int end, uint64_t size, int reseed)
{
    kn_smem *smem;
    if (brute->count == KN_SMEM_LIMIT)
        abort();
    smem = &brute->smem[brute->count++];
    memset(smem, 0, sizeof(*smem));
    smem->start = start;
    smem->end = end;
    smem->intv.s = size;
    smem->reseed = reseed;
}

/* The longest end E(b) of a match from b with at least m occurrences, or -1 */
static int longest_end(const kn_fragment_counts *counts, int b, uint64_t m)
{
    int length;
    for (length = counts->end - b; length >= 1; length--)
        if (fragment_count(counts, b, length) >= m)
            return b + length;
    return -1;
}

/* The steps of one search, from the counts. The list is taken as unbounded,
 * so reads with LIST_OVERFLOW are not compared. */
static int brute_steps(const kn_fragment_counts *counts, int x, uint64_t m, int min_len)
{
    int ends[KN_MAX_LEN + 1];
    int kept[KN_MAX_LEN + 1];
    int count = 0;
    int steps = 0;
    int length = 1;
    uint64_t size;
    int i;

    if (x + KN_KMER_LEN <= counts->end && x + KN_KMER_LEN - 1 - counts->start < min_len &&
        fragment_count(counts, x, KN_KMER_LEN) >= m)
        length = KN_KMER_LEN;
    size = fragment_count(counts, x, length);
    for (i = x + length; i < counts->end; i++) {
        uint64_t next = fragment_count(counts, x, i + 1 - x);
        steps++;
        if (next != size) {
            ends[count++] = i;
            if (next < m)
                break;
        }
        size = next;
    }
    if (i == counts->end)
        ends[count++] = counts->end;

    /* backward, longest first */
    for (i = x - 1; i >= counts->start && count > 0; i--) {
        int survivors = 0;
        uint64_t last = 0;
        int j;
        for (j = count - 1; j >= 0; j--) {
            uint64_t extended = fragment_count(counts, i, ends[j] - i);
            steps++;
            if (extended < m)
                continue;
            if (survivors == 0 || extended != last) {
                kept[survivors++] = ends[j];
                last = extended;
            }
        }
        for (j = 0; j < survivors; j++)
            ends[j] = kept[survivors - 1 - j];
        count = survivors;
    }
    return steps;
}

/* Every match through x with at least m occurrences that no other such match
 * contains, by decreasing start. A base rarer than m is carried until its
 * size first changes and then kept as it is, which is what the forward pass
 * does when its start interval is already below m. */
static void brute_search(const kn_fragment_counts *counts, int x, uint64_t m, int min_len,
                         int reseed, kn_brute *brute)
{
    int b;
    brute->steps += brute_steps(counts, x, m, min_len);
    if (fragment_count(counts, x, 1) < m) {
        int end = x + 1;
        while (end < counts->end &&
               fragment_count(counts, x, end + 1 - x) == fragment_count(counts, x, 1))
            end++;
        if (end - x >= min_len)
            brute_add(brute, x, end, fragment_count(counts, x, 1), reseed);
        return;
    }
    for (b = x; b >= counts->start; b--) {
        int end = longest_end(counts, b, m);
        int before = b > counts->start ? longest_end(counts, b - 1, m) : -1;
        if (end <= x)
            continue;
        if (before > x && before >= end)
            continue;
        if (end - b >= min_len)
            brute_add(brute, b, end, fragment_count(counts, b, end - b), reseed);
    }
}

/* Both rounds in engine order: anchors by the longest match, their SMEMs,
 * then the first four qualifying ones of the anchor searched again */
static void brute_two_rounds(const uint8_t *text, uint64_t n, const uint8_t *codes, int length,
                             int min_len, int reseed_len, int reseed_width, kn_brute *brute)
{
    int fragment_start = 0;
    brute->count = 0;
    brute->reseeds = 0;
    brute->reseed_overflow = 0;
    brute->steps = 0;
    while (fragment_start < length) {
        kn_fragment_counts counts;
        int anchor;
        if (codes[fragment_start] > 3) {
            fragment_start++;
            continue;
        }
        counts.start = fragment_start;
        counts.end = fragment_start;
        while (counts.end < length && codes[counts.end] <= 3)
            counts.end++;
        if (counts.end - counts.start < min_len) {
            fragment_start = counts.end;
            continue;
        }
        count_fragment(text, n, codes, &counts);
        anchor = counts.start;
        while (anchor < counts.end) {
            int first = brute->count;
            int pending = 0;
            int i;
            int middle[KN_RESEED_DEPTH];
            uint64_t size[KN_RESEED_DEPTH];
            brute_search(&counts, anchor, 1, min_len, 0, brute);
            for (i = first; reseed_len && i < brute->count; i++) {
                const kn_smem *smem = &brute->smem[i];
                if (smem->end - smem->start < reseed_len || smem->intv.s > (uint64_t)reseed_width)
                    continue;
                if (pending == KN_RESEED_DEPTH) {
                    brute->reseed_overflow = 1;
                    continue;
                }
                middle[pending] = (smem->start + smem->end) / 2;
                size[pending] = smem->intv.s;
                pending++;
            }
            for (i = 0; i < pending; i++)
                brute_search(&counts, middle[i], size[i] + 1, min_len, 1, brute);
            brute->reseeds += pending;
            anchor = longest_end(&counts, anchor, 1);
        }
        free(counts.count);
        fragment_start = counts.end;
    }
}

static int same_as_brute(const kn_smem_result *model, const kn_brute *brute, int *first_difference)
{
    int i;
    for (i = 0; i < model->smem_count && i < brute->count; i++) {
        const kn_smem *a = &model->smem[i];
        const kn_smem *b = &brute->smem[i];
        if (a->start != b->start || a->end != b->end || a->intv.s != b->intv.s ||
            a->reseed != b->reseed)
            break;
    }
    *first_difference = i;
    return i == model->smem_count && i == brute->count;
}

static uint8_t *text_copy(const kn_index *index)
{
    uint64_t n = index->text_length;
    uint8_t *text = malloc((size_t)(n + 1));
    uint64_t p;
    if (!text)
        abort();
    for (p = 0; p < n; p++)
        text[p] = kn_text_at(index, p);
    text[n] = 9;
    return text;
}

static void print_records(const char *name, const kn_smem_result *model, const kn_brute *brute)
{
    int i;
    if (failures > 20)
        return;
    printf("  %s model:", name);
    for (i = 0; i < model->smem_count && i < 24; i++)
        printf(" [%d,%d)s%llu%s", model->smem[i].start, model->smem[i].end,
               (unsigned long long)model->smem[i].intv.s, model->smem[i].reseed ? "R" : "");
    printf("\n  %s brute:", name);
    for (i = 0; brute && i < brute->count && i < 24; i++)
        printf(" [%d,%d)s%llu%s", brute->smem[i].start, brute->smem[i].end,
               (unsigned long long)brute->smem[i].intv.s, brute->smem[i].reseed ? "R" : "");
    printf("\n");
}

/* the model against brute force in engine order, records, sizes, flags and order */
static void test_reseed_brute(void)
{
    static kn_smem_result model;
    static kn_brute brute;
    static const int widths[] = {1, 2, 3, 10, 10, 10, 50, 1000, 65535};
    kn_index index;
    uint8_t *text;
    void *batch;
    kn_rng rng;
    int read;
    int compared = 0;
    int list_overflow = 0;
    int reseeds = 0;
    int reseed_records = 0;
    int overflow = 0;
    int reseed_list_overflow = 0;

    if (kn_index_build(&index, 6, 20000, 2, KN_OPT_NO_CACHE, 0) != 0) {
        CHECK(0, "20 kb index did not build");
        return;
    }
    text = text_copy(&index);
    batch = kn_model_batch_make(&index, KN_JOB_SMEM, 240, 17, KN_READS_REPEATS);
    kn_rng_seed(&rng, 23);
    for (read = 0; read < 240; read++) {
        uint8_t codes[KN_MAX_LEN];
        int length;
        int min_len = 8 + (int)kn_rng_below(&rng, 20);
        int reseed_len = min_len - 4 + (int)kn_rng_below(&rng, 30);
        int reseed_width = widths[kn_rng_below(&rng, sizeof(widths) / sizeof(widths[0]))];
        int difference;
        int i;

        if (read % 8 == 7) {
            min_len = 1 + (int)kn_rng_below(&rng, 3);
            reseed_len = 1 + (int)kn_rng_below(&rng, 3);
            reseed_width = 65535;
        }
        if (reseed_len < 1)
            reseed_len = 1;
        read_codes(batch, read, codes, &length);
        if (length < 1 || length > KN_MAX_LEN)
            continue;
        kn_smem_reseed(&index, codes, length, min_len, reseed_len, reseed_width, 1, &model);
        for (i = 0; i < model.smem_count; i++)
            reseed_records += model.smem[i].reseed;
        if (model.list_overflow) {
            kn_smem_result off;
            kn_smem_search(&index, codes, length, min_len, 1, &off);
            reseed_list_overflow += !off.list_overflow;
            list_overflow++;
            continue;
        }
        brute_two_rounds(text, index.text_length, codes, length, min_len, reseed_len,
                         reseed_width, &brute);
        CHECK(same_as_brute(&model, &brute, &difference),
              "read %d (min %d, re-seed %d/%d): %d model and %d brute-force records, first "
              "difference at %d",
              read, min_len, reseed_len, reseed_width, model.smem_count, brute.count, difference);
        if (!same_as_brute(&model, &brute, &difference))
            print_records("records", &model, &brute);
        CHECK(model.reseeds == brute.reseeds && model.reseed_overflow == brute.reseed_overflow,
              "read %d: %d re-seeds and overflow %d, brute force %d and %d", read, model.reseeds,
              model.reseed_overflow, brute.reseeds, brute.reseed_overflow);
        CHECK(model.steps == brute.steps, "read %d: %d steps, brute force %d", read, model.steps,
              brute.steps);
        reseeds += model.reseeds;
        overflow += model.reseed_overflow;
        compared++;
    }
    printf("reseed: %d reads equal to brute force in order, %d re-seeds, %d RESEED records, "
           "%d RESEED_OVERFLOW, %d LIST_OVERFLOW skipped (%d of them in a re-seed)\n",
           compared, reseeds, reseed_records, overflow, list_overflow, reseed_list_overflow);
    CHECK(compared > 200 && reseeds > 300 && reseed_records > 300 && overflow > 0,
          "brute-force comparison too thin");
    kn_model_batch_free(batch);
    free(text);
    kn_index_free(&index);
}

/* directed reads on a random genome with planted copies */
static char other_base(char base)
{
    switch (base) {
    case 'A':
        return 'C';
    case 'C':
        return 'G';
    case 'G':
        return 'T';
    default:
        return 'A';
    }
}

/* Writes read[from, to) at position, with both neighbours unlike the read's */
static void plant(void *index, long long position, const char *read, int from, int to)
{
    char piece[KN_MAX_LEN + 3];
    int length = to - from;
    memcpy(piece + 1, read + from, (size_t)length);
    piece[0] = other_base(from > 0 ? read[from - 1] : 'A');
    piece[length + 1] = other_base(read[to] ? read[to] : 'A');
    piece[length + 2] = 0;
    CHECK(kn_model_genome_write(index, position - 1, piece) == 0, "plant at %lld", position);
}

typedef struct {
    int start;
    int end;
    uint64_t s;
    int flags;
} kn_expected_smem;

static int smem_records(void *batch, int read, kn_expected_smem *smem, int limit)
{
    int records = kn_model_expect_record_count(batch, read);
    int count = 0;
    int record;
    for (record = 0; record < records && count < limit; record++) {
        kn_bitvec entry[8];
        kn_model_expect_record(batch, read, record, entry);
        if (field(entry, 0x0F, 1) != 1)
            continue;
        smem[count].start = (int)field(entry, 0x12, 2);
        smem[count].end = (int)field(entry, 0x14, 2);
        smem[count].s = field(entry, 0x0A, 5);
        smem[count].flags = (int)field(entry, 0x18, 1);
        count++;
    }
    return count;
}

static void check_smems(void *batch, int read, const char *name, const kn_expected_smem *expected,
                        int count, int exact)
{
    kn_expected_smem seen[64];
    int found = smem_records(batch, read, seen, 64);
    int same = exact ? found == count : found >= count;
    int i;
    for (i = 0; same && i < count; i++)
        same = seen[i].start == expected[i].start && seen[i].end == expected[i].end &&
               seen[i].s == expected[i].s && seen[i].flags == expected[i].flags;
    CHECK(same, "%s: records differ from the construction", name);
    if (!same && failures <= 20) {
        printf("  seen:");
        for (i = 0; i < found && i < 16; i++)
            printf(" [%d,%d)s%llu/%x", seen[i].start, seen[i].end,
                   (unsigned long long)seen[i].s, seen[i].flags);
        printf("\n");
    }
}

static void random_bases(kn_rng *rng, char *bases, int length)
{
    int i;
    for (i = 0; i < length; i++)
        bases[i] = "ACGT"[kn_rng_below(rng, 4)];
    bases[length] = 0;
}

static void test_reseed_directed(void)
{
    void *index = kn_model_index_build(21, 40000, 3, KN_OPT_RANDOM_GENOME | KN_OPT_NO_CACHE);
    static kn_smem_result model;
    static kn_brute brute;
    char s1[151];
    char order[151];
    char s2[101];
    char five[101];
    kn_rng rng;
    void *batch;
    uint8_t *text;
    int read;
    kn_bitvec summary[4];

    CHECK(index != NULL, "40 kb random index did not build");
    if (!index)
        return;
    kn_rng_seed(&rng, 29);

    /* S1: [0, 150) matches once, [60, 90) twice more */
    random_bases(&rng, s1, 150);
    plant(index, 1000, s1, 0, 150);
    plant(index, 3000, s1, 60, 90);
    plant(index, 4000, s1, 60, 90);

    /* Order: [0, 100) once at 6000, [30, 130) at 7000 and [40, 120) at 8000. The
     * re-seed from 50 finds [40, 120) and [30, 100) with two copies each, and
     * only then does the next first-round anchor, 100, report [30, 130). */
    random_bases(&rng, order, 150);
    plant(index, 6000, order, 0, 100);
    plant(index, 7000, order, 30, 130);
    plant(index, 8000, order, 40, 120);

    /* S2: [0, 40), [40, 55) and [55, 100) each match once, in different places */
    random_bases(&rng, s2, 100);
    plant(index, 10000, s2, 0, 40);
    plant(index, 11000, s2, 40, 55);
    plant(index, 12000, s2, 55, 100);

    /* Five: [0, 25) once, then [25 - 5j, 85 - 5j) once each, all through anchor 25 */
    random_bases(&rng, five, 100);
    plant(index, 14000, five, 0, 25);
    for (read = 0; read < 5; read++)
        plant(index, 15000 + 1000 * read, five, 25 - 5 * read, 85 - 5 * read);
    CHECK(kn_model_index_rebuild(index) == 0, "rebuild after planting");

    batch = kn_model_batch_new(index, KN_JOB_SMEM, 8);
    kn_model_batch_set_read(batch, 0, s1);
    kn_model_batch_set_read(batch, 1, order);
    kn_model_batch_set_read(batch, 2, s2);
    kn_model_batch_set_read(batch, 3, five);
    kn_model_batch_set_read(batch, 4, "NACN");
    kn_model_batch_set_read(batch, 5, "NCN");
    kn_model_batch_set_read(batch, 6, s2);
    kn_model_batch_set_read(batch, 7, s1);
    kn_model_batch_params(batch, 19, 0);
    CHECK(kn_model_expect_reseeds(batch, 0) == 0, "re-seeds before the fields are set");
    kn_model_batch_reseed(batch, 28, 10);
    {
        const kn_expected_smem expected[] = {{0, 150, 1, 0}, {60, 90, 3, 8}};
        check_smems(batch, 0, "S1", expected, 2, 1);
        CHECK(kn_model_expect_reseeds(batch, 0) == 1, "S1 re-seeds");
    }
    {
        const kn_expected_smem expected[] = {{0, 100, 1, 0}, {40, 120, 2, 8}, {30, 100, 2, 8},
                                             {30, 130, 1, 0}, {40, 120, 2, 8}, {30, 100, 2, 8}};
        check_smems(batch, 1, "first-round SMEM after a re-seed record to its right", expected, 6,
                    1);
    }
    {
        kn_expected_smem seen[64];
        int found = smem_records(batch, 2, seen, 64);
        int i;
        int at_40 = 0;
        for (i = 0; i < found; i++)
            at_40 += seen[i].start == 40 && seen[i].end == 55;
        CHECK(found >= 2 && seen[0].start == 0 && seen[0].end == 40 && at_40 == 0,
              "S2 at minimum length 19: [40, 55) reported");
        CHECK(kn_model_expect_reseeds(batch, 2) == 2, "S2: %d re-seeds, expected 2",
              kn_model_expect_reseeds(batch, 2));
    }
    {
        const kn_expected_smem expected[] = {{0, 25, 1, 0},  {25, 85, 1, 0}, {20, 80, 1, 0},
                                             {15, 75, 1, 0}, {10, 70, 1, 0}, {5, 65, 1, 0}};
        check_smems(batch, 3, "five qualifying SMEMs on anchor 25", expected, 6, 0);
        CHECK(kn_model_expect_reseeds(batch, 3) == 4 &&
                  kn_model_expect_reseed_overflow(batch, 3) == 1,
              "five qualifying SMEMs: %d re-seeds, overflow %d", kn_model_expect_reseeds(batch, 3),
              kn_model_expect_reseed_overflow(batch, 3));
        kn_model_expect_summary(batch, 3, summary);
        CHECK(field(summary, 0x0E, 1) == KN_FLAG_RESEED_OVERFLOW &&
                  (int)field(summary, 0, 2) == kn_model_expect_smem_count(batch, 3),
              "RESEED_OVERFLOW summary");
        CHECK(kn_model_expect_reseed_overflow(batch, 0) == 0 &&
                  kn_model_expect_reseed_overflow(batch, 1) == 0,
              "RESEED_OVERFLOW on reads with fewer qualifying SMEMs");
    }

    /* S2 at minimum length 15 reports [40, 55) and searches it again */
    kn_model_batch_reseed(batch, 10, 10);
    kn_model_batch_params(batch, 15, 0);
    {
        kn_expected_smem seen[64];
        int found = smem_records(batch, 6, seen, 64);
        int i;
        int at_40 = 0;
        for (i = 0; i < found; i++)
            at_40 += seen[i].start == 40 && seen[i].end == 55 && seen[i].flags == 0;
        CHECK(at_40 == 1 && kn_model_expect_reseeds(batch, 6) == 3,
              "S2 at minimum length 15: [40, 55) found %d times, %d re-seeds", at_40,
              kn_model_expect_reseeds(batch, 6));
    }
    kn_model_batch_params(batch, 19, 0);
    CHECK(kn_model_expect_reseeds(batch, 6) == 2, "S2 at re-seed length 10: %d re-seeds",
          kn_model_expect_reseeds(batch, 6));

    /* Next to an N: the middle of [1, 3) is 2, one base before the N at 3, and
     * [1, 2) alone has its middle between two Ns. Its start interval is below
     * m = s + 1, so the re-seed search gives it back flagged. */
    kn_model_batch_reseed(batch, 1, 65535);
    kn_model_batch_params(batch, 1, 0);
    {
        long long c_base = kn_model_index_value(index, 0x0128);
        long long g_base = kn_model_index_value(index, 0x0130);
        kn_bitvec interval[4];
        uint64_t ac;
        kn_model_extend(index, c_base + 1, kn_model_index_value(index, 0x0130) + 1,
                        g_base - c_base, 0, 1, interval);
        ac = field(interval, 10, 5);
        {
            const kn_expected_smem expected[] = {{1, 3, ac, 0},
                                                 {2, 3, (uint64_t)(g_base - c_base), 8}};
            check_smems(batch, 4, "re-seed one base before an N", expected, 2, 1);
        }
        {
            const kn_expected_smem expected[] = {{1, 2, (uint64_t)(g_base - c_base), 0},
                                                 {1, 2, (uint64_t)(g_base - c_base), 8}};
            check_smems(batch, 5, "re-seed between two Ns", expected, 2, 1);
        }
        CHECK(kn_model_expect_reseeds(batch, 4) == 1 && kn_model_expect_reseeds(batch, 5) == 1,
              "re-seeds next to an N");
    }
    kn_model_batch_free(batch);

    /* the directed reads against brute force at other settings too */
    text = text_copy((const kn_index *)index);
    {
        /* At 32, 32/10 the re-seed of [0, 40) of S2 from 20 may start from its
         * 12-mer, which occurs once and so is below m. */
        static const int settings[][3] = {{19, 28, 10}, {19, 10, 10}, {15, 10, 10}, {12, 20, 3},
                                          {1, 1, 65535}, {30, 60, 1},   {32, 32, 10}};
        const char *reads[] = {s1, order, s2, five, "NACN", "NCN", "ACGTNAC"};
        int setting;
        int compared = 0;
        for (setting = 0; setting < 7; setting++) {
            for (read = 0; read < 7; read++) {
                uint8_t codes[KN_MAX_LEN];
                int length = (int)strlen(reads[read]);
                int difference;
                int i;
                for (i = 0; i < length; i++)
                    codes[i] = (uint8_t)kn_decode_base((uint8_t)reads[read][i]);
                kn_smem_reseed((const kn_index *)index, codes, length, settings[setting][0],
                               settings[setting][1], settings[setting][2], 1, &model);
                brute_two_rounds(text, ((const kn_index *)index)->text_length, codes, length,
                                 settings[setting][0], settings[setting][1], settings[setting][2],
                                 &brute);
                CHECK(!model.list_overflow && same_as_brute(&model, &brute, &difference) &&
                          model.reseeds == brute.reseeds && model.steps == brute.steps,
                      "directed read %d at %d, %d/%d differs from brute force at record %d", read,
                      settings[setting][0], settings[setting][1], settings[setting][2],
                      difference);
                compared++;
            }
        }
        printf("reseed: directed reads S1, order, S2, five, next to N; %d runs equal to brute "
               "force\n",
               compared);
    }
    free(text);
    kn_model_index_free(index);
}

/* descriptor fields, checks, record and summary flags, locate of re-seed records */
static void test_reseed_dpi(void)
{
    void *index = kn_model_index_build(9, 60000, 3, KN_OPT_NO_CACHE);
    void *batch;
    kn_bitvec descriptor[16];
    int read;
    int reseed_records = 0;
    int located = 0;
    int capped_reseed = 0;
    int i;
    static const struct {
        int job;
        int length;
        int width;
        int fault;
    } rules[] = {
        {KN_JOB_SMEM, 0, 0, 0},       {KN_JOB_SMEM, 28, 10, 0},    {KN_JOB_SMEM, 1, 65535, 0},
        {KN_JOB_SMEM, 320, 1, 0},     {KN_JOB_LOCATE, 28, 10, 0},  {KN_JOB_SMEM, 321, 10, 1},
        {KN_JOB_SMEM, 0xFFFF, 1, 1},  {KN_JOB_SMEM, 28, 0, 1},     {KN_JOB_SMEM, 0, 10, 1},
        {KN_JOB_LOCATE, 321, 10, 1},  {KN_JOB_LOCATE, 0, 1, 1},    {KN_JOB_COUNT, 28, 10, 1},
        {KN_JOB_COUNT, 0, 10, 1},     {KN_JOB_COUNT, 28, 0, 1},    {KN_JOB_COUNT, 0, 0, 0},
    };

    CHECK(index != NULL, "DPI index build");
    if (!index)
        return;

    /* descriptor bytes and the checks */
    for (i = 0; i < (int)(sizeof(rules) / sizeof(rules[0])); i++) {
        int status;
        batch = kn_model_batch_new(index, rules[i].job, 4);
        kn_model_batch_params(batch, rules[i].job == KN_JOB_COUNT ? 0 : 19,
                              rules[i].job == KN_JOB_LOCATE ? 8 : 0);
        kn_model_batch_reseed(batch, rules[i].length, rules[i].width);
        kn_model_batch_descriptor(batch, 0x1000, 0x2000, 0x10000, 8192, 5, descriptor);
        status = kn_model_descriptor_check(descriptor, 0x10000, 0x10000 + 8192);
        CHECK(field(descriptor, 0x24, 2) == (uint64_t)rules[i].length &&
                  field(descriptor, 0x26, 2) == (uint64_t)rules[i].width &&
                  field(descriptor, 0x28, 8) == 5,
              "re-seed fields %d/%d in the descriptor", rules[i].length, rules[i].width);
        CHECK(status == (rules[i].fault ? KN_ST_DESC_FAULT : KN_ST_OK),
              "job %d with re-seed %d/%d: check gives %d", rules[i].job, rules[i].length,
              rules[i].width, status);
        kn_model_batch_free(batch);
    }

    /* a made batch has re-seeding off, and params keep the fields */
    batch = kn_model_batch_make(index, KN_JOB_LOCATE, 300, 4, KN_READS_REPEATS);
    kn_model_batch_params(batch, 19, 6);
    kn_model_batch_descriptor(batch, 0, 0, 0, 32 * 1024, 0, descriptor);
    CHECK(field(descriptor, 0x24, 4) == 0, "made batch has re-seeding on");
    for (read = 0; read < 300; read++)
        CHECK(kn_model_expect_reseeds(batch, read) == 0, "re-seeds with re-seeding off");
    kn_model_batch_reseed(batch, 20, 100);
    kn_model_batch_params(batch, 19, 6);
    kn_model_batch_descriptor(batch, 0, 0, 0, 32 * 1024, 0, descriptor);
    CHECK(field(descriptor, 0x24, 2) == 20 && field(descriptor, 0x26, 2) == 100,
          "params cleared the re-seed fields");

    for (read = 0; read < 300; read++) {
        int records = kn_model_expect_record_count(batch, read);
        int flags = kn_model_expect_flags(batch, read);
        int smem_flags = 0;
        int record = 0;
        kn_bitvec summary[4];
        kn_model_expect_summary(batch, read, summary);
        CHECK((int)field(summary, 0x0E, 1) == flags, "summary flags");
        CHECK(((flags & KN_FLAG_RESEED_OVERFLOW) != 0) ==
                  kn_model_expect_reseed_overflow(batch, read),
              "RESEED_OVERFLOW flag and expect call");
        while (record < records) {
            kn_bitvec entry[8];
            int positions;
            int start;
            int end;
            int reseed;
            int record_flags;
            int j;
            kn_model_expect_record(batch, read, record, entry);
            CHECK(field(entry, 0x0F, 1) == 1, "SMEM record expected at %d", record);
            positions = (int)field(entry, 0x16, 2);
            start = (int)field(entry, 0x12, 2);
            end = (int)field(entry, 0x14, 2);
            reseed = (field(entry, 0x18, 1) & KN_REC_FLAG_RESEED) != 0;
            record_flags = (int)field(entry, 0x18, 1);
            smem_flags |= record_flags;
            CHECK((record_flags & ~(KN_REC_FLAG_RESEED | KN_REC_FLAG_CAPPED)) == 0 &&
                      field(entry, 0x19, 7) == 0,
                  "SMEM record flags and reserved bytes");
            CHECK(((record_flags & KN_REC_FLAG_CAPPED) != 0) == (field(entry, 0x0A, 5) > 6),
                  "CAPPED record flag");
            reseed_records += reseed;
            capped_reseed += reseed && (record_flags & KN_REC_FLAG_CAPPED);
            CHECK(positions == (int)(field(entry, 0x0A, 5) < 6 ? field(entry, 0x0A, 5) : 6),
                  "positions of an SMEM record");

            /* every position holds the match */
            for (j = 0; j < positions; j++) {
                kn_bitvec slot[8];
                uint64_t p;
                int same = 1;
                int b;
                kn_model_expect_record(batch, read, record + 1 + j, slot);
                CHECK(field(slot, 0x0F, 1) == 2 && (int)field(slot, 0x0D, 2) == j,
                      "position record");
                p = field(slot, 0x12, 5);
                for (b = start; b < end; b++) {
                    int base = kn_decode_base((uint8_t)kn_model_batch_byte(batch, read, b));
                    long long at = (long long)p + (b - start);
                    same &= base < 4 && kn_model_text_base(index, at) == "ACGT"[base];
                }
                CHECK(same, "position %llu of [%d,%d) does not hold the match",
                      (unsigned long long)p, start, end);
                located += reseed;
            }
            record += 1 + positions;
        }
        CHECK(!(smem_flags & KN_REC_FLAG_CAPPED) == !(flags & KN_FLAG_CAPPED), "CAPPED summary");
    }
    printf("reseed: locate batch, %d RESEED records, %d of them CAPPED, %d positions of RESEED "
           "records hold their match\n",
           reseed_records, capped_reseed, located);
    CHECK(reseed_records > 50 && located > 50 && capped_reseed > 0, "locate batch too thin");
    kn_model_batch_free(batch);
    kn_model_index_free(index);
}

/* step bound of the specification on the longest reads */
static void test_reseed_steps(kn_index *index)
{
    static kn_smem_result model;
    uint8_t codes[KN_MAX_LEN];
    memset(codes, 0, sizeof(codes));
    kn_smem_reseed(index, codes, KN_MAX_LEN, 10, 1, 65535, 1, &model);
    printf("reseed: 320 A at minimum length 10, re-seed 1/65535: %d steps, %d re-seeds, %d "
           "records\n",
           model.steps, model.reseeds, model.smem_count);
    CHECK(model.steps <= 6700000, "320 A took %d steps", model.steps);
    kn_smem_reseed(index, codes, KN_MAX_LEN, 1, 1, 65535, 1, &model);
    printf("reseed: 320 A at minimum length 1, re-seed 1/65535: %d steps, %d re-seeds, %d "
           "records\n",
           model.steps, model.reseeds, model.smem_count);
    CHECK(model.steps <= 6700000, "320 A took %d steps", model.steps);
}

static double lap_start;

static void lap(const char *name)
{
    double now = seconds();
    printf("%-20s %5.1f s\n", name, now - lap_start);
    lap_start = now;
}

static void group_index(void)
{
    test_suffix_array();
    lap("suffix array");
    test_locate_rows();
    lap("locate rows");
    test_count_offset();
    lap("count offset");
    test_contig_reload();
    lap("contig reload");
    test_large_build();
    lap("large build");
}

static void group_search(void)
{
    kn_index index;
    if (kn_index_build(&index, 3, 150000, 3, KN_OPT_NO_CACHE, 1) != 0) {
        CHECK(0, "150 kb index did not build");
        return;
    }
    test_count(&index);
    lap("count");
    test_locate(&index);
    lap("locate");
    test_smem_bulk(&index);
    lap("smem bulk");
    kn_index_free(&index);
}

static void group_smem(void)
{
    kn_index index;
    if (kn_index_build(&index, 4, 40000, 0, KN_OPT_NO_CACHE, 1) != 0) {
        CHECK(0, "40 kb index did not build");
        return;
    }
    test_smem(&index);
    lap("smem brute force");
    kn_index_free(&index);
    test_dpi();
    lap("dpi");
}

static void group_reseed(void)
{
    kn_index index;
    test_reseed_release();
    lap("release results");
    if (kn_index_build(&index, 3, 150000, 3, KN_OPT_NO_CACHE, 0) != 0) {
        CHECK(0, "150 kb index did not build");
        return;
    }
    test_reseed_first_round(&index);
    lap("first round");
    test_reseed_steps(&index);
    lap("steps");
    kn_index_free(&index);
    test_reseed_brute();
    lap("brute force");
    test_reseed_directed();
    lap("directed");
    test_reseed_dpi();
    lap("dpi");
}

int main(int argc, char **argv)
{
    const char *group = argc > 1 ? argv[1] : "all";
    int all = strcmp(group, "all") == 0;
    double start = seconds();

    if (all || strcmp(group, "index") == 0)
        group_index();
    if (all || strcmp(group, "search") == 0)
        group_search();
    if (all || strcmp(group, "smem") == 0)
        group_smem();
    if (all || strcmp(group, "reseed") == 0)
        group_reseed();
    CHECK(checks > 0, "unknown test group %s", group);

    printf("%d checks, %d failed, %.1f s\n", checks, failures, seconds() - start);
    if (failures) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
