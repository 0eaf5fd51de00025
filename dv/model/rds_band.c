/* Banded job */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model.h"
#include "rds_model_int.h"

typedef struct {
    int u;
    int v;
    int x1;
    int x2;
    int y1;
    int y2;
} lanes;

struct rds_job {
    rds_job_params params;
    uint8_t *query;
    uint8_t *target;
    int width;
    int diags;
    int32_t *lo;
    uint8_t *move;
    int32_t *h;
    uint8_t *dir;
    rds_result result;
    uint32_t *records;
    int num_records;
    int stop_d;
    int32_t *row_need;
    int32_t *col_need;
    int check_lanes;
    long check_errors;
    long checked_cells;
    long case_cells[RDS_CELL_CASES];
    long case_zero[RDS_CELL_CASES];
    char check_message[256];
};

static char job_error[256];

const char *rds_job_error(void)
{
    return job_error;
}

void rds_params_init(rds_job_params *params)
{
    memset(params, 0, sizeof(*params));
    params->mode = RDS_MODE_GLOBAL;
    params->alphabet = RDS_ALPHA_DNA2;
    params->width = 64;
    params->trap_at = -1;
}

void rds_params_set_simple(rds_job_params *params, int match, int mismatch)
{
    int a;
    int b;

    for (a = 0; a < RDS_ALPHA; a++)
        for (b = 0; b < RDS_ALPHA; b++)
            params->sub[a][b] = (int8_t)(a == b ? match : mismatch);
}

int32_t rds_gap_cost(const rds_job_params *params, int length)
{
    int32_t one;
    int32_t two;

    if (length <= 0)
        return 0;
    one = params->q1 + (int32_t)length * params->e1;
    two = params->q2 + (int32_t)length * params->e2;
    return one < two ? one : two;
}

int64_t rds_boundary_h(const rds_job_params *params, int i, int j)
{
    if (params->mode == RDS_MODE_LOCAL || (i == 0 && j == 0))
        return 0;
    return -(int64_t)rds_gap_cost(params, i > j ? i : j);
}

int rds_sub_score(const rds_job_params *params, const uint8_t *query,
                  const uint8_t *target, int i, int j)
{
    return params->sub[query[i - 1]][target[j - 1]];
}

/* Band geometry */
static int lo_at(const rds_job *job, int d)
{
    if (d < 0)
        d = 0;
    return job->lo[d];
}

static int band_holds(const rds_job *job, int i, int j)
{
    int d = i + j - 2;
    int lo;

    if (i < 0 || j < 0 || d >= job->diags)
        return 0;
    lo = lo_at(job, d);
    return i >= lo && i <= lo + job->width - 1;
}

static int in_matrix(const rds_job *job, int i, int j)
{
    return i >= 1 && i <= job->params.query_len && j >= 1 &&
           j <= job->params.target_len;
}

static int64_t h_at(const rds_job *job, int i, int j)
{
    int d;

    if (!band_holds(job, i, j))
        return RDS_NEG_INF;
    if (i == 0 || j == 0)
        return rds_boundary_h(&job->params, i, j);
    d = i + j - 2;
    return job->h[(size_t)d * job->width + (size_t)(i - lo_at(job, d))];
}

static int sat(int64_t value)
{
    if (value <= RDS_NEG_INF / 2)
        return RDS_SAT_MAX;
    if (value > RDS_SAT_MAX)
        return RDS_SAT_MAX;
    return (int)value;
}

static int64_t max64(int64_t a, int64_t b)
{
    return a > b ? a : b;
}

static int64_t clip(int64_t value)
{
    return value <= RDS_NEG_INF / 2 ? RDS_NEG_INF : value;
}

/* Lanes of boundary cells */
static lanes boundary_lanes(const rds_job *job, int i, int j)
{
    const rds_job_params *p = &job->params;
    lanes out;

    out.u = 0;
    out.v = 0;
    out.x1 = -p->q1 - p->e1;
    out.x2 = -p->q2 - p->e2;
    out.y1 = -p->q1 - p->e1;
    out.y2 = -p->q2 - p->e2;
    if (i == 0 && j >= 1)
        out.v = (int)(rds_boundary_h(p, 0, j) - rds_boundary_h(p, 0, j - 1));
    if (j == 0 && i >= 1)
        out.u = (int)(rds_boundary_h(p, i, 0) - rds_boundary_h(p, i - 1, 0));
    return out;
}

static void note_error(rds_job *job, const char *text, int i, int j)
{
    if (job->check_errors == 0)
        snprintf(job->check_message, sizeof(job->check_message),
                 "%s at cell (%d, %d)", text, i, j);
    job->check_errors++;
}

static int lane_ok(int value)
{
    return value >= RDS_LANE_MIN && value <= RDS_LANE_MAX;
}

static int gap_ok(int value)
{
    return value >= RDS_LANE_MIN && value <= 0;
}

/* Choose the move into anti-diagonal d */
static int choose_move(const rds_job *job, int d)
{
    int m = job->params.query_len;
    int n = job->params.target_len;
    int w = job->width;
    int prev = job->lo[d - 1];

    if (prev + w - 1 >= m)
        return RDS_MOVE_RIGHT;
    if (d + 1 - prev >= n)
        return RDS_MOVE_DOWN;
    if (d >= RDS_STEER_LAG) {
        int s = d - RDS_STEER_LAG;
        int top_i = job->lo[s];
        int top_j = s + 2 - top_i;
        int bottom_i = top_i + w - 1;
        int bottom_j = s + 2 - bottom_i;

        if (in_matrix(job, top_i, top_j) && in_matrix(job, bottom_i, bottom_j)) {
            int64_t top = h_at(job, top_i, top_j);
            int64_t bottom = h_at(job, bottom_i, bottom_j);

            if (top > bottom)
                return RDS_MOVE_RIGHT;
            if (bottom > top)
                return RDS_MOVE_DOWN;
        }
    }
    return (d & 1) ? RDS_MOVE_DOWN : RDS_MOVE_RIGHT;
}

/* Compare masks with the top and bottom cell rules */
static void check_masks(rds_job *job, int d, int offset, int i, int j,
                        int up_ok, int left_ok, int diag_ok)
{
    int w = job->width;
    int now = d >= 1 ? job->move[d] : -1;
    int before = d >= 2 ? job->move[d - 1] : -1;
    int up_masked = offset == 0 && now == RDS_MOVE_RIGHT;
    int left_masked = offset == w - 1 && now == RDS_MOVE_DOWN;
    int diag_masked = (offset == 0 && now == RDS_MOVE_RIGHT &&
                       before == RDS_MOVE_RIGHT) ||
                      (offset == w - 1 && now == RDS_MOVE_DOWN &&
                       before == RDS_MOVE_DOWN);

    if (up_ok == up_masked || left_ok == left_masked || diag_ok == diag_masked)
        note_error(job, "mask differs from the edge rule", i, j);
}

/* Recompute one cell from lanes and compare */
static void check_cell(rds_job *job, int d, int offset, int i, int j,
                       const lanes *prev, const lanes *mine, int byte,
                       int64_t h)
{
    const rds_job_params *p = &job->params;
    int prev_lo = lo_at(job, d - 1);
    int up_ok = band_holds(job, i - 1, j);
    int left_ok = band_holds(job, i, j - 1);
    int diag_ok = band_holds(job, i - 1, j - 1);
    int local = p->mode == RDS_MODE_LOCAL;
    lanes up;
    lanes left;
    lanes out;
    int out_dir = 0;
    int diag_sat = 0;
    int up_base_sat = 0;
    int left_base_sat = 0;
    int rc;
    int kind;

    job->checked_cells++;
    check_masks(job, d, offset, i, j, up_ok, left_ok, diag_ok);

    memset(&up, 0, sizeof(up));
    memset(&left, 0, sizeof(left));
    if (up_ok)
        up = (i - 1 == 0) ? boundary_lanes(job, 0, j) : prev[i - 1 - prev_lo];
    if (left_ok)
        left = (j - 1 == 0) ? boundary_lanes(job, i, 0) : prev[i - prev_lo];
    if (local) {
        diag_sat = sat(h_at(job, i - 1, j - 1));
        up_base_sat = sat(h_at(job, i - 2, j));
        left_base_sat = sat(h_at(job, i, j - 2));
    }

    rc = rds_model_cell(p->mode, p->q1, p->e1, p->q2, p->e2,
                        rds_sub_score(p, job->query, job->target, i, j),
                        up_ok, left_ok, diag_ok,
                        up.v, up.x1, up.x2, up.u,
                        left.u, left.y1, left.y2, left.v,
                        diag_sat, up_base_sat, left_base_sat,
                        &out.u, &out.v, &out.x1, &out.y1, &out.x2, &out.y2,
                        &out_dir);
    if (rc != 0) {
        note_error(job, "no cell case for the masks", i, j);
        return;
    }
    kind = !diag_ok ? (up_ok ? 3 : 4) : !up_ok ? 1 : !left_ok ? 2 : 0;
    job->case_cells[kind]++;
    if ((out_dir & 7) == RDS_ORIGIN_ZERO)
        job->case_zero[kind]++;
    if (out.u != mine->u || out.v != mine->v || out.x1 != mine->x1 ||
        out.x2 != mine->x2 || out.y1 != mine->y1 || out.y2 != mine->y2)
        note_error(job, "difference lanes differ from the absolute DP", i, j);
    if (out_dir != byte)
        note_error(job, "direction byte differs from the absolute DP", i, j);
    if (!lane_ok(mine->u) || !lane_ok(mine->v) || !gap_ok(mine->x1) ||
        !gap_ok(mine->x2) || !gap_ok(mine->y1) || !gap_ok(mine->y2))
        note_error(job, "lane out of range", i, j);

    /* Rebuild the absolute score as the PE carries it */
    if (left_ok) {
        if (h_at(job, i, j - 1) + out.v != h)
            note_error(job, "score from the left lane differs", i, j);
    } else if (h_at(job, i - 1, j) + out.u != h) {
        note_error(job, "score from the up lane differs", i, j);
    }
}

/* Walk back from the end cell */
static int job_traceback(rds_job *job)
{
    const rds_job_params *p = &job->params;
    rds_ops ops;
    int i = job->result.end_i;
    int j = job->result.end_j;
    int state = RDS_ORIGIN_DIAG;
    int stopped_on_zero = 0;

    rds_ops_init(&ops);
    while (i > 0 && j > 0) {
        int byte = rds_job_dir(job, i, j);

        if (byte < 0) {
            snprintf(job_error, sizeof(job_error),
                     "traceback left the band at (%d, %d)", i, j);
            rds_ops_free(&ops);
            return -1;
        }
        if (state == RDS_ORIGIN_DIAG) {
            int origin = byte & 7;

            if (origin == RDS_ORIGIN_ZERO) {
                stopped_on_zero = 1;
                break;
            }
            if (origin == RDS_ORIGIN_DIAG) {
                rds_ops_push(&ops, RDS_OP_M, 1);
                i--;
                j--;
                continue;
            }
            state = origin;
        }
        if (state == RDS_ORIGIN_E1 || state == RDS_ORIGIN_E2) {
            int bit = state == RDS_ORIGIN_E1 ? RDS_DIR_EXT_X1 : RDS_DIR_EXT_X2;

            rds_ops_push(&ops, RDS_OP_I, 1);
            i--;
            if (i > 0 && !(rds_job_dir(job, i, j) & bit))
                state = RDS_ORIGIN_DIAG;
        } else {
            int bit = state == RDS_ORIGIN_F1 ? RDS_DIR_EXT_Y1 : RDS_DIR_EXT_Y2;

            rds_ops_push(&ops, RDS_OP_D, 1);
            j--;
            if (j > 0 && !(rds_job_dir(job, i, j) & bit))
                state = RDS_ORIGIN_DIAG;
        }
    }
    if (!stopped_on_zero && p->mode != RDS_MODE_LOCAL) {
        if (i > 0)
            rds_ops_push(&ops, RDS_OP_I, i);
        if (j > 0)
            rds_ops_push(&ops, RDS_OP_D, j);
        i = 0;
        j = 0;
    }
    job->result.start_i = i;
    job->result.start_j = j;
    job->num_records = rds_ops_finish(&ops, &job->records);
    return job->num_records < 0 ? -1 : 0;
}

static int check_params(const rds_job_params *p)
{
    int limit = p->alphabet == RDS_ALPHA_DNA2 ? RDS_DNA_MAX_LEN : RDS_PROT_MAX_LEN;

    if (p->width != 64 && p->width != 128 && p->width != 256)
        return -1;
    if (p->mode < RDS_MODE_GLOBAL || p->mode > RDS_MODE_LOCAL)
        return -1;
    if (p->query_len < 1 || p->target_len < 1 || p->query_len > limit ||
        p->target_len > limit)
        return -1;
    if (p->q1 < 0 || p->q1 > 63 || p->e1 < 0 || p->e1 > 63 || p->q2 < 0 ||
        p->q2 > 63 || p->e2 < 0 || p->e2 > 63)
        return -1;
    return 0;
}

static uint8_t *copy_symbols(const uint8_t *from, int length, int alphabet)
{
    uint8_t *to = (uint8_t *)malloc((size_t)length);
    int k;
    uint8_t mask = alphabet == RDS_ALPHA_DNA2 ? 3 : 31;

    if (!to)
        return NULL;
    for (k = 0; k < length; k++)
        to[k] = from[k] & mask;
    return to;
}

void rds_job_free(rds_job *job)
{
    if (!job)
        return;
    free(job->query);
    free(job->target);
    free(job->lo);
    free(job->move);
    free(job->h);
    free(job->dir);
    free(job->records);
    free(job->row_need);
    free(job->col_need);
    free(job);
}

/* Apply the maximum and termination rules to anti-diagonal d */
static int job_update(rds_job *job, rds_max_state *state, int d)
{
    const rds_job_params *p = &job->params;
    int lo = job->lo[d];
    int offset;
    int found = 0;
    int64_t best = 0;
    int best_i = 0;
    int m = p->query_len;
    int n = p->target_len;

    for (offset = 0; offset < job->width; offset++) {
        int i = lo + offset;
        int j = d + 2 - i;
        int64_t h;

        if (!in_matrix(job, i, j))
            continue;
        h = job->h[(size_t)d * job->width + (size_t)offset];
        state->cells++;
        if (!found || h > best) {
            best = h;
            best_i = i;
            found = 1;
        }
        if (i == m && (!state->mqe_ok || h > state->mqe)) {
            state->mqe = h;
            state->mqe_j = j;
            state->mqe_ok = 1;
        }
        if (j == n && (!state->mte_ok || h > state->mte)) {
            state->mte = h;
            state->mte_i = i;
            state->mte_ok = 1;
        }
        if (i == m && j == n) {
            state->corner = h;
            state->corner_ok = 1;
        }
    }
    if (!found) {
        snprintf(job_error, sizeof(job_error),
                 "anti-diagonal %d holds no matrix cell", d);
        return -1;
    }
    return rds_max_step(p, state, d, best, best_i, d + 2 - best_i);
}

/* Settle traps, maxima, result and records */
static int job_finish(rds_job *job)
{
    const rds_job_params *p = &job->params;
    rds_max_state state;
    int depth = p->tb_depth > 0 ? p->tb_depth : RDS_TB_DEPTH;
    int trap_d = -1;
    int trap_cause = RDS_CAUSE_NONE;
    int d;

    free(job->records);
    job->records = NULL;
    job->num_records = 0;

    /* Lower cause code wins on one anti-diagonal */
    if (p->traceback && job->stop_d >= depth) {
        trap_d = depth;
        trap_cause = RDS_CAUSE_TB_DEPTH;
    }
    if (p->trap_at >= 0 && p->trap_at <= job->stop_d &&
        (trap_d < 0 || p->trap_at < trap_d ||
         (p->trap_at == trap_d && p->trap_cause < trap_cause))) {
        trap_d = p->trap_at;
        trap_cause = p->trap_cause;
    }

    rds_max_init(&state);
    if (trap_d >= 0) {
        for (d = 0; d < trap_d; d++)
            if (job_update(job, &state, d) < 0)
                return -1;
        rds_max_result(p, &state, &job->result, trap_d - 1);
        job->result.term = RDS_TERM_TRAP;
        job->result.cause = trap_cause;
        job->result.term_d = trap_d;
        job->result.score = job->result.gmax;
        job->result.end_i = job->result.gmax_i;
        job->result.end_j = job->result.gmax_j;
        job->result.empty = job->result.end_i == 0 && job->result.end_j == 0;
        return 0;
    }

    for (d = 0; d <= job->stop_d; d++)
        if (job_update(job, &state, d) < 0)
            return -1;
    rds_max_result(p, &state, &job->result, job->stop_d);
    if (p->traceback && !job->result.empty)
        return job_traceback(job);
    return 0;
}

int rds_job_set_trap(rds_job *job, int d, int cause)
{
    job->params.trap_at = d;
    job->params.trap_cause = cause;
    return job_finish(job);
}

/* First anti-diagonal that needs each query row and target column */
static int job_needs(rds_job *job)
{
    int m = job->params.query_len;
    int n = job->params.target_len;
    int d;
    int k;

    if (job->row_need)
        return 0;
    job->row_need = (int32_t *)malloc((size_t)(m + 1) * sizeof(int32_t));
    job->col_need = (int32_t *)malloc((size_t)(n + 1) * sizeof(int32_t));
    if (!job->row_need || !job->col_need)
        return -1;
    for (k = 0; k <= m; k++)
        job->row_need[k] = -1;
    for (k = 0; k <= n; k++)
        job->col_need[k] = -1;
    for (d = 0; d < job->diags; d++) {
        int offset;

        for (offset = 0; offset < job->width; offset++) {
            int i = job->lo[d] + offset;
            int j = d + 2 - i;

            if (!in_matrix(job, i, j))
                continue;
            if (job->row_need[i] < 0)
                job->row_need[i] = d;
            if (job->col_need[j] < 0)
                job->col_need[j] = d;
        }
    }
    return 0;
}

int rds_job_row_need(rds_job *job, int i)
{
    if (i < 1 || i > job->params.query_len || job_needs(job) != 0)
        return -1;
    return job->row_need[i];
}

int rds_job_col_need(rds_job *job, int j)
{
    if (j < 1 || j > job->params.target_len || job_needs(job) != 0)
        return -1;
    return job->col_need[j];
}

rds_job *rds_job_run(const rds_job_params *params, int check_lanes)
{
    rds_job *job;
    rds_max_state state;
    lanes *prev_lanes = NULL;
    lanes *cur_lanes = NULL;
    int64_t *prev_gap = NULL;
    int64_t *cur_gap = NULL;
    int m = params->query_len;
    int n = params->target_len;
    int w;
    int d;
    int stop_d = -1;
    size_t cells;

    job_error[0] = 0;
    if (check_params(params) != 0) {
        snprintf(job_error, sizeof(job_error), "job parameters out of range");
        return NULL;
    }

    job = (rds_job *)calloc(1, sizeof(*job));
    if (!job)
        return NULL;
    job->params = *params;
    job->width = w = params->width;
    job->diags = m + n - 1;
    job->check_lanes = check_lanes;
    job->query = copy_symbols(params->query, m, params->alphabet);
    job->target = copy_symbols(params->target, n, params->alphabet);
    job->params.query = job->query;
    job->params.target = job->target;
    cells = (size_t)job->diags * (size_t)w;
    job->lo = (int32_t *)calloc((size_t)job->diags, sizeof(int32_t));
    job->move = (uint8_t *)calloc((size_t)job->diags, 1);
    job->h = (int32_t *)calloc(cells, sizeof(int32_t));
    job->dir = (uint8_t *)calloc(cells, 1);
    prev_lanes = (lanes *)calloc((size_t)w, sizeof(lanes));
    cur_lanes = (lanes *)calloc((size_t)w, sizeof(lanes));
    prev_gap = (int64_t *)calloc((size_t)w * 4, sizeof(int64_t));
    cur_gap = (int64_t *)calloc((size_t)w * 4, sizeof(int64_t));
    if (!job->query || !job->target || !job->lo || !job->move || !job->h ||
        !job->dir || !prev_lanes || !cur_lanes || !prev_gap || !cur_gap) {
        snprintf(job_error, sizeof(job_error), "out of memory");
        goto fail;
    }

    /* Sweep every anti-diagonal so the band path is known past termination */
    rds_max_init(&state);
    for (d = 0; d < job->diags; d++) {
        int lo;
        int prev_lo = d > 0 ? job->lo[d - 1] : 0;
        int offset;
        lanes *swap_lanes;
        int64_t *swap_gap;

        if (d == 0) {
            job->lo[0] = 2 - w / 2;
        } else {
            job->move[d] = (uint8_t)choose_move(job, d);
            job->lo[d] = prev_lo + (job->move[d] == RDS_MOVE_DOWN ? 1 : 0);
        }
        lo = job->lo[d];

        for (offset = 0; offset < w; offset++) {
            int i = lo + offset;
            int j = d + 2 - i;
            int64_t up;
            int64_t left;
            int64_t diag;
            int64_t gap[4];
            int64_t cand[6];
            int64_t h;
            int valid[6];
            int origin[6] = {RDS_ORIGIN_ZERO, RDS_ORIGIN_DIAG, RDS_ORIGIN_E1,
                             RDS_ORIGIN_F1, RDS_ORIGIN_E2, RDS_ORIGIN_F2};
            int byte = 0;
            int k;
            int chosen = -1;
            lanes *mine = &cur_lanes[offset];

            if (!in_matrix(job, i, j))
                continue;

            /* Read neighbours */
            up = h_at(job, i - 1, j);
            left = h_at(job, i, j - 1);
            diag = h_at(job, i - 1, j - 1);

            /* Gap states, E1 E2 F1 F2 */
            for (k = 0; k < 2; k++) {
                int q = k == 0 ? params->q1 : params->q2;
                int e = k == 0 ? params->e1 : params->e2;
                int64_t up_gap = RDS_NEG_INF;
                int64_t left_gap = RDS_NEG_INF;

                if (i - 1 >= 1 && band_holds(job, i - 1, j))
                    up_gap = prev_gap[(size_t)(i - 1 - prev_lo) * 4 + k];
                if (j - 1 >= 1 && band_holds(job, i, j - 1))
                    left_gap = prev_gap[(size_t)(i - prev_lo) * 4 + 2 + k];
                gap[k] = clip(max64(up - q - e, up_gap - e));
                gap[2 + k] = clip(max64(left - q - e, left_gap - e));
            }

            /* Candidates in tie order */
            cand[0] = 0;
            valid[0] = params->mode == RDS_MODE_LOCAL;
            cand[1] = clip(diag + rds_sub_score(params, job->query, job->target, i, j));
            cand[2] = gap[0];
            cand[3] = gap[2];
            cand[4] = gap[1];
            cand[5] = gap[3];
            h = RDS_NEG_INF;
            for (k = 0; k < 6; k++) {
                if (k > 0)
                    valid[k] = cand[k] > RDS_NEG_INF / 2;
                if (valid[k] && (chosen < 0 || cand[k] > h)) {
                    h = cand[k];
                    chosen = k;
                }
            }
            if (chosen < 0) {
                snprintf(job_error, sizeof(job_error),
                         "cell (%d, %d) has no neighbour in band", i, j);
                goto fail;
            }
            byte = origin[chosen];

            /* Extend bits and lanes */
            for (k = 0; k < 2; k++) {
                int q = k == 0 ? params->q1 : params->q2;
                int e = k == 0 ? params->e1 : params->e2;
                int64_t down_next = max64(h - q - e, gap[k] - e);
                int64_t right_next = max64(h - q - e, gap[2 + k] - e);

                if (gap[k] - h > -q)
                    byte |= k == 0 ? RDS_DIR_EXT_X1 : RDS_DIR_EXT_X2;
                if (gap[2 + k] - h > -q)
                    byte |= k == 0 ? RDS_DIR_EXT_Y1 : RDS_DIR_EXT_Y2;
                if (k == 0) {
                    mine->x1 = (int)(down_next - h);
                    mine->y1 = (int)(right_next - h);
                } else {
                    mine->x2 = (int)(down_next - h);
                    mine->y2 = (int)(right_next - h);
                }
                cur_gap[(size_t)offset * 4 + k] = gap[k];
                cur_gap[(size_t)offset * 4 + 2 + k] = gap[2 + k];
            }
            mine->u = up > RDS_NEG_INF / 2 ? (int)(h - up) : 0;
            mine->v = left > RDS_NEG_INF / 2 ? (int)(h - left) : 0;

            job->h[(size_t)d * w + (size_t)offset] = (int32_t)h;
            job->dir[(size_t)d * w + (size_t)offset] = (uint8_t)byte;

            if (check_lanes)
                check_cell(job, d, offset, i, j, prev_lanes, mine, byte, h);
        }

        /* Apply maxima and termination until the job stops */
        if (stop_d < 0) {
            int rc = job_update(job, &state, d);

            if (rc < 0)
                goto fail;
            if (rc > 0 || d == job->diags - 1)
                stop_d = d;
        }

        swap_lanes = prev_lanes;
        prev_lanes = cur_lanes;
        cur_lanes = swap_lanes;
        swap_gap = prev_gap;
        prev_gap = cur_gap;
        cur_gap = swap_gap;
    }

    if (!band_holds(job, m, n)) {
        snprintf(job_error, sizeof(job_error), "last cell left the band");
        goto fail;
    }
    job->stop_d = stop_d;
    if (job_finish(job) != 0)
        goto fail;

    free(prev_lanes);
    free(cur_lanes);
    free(prev_gap);
    free(cur_gap);
    return job;

fail:
    free(prev_lanes);
    free(cur_lanes);
    free(prev_gap);
    free(cur_gap);
    rds_job_free(job);
    return NULL;
}

/* Accessors */
const rds_result *rds_job_result(const rds_job *job)
{
    return &job->result;
}

const rds_job_params *rds_job_params_of(const rds_job *job)
{
    return &job->params;
}

int rds_job_diags(const rds_job *job)
{
    return job->diags;
}

int rds_job_lo(const rds_job *job, int d)
{
    if (d < 0 || d >= job->diags)
        return 0;
    return job->lo[d];
}

int rds_job_move(const rds_job *job, int d)
{
    if (d < 1 || d >= job->diags)
        return -1;
    return job->move[d];
}

int rds_job_in_band(const rds_job *job, int i, int j)
{
    return band_holds(job, i, j);
}

int rds_job_computed(const rds_job *job, int i, int j)
{
    return in_matrix(job, i, j) && band_holds(job, i, j);
}

int rds_job_h(const rds_job *job, int i, int j, int32_t *value)
{
    int64_t h = h_at(job, i, j);

    if (h <= RDS_NEG_INF / 2)
        return -1;
    *value = (int32_t)h;
    return 0;
}

int rds_job_dir(const rds_job *job, int i, int j)
{
    int d = i + j - 2;

    if (!rds_job_computed(job, i, j))
        return -1;
    return job->dir[(size_t)d * job->width + (size_t)(i - job->lo[d])];
}

int rds_job_diag_max(const rds_job *job, int d, int32_t *value, int *row)
{
    int offset;
    int found = 0;

    if (d < 0 || d >= job->diags)
        return -1;
    for (offset = 0; offset < job->width; offset++) {
        int i = job->lo[d] + offset;
        int32_t h;

        if (!in_matrix(job, i, d + 2 - i))
            continue;
        h = job->h[(size_t)d * job->width + (size_t)offset];
        if (!found || h > *value) {
            *value = h;
            *row = i;
            found = 1;
        }
    }
    return found ? 0 : -1;
}

int rds_job_diag_cells(const rds_job *job, int d)
{
    int offset;
    int count = 0;

    if (d < 0 || d >= job->diags)
        return 0;
    for (offset = 0; offset < job->width; offset++) {
        int i = job->lo[d] + offset;

        if (in_matrix(job, i, d + 2 - i))
            count++;
    }
    return count;
}

int rds_job_num_records(const rds_job *job)
{
    return job->num_records;
}

uint32_t rds_job_record(const rds_job *job, int index)
{
    if (index < 0 || index >= job->num_records)
        return 0;
    return job->records[index];
}

long rds_job_check_errors(const rds_job *job)
{
    return job->check_errors;
}

long rds_job_checked_cells(const rds_job *job)
{
    return job->checked_cells;
}

long rds_job_case_cells(const rds_job *job, int kind, int zero_origin)
{
    if (kind < 0 || kind >= RDS_CELL_CASES)
        return 0;
    return zero_origin ? job->case_zero[kind] : job->case_cells[kind];
}

const char *rds_job_check_message(const rds_job *job)
{
    return job->check_message;
}
