/* Unbanded full DP */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model_int.h"

struct rds_full {
    rds_job_params params;
    int rows;
    int cols;
    int64_t *h;
    int64_t *gap[4];
    rds_result result;
    uint32_t *records;
    int num_records;
    int *path_i;
    int *path_j;
    int path_length;
    int path_size;
};

static size_t at(const rds_full *full, int i, int j)
{
    return (size_t)i * (size_t)(full->cols + 1) + (size_t)j;
}

static int64_t max64(int64_t a, int64_t b)
{
    return a > b ? a : b;
}

static int gap_open(const rds_job_params *p, int k)
{
    return (k & 1) ? p->q2 : p->q1;
}

static int gap_extend(const rds_job_params *p, int k)
{
    return (k & 1) ? p->e2 : p->e1;
}

/* Gap states are stored as E1 E2 F1 F2 */
static void fill(rds_full *full)
{
    const rds_job_params *p = &full->params;
    int local = p->mode == RDS_MODE_LOCAL;
    int i;
    int j;
    int k;

    for (i = 0; i <= full->rows; i++) {
        for (j = 0; j <= full->cols; j++) {
            size_t here = at(full, i, j);
            int64_t best;

            if (i == 0 || j == 0) {
                full->h[here] = rds_boundary_h(p, i, j);
                for (k = 0; k < 4; k++)
                    full->gap[k][here] = RDS_NEG_INF;
                continue;
            }
            for (k = 0; k < 2; k++) {
                int q = gap_open(p, k);
                int e = gap_extend(p, k);
                size_t up = at(full, i - 1, j);
                size_t left = at(full, i, j - 1);

                full->gap[k][here] = max64(full->h[up] - q - e, full->gap[k][up] - e);
                full->gap[2 + k][here] =
                    max64(full->h[left] - q - e, full->gap[2 + k][left] - e);
            }
            best = full->h[at(full, i - 1, j - 1)] +
                   rds_sub_score(p, p->query, p->target, i, j);
            for (k = 0; k < 4; k++)
                best = max64(best, full->gap[k][here]);
            if (local)
                best = max64(best, 0);
            full->h[here] = best;
        }
    }
}

static int origin_of(const rds_full *full, int i, int j)
{
    const rds_job_params *p = &full->params;
    size_t here = at(full, i, j);
    int64_t h = full->h[here];

    if (p->mode == RDS_MODE_LOCAL && h == 0)
        return RDS_ORIGIN_ZERO;
    if (full->h[at(full, i - 1, j - 1)] + rds_sub_score(p, p->query, p->target, i, j) == h)
        return RDS_ORIGIN_DIAG;
    if (full->gap[0][here] == h)
        return RDS_ORIGIN_E1;
    if (full->gap[2][here] == h)
        return RDS_ORIGIN_F1;
    if (full->gap[1][here] == h)
        return RDS_ORIGIN_E2;
    return RDS_ORIGIN_F2;
}

/* Gap k of the cell below or to the right extends this cell's gap */
static int extends(const rds_full *full, int i, int j, int k)
{
    size_t here = at(full, i, j);

    return full->gap[k][here] - gap_extend(&full->params, k) >
           full->h[here] - gap_open(&full->params, k) - gap_extend(&full->params, k);
}

int rds_full_dir(const rds_full *full, int i, int j)
{
    int byte;

    if (i < 1 || j < 1 || i > full->rows || j > full->cols)
        return -1;
    byte = origin_of(full, i, j);
    if (extends(full, i, j, 0))
        byte |= RDS_DIR_EXT_X1;
    if (extends(full, i, j, 2))
        byte |= RDS_DIR_EXT_Y1;
    if (extends(full, i, j, 1))
        byte |= RDS_DIR_EXT_X2;
    if (extends(full, i, j, 3))
        byte |= RDS_DIR_EXT_Y2;
    return byte;
}

static void path_push(rds_full *full, int i, int j)
{
    if (full->path_length == full->path_size) {
        int size = full->path_size ? full->path_size * 2 : 256;

        full->path_i = (int *)realloc(full->path_i, (size_t)size * sizeof(int));
        full->path_j = (int *)realloc(full->path_j, (size_t)size * sizeof(int));
        if (!full->path_i || !full->path_j) {
            fprintf(stderr, "rds_model: out of memory\n");
            exit(2);
        }
        full->path_size = size;
    }
    full->path_i[full->path_length] = i;
    full->path_j[full->path_length] = j;
    full->path_length++;
}

/* Walk back on absolute scores */
static int walk(rds_full *full)
{
    const rds_job_params *p = &full->params;
    rds_ops ops;
    int i = full->result.end_i;
    int j = full->result.end_j;
    int state = -1;
    int on_zero = 0;

    rds_ops_init(&ops);
    path_push(full, i, j);
    while (i > 0 && j > 0) {
        if (state < 0) {
            int origin = origin_of(full, i, j);

            if (origin == RDS_ORIGIN_ZERO) {
                on_zero = 1;
                break;
            }
            if (origin == RDS_ORIGIN_DIAG) {
                rds_ops_push(&ops, RDS_OP_M, 1);
                i--;
                j--;
                path_push(full, i, j);
                continue;
            }
            state = origin == RDS_ORIGIN_E1 ? 0 : origin == RDS_ORIGIN_E2 ? 1
                  : origin == RDS_ORIGIN_F1 ? 2 : 3;
        }
        if (state < 2) {
            rds_ops_push(&ops, RDS_OP_I, 1);
            i--;
            path_push(full, i, j);
            if (i > 0 && !extends(full, i, j, state))
                state = -1;
        } else {
            rds_ops_push(&ops, RDS_OP_D, 1);
            j--;
            path_push(full, i, j);
            if (j > 0 && !extends(full, i, j, state))
                state = -1;
        }
    }
    if (!on_zero && p->mode != RDS_MODE_LOCAL) {
        if (i > 0)
            rds_ops_push(&ops, RDS_OP_I, i);
        if (j > 0)
            rds_ops_push(&ops, RDS_OP_D, j);
        i = 0;
        j = 0;
    }
    full->result.start_i = i;
    full->result.start_j = j;
    full->num_records = rds_ops_finish(&ops, &full->records);
    return full->num_records < 0 ? -1 : 0;
}

rds_full *rds_full_run(const rds_job_params *params)
{
    rds_full *full = (rds_full *)calloc(1, sizeof(*full));
    rds_max_state state;
    size_t cells;
    int d;
    int k;
    int last = -1;

    if (!full)
        return NULL;
    full->params = *params;
    full->rows = params->query_len;
    full->cols = params->target_len;
    cells = (size_t)(full->rows + 1) * (size_t)(full->cols + 1);
    full->h = (int64_t *)malloc(cells * sizeof(int64_t));
    for (k = 0; k < 4; k++)
        full->gap[k] = (int64_t *)malloc(cells * sizeof(int64_t));
    if (!full->h || !full->gap[0] || !full->gap[1] || !full->gap[2] || !full->gap[3]) {
        rds_full_free(full);
        return NULL;
    }
    fill(full);

    /* Apply maxima by anti-diagonal */
    rds_max_init(&state);
    for (d = 0; d <= full->rows + full->cols - 2; d++) {
        int i;
        int first = d + 2 - full->cols > 1 ? d + 2 - full->cols : 1;
        int final = d + 1 < full->rows ? d + 1 : full->rows;
        int64_t best = 0;
        int best_i = 0;

        for (i = first; i <= final; i++) {
            int j = d + 2 - i;
            int64_t h = full->h[at(full, i, j)];

            state.cells++;
            if (i == first || h > best) {
                best = h;
                best_i = i;
            }
            if (i == full->rows && (!state.mqe_ok || h > state.mqe)) {
                state.mqe = h;
                state.mqe_j = j;
                state.mqe_ok = 1;
            }
            if (j == full->cols && (!state.mte_ok || h > state.mte)) {
                state.mte = h;
                state.mte_i = i;
                state.mte_ok = 1;
            }
            if (i == full->rows && j == full->cols) {
                state.corner = h;
                state.corner_ok = 1;
            }
        }
        last = d;
        if (rds_max_step(params, &state, d, best, best_i, d + 2 - best_i))
            break;
    }
    rds_max_result(params, &state, &full->result, last);

    if (!full->result.empty && walk(full) != 0) {
        rds_full_free(full);
        return NULL;
    }
    return full;
}

void rds_full_free(rds_full *full)
{
    int k;

    if (!full)
        return;
    free(full->h);
    for (k = 0; k < 4; k++)
        free(full->gap[k]);
    free(full->records);
    free(full->path_i);
    free(full->path_j);
    free(full);
}

const rds_result *rds_full_result(const rds_full *full)
{
    return &full->result;
}

int32_t rds_full_h(const rds_full *full, int i, int j)
{
    return (int32_t)full->h[at(full, i, j)];
}

int rds_full_num_records(const rds_full *full)
{
    return full->num_records;
}

uint32_t rds_full_record(const rds_full *full, int index)
{
    if (index < 0 || index >= full->num_records)
        return 0;
    return full->records[index];
}

int rds_full_path_length(const rds_full *full)
{
    return full->path_length;
}

void rds_full_path_cell(const rds_full *full, int index, int *i, int *j)
{
    *i = full->path_i[index];
    *j = full->path_j[index];
}
