/* Synthetic genomes for the reference model */
#include <stdlib.h>
#include <string.h>
#include "kn_model_int.h"
#include "kn_model.h"

uint64_t kn_mix64(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

void kn_rng_seed(kn_rng *rng, uint64_t seed)
{
    rng->state = kn_mix64(seed ^ 0x6B656E6E6574ull);
}

uint64_t kn_rng_next(kn_rng *rng)
{
    rng->state += 0x9E3779B97F4A7C15ull;
    return kn_mix64(rng->state);
}

uint64_t kn_rng_below(kn_rng *rng, uint64_t bound)
{
    if (bound == 0)
        return 0;
    return kn_rng_next(rng) % bound;
}

double kn_rng_unit(kn_rng *rng)
{
    return (double)(kn_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

/* The index replaces an N at forward position p by the top two bits of
 * kn_mix64(seed * 2^32 + p), so the choice does not depend on the other Ns. */
uint8_t kn_n_replacement(uint64_t seed, uint64_t position)
{
    return (uint8_t)(kn_mix64((seed << 32) + position) >> 62);
}

static uint64_t range(kn_rng *rng, uint64_t low, uint64_t high)
{
    return low + kn_rng_below(rng, high - low + 1);
}

static int compare_u64(const void *a, const void *b)
{
    uint64_t x = *(const uint64_t *)a;
    uint64_t y = *(const uint64_t *)b;
    return x < y ? -1 : x > y;
}

/* contig layout */
static int make_contigs(kn_genome *genome, kn_rng *rng, int options)
{
    uint64_t length = genome->length;
    uint64_t *sizes;
    int count = 0;
    int limit = KN_MAX_CONTIGS;
    uint64_t used = 0;
    uint64_t position;
    int i;

    sizes = malloc(sizeof(uint64_t) * (size_t)limit);
    if (!sizes)
        return -1;

    if (options & KN_OPT_SINGLE_CONTIG) {
        sizes[count++] = length;
        used = length;
    }

    /* every short length once, while it leaves room for large contigs */
    for (i = 1; used < length && count < limit / 2 && used + (uint64_t)i <= length / 4; i++) {
        sizes[count++] = (uint64_t)i;
        used += (uint64_t)i;
    }

    /* more short and medium contigs */
    {
        uint64_t extra = length / 5000 + 4;
        uint64_t j;
        for (j = 0; j < extra && count < limit - 64 && used < length / 2; j++) {
            uint64_t size = (j & 1) ? range(rng, 1, 300) : range(rng, 300, 3000);
            if (used + size > length / 2)
                break;
            sizes[count++] = size;
            used += size;
        }
    }

    /* large contigs take the rest */
    while (used < length && count < limit) {
        uint64_t left = length - used;
        uint64_t size = range(rng, length / 16 + 1, length / 4 + 1);
        if (size > left || count == limit - 1)
            size = left;
        sizes[count++] = size;
        used += size;
    }

    /* shuffle so short contigs sit between long ones */
    for (i = count - 1; i > 0; i--) {
        int j = (int)kn_rng_below(rng, (uint64_t)i + 1);
        uint64_t t = sizes[i];
        sizes[i] = sizes[j];
        sizes[j] = t;
    }

    genome->contig_start = malloc(sizeof(uint64_t) * (size_t)count);
    if (!genome->contig_start) {
        free(sizes);
        return -1;
    }
    position = 0;
    for (i = 0; i < count; i++) {
        genome->contig_start[i] = position;
        position += sizes[i];
    }
    genome->contig_count = count;
    genome->contig_capacity = count;
    free(sizes);
    return 0;
}

static void copy_with_changes(kn_genome *genome, kn_rng *rng, const uint8_t *unit,
                              uint64_t unit_length, uint64_t at, double divergence)
{
    uint64_t i;
    for (i = 0; i < unit_length && at + i < genome->length; i++) {
        uint8_t b = unit[i];
        if (divergence > 0.0 && kn_rng_unit(rng) < divergence)
            b = (uint8_t)((b + 1 + kn_rng_below(rng, 3)) & 3);
        genome->base[at + i] = b;
    }
}

static void plant_copy(kn_genome *genome, kn_rng *rng, const uint8_t *unit, uint64_t unit_length,
                       uint64_t at, int reverse, double divergence)
{
    uint8_t flipped[2048];
    uint64_t i;
    if (!reverse) {
        copy_with_changes(genome, rng, unit, unit_length, at, divergence);
        return;
    }
    for (i = 0; i < unit_length; i++)
        flipped[i] = (uint8_t)(3 - unit[unit_length - 1 - i]);
    copy_with_changes(genome, rng, flipped, unit_length, at, divergence);
}

/* repeat families, exact and near-exact */
static void plant_repeats(kn_genome *genome, kn_rng *rng)
{
    uint64_t length = genome->length;
    uint64_t budget = length / 5;
    uint64_t planted = 0;
    int family = 1;
    uint8_t unit[2048];

    while (planted < budget) {
        uint64_t unit_length = range(rng, 20, length < 100000 ? 300 : 2000);
        uint64_t copies = range(rng, 2, family % 3 == 0 ? 80 : 12);
        double divergence = (family & 1) ? 0.0 : 0.02 * kn_rng_unit(rng);
        uint64_t c;
        uint64_t i;

        if (unit_length * copies > length / 4)
            break;
        for (i = 0; i < unit_length; i++)
            unit[i] = (uint8_t)kn_rng_below(rng, 4);
        for (c = 0; c < copies; c++)
            plant_copy(genome, rng, unit, unit_length,
                       kn_rng_below(rng, length - unit_length + 1), (c & 3) == 3, divergence);
        planted += unit_length * copies;
        family++;
    }
}

/* One exact family of 160 copies in separate slots, so that seeds with
 * s >= 128 exist. Below 50 kb the unit shrinks to 40 bases to fit. */
static void plant_high_copy(kn_genome *genome, kn_rng *rng)
{
    uint64_t length = genome->length;
    uint64_t unit_length = length >= 50000 ? (length < 100000 ? 130 : range(rng, 130, 400)) : 40;
    uint64_t copies = 160;
    uint64_t slot;
    uint8_t unit[2048];
    uint64_t c;
    uint64_t i;

    if (unit_length * copies > length * 45 / 100)
        copies = length * 45 / 100 / unit_length;
    if (copies < 2)
        return;
    slot = length / copies;
    for (i = 0; i < unit_length; i++)
        unit[i] = (uint8_t)kn_rng_below(rng, 4);
    for (c = 0; c < copies; c++)
        plant_copy(genome, rng, unit, unit_length,
                   c * slot + kn_rng_below(rng, slot - unit_length + 1), (c & 3) == 3, 0.0);
}

/* tandem repeats, with one long A run so a read can fill the interval list */
static void plant_tandems(kn_genome *genome, kn_rng *rng)
{
    uint64_t length = genome->length;
    uint64_t count = length / 20000 + 3;
    uint64_t t;

    for (t = 0; t < count; t++) {
        uint8_t unit[6];
        uint64_t unit_length = range(rng, 1, 6);
        uint64_t total = range(rng, 20, 400);
        uint64_t at;
        uint64_t i;
        if (t == 0) {
            unit_length = 1;
            total = 300;
        }
        if (total > length / 8)
            total = length / 8;
        for (i = 0; i < unit_length; i++)
            unit[i] = t == 0 ? 0 : (uint8_t)kn_rng_below(rng, 4);
        at = kn_rng_below(rng, length - total + 1);
        for (i = 0; i < total; i++)
            genome->base[at + i] = unit[i % unit_length];
    }
}

/* reverse-complement palindromes S + revcomp(S) */
static void plant_palindromes(kn_genome *genome, kn_rng *rng)
{
    uint64_t length = genome->length;
    uint64_t count = length / 5000 + 4;
    uint64_t p;

    for (p = 0; p < count; p++) {
        uint64_t half = range(rng, 4, 100);
        uint64_t at;
        uint64_t i;
        if (2 * half > length)
            continue;
        at = kn_rng_below(rng, length - 2 * half + 1);
        for (i = 0; i < half; i++) {
            uint8_t b = (uint8_t)kn_rng_below(rng, 4);
            genome->base[at + i] = b;
            genome->base[at + 2 * half - 1 - i] = (uint8_t)(3 - b);
        }
    }
}

/* N runs, and one whole contig of N */
static void plant_n_runs(kn_genome *genome, kn_rng *rng)
{
    uint64_t length = genome->length;
    uint64_t count = length / 30000 + 3;
    uint64_t r;
    int c;

    for (r = 0; r < count; r++) {
        uint64_t run = (r & 1) ? 1 : range(rng, 2, 300);
        uint64_t at;
        uint64_t i;
        if (run > length / 16 + 1)
            run = 1;
        at = kn_rng_below(rng, length - run + 1);
        for (i = 0; i < run; i++)
            genome->base[at + i] = KN_BASE_N;
    }
    for (c = 0; c < genome->contig_count; c++) {
        uint64_t start = genome->contig_start[c];
        uint64_t end = c + 1 < genome->contig_count ? genome->contig_start[c + 1] : length;
        if (end - start >= 5 && end - start <= 40) {
            memset(genome->base + start, KN_BASE_N, (size_t)(end - start));
            break;
        }
    }
}

int kn_genome_make(kn_genome *genome, uint64_t seed, uint64_t length, int options)
{
    kn_rng rng;
    uint64_t i;

    memset(genome, 0, sizeof(*genome));
    if (length < 1)
        return -1;
    genome->length = length;
    genome->base = malloc((size_t)length);
    if (!genome->base)
        return -1;
    kn_rng_seed(&rng, seed);

    for (i = 0; i < length; i++)
        genome->base[i] = (uint8_t)kn_rng_below(&rng, 4);

    if (make_contigs(genome, &rng, options) != 0) {
        kn_genome_free(genome);
        return -1;
    }
    qsort(genome->contig_start, (size_t)genome->contig_count, sizeof(uint64_t), compare_u64);

    if (!(options & KN_OPT_RANDOM_GENOME) && length >= 2000) {
        plant_repeats(genome, &rng);
        plant_high_copy(genome, &rng);
        plant_tandems(genome, &rng);
        plant_palindromes(genome, &rng);
        plant_n_runs(genome, &rng);
    }
    return 0;
}

void kn_genome_free(kn_genome *genome)
{
    free(genome->base);
    free(genome->contig_start);
    memset(genome, 0, sizeof(*genome));
}
