/* Suffix array by induced sorting (SA-IS) */
#include <stdlib.h>
#include <string.h>
#include "kn_model_int.h"

#define IS_S(t, i) ((t)[i])
#define IS_LMS(t, i) ((i) > 0 && (t)[i] && !(t)[(i) - 1])

static void bucket_bounds(const int32_t *text, int32_t length, int32_t alphabet, int32_t *bucket,
                          int end)
{
    int32_t i;
    int64_t sum = 0;
    memset(bucket, 0, sizeof(int32_t) * (size_t)(alphabet + 1));
    for (i = 0; i < length; i++)
        bucket[text[i]]++;
    for (i = 0; i <= alphabet; i++) {
        sum += bucket[i];
        bucket[i] = end ? (int32_t)sum : (int32_t)(sum - bucket[i]);
    }
}

static void induce_l(const uint8_t *type, int32_t *sa, const int32_t *text, int32_t *bucket,
                     int32_t length, int32_t alphabet)
{
    int32_t i;
    bucket_bounds(text, length, alphabet, bucket, 0);
    for (i = 0; i < length; i++) {
        int32_t j = sa[i] - 1;
        if (sa[i] > 0 && !IS_S(type, j))
            sa[bucket[text[j]]++] = j;
    }
}

static void induce_s(const uint8_t *type, int32_t *sa, const int32_t *text, int32_t *bucket,
                     int32_t length, int32_t alphabet)
{
    int32_t i;
    bucket_bounds(text, length, alphabet, bucket, 1);
    for (i = length - 1; i >= 0; i--) {
        int32_t j = sa[i] - 1;
        if (sa[i] > 0 && IS_S(type, j))
            sa[--bucket[text[j]]] = j;
    }
}

/* text[length-1] must be a unique smallest symbol 0; symbols are 0..alphabet */
void kn_suffix_array(const int32_t *text, int32_t *sa, int32_t length, int32_t alphabet)
{
    uint8_t *type;
    int32_t *bucket;
    int32_t i;
    int32_t j;
    int32_t lms_count;
    int32_t name;
    int32_t previous;
    int32_t *reduced_sa;
    int32_t *reduced_text;

    if (length == 1) {
        sa[0] = 0;
        return;
    }
    type = malloc((size_t)length);
    bucket = malloc(sizeof(int32_t) * (size_t)(alphabet + 1));
    if (!type || !bucket)
        abort();

    /* classify L and S suffixes */
    type[length - 1] = 1;
    type[length - 2] = 0;
    for (i = length - 3; i >= 0; i--)
        type[i] = (uint8_t)(text[i] < text[i + 1] || (text[i] == text[i + 1] && type[i + 1]));

    /* sort LMS substrings */
    bucket_bounds(text, length, alphabet, bucket, 1);
    for (i = 0; i < length; i++)
        sa[i] = -1;
    for (i = 1; i < length; i++)
        if (IS_LMS(type, i))
            sa[--bucket[text[i]]] = i;
    induce_l(type, sa, text, bucket, length, alphabet);
    induce_s(type, sa, text, bucket, length, alphabet);

    /* compact them and name equal substrings alike */
    lms_count = 0;
    for (i = 0; i < length; i++)
        if (IS_LMS(type, sa[i]))
            sa[lms_count++] = sa[i];
    for (i = lms_count; i < length; i++)
        sa[i] = -1;
    name = 0;
    previous = -1;
    for (i = 0; i < lms_count; i++) {
        int32_t position = sa[i];
        int differ = 0;
        int32_t d;
        for (d = 0; d < length; d++) {
            if (previous == -1 || text[position + d] != text[previous + d] ||
                type[position + d] != type[previous + d]) {
                differ = 1;
                break;
            } else if (d > 0 && (IS_LMS(type, position + d) || IS_LMS(type, previous + d))) {
                break;
            }
        }
        if (differ) {
            name++;
            previous = position;
        }
        sa[lms_count + position / 2] = name - 1;
    }
    for (i = length - 1, j = length - 1; i >= lms_count; i--)
        if (sa[i] >= 0)
            sa[j--] = sa[i];

    /* sort the reduced problem */
    reduced_sa = sa;
    reduced_text = sa + length - lms_count;
    if (name < lms_count)
        kn_suffix_array(reduced_text, reduced_sa, lms_count, name - 1);
    else
        for (i = 0; i < lms_count; i++)
            reduced_sa[reduced_text[i]] = i;

    /* induce the full order from the sorted LMS suffixes */
    bucket_bounds(text, length, alphabet, bucket, 1);
    for (i = 1, j = 0; i < length; i++)
        if (IS_LMS(type, i))
            reduced_text[j++] = i;
    for (i = 0; i < lms_count; i++)
        reduced_sa[i] = reduced_text[reduced_sa[i]];
    for (i = lms_count; i < length; i++)
        sa[i] = -1;
    for (i = lms_count - 1; i >= 0; i--) {
        j = sa[i];
        sa[i] = -1;
        sa[--bucket[text[j]]] = j;
    }
    induce_l(type, sa, text, bucket, length, alphabet);
    induce_s(type, sa, text, bucket, length, alphabet);

    free(type);
    free(bucket);
}
