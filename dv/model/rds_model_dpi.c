/* Reference model DPI-C entry points */

#include <limits.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model.h"
#include "rds_model_dpi.h"

static rds_job *core_job;
static const rds_job *current_job;
static rds_system *system_state;
static rds_outcome outcome;
static rds_job_params core_params;
static uint8_t core_query[RDS_DNA_MAX_LEN];
static uint8_t core_target[RDS_DNA_MAX_LEN];
static int core_trap_at = -1;
static int core_trap_cause = RDS_CAUSE_NONE;
static int core_ready;

static void core_prepare(void)
{
    if (!core_ready) {
        rds_params_init(&core_params);
        core_ready = 1;
    }
}

/* Staging */
void rds_dpi_core_reset(void)
{
    rds_job_free(core_job);
    core_job = NULL;
    current_job = NULL;
    rds_params_init(&core_params);
    memset(core_query, 0, sizeof(core_query));
    memset(core_target, 0, sizeof(core_target));
    core_trap_at = -1;
    core_trap_cause = RDS_CAUSE_NONE;
    core_ready = 1;
}

void rds_dpi_core_set_sub(int query_symbol, int target_symbol, int value)
{
    core_prepare();
    if (query_symbol < 0 || query_symbol >= RDS_ALPHA || target_symbol < 0 ||
        target_symbol >= RDS_ALPHA)
        return;
    core_params.sub[query_symbol][target_symbol] = (int8_t)value;
}

void rds_dpi_core_set_query(int index, int symbol)
{
    if (index >= 0 && index < RDS_DNA_MAX_LEN)
        core_query[index] = (uint8_t)symbol;
}

void rds_dpi_core_set_target(int index, int symbol)
{
    if (index >= 0 && index < RDS_DNA_MAX_LEN)
        core_target[index] = (uint8_t)symbol;
}

void rds_dpi_core_set_trap(int d, int cause)
{
    core_trap_at = d;
    core_trap_cause = cause;
}

/* Job */
int rds_dpi_core_run(int mode, int alphabet, int width, int q1, int e1, int q2,
                     int e2, int zdrop_en, int zdrop, int bonus, int traceback,
                     int query_len, int target_len)
{
    core_prepare();
    rds_job_free(core_job);
    core_job = NULL;
    current_job = NULL;
    core_params.mode = mode;
    core_params.alphabet = alphabet;
    core_params.width = width;
    core_params.q1 = q1;
    core_params.e1 = e1;
    core_params.q2 = q2;
    core_params.e2 = e2;
    core_params.zdrop_en = zdrop_en;
    core_params.zdrop = zdrop;
    core_params.bonus = bonus;
    core_params.traceback = traceback;
    core_params.query_len = query_len;
    core_params.target_len = target_len;
    core_params.query = core_query;
    core_params.target = core_target;
    core_params.trap_at = core_trap_at;
    core_params.trap_cause = core_trap_cause;
    core_job = rds_job_run(&core_params, 0);
    current_job = core_job;
    return core_job ? 0 : -1;
}

int rds_dpi_core_job(int mode, int alphabet, int width, int q1, int e1, int q2,
                     int e2, int zdrop_en, int zdrop, int bonus, int traceback,
                     int query_len, int target_len, const int *query,
                     const int *target)
{
    int k;

    if (query_len < 0 || query_len > RDS_DNA_MAX_LEN || target_len < 0 ||
        target_len > RDS_DNA_MAX_LEN)
        return -1;
    for (k = 0; k < query_len; k++)
        core_query[k] = (uint8_t)query[k];
    for (k = 0; k < target_len; k++)
        core_target[k] = (uint8_t)target[k];
    return rds_dpi_core_run(mode, alphabet, width, q1, e1, q2, e2, zdrop_en, zdrop,
                            bonus, traceback, query_len, target_len);
}

const char *rds_dpi_core_error(void)
{
    return rds_job_error();
}

/* Result fields */
#define CORE_FIELD(name, expr)                            \
    int rds_dpi_core_##name(void)                         \
    {                                                     \
        if (!current_job)                                    \
            return 0;                                     \
        return (int)(rds_job_result(current_job)->expr);     \
    }

CORE_FIELD(score, score)
CORE_FIELD(end_i, end_i)
CORE_FIELD(end_j, end_j)
CORE_FIELD(gmax, gmax)
CORE_FIELD(gmax_i, gmax_i)
CORE_FIELD(gmax_j, gmax_j)
CORE_FIELD(mqe_ok, mqe_ok)
CORE_FIELD(mqe, mqe)
CORE_FIELD(mqe_j, mqe_j)
CORE_FIELD(mte_ok, mte_ok)
CORE_FIELD(mte, mte)
CORE_FIELD(mte_i, mte_i)
CORE_FIELD(term, term)
CORE_FIELD(cause, cause)
CORE_FIELD(term_d, term_d)
CORE_FIELD(last_d_ok, last_d_ok)
CORE_FIELD(last_d, last_d)
CORE_FIELD(cells, cells)
CORE_FIELD(empty, empty)
CORE_FIELD(start_i, start_i)
CORE_FIELD(start_j, start_j)

/* Band and cells */
int rds_dpi_core_diags(void)
{
    return current_job ? rds_job_diags(current_job) : 0;
}

int rds_dpi_core_lo(int d)
{
    return current_job ? rds_job_lo(current_job, d) : 0;
}

int rds_dpi_core_move(int d)
{
    return current_job ? rds_job_move(current_job, d) : -1;
}

int rds_dpi_core_in_band(int i, int j)
{
    return current_job ? rds_job_in_band(current_job, i, j) : 0;
}

int rds_dpi_core_h(int i, int j)
{
    int32_t value;

    if (!current_job || rds_job_h(current_job, i, j, &value) != 0)
        return INT_MIN;
    return value;
}

int rds_dpi_core_dir(int i, int j)
{
    return current_job ? rds_job_dir(current_job, i, j) : -1;
}

int rds_dpi_core_diag_max(int d)
{
    int32_t value = INT_MIN;
    int row = 0;

    if (!current_job || rds_job_diag_max(current_job, d, &value, &row) != 0)
        return INT_MIN;
    return value;
}

int rds_dpi_core_diag_max_i(int d)
{
    int32_t value;
    int row = 0;

    if (!current_job || rds_job_diag_max(current_job, d, &value, &row) != 0)
        return 0;
    return row;
}

int rds_dpi_core_diag_cells(int d)
{
    return current_job ? rds_job_diag_cells(current_job, d) : 0;
}

int rds_dpi_core_row_need(int i)
{
    return current_job ? rds_job_row_need((rds_job *)current_job, i) : -1;
}

int rds_dpi_core_col_need(int j)
{
    return current_job ? rds_job_col_need((rds_job *)current_job, j) : -1;
}

/* Operation records */
int rds_dpi_core_num_records(void)
{
    return current_job ? rds_job_num_records(current_job) : 0;
}

int rds_dpi_core_record(int index)
{
    return current_job ? (int)rds_job_record(current_job, index) : 0;
}

/* Memory image */
static rds_system *system_of(void)
{
    if (!system_state) {
        system_state = rds_system_create();
        rds_outcome_init(&outcome);
    }
    return system_state;
}

void rds_dpi_mem_clear(void)
{
    rds_mem_clear(rds_system_memory(system_of()));
}

void rds_dpi_mem_write(long long addr, int value)
{
    uint8_t byte = (uint8_t)value;

    rds_mem_write(rds_system_memory(system_of()), (uint64_t)addr, &byte, 1);
}

int rds_dpi_mem_read(long long addr)
{
    uint8_t byte;

    rds_mem_read(rds_system_memory(system_of()), (uint64_t)addr, &byte, 1);
    return byte;
}

void rds_dpi_mem_read_error(long long addr, long long length)
{
    rds_mem_add_read_error(rds_system_memory(system_of()), (uint64_t)addr, (uint64_t)length);
}

void rds_dpi_mem_write_error(long long addr, long long length)
{
    rds_mem_add_write_error(rds_system_memory(system_of()), (uint64_t)addr, (uint64_t)length);
}

void rds_dpi_mem_clear_errors(void)
{
    rds_mem_clear_errors(rds_system_memory(system_of()));
}

/* Parameter sets */
void rds_dpi_set_sub(int set, int query_symbol, int target_symbol, int value)
{
    rds_param_set *entry = rds_system_set(system_of(), set);

    if (!entry || query_symbol < 0 || query_symbol >= RDS_ALPHA || target_symbol < 0 ||
        target_symbol >= RDS_ALPHA)
        return;
    entry->sub[query_symbol][target_symbol] = (int8_t)value;
}

void rds_dpi_set_gaps(int set, int q1, int e1, int q2, int e2)
{
    rds_param_set *entry = rds_system_set(system_of(), set);

    if (!entry)
        return;
    entry->q1 = q1;
    entry->e1 = e1;
    entry->q2 = q2;
    entry->e2 = e2;
}

void rds_dpi_set_published(int set, int valid)
{
    rds_param_set *entry = rds_system_set(system_of(), set);

    if (entry)
        entry->valid = valid != 0;
}

void rds_dpi_set_tb_depth(int depth)
{
    rds_system_set_tb_depth(system_of(), depth);
}

/* Descriptor runs */
static int finish_run(int rc)
{
    current_job = outcome.job;
    if (rc != 0)
        return -1;
    return outcome.parked ? 1 : 0;
}

int rds_dpi_run_desc(const int *desc, int queue_number, int index, int seq, int group_width)
{
    uint8_t bytes[RDS_DESC_BYTES];
    rds_desc_context context;
    int k;

    for (k = 0; k < RDS_DESC_BYTES; k++)
        bytes[k] = (uint8_t)desc[k];
    context.queue = queue_number;
    context.index = index;
    context.seq = seq;
    context.group_width = group_width;
    current_job = NULL;
    return finish_run(rds_run_desc(system_of(), bytes, 0, &context, &outcome));
}

int rds_dpi_run_desc_at(long long addr, int queue_number, int index, int seq, int group_width)
{
    rds_desc_context context;

    context.queue = queue_number;
    context.index = index;
    context.seq = seq;
    context.group_width = group_width;
    current_job = NULL;
    return finish_run(rds_run_desc_at(system_of(), (uint64_t)addr, &context, &outcome));
}

int rds_dpi_cpl_byte(int index)
{
    if (index < 0 || index >= RDS_CPL_BYTES)
        return 0;
    return outcome.completion[index];
}

int rds_dpi_cpl_word(int index)
{
    uint32_t word = 0;
    int k;

    if (index < 0 || index >= RDS_CPL_BYTES / 4)
        return 0;
    for (k = 3; k >= 0; k--)
        word = (word << 8) | outcome.completion[4 * index + k];
    return (int)word;
}

int rds_dpi_cpl_cause(void)
{
    return outcome.cause;
}

int rds_dpi_failed_cpl_cause(void)
{
    return outcome.cause != RDS_CAUSE_NONE ? outcome.cause : RDS_CAUSE_AXI_WRITE;
}

int rds_dpi_rec_count(void)
{
    return outcome.record_count;
}

long long rds_dpi_rec_addr(void)
{
    return (long long)outcome.record_addr;
}

int rds_dpi_rec_word(int index)
{
    if (index < 0 || index >= outcome.record_count)
        return 0;
    return (int)outcome.records[index];
}

int rds_dpi_rec_undefined(void)
{
    return outcome.records_undefined;
}

int rds_dpi_stat_cells(const int *record, int fate)
{
    uint8_t bytes[RDS_CPL_BYTES];
    int k;

    for (k = 0; k < RDS_CPL_BYTES; k++)
        bytes[k] = (uint8_t)((unsigned)record[k / 4] >> (8 * (k % 4)));
    return (int)rds_stat_cells(bytes, fate);
}

int rds_dpi_stat_screened(const int *record, int fate)
{
    uint8_t bytes[RDS_CPL_BYTES];
    int k;

    for (k = 0; k < RDS_CPL_BYTES; k++)
        bytes[k] = (uint8_t)((unsigned)record[k / 4] >> (8 * (k % 4)));
    return (int)rds_stat_screened(bytes, fate);
}

int rds_dpi_stat_filtered(const int *record, int fate)
{
    uint8_t bytes[RDS_CPL_BYTES];
    int k;

    for (k = 0; k < RDS_CPL_BYTES; k++)
        bytes[k] = (uint8_t)((unsigned)record[k / 4] >> (8 * (k % 4)));
    return (int)rds_stat_filtered(bytes, fate);
}

const char *rds_dpi_run_error(void)
{
    return rds_run_error();
}

/* Prefilter unit */
static rds_screen_result screen_last;
static uint8_t screen_cols[RDS_DNA_MAX_LEN];
static uint8_t screen_rows[RDS_DNA_MAX_LEN];

int rds_dpi_screen(const int *cols, const int *rows, int long_len, int short_len, int width,
                   int alphabet, int limit, int col_bad, int row_bad, int *filtered,
                   int *incomplete, int *bound)
{
    rds_screen_params params;
    int k;

    *filtered = 0;
    *incomplete = 0;
    *bound = 0;
    if (long_len < 1 || long_len > RDS_DNA_MAX_LEN || short_len < 1 || short_len > long_len)
        return -1;
    for (k = 0; k < long_len; k++)
        screen_cols[k] = (uint8_t)cols[k];
    for (k = 0; k < short_len; k++)
        screen_rows[k] = (uint8_t)rows[k];

    /* Indices from the testbench count from 0, and -1 means none */
    params.long_len = long_len;
    params.short_len = short_len;
    params.width = width;
    params.alphabet = alphabet;
    params.limit = limit & 0xFFFF;
    params.cols = screen_cols;
    params.rows = screen_rows;
    params.col_bad = col_bad >= 0 && col_bad < long_len ? col_bad + 1 : 0;
    params.row_bad = row_bad >= 0 && row_bad < short_len ? row_bad + 1 : 0;
    if (rds_screen_run(&params, 1, &screen_last) != 0)
        return -1;
    *filtered = screen_last.filtered;
    *incomplete = screen_last.incomplete;
    *bound = (int)screen_last.bound;
    return 0;
}

int rds_dpi_screen_count(void)
{
    return screen_last.count;
}

int rds_dpi_screen_stops(void)
{
    return screen_last.stops;
}

int rds_dpi_screen_band_dp(void)
{
    return screen_last.band_dp;
}

const char *rds_dpi_screen_error(void)
{
    return rds_screen_error();
}
