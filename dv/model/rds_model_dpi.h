/* Reference model DPI-C entry points */

#ifndef RDS_MODEL_DPI_H
#define RDS_MODEL_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

/* Core job staging */
void rds_dpi_core_reset(void);
void rds_dpi_core_set_sub(int query_symbol, int target_symbol, int value);
void rds_dpi_core_set_query(int index, int symbol);
void rds_dpi_core_set_target(int index, int symbol);
void rds_dpi_core_set_trap(int d, int cause);

/* Core job */
int rds_dpi_core_run(int mode, int alphabet, int width, int q1, int e1, int q2,
                     int e2, int zdrop_en, int zdrop, int bonus, int traceback,
                     int query_len, int target_len);
int rds_dpi_core_job(int mode, int alphabet, int width, int q1, int e1, int q2,
                     int e2, int zdrop_en, int zdrop, int bonus, int traceback,
                     int query_len, int target_len, const int *query,
                     const int *target);
const char *rds_dpi_core_error(void);

/* Core result */
int rds_dpi_core_score(void);
int rds_dpi_core_end_i(void);
int rds_dpi_core_end_j(void);
int rds_dpi_core_gmax(void);
int rds_dpi_core_gmax_i(void);
int rds_dpi_core_gmax_j(void);
int rds_dpi_core_mqe_ok(void);
int rds_dpi_core_mqe(void);
int rds_dpi_core_mqe_j(void);
int rds_dpi_core_mte_ok(void);
int rds_dpi_core_mte(void);
int rds_dpi_core_mte_i(void);
int rds_dpi_core_term(void);
int rds_dpi_core_cause(void);
int rds_dpi_core_term_d(void);
int rds_dpi_core_last_d_ok(void);
int rds_dpi_core_last_d(void);
int rds_dpi_core_cells(void);
int rds_dpi_core_empty(void);
int rds_dpi_core_start_i(void);
int rds_dpi_core_start_j(void);

/* Core band and cells */
int rds_dpi_core_diags(void);
int rds_dpi_core_lo(int d);
int rds_dpi_core_move(int d);
int rds_dpi_core_in_band(int i, int j);
int rds_dpi_core_h(int i, int j);
int rds_dpi_core_dir(int i, int j);
int rds_dpi_core_diag_max(int d);
int rds_dpi_core_diag_max_i(int d);
int rds_dpi_core_diag_cells(int d);
int rds_dpi_core_row_need(int i);
int rds_dpi_core_col_need(int j);
int rds_dpi_core_num_records(void);
int rds_dpi_core_record(int index);

/* Memory image */
void rds_dpi_mem_clear(void);
void rds_dpi_mem_write(long long addr, int value);
int rds_dpi_mem_read(long long addr);
void rds_dpi_mem_read_error(long long addr, long long length);
void rds_dpi_mem_write_error(long long addr, long long length);
void rds_dpi_mem_clear_errors(void);

/* Parameter sets */
void rds_dpi_set_sub(int set, int query_symbol, int target_symbol, int value);
void rds_dpi_set_gaps(int set, int q1, int e1, int q2, int e2);
void rds_dpi_set_published(int set, int valid);
void rds_dpi_set_tb_depth(int depth);

/* Descriptor runs */
int rds_dpi_run_desc(const int *desc, int queue_number, int index, int seq, int group_width);
int rds_dpi_run_desc_at(long long addr, int queue_number, int index, int seq, int group_width);
int rds_dpi_cpl_byte(int index);
int rds_dpi_cpl_word(int index);
int rds_dpi_cpl_cause(void);
int rds_dpi_failed_cpl_cause(void);
int rds_dpi_rec_count(void);
long long rds_dpi_rec_addr(void);
int rds_dpi_rec_word(int index);
int rds_dpi_rec_undefined(void);
int rds_dpi_stat_cells(const int *record, int fate);
int rds_dpi_stat_screened(const int *record, int fate);
int rds_dpi_stat_filtered(const int *record, int fate);
const char *rds_dpi_run_error(void);

/* Prefilter unit */
int rds_dpi_screen(const int *cols, const int *rows, int long_len, int short_len, int width,
                   int alphabet, int limit, int col_bad, int row_bad, int *filtered,
                   int *incomplete, int *bound);
int rds_dpi_screen_count(void);
int rds_dpi_screen_stops(void);
int rds_dpi_screen_band_dp(void);
const char *rds_dpi_screen_error(void);

#ifdef __cplusplus
}
#endif

#endif
