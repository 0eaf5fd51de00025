/* Directed case files */

#ifndef RDS_CASE_H
#define RDS_CASE_H

#include "rds_model.h"

#define RDS_CASE_MAX_LEN 40000

typedef struct {
    char name[128];
    rds_job_params params;
    uint8_t query[RDS_CASE_MAX_LEN];
    uint8_t target[RDS_CASE_MAX_LEN];
    char compare[16];
    int has_score;
    int32_t score;
    int has_end;
    int end_i;
    int end_j;
    int has_gmax;
    int32_t gmax;
    int has_term;
    int term;
    int has_last_d;
    int last_d;
    int has_cells;
    long cells;
    int has_ops;
    char ops[256];
    int has_start;
    int start_i;
    int start_j;
} rds_case;

int rds_case_read(const char *path, rds_case *test, char *error, size_t size);
int rds_symbol_of(int alphabet, int letter);

#endif
