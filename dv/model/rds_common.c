/* Maxima and operation records */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model_int.h"

void rds_max_init(rds_max_state *state)
{
    memset(state, 0, sizeof(*state));
}

int rds_max_step(const rds_job_params *params, rds_max_state *state, int d,
                 int64_t best, int best_i, int best_j)
{
    int64_t drift;
    int64_t limit;

    (void)d;
    if (best > state->gmax) {
        state->gmax = best;
        state->gmax_i = best_i;
        state->gmax_j = best_j;
        return 0;
    }
    if (!params->zdrop_en || params->mode == RDS_MODE_GLOBAL)
        return 0;
    if (best_i < state->gmax_i || best_j < state->gmax_j)
        return 0;

    drift = (int64_t)(best_i - state->gmax_i) - (int64_t)(best_j - state->gmax_j);
    if (drift < 0)
        drift = -drift;
    limit = (int64_t)params->zdrop + drift * params->e2;
    if (state->gmax - best > limit) {
        state->zdropped = 1;
        return 1;
    }
    return 0;
}

void rds_max_result(const rds_job_params *params, const rds_max_state *state,
                    rds_result *result, int last_d)
{
    memset(result, 0, sizeof(*result));
    result->gmax = (int32_t)state->gmax;
    result->gmax_i = state->gmax_i;
    result->gmax_j = state->gmax_j;
    result->mqe_ok = state->mqe_ok;
    result->mqe = state->mqe_ok ? (int32_t)state->mqe : 0;
    result->mqe_j = state->mqe_ok ? state->mqe_j : 0;
    result->mte_ok = state->mte_ok;
    result->mte = state->mte_ok ? (int32_t)state->mte : 0;
    result->mte_i = state->mte_ok ? state->mte_i : 0;
    result->cells = state->cells;
    result->term = state->zdropped ? RDS_TERM_ZDROP : RDS_TERM_END;
    result->cause = RDS_CAUSE_NONE;
    result->term_d = last_d;
    result->last_d_ok = last_d >= 0;
    result->last_d = last_d >= 0 ? last_d : 0;

    /* Pick the result score by mode */
    result->score = result->gmax;
    result->end_i = result->gmax_i;
    result->end_j = result->gmax_j;
    if (params->mode == RDS_MODE_GLOBAL && state->corner_ok) {
        result->score = (int32_t)state->corner;
        result->end_i = params->query_len;
        result->end_j = params->target_len;
    } else if (params->mode == RDS_MODE_EXTEND && state->mqe_ok &&
               state->mqe + params->bonus > state->gmax) {
        result->score = (int32_t)(state->mqe + params->bonus);
        result->end_i = params->query_len;
        result->end_j = state->mqe_j;
    }
    result->empty = result->end_i == 0 && result->end_j == 0;
}

void rds_ops_init(rds_ops *ops)
{
    memset(ops, 0, sizeof(*ops));
}

void rds_ops_free(rds_ops *ops)
{
    free(ops->op);
    free(ops->length);
    rds_ops_init(ops);
}

void rds_ops_push(rds_ops *ops, int op, int length)
{
    if (ops->count > 0 && ops->op[ops->count - 1] == op) {
        ops->length[ops->count - 1] += length;
        return;
    }
    if (ops->count == ops->size) {
        int size = ops->size ? ops->size * 2 : 64;

        ops->op = (int *)realloc(ops->op, (size_t)size * sizeof(int));
        ops->length = (int *)realloc(ops->length, (size_t)size * sizeof(int));
        if (!ops->op || !ops->length) {
            fprintf(stderr, "rds_model: out of memory\n");
            exit(2);
        }
        ops->size = size;
    }
    ops->op[ops->count] = op;
    ops->length[ops->count] = length;
    ops->count++;
}

int rds_ops_finish(rds_ops *ops, uint32_t **records)
{
    int k;
    int count = ops->count;
    uint32_t *out = (uint32_t *)malloc((size_t)(count ? count : 1) * sizeof(uint32_t));

    if (!out) {
        rds_ops_free(ops);
        return -1;
    }

    /* Reverse into alignment order */
    for (k = 0; k < count; k++) {
        int from = count - 1 - k;

        out[k] = ((uint32_t)ops->length[from] << 4) | (uint32_t)ops->op[from];
    }
    rds_ops_free(ops);
    *records = out;
    return count;
}

int rds_records_rescore(const rds_job_params *params, const rds_result *result,
                        const uint32_t *records, int count, int32_t *score)
{
    int k;
    int i;
    int j;
    int rows = 0;
    int cols = 0;
    int64_t total = 0;

    /* Find the start cell */
    for (k = 0; k < count; k++) {
        int op = (int)(records[k] & 15);
        int length = (int)(records[k] >> 4);

        if (length <= 0 || op > RDS_OP_D)
            return -1;
        if (op != RDS_OP_D)
            rows += length;
        if (op != RDS_OP_I)
            cols += length;
    }
    i = result->end_i - rows;
    j = result->end_j - cols;
    if (i < 0 || j < 0)
        return -1;
    if (params->mode != RDS_MODE_LOCAL && (i != 0 || j != 0))
        return -1;

    /* Score each run */
    for (k = 0; k < count; k++) {
        int op = (int)(records[k] & 15);
        int length = (int)(records[k] >> 4);
        int step;

        if (op == RDS_OP_M) {
            for (step = 0; step < length; step++) {
                i++;
                j++;
                total += rds_sub_score(params, params->query, params->target, i, j);
            }
        } else if (op == RDS_OP_I) {
            total -= rds_gap_cost(params, length);
            i += length;
        } else {
            total -= rds_gap_cost(params, length);
            j += length;
        }
    }

    if (params->mode == RDS_MODE_EXTEND && result->end_i == params->query_len &&
        result->mqe_ok && result->end_j == result->mqe_j &&
        (int64_t)result->mqe + params->bonus > result->gmax)
        total += params->bonus;
    *score = (int32_t)total;
    return 0;
}

int rds_records_format(const uint32_t *records, int count, char *text, size_t size)
{
    static const char letter[3] = {'M', 'I', 'D'};
    size_t used = 0;
    int k;

    if (size == 0)
        return -1;
    text[0] = 0;
    for (k = 0; k < count; k++) {
        int op = (int)(records[k] & 15);
        int written;

        if (op > RDS_OP_D)
            return -1;
        written = snprintf(text + used, size - used, "%u%c",
                           (unsigned)(records[k] >> 4), letter[op]);
        if (written < 0 || (size_t)written >= size - used)
            return -1;
        used += (size_t)written;
    }
    return 0;
}
