/* Reference model self-test */

#include <dirent.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "rds_case.h"
#include "rds_model.h"
#include "rds_selftest_record.h"
#include "rds_selftest_screen.h"
#include "rds_seed.h"

static long passed;
static long failed;
static long messages;
static long covered_jobs;
static long path_jobs;
static long bound_jobs;
static long other_moves;
static long checked_cells;
static long case_cells[RDS_CELL_CASES];
static long case_zero[RDS_CELL_CASES];

static void fail_job(const char *label, const char *what)
{
    messages++;
    if (messages <= 20)
        printf("  FAIL %s: %s\n", label, what);
}

/* Start cell from the end cell and the record totals */
static void start_of_records(const rds_job *job, int *start_i, int *start_j)
{
    const rds_result *r = rds_job_result(job);
    int k;

    *start_i = r->end_i;
    *start_j = r->end_j;
    for (k = 0; k < rds_job_num_records(job); k++) {
        uint32_t record = rds_job_record(job, k);
        int length = (int)(record >> 4);

        if ((record & 15) != RDS_OP_D)
            *start_i -= length;
        if ((record & 15) != RDS_OP_I)
            *start_j -= length;
    }
}

static int same_result(const rds_result *a, const rds_result *b)
{
    return a->score == b->score && a->end_i == b->end_i && a->end_j == b->end_j &&
           a->gmax == b->gmax && a->gmax_i == b->gmax_i && a->gmax_j == b->gmax_j &&
           a->mqe_ok == b->mqe_ok && a->mqe == b->mqe && a->mqe_j == b->mqe_j &&
           a->mte_ok == b->mte_ok && a->mte == b->mte && a->mte_i == b->mte_i &&
           a->term == b->term && a->term_d == b->term_d && a->cells == b->cells;
}

static void describe(char *text, size_t size, const rds_result *r)
{
    snprintf(text, size,
             "score %d end (%d,%d) gmax %d (%d,%d) mqe %d:%d@%d mte %d:%d@%d "
             "term %d at %d cells %u",
             (int)r->score, r->end_i, r->end_j, (int)r->gmax, r->gmax_i, r->gmax_j,
             r->mqe_ok, (int)r->mqe, r->mqe_j, r->mte_ok, (int)r->mte, r->mte_i,
             r->term, r->term_d, (unsigned)r->cells);
}

/* Every matrix and boundary cell lies in the band */
static int band_covers_matrix(const rds_job *job, int m, int n)
{
    int i;
    int j;

    for (i = 0; i <= m; i++)
        for (j = 0; j <= n; j++)
            if ((i == 0 || j == 0 || i + j - 2 <= rds_job_diags(job) - 1) &&
                !rds_job_in_band(job, i, j))
                return 0;
    return 1;
}

static int band_covers_path(const rds_job *job, const rds_full *full)
{
    int k;

    for (k = 0; k < rds_full_path_length(full); k++) {
        int i;
        int j;

        rds_full_path_cell(full, k, &i, &j);
        if (!rds_job_in_band(job, i, j))
            return 0;
    }
    return 1;
}

static int records_equal(const rds_job *job, const rds_full *full)
{
    int k;

    if (rds_job_num_records(job) != rds_full_num_records(full))
        return 0;
    for (k = 0; k < rds_job_num_records(job); k++)
        if (rds_job_record(job, k) != rds_full_record(full, k))
            return 0;
    return 1;
}

static int cells_equal(const rds_job *job, const rds_full *full, int m, int n)
{
    int i;
    int j;

    for (i = 1; i <= m; i++) {
        for (j = 1; j <= n; j++) {
            int32_t h;

            if (rds_job_h(job, i, j, &h) != 0 || h != rds_full_h(full, i, j))
                return 0;
            if (rds_job_dir(job, i, j) != rds_full_dir(full, i, j))
                return 0;
        }
    }
    return 1;
}

/* Start cell rules of a completed traceback job */
static int check_start(const char *label, const rds_job_params *params, const rds_job *job)
{
    const rds_result *r = rds_job_result(job);
    char text[160];
    int32_t h;
    int i;
    int j;

    start_of_records(job, &i, &j);
    if (r->start_i != i || r->start_j != j) {
        snprintf(text, sizeof(text), "start (%d,%d), records give (%d,%d)", r->start_i,
                 r->start_j, i, j);
        fail_job(label, text);
        return 0;
    }
    if (r->start_i < 0 || r->start_j < 0 || r->start_i > r->end_i || r->start_j > r->end_j) {
        fail_job(label, "start cell outside the alignment");
        return 0;
    }
    if (params->mode != RDS_MODE_LOCAL && (r->start_i != 0 || r->start_j != 0)) {
        snprintf(text, sizeof(text), "start (%d,%d) in a mode with leading gaps",
                 r->start_i, r->start_j);
        fail_job(label, text);
        return 0;
    }
    if (params->mode == RDS_MODE_LOCAL && rds_job_h(job, r->start_i, r->start_j, &h) == 0 &&
        h != 0) {
        snprintf(text, sizeof(text), "local start (%d,%d) has H %d", r->start_i, r->start_j,
                 (int)h);
        fail_job(label, text);
        return 0;
    }
    return 1;
}

/* Check one job against the full DP; compare is all, path, bound or none */
static int check_job(const char *label, const rds_job_params *params,
                     const char *compare, rds_job **out)
{
    rds_job *job = rds_job_run(params, 1);
    rds_full *full;
    const rds_result *band;
    const rds_result *reference;
    char text[512];
    char other[256];
    int ok = 1;
    int d;

    if (out)
        *out = NULL;
    if (!job) {
        snprintf(text, sizeof(text), "model error: %s", rds_job_error());
        fail_job(label, text);
        return 0;
    }
    band = rds_job_result(job);
    checked_cells += rds_job_checked_cells(job);
    for (d = 0; d < RDS_CELL_CASES; d++) {
        case_cells[d] += rds_job_case_cells(job, d, 0);
        case_zero[d] += rds_job_case_cells(job, d, 1);
    }
    for (d = 1; d < rds_job_diags(job); d++)
        if (rds_job_move(job, d) != ((d & 1) ? RDS_MOVE_DOWN : RDS_MOVE_RIGHT))
            other_moves++;

    /* Difference form against the absolute DP */
    if (rds_job_check_errors(job) != 0) {
        snprintf(text, sizeof(text), "%ld cell errors, first %s",
                 rds_job_check_errors(job), rds_job_check_message(job));
        fail_job(label, text);
        ok = 0;
    }

    /* Records scored against the sequences */
    if (params->traceback && band->term != RDS_TERM_TRAP) {
        int32_t score = 0;

        if (band->empty) {
            if (rds_job_num_records(job) != 0) {
                fail_job(label, "empty alignment has records");
                ok = 0;
            }
        } else {
            uint32_t *records = (uint32_t *)malloc(
                (size_t)(rds_job_num_records(job) + 1) * sizeof(uint32_t));
            int k;

            for (k = 0; k < rds_job_num_records(job); k++)
                records[k] = rds_job_record(job, k);
            if (rds_records_rescore(rds_job_params_of(job), band, records,
                                    rds_job_num_records(job), &score) != 0 ||
                score != band->score) {
                snprintf(text, sizeof(text), "records score %d, result %d",
                         (int)score, (int)band->score);
                fail_job(label, text);
                ok = 0;
            }
            free(records);
        }
        if (!check_start(label, params, job))
            ok = 0;
    }

    if (!strcmp(compare, "none")) {
        if (out)
            *out = job;
        else
            rds_job_free(job);
        return ok;
    }

    full = rds_full_run(params);
    if (!full) {
        fail_job(label, "full DP failed");
        rds_job_free(job);
        return 0;
    }
    reference = rds_full_result(full);

    if (band_covers_matrix(job, params->query_len, params->target_len)) {
        covered_jobs++;
        if (!same_result(band, reference) ||
            !cells_equal(job, full, params->query_len, params->target_len) ||
            (params->traceback && !records_equal(job, full)) ||
            (params->traceback && !band->empty &&
             (band->start_i != reference->start_i || band->start_j != reference->start_j))) {
            describe(text, sizeof(text), band);
            describe(other, sizeof(other), reference);
            snprintf(text + strlen(text), sizeof(text) - strlen(text),
                     " | full %s", other);
            fail_job(label, text);
            ok = 0;
        }
    } else if (!strcmp(compare, "all")) {
        fail_job(label, "band does not cover the matrix");
        ok = 0;
    } else if (!params->zdrop_en || params->mode == RDS_MODE_GLOBAL) {
        int path_in_band = band_covers_path(job, full);

        if (path_in_band)
            path_jobs++;
        else
            bound_jobs++;
        if (band->score > reference->score ||
            (path_in_band && band->score != reference->score)) {
            snprintf(text, sizeof(text), "banded %d, full %d, path %s",
                     (int)band->score, (int)reference->score,
                     path_in_band ? "in band" : "outside band");
            fail_job(label, text);
            ok = 0;
        } else if (!strcmp(compare, "path") && !path_in_band) {
            fail_job(label, "full DP path leaves the band");
            ok = 0;
        }
    } else {
        rds_job_params open = *params;
        rds_full *unbounded;

        open.zdrop_en = 0;
        unbounded = rds_full_run(&open);
        bound_jobs++;
        if (!unbounded || band->score > rds_full_result(unbounded)->score) {
            fail_job(label, "banded score above the unbanded optimum");
            ok = 0;
        }
        rds_full_free(unbounded);
    }

    rds_full_free(full);
    if (out)
        *out = job;
    else
        rds_job_free(job);
    return ok;
}

/* Random jobs */
static void random_params(rng *r, rds_job_params *p, uint8_t *query, uint8_t *target,
                          int mode, int alphabet, int width, int min_len, int max_len)
{
    int symbols = alphabet == RDS_ALPHA_DNA2 ? 4 : 32;
    int k;
    int a;
    int b;
    int m;
    int n;
    int style = rng_range(r, 0, 3);

    rds_params_init(p);
    p->mode = mode;
    p->alphabet = alphabet;
    p->width = width;
    p->traceback = 1;

    /* Pick a table */
    if (style == 0) {
        for (a = 0; a < RDS_ALPHA; a++)
            for (b = 0; b < RDS_ALPHA; b++)
                p->sub[a][b] = (int8_t)rng_range(r, -64, 63);
    } else {
        int match = rng_range(r, 1, style == 3 ? 63 : 8);
        int mismatch = -rng_range(r, 0, style == 3 ? 64 : 12);

        rds_params_set_simple(p, match, mismatch);
        for (a = 0; a < RDS_ALPHA; a++)
            for (b = 0; b < RDS_ALPHA; b++)
                if (rng_range(r, 0, 7) == 0)
                    p->sub[a][b] = (int8_t)rng_range(r, -64, 63);
    }

    /* Pick gap costs, small most of the time */
    if (rng_range(r, 0, 3) == 0) {
        p->q1 = rng_range(r, 0, 63);
        p->e1 = rng_range(r, 0, 63);
        p->q2 = rng_range(r, 0, 63);
        p->e2 = rng_range(r, 0, 63);
    } else {
        p->q1 = rng_range(r, 0, 8);
        p->e1 = rng_range(r, 0, 4);
        p->q2 = rng_range(r, 0, 40);
        p->e2 = rng_range(r, 0, 2);
    }
    if (mode != RDS_MODE_GLOBAL && rng_range(r, 0, 2) == 0) {
        p->zdrop_en = 1;
        p->zdrop = rng_range(r, 0, 120);
    }
    if (mode == RDS_MODE_EXTEND)
        p->bonus = rng_range(r, 0, 3) == 0 ? 0 : rng_range(r, 0, 60);

    /* Draw sequences, the target often a mutated copy */
    m = rng_range(r, min_len, max_len);
    n = rng_range(r, 0, 3) == 0 ? rng_range(r, min_len, max_len)
                                : m + rng_range(r, -m / 8, m / 8);
    if (n < 1)
        n = 1;
    if (n > max_len + max_len / 8)
        n = max_len + max_len / 8;
    for (k = 0; k < m; k++)
        query[k] = (uint8_t)rng_range(r, 0, symbols - 1);
    for (k = 0; k < n; k++) {
        int from = (int)((long)k * m / n);

        target[k] = rng_range(r, 0, 4) == 0 ? (uint8_t)rng_range(r, 0, symbols - 1)
                                            : query[from];
    }
    p->query_len = m;
    p->target_len = n;
    p->query = query;
    p->target = target;
}

static void random_group(int mode, int alphabet, int width, int count,
                         int min_len, int max_len, const char *size_name)
{
    static const char *mode_names[3] = {"global", "extension", "local"};
    static uint8_t query[8192];
    static uint8_t target[8192];
    char seed[96];
    char label[160];
    rng r;
    long before = failed;
    int k;

    snprintf(seed, sizeof(seed), "seed_%s_%s_%s_w%d", size_name,
             alphabet == RDS_ALPHA_DNA2 ? "dna" : "protein", mode_names[mode], width);
    rng_seed(&r, seed);
    for (k = 0; k < count; k++) {
        rds_job_params p;

        random_params(&r, &p, query, target, mode, alphabet, width, min_len, max_len);
        snprintf(label, sizeof(label), "%s job %d (%dx%d)", seed, k, p.query_len,
                 p.target_len);
        if (check_job(label, &p, "bound", NULL))
            passed++;
        else
            failed++;
    }
    printf("  %-44s %4d jobs, %ld failed\n", seed, count, failed - before);
}

/* Directed cases */
static int check_case(const char *path)
{
    static rds_case test;
    char error[512];
    char text[512];
    rds_job *job = NULL;
    const rds_result *r;
    int ok;

    if (rds_case_read(path, &test, error, sizeof(error)) != 0) {
        fail_job(path, error);
        return 0;
    }
    ok = check_job(test.name, &test.params, test.compare, &job);
    if (!job) {
        printf("  %-44s FAIL\n", test.name);
        return 0;
    }
    r = rds_job_result(job);

    if (test.has_score && r->score != test.score) {
        snprintf(text, sizeof(text), "score %d, expected %d", (int)r->score,
                 (int)test.score);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_end && (r->end_i != test.end_i || r->end_j != test.end_j)) {
        snprintf(text, sizeof(text), "end (%d,%d), expected (%d,%d)", r->end_i,
                 r->end_j, test.end_i, test.end_j);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_gmax && r->gmax != test.gmax) {
        snprintf(text, sizeof(text), "gmax %d, expected %d", (int)r->gmax,
                 (int)test.gmax);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_term && r->term != test.term) {
        snprintf(text, sizeof(text), "termination %d, expected %d", r->term, test.term);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_last_d && r->term_d != test.last_d) {
        snprintf(text, sizeof(text), "terminating anti-diagonal %d, expected %d",
                 r->term_d, test.last_d);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_cells && (long)r->cells != test.cells) {
        snprintf(text, sizeof(text), "useful cells %u, expected %ld",
                 (unsigned)r->cells, test.cells);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_start && (r->start_i != test.start_i || r->start_j != test.start_j)) {
        snprintf(text, sizeof(text), "start (%d,%d), expected (%d,%d)", r->start_i,
                 r->start_j, test.start_i, test.start_j);
        fail_job(test.name, text);
        ok = 0;
    }
    if (test.has_ops) {
        char ops[4096];
        uint32_t records[256];
        int count = rds_job_num_records(job);
        int k;

        if (count > 256)
            count = 256;
        for (k = 0; k < count; k++)
            records[k] = rds_job_record(job, k);
        if (rds_records_format(records, count, ops, sizeof(ops)) != 0 ||
            strcmp(ops, test.ops) != 0) {
            snprintf(text, sizeof(text), "operations %.200s, expected %.200s", ops, test.ops);
            fail_job(test.name, text);
            ok = 0;
        }
    }
    printf("  %-44s %dx%d w%d score %d end (%d,%d) %s\n", test.name,
           test.params.query_len, test.params.target_len, test.params.width,
           (int)r->score, r->end_i, r->end_j, ok ? "ok" : "FAIL");
    rds_job_free(job);
    return ok;
}

static int compare_names(const void *a, const void *b)
{
    return strcmp(*(char *const *)a, *(char *const *)b);
}

static void run_cases(const char *folder)
{
    DIR *dir = opendir(folder);
    struct dirent *entry;
    char *names[512];
    int count = 0;
    int k;

    if (!dir) {
        fail_job(folder, "case folder missing");
        failed++;
        return;
    }
    while ((entry = readdir(dir)) != NULL && count < 512) {
        size_t length = strlen(entry->d_name);

        if ((strncmp(entry->d_name, "model_", 6) != 0 &&
             strncmp(entry->d_name, "tbeng_", 6) != 0) || length < 4 ||
            strcmp(entry->d_name + length - 4, ".txt") != 0)
            continue;
        names[count] = (char *)malloc(strlen(folder) + length + 2);
        sprintf(names[count], "%s/%s", folder, entry->d_name);
        count++;
    }
    closedir(dir);
    if (count == 0) {
        fail_job(folder, "no model_*.txt or tbeng_*.txt cases");
        failed++;
    }
    qsort(names, (size_t)count, sizeof(char *), compare_names);
    for (k = 0; k < count; k++) {
        if (check_case(names[k]))
            passed++;
        else
            failed++;
        free(names[k]);
    }
}

int main(int argc, char **argv)
{
    const char *cases = argc > 1 ? argv[1] : "../tests/cases";
    static const int widths[3] = {64, 128, 256};
    static const char *case_names[RDS_CELL_CASES] = {"all", "up-masked", "left-masked",
                                                     "only-up", "only-left"};
    clock_t start = clock();
    int mode;
    int alphabet;
    int k;

    printf("model selftest: directed cases from %s\n", cases);
    run_cases(cases);

    printf("model selftest: small random jobs against the full DP\n");
    for (alphabet = RDS_ALPHA_DNA2; alphabet <= RDS_ALPHA_PROT5; alphabet++)
        for (mode = RDS_MODE_GLOBAL; mode <= RDS_MODE_LOCAL; mode++)
            for (k = 0; k < 3; k++)
                random_group(mode, alphabet, widths[k], 200, 1, 80, "small");

    printf("model selftest: longer random jobs, band steering\n");
    for (alphabet = RDS_ALPHA_DNA2; alphabet <= RDS_ALPHA_PROT5; alphabet++)
        for (mode = RDS_MODE_GLOBAL; mode <= RDS_MODE_LOCAL; mode++)
            random_group(mode, alphabet, 64, 20, 100, 600, "long");

    printf("model selftest: %ld covered, %ld path in band, %ld bound only, "
           "%ld non-default moves, %ld cells checked, %.1f s\n",
           covered_jobs, path_jobs, bound_jobs, other_moves, checked_cells,
           (double)(clock() - start) / CLOCKS_PER_SEC);
    printf("model selftest: record layer, descriptors, traps and memory\n");
    rds_record_selftest(&passed, &failed);

    printf("model selftest: prefilter bound\n");
    rds_screen_selftest(&passed, &failed);

    /* Require every cell case, with and without the zero candidate */
    printf("model selftest: cell cases (cells, local zero wins):");
    for (k = 0; k < RDS_CELL_CASES; k++) {
        printf(" %s %ld/%ld", case_names[k], case_cells[k], case_zero[k]);
        if (case_cells[k] == 0 || case_zero[k] == 0) {
            fail_job(case_names[k], "cell case never exercised");
            failed++;
        }
    }
    printf("\n");
    printf("model selftest: %ld passed, %ld failed\n", passed, failed);
    return failed ? 1 : 0;
}
