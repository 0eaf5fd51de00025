/* Core testbench reference */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/rds_model.h"
#include "../../model/rds_case.h"

/* Result fields, in the order of the testbench's field list */
enum {
    FIELD_SCORE,
    FIELD_END_I,
    FIELD_END_J,
    FIELD_GMAX,
    FIELD_GMAX_I,
    FIELD_GMAX_J,
    FIELD_MQE_OK,
    FIELD_MQE,
    FIELD_MQE_J,
    FIELD_MTE_OK,
    FIELD_MTE,
    FIELD_MTE_I,
    FIELD_TERM,
    FIELD_LAST_D_OK,
    FIELD_LAST_D,
    FIELD_CELLS,
    FIELD_TERM_D,
    FIELD_DIAGS,
    FIELD_CAUSE
};

/* Job features for the cover points */
#define FEATURE_RIGHT_RUN 0x1
#define FEATURE_DOWN_RUN 0x2
#define FEATURE_DIAG_TIE 0x4
#define FEATURE_GMAX_TIE 0x8
#define FEATURE_STEERED 0x10

static rds_job **jobs;
static int job_slots;
static char error_text[256];
static rds_case loaded_case;

static rds_job *job_of(int id)
{
    if (id < 0 || id >= job_slots)
        return NULL;
    return jobs[id];
}

const char *core_ref_error(void)
{
    return error_text;
}

/* Run one job; returns a handle, or -1 */
int core_ref_run(int mode, int alphabet, int width, int q1, int e1, int q2,
                 int e2, int zdrop_en, int zdrop, int bonus, int traceback,
                 int query_len, int target_len, const int *query,
                 const int *target, const int *sub)
{
    rds_job_params params;
    uint8_t *query_symbols;
    uint8_t *target_symbols;
    rds_job *job;
    int id;
    int k;

    rds_params_init(&params);
    params.mode = mode;
    params.alphabet = alphabet;
    params.width = width;
    params.q1 = q1;
    params.e1 = e1;
    params.q2 = q2;
    params.e2 = e2;
    params.zdrop_en = zdrop_en;
    params.zdrop = zdrop;
    params.bonus = bonus;
    params.traceback = traceback;
    params.query_len = query_len;
    params.target_len = target_len;
    for (k = 0; k < RDS_ALPHA * RDS_ALPHA; k++)
        params.sub[k / RDS_ALPHA][k % RDS_ALPHA] = (int8_t)sub[k];

    /* Copy the symbols, which the model keeps its own copy of */
    query_symbols = malloc((size_t)(query_len > 0 ? query_len : 1));
    target_symbols = malloc((size_t)(target_len > 0 ? target_len : 1));
    if (!query_symbols || !target_symbols) {
        free(query_symbols);
        free(target_symbols);
        snprintf(error_text, sizeof(error_text), "out of memory");
        return -1;
    }
    for (k = 0; k < query_len; k++)
        query_symbols[k] = (uint8_t)query[k];
    for (k = 0; k < target_len; k++)
        target_symbols[k] = (uint8_t)target[k];
    params.query = query_symbols;
    params.target = target_symbols;
    job = rds_job_run(&params, 0);
    free(query_symbols);
    free(target_symbols);
    if (!job) {
        snprintf(error_text, sizeof(error_text), "%s", rds_job_error());
        return -1;
    }

    /* Keep it in a free slot */
    for (id = 0; id < job_slots; id++)
        if (!jobs[id])
            break;
    if (id == job_slots) {
        int slots = job_slots ? 2 * job_slots : 64;
        rds_job **grown = realloc(jobs, (size_t)slots * sizeof(*jobs));

        if (!grown) {
            rds_job_free(job);
            snprintf(error_text, sizeof(error_text), "out of memory");
            return -1;
        }
        memset(grown + job_slots, 0, (size_t)(slots - job_slots) * sizeof(*jobs));
        jobs = grown;
        job_slots = slots;
    }
    jobs[id] = job;
    return id;
}

void core_ref_free(int id)
{
    rds_job *job = job_of(id);

    if (job) {
        rds_job_free(job);
        jobs[id] = NULL;
    }
}

int core_ref_field(int id, int field)
{
    rds_job *job = job_of(id);
    const rds_result *result;

    if (!job)
        return 0;
    result = rds_job_result(job);
    switch (field) {
    case FIELD_SCORE:
        return result->score;
    case FIELD_END_I:
        return result->end_i;
    case FIELD_END_J:
        return result->end_j;
    case FIELD_GMAX:
        return result->gmax;
    case FIELD_GMAX_I:
        return result->gmax_i;
    case FIELD_GMAX_J:
        return result->gmax_j;
    case FIELD_MQE_OK:
        return result->mqe_ok;
    case FIELD_MQE:
        return result->mqe;
    case FIELD_MQE_J:
        return result->mqe_j;
    case FIELD_MTE_OK:
        return result->mte_ok;
    case FIELD_MTE:
        return result->mte;
    case FIELD_MTE_I:
        return result->mte_i;
    case FIELD_TERM:
        return result->term;
    case FIELD_LAST_D_OK:
        return result->last_d_ok;
    case FIELD_LAST_D:
        return result->last_d;
    case FIELD_CELLS:
        return (int)result->cells;
    case FIELD_TERM_D:
        return result->term_d;
    case FIELD_DIAGS:
        return rds_job_diags(job);
    case FIELD_CAUSE:
        return result->cause;
    default:
        return 0;
    }
}

/* First anti-diagonal that needs query row index (row 1) or target column
 * index (row 0), or -1 when the band never holds it in the matrix */
int core_ref_need(int id, int row, int index)
{
    rds_job *job = job_of(id);

    if (!job)
        return -1;
    return row ? rds_job_row_need(job, index) : rds_job_col_need(job, index);
}

/* Mark a residue bad. The job traps where the model first needs a bad
 * residue, unless it terminates before. Returns the need, or -1. */
int core_ref_bad(int id, int row, int index)
{
    rds_job *job = job_of(id);
    int need = core_ref_need(id, row, index);
    int trap_at;

    if (!job || need < 0)
        return need;
    trap_at = rds_job_params_of(job)->trap_at;
    if (trap_at < 0 || need < trap_at) {
        if (rds_job_set_trap(job, need, RDS_CAUSE_WINDOW) != 0) {
            snprintf(error_text, sizeof(error_text), "%s", rds_job_error());
            return -2;
        }
    }
    return need;
}

int core_ref_lo(int id, int d)
{
    rds_job *job = job_of(id);

    return job ? rds_job_lo(job, d) : 0;
}

/* Expected bytes of one array of the group on anti-diagonal d; -1 where no
 * in-matrix cell sits on that PE. Returns the number of cells to compare. */
int core_ref_beat(int id, int d, int slice, int *expect, int *row)
{
    rds_job *job = job_of(id);
    const rds_job_params *params;
    int width;
    int lo;
    int count = 0;
    int pe;

    for (pe = 0; pe < 64; pe++) {
        expect[pe] = -1;
        row[pe] = 0;
    }
    if (!job || d < 0 || d >= rds_job_diags(job))
        return 0;
    params = rds_job_params_of(job);
    width = params->width;
    lo = rds_job_lo(job, d);
    for (pe = 0; pe < 64; pe++) {
        int residue = slice * 64 + pe;
        int offset = ((residue - lo) % width + width) % width;
        int i = lo + offset;
        int j = d + 2 - i;

        row[pe] = i;
        if (i < 1 || i > params->query_len || j < 1 || j > params->target_len)
            continue;
        expect[pe] = rds_job_dir(job, i, j);
        count++;
    }
    return count;
}

/* Features of the committed anti-diagonals, for the cover points */
int core_ref_features(int id)
{
    rds_job *job = job_of(id);
    const rds_job_params *params;
    const rds_result *result;
    int32_t gmax = 0;
    int features = 0;
    int right_run = 0;
    int down_run = 0;
    int width;
    int m;
    int n;
    int d;

    if (!job)
        return 0;
    params = rds_job_params_of(job);
    result = rds_job_result(job);
    if (!result->last_d_ok)
        return 0;
    width = params->width;
    m = params->query_len;
    n = params->target_len;
    for (d = 0; d <= result->last_d; d++) {
        int32_t best;
        int best_row;
        int ties = 0;
        int offset;

        /* Forced moves into d */
        if (d >= 1) {
            int lo_prev = rds_job_lo(job, d - 1);
            int forced_right = lo_prev + width - 1 >= m;
            int forced_down = !forced_right && d + 1 - lo_prev >= n;

            right_run = forced_right ? right_run + 1 : 0;
            down_run = forced_down ? down_run + 1 : 0;
            if (right_run >= 2)
                features |= FEATURE_RIGHT_RUN;
            if (down_run >= 2)
                features |= FEATURE_DOWN_RUN;
            if (!forced_right && !forced_down && d >= RDS_STEER_LAG) {
                int s = d - RDS_STEER_LAG;
                int lo_s = rds_job_lo(job, s);
                int32_t top;
                int32_t bottom;

                if (rds_job_computed(job, lo_s, s + 2 - lo_s) &&
                    rds_job_computed(job, lo_s + width - 1, s + 3 - lo_s - width) &&
                    rds_job_h(job, lo_s, s + 2 - lo_s, &top) == 0 &&
                    rds_job_h(job, lo_s + width - 1, s + 3 - lo_s - width, &bottom) == 0 &&
                    top != bottom)
                    features |= FEATURE_STEERED;
            }
        }

        /* Ties on the anti-diagonal and with the global maximum */
        if (rds_job_diag_max(job, d, &best, &best_row) != 0)
            continue;
        for (offset = 0; offset < width; offset++) {
            int i = rds_job_lo(job, d) + offset;
            int32_t h;

            if (rds_job_computed(job, i, d + 2 - i) &&
                rds_job_h(job, i, d + 2 - i, &h) == 0 && h == best)
                ties++;
        }
        if (ties >= 2)
            features |= FEATURE_DIAG_TIE;
        if (best > gmax)
            gmax = best;
        else if (best == gmax)
            features |= FEATURE_GMAX_TIE;
    }
    return features;
}

/* Directed case files */
int core_ref_case_load(const char *path)
{
    if (rds_case_read(path, &loaded_case, error_text, sizeof(error_text)) != 0)
        return -1;
    return 0;
}

const char *core_ref_case_name(void)
{
    return loaded_case.name;
}

int core_ref_case_param(int which)
{
    const rds_job_params *params = &loaded_case.params;

    switch (which) {
    case 0:
        return params->mode;
    case 1:
        return params->alphabet;
    case 2:
        return params->width;
    case 3:
        return params->q1;
    case 4:
        return params->e1;
    case 5:
        return params->q2;
    case 6:
        return params->e2;
    case 7:
        return params->zdrop_en;
    case 8:
        return params->zdrop;
    case 9:
        return params->bonus;
    case 10:
        return params->traceback;
    case 11:
        return params->query_len;
    case 12:
        return params->target_len;
    default:
        return 0;
    }
}

int core_ref_case_query(int index)
{
    return loaded_case.query[index];
}

int core_ref_case_target(int index)
{
    return loaded_case.target[index];
}

int core_ref_case_sub(int query_symbol, int target_symbol)
{
    return loaded_case.params.sub[query_symbol][target_symbol];
}
