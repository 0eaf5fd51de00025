/* Roadstead-SWA reference model */

#ifndef RDS_MODEL_H
#define RDS_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Encodings shared with rtl/rds_defs.vh */
#define RDS_MODE_GLOBAL 0
#define RDS_MODE_EXTEND 1
#define RDS_MODE_LOCAL 2

#define RDS_ALPHA_DNA2 0
#define RDS_ALPHA_PROT5 1

#define RDS_MOVE_RIGHT 0
#define RDS_MOVE_DOWN 1

#define RDS_ORIGIN_DIAG 0
#define RDS_ORIGIN_E1 1
#define RDS_ORIGIN_F1 2
#define RDS_ORIGIN_E2 3
#define RDS_ORIGIN_F2 4
#define RDS_ORIGIN_ZERO 5

#define RDS_DIR_EXT_X1 0x08
#define RDS_DIR_EXT_Y1 0x10
#define RDS_DIR_EXT_X2 0x20
#define RDS_DIR_EXT_Y2 0x40

#define RDS_OP_M 0
#define RDS_OP_I 1
#define RDS_OP_D 2

#define RDS_TERM_END 0
#define RDS_TERM_ZDROP 1
#define RDS_TERM_TRAP 2

#define RDS_CAUSE_NONE 0
#define RDS_CAUSE_TB_DEPTH 1
#define RDS_CAUSE_WINDOW 2
#define RDS_CAUSE_DESC 3
#define RDS_CAUSE_SET 4
#define RDS_CAUSE_RESULT_OVF 5
#define RDS_CAUSE_AXI_READ 6
#define RDS_CAUSE_AXI_WRITE 7

#define RDS_ALPHA 32
#define RDS_STEER_LAG 12
#define RDS_TB_DEPTH 8192
#define RDS_DNA_MAX_LEN 32768
#define RDS_PROT_MAX_LEN 8192
#define RDS_SAT_MAX 1023
#define RDS_LANE_MIN (-126)
#define RDS_LANE_MAX 189

/* Cell cases: all in band, up masked, left masked, only up, only left */
#define RDS_CELL_CASES 5

/* Job parameters (sub is indexed [query symbol][target symbol]) */
typedef struct {
    int mode;
    int alphabet;
    int width;
    int q1;
    int e1;
    int q2;
    int e2;
    int zdrop_en;
    int zdrop;
    int bonus;
    int traceback;
    int query_len;
    int target_len;
    const uint8_t *query;
    const uint8_t *target;
    int8_t sub[RDS_ALPHA][RDS_ALPHA];
    int tb_depth;
    int trap_at;
    int trap_cause;
} rds_job_params;

/* Job result; coordinates are matrix rows and columns, 0 meaning the boundary */
typedef struct {
    int32_t score;
    int end_i;
    int end_j;
    int32_t gmax;
    int gmax_i;
    int gmax_j;
    int mqe_ok;
    int32_t mqe;
    int mqe_j;
    int mte_ok;
    int32_t mte;
    int mte_i;
    int term;
    int cause;
    int term_d;
    int last_d_ok;
    int last_d;
    uint32_t cells;
    int empty;
    int start_i;
    int start_j;
} rds_result;

typedef struct rds_job rds_job;

/* Parameters */
void rds_params_init(rds_job_params *params);
void rds_params_set_simple(rds_job_params *params, int match, int mismatch);
int32_t rds_gap_cost(const rds_job_params *params, int length);

/* Difference-form cell
 *
 * Arguments in order: mode, q1, e1, q2, e2, s (substitution score),
 * up_ok, left_ok, diag_ok (neighbour in band),
 * up_v, up_x1, up_x2, up_u (lanes of the up neighbour),
 * left_u, left_y1, left_y2, left_v (lanes of the left neighbour),
 * diag_sat, up_base_sat, left_base_sat (saturated scores for the three
 * local zero candidates: sat H(i-1,j-1), sat H(i-2,j), sat H(i,j-2)),
 * then the outputs u, v, x1, y1, x2, y2 and the direction byte.
 * Returns 0, or -1 for a mask combination that has no case. */
int rds_model_cell(int mode, int q1, int e1, int q2, int e2, int s,
                   int up_ok, int left_ok, int diag_ok,
                   int up_v, int up_x1, int up_x2, int up_u,
                   int left_u, int left_y1, int left_y2, int left_v,
                   int diag_sat, int up_base_sat, int left_base_sat,
                   int *u, int *v, int *x1, int *y1, int *x2, int *y2,
                   int *dir);

/* Banded job */
rds_job *rds_job_run(const rds_job_params *params, int check_lanes);
void rds_job_free(rds_job *job);
int rds_job_set_trap(rds_job *job, int d, int cause);
int rds_job_row_need(rds_job *job, int i);
int rds_job_col_need(rds_job *job, int j);
const char *rds_job_error(void);
const rds_result *rds_job_result(const rds_job *job);
const rds_job_params *rds_job_params_of(const rds_job *job);
int rds_job_diags(const rds_job *job);
int rds_job_lo(const rds_job *job, int d);
int rds_job_move(const rds_job *job, int d);
int rds_job_in_band(const rds_job *job, int i, int j);
int rds_job_computed(const rds_job *job, int i, int j);
int rds_job_h(const rds_job *job, int i, int j, int32_t *value);
int rds_job_dir(const rds_job *job, int i, int j);
int rds_job_diag_max(const rds_job *job, int d, int32_t *value, int *row);
int rds_job_diag_cells(const rds_job *job, int d);
int rds_job_num_records(const rds_job *job);
uint32_t rds_job_record(const rds_job *job, int index);
long rds_job_check_errors(const rds_job *job);
long rds_job_checked_cells(const rds_job *job);
long rds_job_case_cells(const rds_job *job, int kind, int zero_origin);
const char *rds_job_check_message(const rds_job *job);

/* Unbanded full DP */
typedef struct rds_full rds_full;
rds_full *rds_full_run(const rds_job_params *params);
void rds_full_free(rds_full *full);
const rds_result *rds_full_result(const rds_full *full);
int32_t rds_full_h(const rds_full *full, int i, int j);
int rds_full_dir(const rds_full *full, int i, int j);
int rds_full_num_records(const rds_full *full);
uint32_t rds_full_record(const rds_full *full, int index);
int rds_full_path_length(const rds_full *full);
void rds_full_path_cell(const rds_full *full, int index, int *i, int *j);

/* Prefilter screen; the long sequence gives the columns, bad indices count from 1, 0 for none */
typedef struct {
    int long_len;
    int short_len;
    int width;
    int alphabet;
    int limit;
    const uint8_t *cols;
    const uint8_t *rows;
    int col_bad;
    int row_bad;
} rds_screen_params;

typedef struct {
    int filtered;
    int at_once;
    int early;
    int incomplete;
    uint32_t bound;
    int count;
    int stops;
    int band_dp;
} rds_screen_result;

int rds_screen_run(const rds_screen_params *params, int check_dp, rds_screen_result *result);
int rds_screen_band_dp(const rds_screen_params *params);
const char *rds_screen_error(void);

/* Sparse memory image with error ranges */
typedef struct rds_memory rds_memory;
rds_memory *rds_mem_create(void);
void rds_mem_free(rds_memory *memory);
void rds_mem_clear(rds_memory *memory);
void rds_mem_write(rds_memory *memory, uint64_t addr, const uint8_t *bytes,
                   size_t length);
void rds_mem_read(const rds_memory *memory, uint64_t addr, uint8_t *bytes,
                  size_t length);
void rds_mem_add_read_error(rds_memory *memory, uint64_t addr, uint64_t length);
void rds_mem_add_write_error(rds_memory *memory, uint64_t addr, uint64_t length);
void rds_mem_clear_errors(rds_memory *memory);
int rds_mem_read_fails(const rds_memory *memory, uint64_t addr, uint64_t length);
int rds_mem_write_fails(const rds_memory *memory, uint64_t addr, uint64_t length);

/* Record layer */
#define RDS_DESC_BYTES 64
#define RDS_CPL_BYTES 64
#define RDS_NUM_SETS 8

typedef struct {
    int valid;
    int8_t sub[RDS_ALPHA][RDS_ALPHA];
    int q1;
    int e1;
    int q2;
    int e2;
} rds_param_set;

/* Queue facts the completion record carries; group_width 0 accepts any band */
typedef struct {
    int queue;
    int index;
    int seq;
    int group_width;
} rds_desc_context;

typedef struct {
    int parked;
    int cause;
    uint8_t completion[RDS_CPL_BYTES];
    uint64_t record_addr;
    int record_count;
    uint32_t *records;
    int records_undefined;
    rds_job *job;
    int screened;
    int filtered;
    int incomplete;
    uint32_t bound;
} rds_outcome;

typedef struct rds_system rds_system;
rds_system *rds_system_create(void);
void rds_system_free(rds_system *system);
rds_memory *rds_system_memory(rds_system *system);
rds_param_set *rds_system_set(rds_system *system, int set);
void rds_system_set_tb_depth(rds_system *system, int depth);
int rds_run_desc(rds_system *system, const uint8_t *descriptor, int descriptor_error,
                 const rds_desc_context *context, rds_outcome *outcome);
int rds_run_desc_at(rds_system *system, uint64_t addr,
                    const rds_desc_context *context, rds_outcome *outcome);
void rds_outcome_init(rds_outcome *outcome);
void rds_outcome_free(rds_outcome *outcome);

/* What became of a completion record, for STAT_CELLS */
#define RDS_FATE_WRITTEN 0
#define RDS_FATE_WRITE_FAILED 1
#define RDS_FATE_SQUASHED 2
uint32_t rds_stat_cells(const uint8_t *completion, int fate);
uint32_t rds_stat_screened(const uint8_t *completion, int fate);
uint32_t rds_stat_filtered(const uint8_t *completion, int fate);
const char *rds_run_error(void);

/* Operation records */
int rds_records_rescore(const rds_job_params *params, const rds_result *result,
                        const uint32_t *records, int count, int32_t *score);
int rds_records_format(const uint32_t *records, int count, char *text,
                       size_t size);

#ifdef __cplusplus
}
#endif

#endif
