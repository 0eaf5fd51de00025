/* Prefilter self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model.h"
#include "rds_selftest_screen.h"
#include "rds_seed.h"

#define MAX_LEN 4096
#define NO_BAD 0

static long screen_passed;
static long screen_failed;
static uint8_t long_symbols[MAX_LEN];
static uint8_t short_symbols[MAX_LEN];

static void report(const char *name, int ok, const char *detail)
{
    if (ok) {
        screen_passed++;
        printf("  %-44s ok %s\n", name, detail);
    } else {
        screen_failed++;
        printf("  %-44s FAIL %s\n", name, detail);
    }
}

/* Fill with one letter, then place other letters at the given positions from 1 */
static void letters(uint8_t *symbols, int length, int fill, const int *at, int symbol)
{
    int k;

    for (k = 0; k < length; k++)
        symbols[k] = (uint8_t)fill;
    for (; at && *at; at++)
        symbols[*at - 1] = (uint8_t)symbol;
}

typedef struct {
    const char *name;
    int long_len;
    int short_len;
    int width;
    int limit;
    int col_bad;
    int row_bad;
    int filtered;
    int incomplete;
    int bound;
    int count;
} directed_case;

static void run_directed(const directed_case *c, int alphabet)
{
    rds_screen_params params;
    rds_screen_result result;
    char detail[200];
    int rc;

    params.long_len = c->long_len;
    params.short_len = c->short_len;
    params.width = c->width;
    params.alphabet = alphabet;
    params.limit = c->limit;
    params.cols = long_symbols;
    params.rows = short_symbols;
    params.col_bad = c->col_bad;
    params.row_bad = c->row_bad;
    rc = rds_screen_run(&params, 1, &result);
    snprintf(detail, sizeof(detail),
             "(B %u count %d filtered %d incomplete %d, expected B %d count %d %d %d%s%s)",
             (unsigned)result.bound, result.count, result.filtered, result.incomplete,
             c->bound, c->count, c->filtered, c->incomplete, rc ? ", " : "",
             rc ? rds_screen_error() : "");
    report(c->name, rc == 0 && (int)result.bound == c->bound && result.count == c->count &&
                        result.filtered == c->filtered && result.incomplete == c->incomplete,
           detail);
}

/* Cases worked out by hand from the walk's rules */
static void test_directed(void)
{
    static const int two_c[] = {10, 30, 0};
    static const int every_fourth[] = {4, 8, 12, 16, 20, 24, 28, 32, 36, 40, 0};
    static const int one_c[] = {20, 0};
    static const int tail_rows[] = {35, 36, 37, 38, 39, 40, 0};
    int k;

    /*
     * Equal lengths, all-A rows, C in columns 10 and 30: stops 1 (R 9, charged), 11 (R 16),
     * 27 (R 3, charged) and 31 (R 10 reaches past column 40)
     */
    letters(long_symbols, 40, 0, two_c, 1);
    letters(short_symbols, 40, 0, NULL, 0);
    {
        directed_case c = {"screen_equal_lengths", 40, 40, 64, 10, 0, 0, 0, 0, 2, 2};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* The same with the last column bad: stop 27 needs columns up to 40 */
    {
        directed_case c = {"screen_bad_last_column", 40, 40, 64, 10, 40, 0, 0, 1, 1, 1};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* The last row is bad: stop 1 needs rows up to top(16) = 48, so all 40 */
    {
        directed_case c = {"screen_bad_last_row", 40, 40, 64, 10, 0, 40, 0, 1, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* The first column is bad: the walk ends at stop 1 */
    {
        directed_case c = {"screen_bad_first_column", 40, 40, 128, 10, 1, 0, 0, 1, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* The first row is bad */
    {
        directed_case c = {"screen_bad_first_row", 40, 40, 256, 10, 0, 1, 0, 1, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* Identical all-A pairs end on runs at the cap: 48 is three stops, 49 four */
    letters(long_symbols, 49, 0, NULL, 0);
    letters(short_symbols, 49, 0, NULL, 0);
    {
        directed_case c = {"screen_cap_48", 48, 48, 64, 0, 0, 0, 0, 0, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }
    {
        directed_case c = {"screen_cap_49", 49, 49, 64, 0, 0, 0, 0, 0, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /*
     * A longer query of 50 against 40 target rows, C in column 20, D = 10: stops 1 (R 16),
     * 17 (R 3, charged), 21 (R 16) and 37 (R 14 on diagonal 10 reaches past column 50)
     */
    letters(long_symbols, 50, 0, one_c, 1);
    letters(short_symbols, 40, 0, NULL, 0);
    {
        directed_case c = {"screen_longer_query_d_below_e", 50, 40, 64, 12, 0, 0, 0, 0, 10, 1};
        run_directed(&c, RDS_ALPHA_DNA2);
    }
    {
        directed_case c = {"screen_longer_query_d_equals_e", 50, 40, 64, 10, 0, 0, 0, 0, 10, 1};
        run_directed(&c, RDS_ALPHA_DNA2);
    }
    {
        directed_case c = {"screen_longer_query_d_above_e", 50, 40, 64, 9, 0, 0, 1, 0, 10, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /*
     * One row against 20 columns, D = 19 and c(j) = j - 1: every odd stop has R 1 on the
     * single open cell and is charged, so ten stops
     */
    letters(long_symbols, 20, 0, NULL, 0);
    letters(short_symbols, 1, 0, NULL, 0);
    {
        directed_case c = {"screen_one_row", 20, 1, 64, 19, 0, 0, 0, 0, 19, 10};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* One residue each: a mismatch costs one stop */
    long_symbols[0] = 0;
    short_symbols[0] = 1;
    {
        directed_case c = {"screen_single_mismatch_filtered", 1, 1, 64, 0, 0, 0, 1, 0, 1, 1};
        run_directed(&c, RDS_ALPHA_DNA2);
    }
    {
        directed_case c = {"screen_single_mismatch_passed", 1, 1, 64, 1, 0, 0, 0, 0, 1, 1};
        run_directed(&c, RDS_ALPHA_DNA2);
    }
    short_symbols[0] = 0;
    {
        directed_case c = {"screen_single_match", 1, 1, 64, 0, 0, 0, 0, 0, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /*
     * Early stop: C in every fourth column, E = 3, so stops 1, 5, 9 and 13 each have R 3 and
     * the fourth charge stops the walk
     */
    letters(long_symbols, 40, 0, every_fourth, 1);
    letters(short_symbols, 40, 0, NULL, 0);
    {
        directed_case c = {"screen_early_stop", 40, 40, 64, 3, 0, 0, 1, 0, 4, 4};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* A bad column 20 is needed at stop 5, before the count passes E */
    {
        directed_case c = {"screen_bad_before_limit", 40, 40, 64, 3, 20, 0, 0, 1, 1, 1};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* A bad column 30 would be needed at stop 17, after the early stop at 13 */
    {
        directed_case c = {"screen_bad_after_limit", 40, 40, 64, 3, 30, 0, 1, 0, 4, 4};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /*
     * Runs ended by the band edge: 80 columns of A against 40 rows with A only in rows 35 to
     * 40, so c(j) = j / 2 and top(j) = j - c(j) + 32. Stops 1 to 4 see no A row, stop 5 has
     * one cell on the band edge (R 1), stop 7 runs on diagonal -28 until c(10) = 5 takes it
     * out (R 3), then stops 11, 18, ..., 74 run the six A rows (R 6). 16 charges, B = D = 40.
     */
    letters(long_symbols, 80, 0, NULL, 0);
    letters(short_symbols, 40, 1, tail_rows, 0);
    {
        directed_case c = {"screen_band_edge", 80, 40, 64, 40, 0, 0, 0, 0, 40, 16};
        run_directed(&c, RDS_ALPHA_DNA2);
    }

    /* Symbols compare on the alphabet's width only */
    for (k = 0; k < 32; k++) {
        long_symbols[k] = (uint8_t)k;
        short_symbols[k] = (uint8_t)(k | 0xE0);
    }
    {
        directed_case c = {"screen_protein_width", 32, 32, 64, 0, 0, 0, 0, 0, 0, 0};
        run_directed(&c, RDS_ALPHA_PROT5);
    }
    letters(long_symbols, 32, 0, NULL, 0);
    letters(short_symbols, 32, 4, NULL, 0);
    {
        directed_case c = {"screen_dna_width", 32, 32, 64, 0, 0, 0, 0, 0, 0, 0};
        run_directed(&c, RDS_ALPHA_DNA2);
    }
}

/* Copy with a share of substitutions, insertions and deletions in percent */
static int related(rng *r, const uint8_t *from, int length, uint8_t *to, int limit,
                   int alphabet, int percent)
{
    int mask = alphabet == RDS_ALPHA_DNA2 ? 3 : 31;
    int out = 0;
    int k;

    for (k = 0; k < length && out < limit; k++) {
        int pick = rng_range(r, 0, 299);

        if (pick < percent) {
            to[out++] = (uint8_t)(rng_next(r) & (uint64_t)mask);
        } else if (pick < 2 * percent) {
            continue;
        } else if (pick < 3 * percent) {
            to[out++] = (uint8_t)(rng_next(r) & (uint64_t)mask);
            if (out < limit)
                to[out++] = from[k];
        } else {
            to[out++] = from[k];
        }
    }
    return out > 0 ? out : 1;
}

/*
 * Random pairs: the bound must stay within the band-confined edit count, and the verdict
 * must follow from the full count for every limit
 */
static void test_random(void)
{
    static const int widths[3] = {64, 128, 256};
    rng r;
    long jobs = 0;
    long filtered = 0;
    long early = 0;
    long incomplete = 0;
    long bad = 0;
    long tight = 0;
    char first_error[256] = "";
    int n;

    rng_seed(&r, "seed_screen_random_sweep");
    for (n = 0; n < 3000; n++) {
        rds_screen_params params;
        rds_screen_result full;
        rds_screen_result limited;
        int alphabet = rng_range(&r, 0, 1);
        int mask = alphabet ? 31 : 3;
        int first_len = rng_range(&r, 1, n < 2900 ? 300 : 2000);
        int other_len;
        int k;

        for (k = 0; k < first_len; k++)
            long_symbols[k] = (uint8_t)(rng_next(&r) & (uint64_t)mask);
        if (rng_range(&r, 0, 3) == 0) {
            other_len = rng_range(&r, 1, first_len);
            for (k = 0; k < other_len; k++)
                short_symbols[k] = (uint8_t)(rng_next(&r) & (uint64_t)mask);
        } else {
            other_len = related(&r, long_symbols, first_len, short_symbols, first_len,
                                alphabet, rng_range(&r, 0, 8));
        }

        params.long_len = first_len;
        params.short_len = other_len;
        params.width = widths[rng_range(&r, 0, 2)];
        params.alphabet = alphabet;
        params.cols = long_symbols;
        params.rows = short_symbols;
        params.col_bad = 0;
        params.row_bad = 0;
        if (rng_range(&r, 0, 4) == 0) {
            params.col_bad = rng_range(&r, 0, first_len);
            params.row_bad = rng_range(&r, 0, 1) ? rng_range(&r, 1, other_len) : 0;
        }

        /* The full count with no limit */
        params.limit = 65535;
        jobs++;
        if (rds_screen_run(&params, 1, &full) != 0) {
            if (!first_error[0])
                snprintf(first_error, sizeof(first_error), "%s", rds_screen_error());
            bad++;
            continue;
        }
        if (full.incomplete)
            incomplete++;
        if ((int)full.bound == full.band_dp)
            tight++;

        /* A limit below, at and above the count */
        for (k = 0; k < 3; k++) {
            int diff = first_len - other_len;
            int limit = k == 0 ? rng_range(&r, 0, full.count + 2)
                        : k == 1 ? (full.count > diff ? full.count : diff)
                                 : rng_range(&r, 0, 65535);
            int want_filtered;
            uint32_t want_bound;

            params.limit = limit;
            jobs++;
            if (rds_screen_run(&params, 1, &limited) != 0) {
                if (!first_error[0])
                    snprintf(first_error, sizeof(first_error), "%s", rds_screen_error());
                bad++;
                continue;
            }
            if (diff > limit) {
                want_filtered = 1;
                want_bound = (uint32_t)diff;
            } else if (full.count > limit) {
                want_filtered = 1;
                want_bound = (uint32_t)limit + 1;
            } else {
                want_filtered = 0;
                want_bound = full.bound;
            }
            if (limited.filtered != want_filtered || limited.bound != want_bound ||
                (!want_filtered && limited.incomplete != full.incomplete)) {
                if (!first_error[0])
                    snprintf(first_error, sizeof(first_error),
                             "Ls %d Lo %d W %d E %d: filtered %d B %u, expected %d %u",
                             first_len, other_len, params.width, limit, limited.filtered,
                             (unsigned)limited.bound, want_filtered, (unsigned)want_bound);
                bad++;
            }
            filtered += limited.filtered;
            early += limited.early;
        }
    }
    {
        char detail[400];

        snprintf(detail, sizeof(detail),
                 "(%ld walks, %ld filtered, %ld early stops, %ld incomplete, %ld with B equal "
                 "to the band DP%s%s)",
                 jobs, filtered, early, incomplete, tight, first_error[0] ? ", " : "",
                 first_error);
        report("screen_random_sweep", bad == 0 && early > 0 && incomplete > 0, detail);
    }
}

/*
 * Long indel: the query is the target without its first 40 bases and with 40 others
 * appended. The array's adaptive band finds an alignment of about 80 edits, but that
 * alignment leaves the sheared band, so the screen filters the job with E at that count.
 */
static void test_long_indel(void)
{
    const int length = 2000;
    const int shift = 40;
    const int guide_limit = 333;
    rng r;
    rds_job_params params;
    rds_screen_params screen;
    rds_screen_result result;
    rds_screen_result full;
    rds_job *job;
    int edits;
    int k;
    int a;
    int b;
    char detail[300];

    rng_seed(&r, "seed_screen_long_indel");
    for (k = 0; k < length; k++)
        long_symbols[k] = (uint8_t)(rng_next(&r) & 3);
    for (k = 0; k < length - shift; k++)
        short_symbols[k] = long_symbols[k + shift];
    for (; k < length; k++)
        short_symbols[k] = (uint8_t)(rng_next(&r) & 3);

    /* Unit-cost global alignment on the array's band */
    rds_params_init(&params);
    params.mode = RDS_MODE_GLOBAL;
    params.alphabet = RDS_ALPHA_DNA2;
    params.width = 64;
    params.q1 = 0;
    params.e1 = 1;
    params.q2 = 0;
    params.e2 = 1;
    for (a = 0; a < RDS_ALPHA; a++)
        for (b = 0; b < RDS_ALPHA; b++)
            params.sub[a][b] = (int8_t)(a == b ? 0 : -1);
    params.query_len = length;
    params.target_len = length;
    params.query = short_symbols;
    params.target = long_symbols;
    job = rds_job_run(&params, 0);
    if (!job) {
        report("screen_long_indel", 0, rds_job_error());
        return;
    }
    edits = -rds_job_result(job)->score;
    rds_job_free(job);

    /* Equal lengths, so the target gives the columns */
    screen.long_len = length;
    screen.short_len = length;
    screen.width = 64;
    screen.alphabet = RDS_ALPHA_DNA2;
    screen.cols = long_symbols;
    screen.rows = short_symbols;
    screen.col_bad = 0;
    screen.row_bad = 0;
    screen.limit = 65535;
    if (rds_screen_run(&screen, 1, &full) != 0) {
        report("screen_long_indel", 0, rds_screen_error());
        return;
    }
    screen.limit = edits;
    if (rds_screen_run(&screen, 1, &result) != 0) {
        report("screen_long_indel", 0, rds_screen_error());
        return;
    }
    snprintf(detail, sizeof(detail),
             "(array edits %d, full count %d, band DP %d, E %d: filtered %d B %u)", edits,
             full.count, full.band_dp, edits, result.filtered, (unsigned)result.bound);
    report("screen_long_indel", edits <= 2 * shift && result.filtered &&
                                    (int)result.bound > edits && full.count > edits,
           detail);

    /* The example of the algorithm guide filters with E = 333 */
    screen.limit = guide_limit;
    if (rds_screen_run(&screen, 1, &result) != 0) {
        report("screen_long_indel_guide_limit", 0, rds_screen_error());
        return;
    }
    snprintf(detail, sizeof(detail), "(E %d: filtered %d B %u)", guide_limit, result.filtered,
             (unsigned)result.bound);
    report("screen_long_indel_guide_limit",
           result.filtered && (int)result.bound == guide_limit + 1, detail);
}

int rds_screen_selftest(long *passed, long *failed)
{
    screen_passed = 0;
    screen_failed = 0;
    test_directed();
    test_random();
    test_long_indel();
    *passed += screen_passed;
    *failed += screen_failed;
    return screen_failed ? -1 : 0;
}
