/* Record layer self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model.h"
#include "rds_regs_check.h"
#include "rds_selftest_record.h"

#define QUERY_BASE 0x10000ULL
#define TARGET_BASE 0x30000ULL
#define RESULT_BASE 0x80000ULL
#define DESC_BASE 0x1000ULL
#define FILL_BYTE 0xA5

typedef struct {
    int mode;
    int traceback;
    int alphabet;
    int band;
    int zdrop_en;
    int set;
    int tag;
    int zdrop;
    int bonus;
    uint64_t query_window;
    uint64_t target_window;
    uint64_t query_start;
    uint64_t target_start;
    int query_len;
    int target_len;
    uint64_t result_base;
    uint64_t result_size;
    int screen;
    int limit;
} desc_fields;

static long record_passed;
static long record_failed;
static uint8_t query_symbols[40000];
static uint8_t target_symbols[40000];

static void put_le(uint8_t *bytes, int offset, int width, uint64_t value)
{
    int k;

    for (k = 0; k < width; k++) {
        bytes[offset + k] = (uint8_t)(value & 0xFF);
        value >>= 8;
    }
}

static uint64_t get_le(const uint8_t *bytes, int offset, int width)
{
    uint64_t value = 0;
    int k;

    for (k = width - 1; k >= 0; k--)
        value = (value << 8) | bytes[offset + k];
    return value;
}

static void make_desc(uint8_t *desc, const desc_fields *f)
{
    unsigned control = (unsigned)(f->mode | f->traceback << 2 | f->alphabet << 3 |
                                  f->band << 4 | f->zdrop_en << 6 | f->screen << 7 |
                                  f->set << 8);

    memset(desc, 0, RDS_DESC_BYTES);
    put_le(desc, 0, 2, control);
    put_le(desc, 2, 2, (uint64_t)f->tag);
    put_le(desc, 4, 2, (uint64_t)f->zdrop);
    put_le(desc, 6, 2, (uint64_t)f->bonus);
    put_le(desc, 8, 8, QUERY_BASE);
    put_le(desc, 16, 8, TARGET_BASE);
    put_le(desc, 24, 4, f->query_window);
    put_le(desc, 28, 4, f->target_window);
    put_le(desc, 32, 4, f->query_start);
    put_le(desc, 36, 4, f->target_start);
    put_le(desc, 40, 2, (uint64_t)f->query_len);
    put_le(desc, 42, 2, (uint64_t)f->target_len);
    put_le(desc, 44, 2, (uint64_t)f->limit);
    put_le(desc, 48, 8, f->result_base);
    put_le(desc, 56, 4, f->result_size);
}

/* Store a window whose aligned part holds the given symbols */
static void store_window(rds_memory *memory, uint64_t base, int alphabet,
                         const uint8_t *symbols, uint64_t start, int length,
                         uint64_t window)
{
    uint64_t k;
    uint64_t total = window > start + (uint64_t)length ? window : start + (uint64_t)length;

    for (k = 0; k < total; k++) {
        uint8_t symbol = (k >= start && k < start + (uint64_t)length)
                             ? symbols[k - start]
                             : (uint8_t)((k * 7 + 3) & (alphabet ? 31 : 3));
        uint8_t byte;

        if (alphabet == RDS_ALPHA_DNA2) {
            uint64_t addr = base + k / 4;
            int shift = (int)(2 * (k % 4));

            rds_mem_read(memory, addr, &byte, 1);
            byte = (uint8_t)((byte & ~(3 << shift)) | (symbol << shift));
            rds_mem_write(memory, addr, &byte, 1);
        } else {
            byte = (uint8_t)(symbol | 0xE0);
            rds_mem_write(memory, base + k, &byte, 1);
        }
    }
}

static void check(const char *name, int condition, const char *what)
{
    if (condition)
        return;
    record_failed++;
    printf("  FAIL %s: %s\n", name, what);
}

static void fill_symbols(uint8_t *symbols, int length, int alphabet, unsigned seed)
{
    int k;
    unsigned state = seed;

    for (k = 0; k < length; k++) {
        state = state * 1103515245u + 12345u;
        symbols[k] = (uint8_t)((state >> 16) & (alphabet ? 31 : 3));
    }
}

/* Copy with substitutions, insertions and deletions */
static void mutate(const uint8_t *from, uint8_t *to, int length, int alphabet, unsigned seed)
{
    int k;
    int source = 0;
    unsigned state = seed;

    for (k = 0; k < length; k++) {
        unsigned pick;

        state = state * 1103515245u + 12345u;
        pick = (state >> 16) % 16;
        if (pick == 0)
            source++;
        if (pick == 1 || source >= length) {
            to[k] = (uint8_t)((state >> 24) & (alphabet ? 31 : 3));
            continue;
        }
        to[k] = pick == 2 ? (uint8_t)((state >> 24) & (alphabet ? 31 : 3)) : from[source];
        source++;
    }
}

static void publish(rds_system *system, int number, int match, int mismatch)
{
    rds_param_set *set = rds_system_set(system, number);
    int a;
    int b;

    for (a = 0; a < RDS_ALPHA; a++)
        for (b = 0; b < RDS_ALPHA; b++)
            set->sub[a][b] = (int8_t)(a == b ? match : mismatch);
    set->q1 = 4;
    set->e1 = 2;
    set->q2 = 24;
    set->e2 = 1;
    set->valid = 1;
}

static void default_fields(desc_fields *f, int m, int n)
{
    memset(f, 0, sizeof(*f));
    f->mode = RDS_MODE_EXTEND;
    f->traceback = 1;
    f->tag = 0x1234;
    f->query_window = (uint64_t)m + 9;
    f->target_window = (uint64_t)n + 5;
    f->query_start = 7;
    f->target_start = 3;
    f->query_len = m;
    f->target_len = n;
    f->result_base = RESULT_BASE;
    f->result_size = 4096;
}

/* Run the same job straight on the core */
static rds_job *direct_job(rds_system *system, const desc_fields *f, int trap_at, int cause)
{
    rds_job_params params;
    const rds_param_set *set = rds_system_set(system, f->set);
    rds_job *job;

    rds_params_init(&params);
    params.mode = f->mode;
    params.alphabet = f->alphabet;
    params.width = 64 << f->band;
    params.q1 = set->q1;
    params.e1 = set->e1;
    params.q2 = set->q2;
    params.e2 = set->e2;
    params.zdrop_en = f->zdrop_en;
    params.zdrop = f->zdrop;
    params.bonus = f->bonus;
    params.traceback = f->traceback;
    params.query_len = f->query_len;
    params.target_len = f->target_len;
    params.query = query_symbols;
    params.target = target_symbols;
    memcpy(params.sub, set->sub, sizeof(params.sub));
    job = rds_job_run(&params, 0);
    if (job && trap_at >= 0)
        rds_job_set_trap(job, trap_at, cause);
    return job;
}

/* Compare a completion record with the core result */
static void check_result(const char *name, const uint8_t *cpl, const rds_result *r,
                         const desc_fields *f)
{
    char text[256];

    snprintf(text, sizeof(text), "score %d, core %d", (int)(int32_t)get_le(cpl, 12, 4),
             (int)r->score);
    check(name, (int32_t)get_le(cpl, 12, 4) == r->score, text);
    check(name, get_le(cpl, 16, 2) == (uint64_t)r->end_i && get_le(cpl, 18, 2) == (uint64_t)r->end_j,
          "end cell");
    check(name, (int32_t)get_le(cpl, 20, 4) == r->gmax && get_le(cpl, 24, 2) == (uint64_t)r->gmax_i &&
                    get_le(cpl, 26, 2) == (uint64_t)r->gmax_j,
          "global maximum");
    check(name, ((get_le(cpl, 0, 2) >> 7) & 1) == (uint64_t)r->mqe_ok &&
                    (int32_t)get_le(cpl, 28, 4) == (r->mqe_ok ? r->mqe : 0) &&
                    get_le(cpl, 32, 2) == (uint64_t)(r->mqe_ok ? r->mqe_j : 0),
          "end-of-query maximum");
    check(name, ((get_le(cpl, 0, 2) >> 8) & 1) == (uint64_t)r->mte_ok &&
                    (int32_t)get_le(cpl, 36, 4) == (r->mte_ok ? r->mte : 0) &&
                    get_le(cpl, 34, 2) == (uint64_t)(r->mte_ok ? r->mte_i : 0),
          "end-of-target maximum");
    check(name, get_le(cpl, 48, 4) == r->cells, "useful cells");
    check(name, get_le(cpl, 2, 2) == (uint64_t)f->tag, "tag");
    check(name, ((get_le(cpl, 0, 2) >> 10) & 1) == (uint64_t)f->traceback, "TB bit");
    check(name, get_le(cpl, 56, 8) == 0, "reserved bytes");

    /* Only a completed traceback job has a start cell */
    if (f->traceback && !(get_le(cpl, 0, 2) & 0x10)) {
        snprintf(text, sizeof(text), "start (%d,%d), core (%d,%d)", (int)get_le(cpl, 52, 2),
                 (int)get_le(cpl, 54, 2), r->start_i, r->start_j);
        check(name, get_le(cpl, 52, 2) == (uint64_t)r->start_i &&
                        get_le(cpl, 54, 2) == (uint64_t)r->start_j,
              text);
    } else {
        check(name, get_le(cpl, 52, 4) == 0, "start cell of a trapped or score-only job");
    }
}

static void report(const char *name, long before)
{
    if (record_failed == before) {
        record_passed++;
        printf("  %-44s ok\n", name);
    } else {
        printf("  %-44s FAIL\n", name);
    }
}

static int run(rds_system *system, const desc_fields *f, int group_width, rds_outcome *out)
{
    uint8_t desc[RDS_DESC_BYTES];
    rds_desc_context context;

    context.queue = 5;
    context.index = 0x2222;
    context.seq = 0x3333;
    context.group_width = group_width;
    make_desc(desc, f);
    return rds_run_desc(system, desc, 0, &context, out);
}

static void prepare(rds_system *system, const desc_fields *f)
{
    rds_memory *memory = rds_system_memory(system);
    uint8_t fill[4096];

    rds_mem_clear(memory);
    store_window(memory, QUERY_BASE, f->alphabet, query_symbols, f->query_start,
                 f->query_len, f->query_window);
    store_window(memory, TARGET_BASE, f->alphabet, target_symbols, f->target_start,
                 f->target_len, f->target_window);
    memset(fill, FILL_BYTE, sizeof(fill));
    rds_mem_write(memory, RESULT_BASE, fill, sizeof(fill));
}

/* Completed traceback job with records at the top of the buffer */
static void test_complete(rds_system *system, int alphabet, const char *name)
{
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;
    int m = 180;
    int n = 190;
    int k;
    uint8_t below;

    default_fields(&f, m, n);
    f.alphabet = alphabet;
    f.bonus = 7;
    fill_symbols(query_symbols, m, alphabet, 11);
    mutate(query_symbols, target_symbols, n, alphabet, 12);
    prepare(system, &f);
    rds_outcome_init(&out);
    check(name, run(system, &f, 64, &out) == 0 && !out.parked, "run");
    job = direct_job(system, &f, -1, 0);
    if (job && out.job) {
        const rds_result *r = rds_job_result(job);
        const uint8_t *cpl = out.completion;
        uint64_t count = (uint64_t)rds_job_num_records(job);
        uint64_t first = f.result_size - 4 * count;

        check_result(name, cpl, r, &f);
        check(name, (get_le(cpl, 0, 2) & 0x5F) == 0x40, "status");
        check(name, get_le(cpl, 4, 2) == (uint64_t)r->term_d, "LAST_D");
        check(name, get_le(cpl, 6, 2) == 0x2222 && get_le(cpl, 8, 2) == 0x3333 &&
                        get_le(cpl, 10, 2) == 5,
              "index, sequence and queue");
        check(name, get_le(cpl, 40, 4) == count && get_le(cpl, 44, 4) == first,
              "OP_COUNT and FIRST");
        check(name, ((get_le(cpl, 0, 2) >> 9) & 1) ==
                        (uint64_t)(r->mqe_ok && r->mqe + f.bonus > r->gmax),
              "BONUS bit");
        for (k = 0; k < (int)count; k++) {
            uint8_t word[4];

            rds_mem_read(rds_system_memory(system), RESULT_BASE + first + 4 * (uint64_t)k, word, 4);
            check(name, get_le(word, 0, 4) == rds_job_record(job, k), "record in memory");
        }
        rds_mem_read(rds_system_memory(system), RESULT_BASE + first - 1, &below, 1);
        check(name, below == FILL_BYTE, "buffer below FIRST changed");
        check(name, count > 1, "alignment has records");
    } else {
        check(name, 0, "job did not run");
    }
    rds_job_free(job);
    rds_outcome_free(&out);
    report(name, before);
}

/* Score-only local protein job */
static void test_score_only(rds_system *system)
{
    const char *name = "record_score_only_protein_local";
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;

    default_fields(&f, 120, 100);
    f.alphabet = RDS_ALPHA_PROT5;
    f.mode = RDS_MODE_LOCAL;
    f.traceback = 0;
    f.band = 1;
    f.set = 2;
    f.result_size = 0;
    fill_symbols(query_symbols, 120, 1, 21);
    mutate(query_symbols, target_symbols, 100, 1, 22);
    prepare(system, &f);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0, "run");
    job = direct_job(system, &f, -1, 0);
    if (job) {
        check_result(name, out.completion, rds_job_result(job), &f);
        check(name, get_le(out.completion, 40, 8) == 0, "OP_COUNT and FIRST");
        check(name, (get_le(out.completion, 0, 2) & 0x45F) == 0x040, "status");
    }
    rds_job_free(job);
    rds_outcome_free(&out);
    report(name, before);
}

/* Traps before anti-diagonal 0 */
static void expect_early_trap(rds_system *system, const char *name, const desc_fields *f,
                              int cause)
{
    rds_outcome out;
    long before = record_failed;
    const uint8_t *cpl = out.completion;
    int k;
    int zero = 1;
    char text[128];

    rds_outcome_init(&out);
    check(name, run(system, f, 0, &out) == 0 && !out.parked, "run");
    snprintf(text, sizeof(text), "status %04x", (unsigned)get_le(cpl, 0, 2));
    check(name, get_le(cpl, 0, 2) == (uint64_t)(cause | 0x10 | f->traceback << 10), text);
    check(name, get_le(cpl, 2, 2) == (uint64_t)f->tag, "tag");
    check(name, get_le(cpl, 4, 2) == 0, "LAST_D");
    for (k = 12; k < RDS_CPL_BYTES; k++)
        if (cpl[k])
            zero = 0;
    check(name, zero, "result fields not zero");
    rds_outcome_free(&out);
    report(name, before);
}

static void test_early_traps(rds_system *system)
{
    desc_fields base;
    desc_fields f;

    default_fields(&base, 50, 50);
    fill_symbols(query_symbols, 50, 0, 31);
    mutate(query_symbols, target_symbols, 50, 0, 32);
    prepare(system, &base);

    f = base;
    f.mode = 3;
    expect_early_trap(system, "record_desc_mode", &f, RDS_CAUSE_DESC);
    f = base;
    f.band = 3;
    expect_early_trap(system, "record_desc_band", &f, RDS_CAUSE_DESC);
    f = base;
    f.mode = RDS_MODE_GLOBAL;
    f.zdrop_en = 1;
    expect_early_trap(system, "record_desc_global_zdrop", &f, RDS_CAUSE_DESC);
    f = base;
    f.query_len = 0;
    expect_early_trap(system, "record_desc_query_empty", &f, RDS_CAUSE_DESC);
    f = base;
    f.alphabet = RDS_ALPHA_PROT5;
    f.target_len = RDS_PROT_MAX_LEN + 1;
    expect_early_trap(system, "record_desc_protein_too_long", &f, RDS_CAUSE_DESC);
    f = base;
    f.result_size = 0;
    expect_early_trap(system, "record_desc_result_size_zero", &f, RDS_CAUSE_DESC);
    f = base;
    f.result_size = 4094;
    expect_early_trap(system, "record_desc_result_size_odd", &f, RDS_CAUSE_DESC);
    f = base;
    f.result_base = RESULT_BASE + 2;
    expect_early_trap(system, "record_desc_result_base", &f, RDS_CAUSE_DESC);
    f = base;
    f.set = 6;
    expect_early_trap(system, "record_set_unpublished", &f, RDS_CAUSE_SET);
    f = base;
    f.set = 6;
    f.mode = 3;
    expect_early_trap(system, "record_desc_before_set", &f, RDS_CAUSE_DESC);
}

static void test_parked(rds_system *system)
{
    const char *name = "record_width_parked";
    desc_fields f;
    rds_outcome out;
    long before = record_failed;

    default_fields(&f, 50, 50);
    f.band = 1;
    rds_outcome_init(&out);
    check(name, run(system, &f, 64, &out) == 0 && out.parked, "not parked");
    rds_outcome_free(&out);
    default_fields(&f, 50, 50);
    f.band = 3;
    check(name, run(system, &f, 64, &out) == 0 && !out.parked &&
                    out.cause == RDS_CAUSE_DESC,
          "illegal width parked");
    rds_outcome_free(&out);
    report(name, before);
}

static void test_descriptor_read_error(rds_system *system)
{
    const char *name = "record_descriptor_read_error";
    desc_fields f;
    rds_outcome out;
    rds_desc_context context = {1, 2, 3, 0};
    uint8_t desc[RDS_DESC_BYTES];
    long before = record_failed;

    default_fields(&f, 50, 50);
    make_desc(desc, &f);
    rds_mem_write(rds_system_memory(system), DESC_BASE, desc, sizeof(desc));
    rds_mem_add_read_error(rds_system_memory(system), DESC_BASE + 40, 1);
    rds_outcome_init(&out);
    check(name, rds_run_desc_at(system, DESC_BASE, &context, &out) == 0, "run");
    check(name, get_le(out.completion, 0, 2) == (RDS_CAUSE_AXI_READ | 0x10), "status");
    check(name, get_le(out.completion, 2, 2) == 0, "tag not 0");
    rds_outcome_free(&out);
    rds_mem_clear_errors(rds_system_memory(system));
    report(name, before);
}

/* First anti-diagonal whose band holds an in-matrix cell of row i */
static int first_row_diag(const rds_job *job, int i, int n)
{
    int j;
    int best = -1;

    for (j = 1; j <= n; j++)
        if (rds_job_in_band(job, i, j) && (best < 0 || i + j - 2 < best))
            best = i + j - 2;
    return best;
}

static int first_col_diag(const rds_job *job, int j, int m)
{
    int i;
    int best = -1;

    for (i = 1; i <= m; i++)
        if (rds_job_in_band(job, i, j) && (best < 0 || i + j - 2 < best))
            best = i + j - 2;
    return best;
}

/* Compare a trapped record with the core replay */
static void check_trap(rds_system *system, const char *name, const desc_fields *f,
                       const rds_outcome *out, int r, int cause)
{
    rds_job *job = direct_job(system, f, r, cause);
    const uint8_t *cpl = out->completion;
    char text[160];
    uint64_t status;

    if (!job) {
        check(name, 0, "job did not run");
        return;
    }
    snprintf(text, sizeof(text), "cause %d, expected %d at %d", out->cause, cause, r);
    check(name, out->cause == cause, text);
    check_result(name, cpl, rds_job_result(job), f);
    status = get_le(cpl, 0, 2);
    check(name, (status & 0x7F) == (uint64_t)(cause | 0x10 | (r > 0 ? 0x40 : 0)), "status");
    check(name, get_le(cpl, 4, 2) == (uint64_t)(r > 0 ? r - 1 : 0), "LAST_D");
    check(name, get_le(cpl, 40, 8) == 0, "OP_COUNT and FIRST");
    check(name, (int32_t)get_le(cpl, 12, 4) == rds_job_result(job)->gmax, "score is not GMAX");
    rds_job_free(job);
}

static void test_window(rds_system *system)
{
    const char *name = "record_window_query_end";
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;
    int m = 150;
    int n = 160;
    int row;
    int r = -1;

    default_fields(&f, m, n);
    f.query_window = f.query_start + (uint64_t)m - 10;
    fill_symbols(query_symbols, m, 0, 41);
    mutate(query_symbols, target_symbols, n, 0, 42);
    prepare(system, &f);
    job = direct_job(system, &f, -1, 0);
    for (row = m - 9; row <= m; row++) {
        int d = first_row_diag(job, row, n);

        if (d >= 0 && (r < 0 || d < r))
            r = d;
    }
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0, "run");
    check_trap(system, name, &f, &out, r, RDS_CAUSE_WINDOW);
    rds_outcome_free(&out);
    rds_job_free(job);
    report(name, before);

    /* Trap on anti-diagonal 0 with a tie against a read error */
    name = "record_window_first_diagonal";
    before = record_failed;
    default_fields(&f, m, n);
    f.query_window = f.query_start;
    prepare(system, &f);
    rds_mem_add_read_error(rds_system_memory(system), TARGET_BASE + f.target_start / 4, 1);
    check(name, run(system, &f, 0, &out) == 0, "run");
    check_trap(system, name, &f, &out, 0, RDS_CAUSE_WINDOW);
    rds_outcome_free(&out);
    rds_mem_clear_errors(rds_system_memory(system));
    report(name, before);

    /* A job that drops first never needs the residue */
    name = "record_window_after_zdrop";
    before = record_failed;
    default_fields(&f, m, n);
    f.zdrop_en = 1;
    f.zdrop = 10;
    f.query_window = f.query_start + (uint64_t)m - 10;
    fill_symbols(target_symbols, n, 0, 43);
    prepare(system, &f);
    job = direct_job(system, &f, -1, 0);
    check(name, rds_job_result(job)->term == RDS_TERM_ZDROP &&
                    rds_job_result(job)->term_d < first_row_diag(job, m - 9, n),
          "job does not drop early enough");
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_NONE, "trapped");
    check_result(name, out.completion, rds_job_result(job), &f);
    check(name, (get_le(out.completion, 0, 2) & 0x3F) == 0x20, "status");
    rds_outcome_free(&out);
    rds_job_free(job);
    report(name, before);
}

static void test_read_error(rds_system *system)
{
    const char *name = "record_read_error_target";
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;
    int m = 200;
    int n = 200;
    uint64_t beat;
    int j;
    int r = -1;

    default_fields(&f, m, n);
    fill_symbols(query_symbols, m, 0, 51);
    mutate(query_symbols, target_symbols, n, 0, 52);
    prepare(system, &f);
    job = direct_job(system, &f, -1, 0);

    /* Fail the beat that holds target column 150 */
    beat = (TARGET_BASE + (f.target_start + 149) / 4) & ~(uint64_t)15;
    rds_mem_add_read_error(rds_system_memory(system), beat + 3, 2);
    for (j = 1; j <= n; j++) {
        uint64_t addr = TARGET_BASE + (f.target_start + (uint64_t)j - 1) / 4;
        int d = first_col_diag(job, j, m);

        if ((addr & ~(uint64_t)15) == beat && d >= 0 && (r < 0 || d < r))
            r = d;
    }
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0, "run");
    check_trap(system, name, &f, &out, r, RDS_CAUSE_AXI_READ);
    rds_outcome_free(&out);
    rds_mem_clear_errors(rds_system_memory(system));
    report(name, before);

    /* An error beat outside the aligned residues is never read */
    name = "record_read_error_unused_beat";
    before = record_failed;
    rds_mem_add_read_error(rds_system_memory(system), TARGET_BASE + 0x400, 16);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_NONE, "trapped");
    rds_outcome_free(&out);
    rds_mem_clear_errors(rds_system_memory(system));
    rds_job_free(job);
    report(name, before);
}

/* Traceback depth at exactly the last stored anti-diagonal */
static void test_tb_depth(rds_system *system)
{
    const char *name = "record_tb_depth_last_stored";
    desc_fields f;
    rds_outcome out;
    long before = record_failed;

    default_fields(&f, 4096, 4097);
    f.mode = RDS_MODE_GLOBAL;
    f.result_size = 1 << 16;
    fill_symbols(query_symbols, 4096, 0, 61);
    mutate(query_symbols, target_symbols, 4098, 0, 62);
    prepare(system, &f);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_NONE,
          "job ending on anti-diagonal 8191 trapped");
    check(name, get_le(out.completion, 4, 2) == 8191, "LAST_D");
    rds_outcome_free(&out);
    report(name, before);

    name = "record_tb_depth_overflow";
    before = record_failed;
    f.target_len = 4098;
    f.target_window += 1;
    prepare(system, &f);
    check(name, run(system, &f, 0, &out) == 0, "run");
    check_trap(system, name, &f, &out, RDS_TB_DEPTH, RDS_CAUSE_TB_DEPTH);
    check(name, get_le(out.completion, 4, 2) == 8191, "LAST_D");
    rds_outcome_free(&out);

    f.traceback = 0;
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_NONE,
          "score-only job trapped");
    rds_outcome_free(&out);
    report(name, before);
}

/* Start cell of a local job in the middle, and of the empty alignment */
static void test_start_cell(rds_system *system)
{
    const char *name = "record_start_local_middle";
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;
    int k;

    default_fields(&f, 60, 200);
    f.mode = RDS_MODE_LOCAL;
    f.band = 1;
    fill_symbols(target_symbols, 200, 0, 91);
    for (k = 0; k < 60; k++)
        query_symbols[k] = target_symbols[k + 90];
    query_symbols[0] ^= 1;
    query_symbols[1] ^= 2;
    prepare(system, &f);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_NONE, "run");
    job = direct_job(system, &f, -1, 0);
    if (job) {
        const rds_result *r = rds_job_result(job);

        check_result(name, out.completion, r, &f);
        check(name, r->start_i > 0 && r->start_j > 0, "local start not in the middle");
        check(name, r->end_i - r->start_i == r->end_j - r->start_j, "ungapped match not found");
    }
    rds_outcome_free(&out);
    rds_job_free(job);
    report(name, before);

    name = "record_start_empty_alignment";
    before = record_failed;
    default_fields(&f, 40, 40);
    for (k = 0; k < 40; k++) {
        query_symbols[k] = 0;
        target_symbols[k] = 3;
    }
    prepare(system, &f);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_NONE, "run");
    check(name, get_le(out.completion, 16, 4) == 0, "end cell not (0, 0)");
    check(name, get_le(out.completion, 40, 8) == 0, "OP_COUNT and FIRST");
    check(name, get_le(out.completion, 52, 4) == 0, "start cell");
    check(name, (get_le(out.completion, 0, 2) & 0x45F) == 0x440, "status");
    check(name, out.record_count == 0, "records placed");
    rds_outcome_free(&out);
    report(name, before);
}

static void test_result_overflow(rds_system *system)
{
    const char *name = "record_result_overflow";
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;
    int total;
    int k;

    default_fields(&f, 120, 130);
    f.result_size = 8;
    fill_symbols(query_symbols, 120, 0, 71);
    mutate(query_symbols, target_symbols, 130, 0, 72);
    prepare(system, &f);
    job = direct_job(system, &f, -1, 0);
    total = rds_job_num_records(job);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_RESULT_OVF,
          "no overflow");
    check(name, total > 2, "alignment too short");
    check_result(name, out.completion, rds_job_result(job), &f);
    check(name, (get_le(out.completion, 0, 2) & 0x1F) == (RDS_CAUSE_RESULT_OVF | 0x10), "status");
    check(name, get_le(out.completion, 40, 4) == 2 && get_le(out.completion, 44, 4) == 0,
          "OP_COUNT and FIRST");
    for (k = 0; k < 2; k++) {
        uint8_t word[4];

        rds_mem_read(rds_system_memory(system), RESULT_BASE + 4 * (uint64_t)k, word, 4);
        check(name, get_le(word, 0, 4) == rds_job_record(job, total - 2 + k),
              "kept records are not the last of the alignment");
    }
    rds_outcome_free(&out);
    rds_job_free(job);
    report(name, before);
}

static void test_write_error(rds_system *system)
{
    const char *name = "record_write_error";
    desc_fields f;
    rds_outcome out;
    rds_job *job;
    long before = record_failed;

    default_fields(&f, 120, 130);
    fill_symbols(query_symbols, 120, 0, 81);
    mutate(query_symbols, target_symbols, 130, 0, 82);
    prepare(system, &f);
    rds_mem_add_write_error(rds_system_memory(system), RESULT_BASE + f.result_size - 4, 4);
    job = direct_job(system, &f, -1, 0);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_AXI_WRITE,
          "no write trap");
    check_result(name, out.completion, rds_job_result(job), &f);
    check(name, (get_le(out.completion, 0, 2) & 0x5F) == (RDS_CAUSE_AXI_WRITE | 0x50), "status");
    check(name, get_le(out.completion, 40, 8) == 0, "OP_COUNT and FIRST");
    check(name, out.records_undefined, "records not marked undefined");
    rds_outcome_free(&out);
    rds_mem_clear_errors(rds_system_memory(system));
    rds_job_free(job);
    report(name, before);
}

/* STAT_CELLS share of a finished job and of a trapped one */
static void test_stat_cells(rds_system *system)
{
    const char *name = "record_stat_cells";
    desc_fields f;
    rds_outcome out;
    long before = record_failed;
    uint32_t cells;

    default_fields(&f, 90, 110);
    f.traceback = 0;
    f.result_size = 0;
    fill_symbols(query_symbols, 90, 0, 91);
    mutate(query_symbols, target_symbols, 110, 0, 92);
    prepare(system, &f);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0, "run");
    cells = (uint32_t)get_le(out.completion, 48, 4);
    check(name, cells > 0, "no cells");
    check(name, rds_stat_cells(out.completion, RDS_FATE_WRITTEN) == cells, "written record");
    check(name, rds_stat_cells(out.completion, RDS_FATE_WRITE_FAILED) == cells, "failed record");
    check(name, rds_stat_cells(out.completion, RDS_FATE_SQUASHED) == 0, "squashed job");
    rds_outcome_free(&out);

    f.target_window = f.target_start + 40;
    prepare(system, &f);
    rds_outcome_init(&out);
    check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_WINDOW, "window trap");
    cells = (uint32_t)get_le(out.completion, 48, 4);
    check(name, cells > 0, "no cells before the trap");
    check(name, rds_stat_cells(out.completion, RDS_FATE_WRITTEN) == cells, "trap record");
    check(name, rds_stat_cells(out.completion, RDS_FATE_SQUASHED) == 0, "squashed trap record");
    rds_outcome_free(&out);
    report(name, before);
}

/* Screening: expected record of a job that passes, from the same job without screening */
static void run_plain(rds_system *system, const desc_fields *f, uint8_t *cpl)
{
    desc_fields plain = *f;
    rds_outcome out;

    plain.screen = 0;
    plain.limit = 0;
    rds_outcome_init(&out);
    if (run(system, &plain, 0, &out) != 0)
        memset(cpl, 0xFF, RDS_CPL_BYTES);
    else
        memcpy(cpl, out.completion, RDS_CPL_BYTES);
    rds_outcome_free(&out);
}

/* Screened jobs that pass carry the plain record plus SCREENED, INCOMPLETE and BOUND */
static void expect_passed(rds_system *system, const char *name, const desc_fields *f,
                          int incomplete, uint32_t bound)
{
    uint8_t plain[RDS_CPL_BYTES];
    rds_outcome out;
    char text[160];
    int k;
    int same = 1;

    run_plain(system, f, plain);
    put_le(plain, 0, 2, get_le(plain, 0, 2) | 0x1000 | (uint64_t)incomplete << 13);
    put_le(plain, 56, 4, bound);
    rds_outcome_init(&out);
    check(name, run(system, f, 0, &out) == 0, rds_run_error());
    for (k = 0; k < RDS_CPL_BYTES; k++)
        if (out.completion[k] != plain[k])
            same = 0;
    snprintf(text, sizeof(text), "record differs: status %04x BOUND %u, expected %04x %u",
             (unsigned)get_le(out.completion, 0, 2), (unsigned)get_le(out.completion, 56, 4),
             (unsigned)get_le(plain, 0, 2), (unsigned)bound);
    check(name, same, text);
    check(name, rds_stat_screened(out.completion, RDS_FATE_WRITTEN) == 1 &&
                    rds_stat_filtered(out.completion, RDS_FATE_WRITTEN) == 0,
          "STAT_SCREENED and STAT_FILTERED of a passed job");
    rds_outcome_free(&out);
}

/* A filtered record holds only its identity, the three bits and BOUND */
static void expect_filtered(rds_system *system, const char *name, const desc_fields *f,
                            uint32_t bound)
{
    rds_outcome out;
    const uint8_t *cpl = out.completion;
    char text[160];
    int k;
    int zero = 1;

    rds_outcome_init(&out);
    check(name, run(system, f, 0, &out) == 0 && !out.parked, rds_run_error());
    snprintf(text, sizeof(text), "status %04x BOUND %u, expected 1800 %u",
             (unsigned)get_le(cpl, 0, 2), (unsigned)get_le(cpl, 56, 4), (unsigned)bound);
    check(name, get_le(cpl, 0, 2) == 0x1800 && get_le(cpl, 56, 4) == bound, text);
    check(name, get_le(cpl, 2, 2) == (uint64_t)f->tag && get_le(cpl, 6, 2) == 0x2222 &&
                    get_le(cpl, 8, 2) == 0x3333 && get_le(cpl, 10, 2) == 5,
          "tag, index, sequence and queue");
    for (k = 4; k < RDS_CPL_BYTES; k++)
        if (cpl[k] && !(k >= 6 && k < 12) && !(k >= 56 && k < 60))
            zero = 0;
    check(name, zero, "other fields not zero");
    check(name, out.cause == RDS_CAUSE_NONE && out.job == NULL && out.record_count == 0,
          "filtered job ran or trapped");
    check(name, rds_stat_screened(cpl, RDS_FATE_WRITTEN) == 1 &&
                    rds_stat_filtered(cpl, RDS_FATE_WRITTEN) == 1 &&
                    rds_stat_filtered(cpl, RDS_FATE_SQUASHED) == 0 &&
                    rds_stat_screened(cpl, RDS_FATE_WRITE_FAILED) == 0 &&
                    rds_stat_cells(cpl, RDS_FATE_WRITTEN) == 0,
          "statistics of a filtered record");
    rds_outcome_free(&out);
}

static void screen_fields(desc_fields *f, int m, int n, int limit)
{
    default_fields(f, m, n);
    f->mode = RDS_MODE_GLOBAL;
    f->traceback = 0;
    f->result_size = 0;
    f->screen = 1;
    f->limit = limit;
}

static void test_screen_rules(rds_system *system)
{
    desc_fields base;
    desc_fields f;
    rds_outcome out;
    const char *name;
    long before;

    screen_fields(&base, 50, 50, 100);
    fill_symbols(query_symbols, 50, 0, 51);
    mutate(query_symbols, target_symbols, 50, 0, 52);
    prepare(system, &base);

    /* SCREEN needs a global score-only job; the trap record is not screened */
    f = base;
    f.mode = RDS_MODE_EXTEND;
    expect_early_trap(system, "record_screen_extension", &f, RDS_CAUSE_DESC);
    f = base;
    f.mode = RDS_MODE_LOCAL;
    expect_early_trap(system, "record_screen_local", &f, RDS_CAUSE_DESC);
    f = base;
    f.traceback = 1;
    f.result_size = 4096;
    expect_early_trap(system, "record_screen_traceback", &f, RDS_CAUSE_DESC);
    f = base;
    f.set = 6;
    expect_early_trap(system, "record_screen_set_unpublished", &f, RDS_CAUSE_SET);

    /* The new rule comes before width parking */
    name = "record_screen_rule_before_parking";
    before = record_failed;
    f = base;
    f.mode = RDS_MODE_EXTEND;
    f.band = 1;
    rds_outcome_init(&out);
    check(name, run(system, &f, 64, &out) == 0 && !out.parked && out.cause == RDS_CAUSE_DESC,
          "parked or not trapped");
    rds_outcome_free(&out);
    f = base;
    f.band = 1;
    check(name, run(system, &f, 64, &out) == 0 && out.parked, "legal screened job not parked");
    rds_outcome_free(&out);
    report(name, before);

    /* A job with SCREEN clear ignores LIMIT */
    name = "record_screen_clear_ignores_limit";
    before = record_failed;
    f = base;
    f.screen = 0;
    f.limit = 0;
    {
        uint8_t plain[RDS_CPL_BYTES];

        run_plain(system, &f, plain);
        f.limit = 3;
        rds_outcome_init(&out);
        check(name, run(system, &f, 0, &out) == 0, "run");
        check(name, memcmp(plain, out.completion, RDS_CPL_BYTES) == 0, "record differs");
        check(name, get_le(out.completion, 56, 8) == 0 &&
                        (get_le(out.completion, 0, 2) & 0x3800) == 0,
              "screening fields set");
        check(name, rds_stat_screened(out.completion, RDS_FATE_WRITTEN) == 0, "STAT_SCREENED");
        rds_outcome_free(&out);
    }
    report(name, before);
}

static void test_screen_outcomes(rds_system *system)
{
    desc_fields f;
    const char *name;
    long before;
    int k;

    /* Length difference above the limit, filtered without reading, window error ignored */
    name = "record_screen_filtered_at_once";
    before = record_failed;
    screen_fields(&f, 60, 90, 29);
    fill_symbols(query_symbols, 60, 0, 61);
    mutate(query_symbols, target_symbols, 90, 0, 62);
    f.target_window = f.target_start;
    prepare(system, &f);
    expect_filtered(system, name, &f, 30);
    report(name, before);

    /* The query is the longer one here, so it gives the columns */
    name = "record_screen_filtered_at_once_query_longer";
    before = record_failed;
    screen_fields(&f, 300, 100, 199);
    f.alphabet = RDS_ALPHA_PROT5;
    f.set = 2;
    fill_symbols(query_symbols, 300, 1, 63);
    fill_symbols(target_symbols, 100, 1, 64);
    prepare(system, &f);
    expect_filtered(system, name, &f, 200);
    report(name, before);

    /* Unrelated sequences of equal length stop early */
    name = "record_screen_filtered_early";
    before = record_failed;
    screen_fields(&f, 400, 400, 20);
    fill_symbols(query_symbols, 400, 0, 65);
    fill_symbols(target_symbols, 400, 0, 66);
    prepare(system, &f);
    expect_filtered(system, name, &f, 21);
    report(name, before);

    /* Related sequences pass and run as without screening */
    name = "record_screen_passed_dna";
    before = record_failed;
    screen_fields(&f, 300, 310, 200);
    fill_symbols(query_symbols, 300, 0, 67);
    mutate(query_symbols, target_symbols, 310, 0, 68);
    prepare(system, &f);
    {
        rds_screen_params params;
        rds_screen_result result;

        params.long_len = 310;
        params.short_len = 300;
        params.width = 64;
        params.alphabet = RDS_ALPHA_DNA2;
        params.limit = 200;
        params.cols = target_symbols;
        params.rows = query_symbols;
        params.col_bad = 0;
        params.row_bad = 0;
        check(name, rds_screen_run(&params, 1, &result) == 0 && !result.filtered &&
                        result.bound >= 10,
              "walk");
        expect_passed(system, name, &f, 0, result.bound);
    }
    report(name, before);

    /* A protein job on a 128-wide band whose query gives the columns */
    name = "record_screen_passed_protein";
    before = record_failed;
    screen_fields(&f, 220, 200, 400);
    f.alphabet = RDS_ALPHA_PROT5;
    f.band = 1;
    f.set = 2;
    fill_symbols(target_symbols, 200, 1, 69);
    mutate(target_symbols, query_symbols, 220, 1, 70);
    prepare(system, &f);
    {
        rds_screen_params params;
        rds_screen_result result;

        params.long_len = 220;
        params.short_len = 200;
        params.width = 128;
        params.alphabet = RDS_ALPHA_PROT5;
        params.limit = 400;
        params.cols = query_symbols;
        params.rows = target_symbols;
        params.col_bad = 0;
        params.row_bad = 0;
        check(name, rds_screen_run(&params, 1, &result) == 0 && !result.filtered, "walk");
        expect_passed(system, name, &f, 0, result.bound);
    }
    report(name, before);

    /* A window end in the target makes the walk incomplete, and the run traps on it */
    name = "record_screen_incomplete_window";
    before = record_failed;
    screen_fields(&f, 300, 300, 200);
    fill_symbols(query_symbols, 300, 0, 71);
    for (k = 0; k < 300; k++)
        target_symbols[k] = query_symbols[k];
    f.target_window = f.target_start + 120;
    prepare(system, &f);
    {
        rds_screen_params params;
        rds_screen_result result;
        rds_outcome out;

        params.long_len = 300;
        params.short_len = 300;
        params.width = 64;
        params.alphabet = RDS_ALPHA_DNA2;
        params.limit = 200;
        params.cols = target_symbols;
        params.rows = query_symbols;
        params.col_bad = 121;
        params.row_bad = 0;
        check(name, rds_screen_run(&params, 1, &result) == 0 && result.incomplete &&
                        !result.filtered,
              "walk not incomplete");
        expect_passed(system, name, &f, 1, result.bound);
        rds_outcome_init(&out);
        check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_WINDOW &&
                        (get_le(out.completion, 0, 2) & 0x3810) == 0x3010,
              "trap record without SCREENED and INCOMPLETE");
        rds_outcome_free(&out);
    }
    report(name, before);

    /* A read error in the query's first beat ends the walk at its first stop */
    name = "record_screen_incomplete_read_error";
    before = record_failed;
    screen_fields(&f, 200, 200, 200);
    fill_symbols(query_symbols, 200, 0, 73);
    mutate(query_symbols, target_symbols, 200, 0, 74);
    prepare(system, &f);
    rds_mem_add_read_error(rds_system_memory(system), QUERY_BASE + f.query_start / 4, 1);
    {
        rds_outcome out;

        rds_outcome_init(&out);
        check(name, run(system, &f, 0, &out) == 0 && out.cause == RDS_CAUSE_AXI_READ &&
                        (get_le(out.completion, 0, 2) & 0x3800) == 0x3000 &&
                        get_le(out.completion, 56, 4) == 0,
              "expected an incomplete walk with B 0 and a read trap");
        rds_outcome_free(&out);
        expect_passed(system, name, &f, 1, 0);
    }
    rds_mem_clear_errors(rds_system_memory(system));
    report(name, before);

    /* A bad residue the walk never needs leaves it complete */
    name = "record_screen_bad_after_early_stop";
    before = record_failed;
    screen_fields(&f, 400, 400, 5);
    fill_symbols(query_symbols, 400, 0, 75);
    fill_symbols(target_symbols, 400, 0, 76);
    f.query_window = f.query_start + 350;
    prepare(system, &f);
    expect_filtered(system, name, &f, 6);
    report(name, before);
}

int rds_record_selftest(long *passed, long *failed)
{
    rds_system *system = rds_system_create();
    char message[256];
    long before = record_failed;

    record_passed = 0;
    record_failed = 0;
    if (rds_regs_agree(message, sizeof(message)) != 0)
        check("record_register_header", 0, message);
    report("record_register_header", before);

    publish(system, 0, 2, -4);
    publish(system, 2, 5, -3);
    test_complete(system, RDS_ALPHA_DNA2, "record_complete_dna_extension");
    test_complete(system, RDS_ALPHA_PROT5, "record_complete_protein_extension");
    test_score_only(system);
    test_early_traps(system);
    test_parked(system);
    test_descriptor_read_error(system);
    test_window(system);
    test_read_error(system);
    test_tb_depth(system);
    test_start_cell(system);
    test_result_overflow(system);
    test_write_error(system);
    test_stat_cells(system);
    test_screen_rules(system);
    test_screen_outcomes(system);

    rds_system_free(system);
    *passed += record_passed;
    *failed += record_failed;
    return record_failed ? -1 : 0;
}
