/* Reference model internals */

#ifndef RDS_MODEL_INT_H
#define RDS_MODEL_INT_H

#include <stdint.h>

#include "rds_model.h"

#define RDS_NEG_INF (INT64_MIN / 4)

/* Maxima of a job so far */
typedef struct {
    int64_t gmax;
    int gmax_i;
    int gmax_j;
    int mqe_ok;
    int64_t mqe;
    int mqe_j;
    int mte_ok;
    int64_t mte;
    int mte_i;
    int corner_ok;
    int64_t corner;
    uint32_t cells;
    int zdropped;
} rds_max_state;

void rds_max_init(rds_max_state *state);
int rds_max_step(const rds_job_params *params, rds_max_state *state, int d,
                 int64_t best, int best_i, int best_j);
void rds_max_result(const rds_job_params *params, const rds_max_state *state,
                    rds_result *result, int last_d);

/* Operations collected during a walk, last operation first */
typedef struct {
    int *op;
    int *length;
    int count;
    int size;
} rds_ops;

void rds_ops_init(rds_ops *ops);
void rds_ops_push(rds_ops *ops, int op, int length);
void rds_ops_free(rds_ops *ops);
int rds_ops_finish(rds_ops *ops, uint32_t **records);

int64_t rds_boundary_h(const rds_job_params *params, int i, int j);
int rds_sub_score(const rds_job_params *params, const uint8_t *query,
                  const uint8_t *target, int i, int j);

#endif
