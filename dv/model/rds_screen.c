/* Prefilter bound */

#include <stdio.h>
#include <stdlib.h>

#include "rds_model.h"

#define RUN_CAP 16
#define UNREACHABLE (1 << 30)

static char screen_message[256];

const char *rds_screen_error(void)
{
    return screen_message;
}

static void *must(void *pointer)
{
    if (!pointer)
        abort();
    return pointer;
}

/* Accumulate the corner line c(j) for j = 0..Ls, never dividing */
static int *corner_line(int long_len, int short_len)
{
    int *c = (int *)must(malloc(((size_t)long_len + 1) * sizeof(int)));
    int diff = long_len - short_len;
    int acc = 0;
    int j;

    c[0] = 0;
    for (j = 1; j <= long_len; j++) {
        c[j] = c[j - 1];
        acc += diff;
        if (acc >= long_len) {
            acc -= long_len;
            c[j]++;
        }
    }
    return c;
}

static int symbol_mask(int alphabet)
{
    return alphabet == RDS_ALPHA_DNA2 ? 3 : 31;
}

/* Test whether cell (j, k) is open */
static int cell_open(const rds_screen_params *params, const int *c, int j, int k)
{
    int half = params->width / 2;
    int i = j - k;
    int mask = symbol_mask(params->alphabet);

    if (i < 1 || i > params->short_len)
        return 0;
    if (k < c[j] - half || k > c[j] + half - 1)
        return 0;
    return (params->cols[j - 1] & mask) == (params->rows[i - 1] & mask);
}

/* Find R(j), the longest capped run starting in column j */
static int longest_run(const rds_screen_params *params, const int *c, int j)
{
    int half = params->width / 2;
    int best = 0;
    int k;

    for (k = c[j] - half; k <= c[j] + half - 1; k++) {
        int run = 0;

        while (run < RUN_CAP && j + run <= params->long_len &&
               cell_open(params, c, j + run, k))
            run++;
        if (run > best)
            best = run;
    }
    return best;
}

int rds_screen_band_dp(const rds_screen_params *params)
{
    int long_len = params->long_len;
    int short_len = params->short_len;
    int half = params->width / 2;
    int mask = symbol_mask(params->alphabet);
    int *c = corner_line(long_len, short_len);
    int *before = (int *)must(malloc(((size_t)short_len + 1) * sizeof(int)));
    int *now = (int *)must(malloc(((size_t)short_len + 1) * sizeof(int)));
    int *swap;
    int before_low = 0;
    int before_high = short_len;
    int result;
    int i;
    int j;

    /* Start column 0 with deletions of the row residues */
    for (i = 0; i <= short_len; i++)
        before[i] = i;

    for (j = 1; j <= long_len; j++) {
        int low = j - c[j] - half + 1;
        int high = j - c[j] + half;

        if (low < 0)
            low = 0;
        if (high > short_len)
            high = short_len;
        for (i = low; i <= high; i++) {
            int best = UNREACHABLE;
            int cost;

            if (i - 1 >= before_low && i - 1 <= before_high && i >= 1) {
                cost = before[i - 1] + ((params->cols[j - 1] & mask) != (params->rows[i - 1] & mask));
                if (cost < best)
                    best = cost;
            }
            if (i >= before_low && i <= before_high && before[i] + 1 < best)
                best = before[i] + 1;
            if (i - 1 >= low && now[i - 1] + 1 < best)
                best = now[i - 1] + 1;
            now[i] = best;
        }
        swap = before;
        before = now;
        now = swap;
        before_low = low;
        before_high = high;
    }

    result = short_len >= before_low && short_len <= before_high ? before[short_len] : UNREACHABLE;
    free(c);
    free(before);
    free(now);
    return result;
}

int rds_screen_run(const rds_screen_params *params, int check_dp, rds_screen_result *result)
{
    int long_len = params->long_len;
    int short_len = params->short_len;
    int diff = long_len - short_len;
    int half = params->width / 2;
    int *c;
    int p = 1;
    int count = 0;

    result->filtered = 0;
    result->at_once = 0;
    result->early = 0;
    result->incomplete = 0;
    result->bound = 0;
    result->count = 0;
    result->stops = 0;
    result->band_dp = -1;
    screen_message[0] = '\0';
    if (short_len < 1 || long_len < short_len ||
        (params->width != 64 && params->width != 128 && params->width != 256)) {
        snprintf(screen_message, sizeof(screen_message),
                 "screen: lengths %d, %d or width %d out of range", long_len, short_len,
                 params->width);
        return -1;
    }

    /* Filter at once on the length difference */
    if (diff > params->limit) {
        result->filtered = 1;
        result->at_once = 1;
        result->bound = (uint32_t)diff;
    } else {
        c = corner_line(long_len, short_len);
        for (;;) {
            int last_col = p + RUN_CAP - 1 < long_len ? p + RUN_CAP - 1 : long_len;
            int top;
            int last_row;
            int run;

            /* End past the last column */
            if (p > long_len)
                break;

            /* End incomplete on a bad residue this stop needs */
            top = last_col - c[last_col] + half;
            last_row = top < short_len ? top : short_len;
            if ((params->col_bad >= 1 && params->col_bad <= last_col) ||
                (params->row_bad >= 1 && params->row_bad <= last_row)) {
                result->incomplete = 1;
                break;
            }

            /* End when the run reaches past the last column */
            result->stops++;
            run = longest_run(params, c, p);
            if (p + run > long_len)
                break;

            /* Jump, and charge an edit when the run ended short of the cap */
            if (run == RUN_CAP) {
                p += RUN_CAP;
            } else {
                p += run + 1;
                count++;
                if (count > params->limit) {
                    result->early = 1;
                    break;
                }
            }
        }
        free(c);
        result->count = count;
        if (result->early) {
            result->filtered = 1;
            result->bound = (uint32_t)params->limit + 1;
        } else {
            result->bound = (uint32_t)(count > diff ? count : diff);
        }
    }

    /* Check the bound against the band-confined edit count */
    if (check_dp) {
        result->band_dp = rds_screen_band_dp(params);
        if ((long)result->bound > (long)result->band_dp) {
            snprintf(screen_message, sizeof(screen_message),
                     "screen: bound %u exceeds the band-confined edit count %d "
                     "(Ls %d, Lo %d, W %d, E %d)",
                     (unsigned)result->bound, result->band_dp, long_len, short_len,
                     params->width, params->limit);
            return -1;
        }
    }
    return 0;
}
