/* Descriptor and completion record layer */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_model.h"
#include "rds_record_fields.h"

#define PAGE_BITS 12
#define PAGE_SIZE (1u << PAGE_BITS)
#define BEAT_BYTES 16u

typedef struct {
    uint64_t first;
    uint64_t last;
} byte_range;

typedef struct {
    byte_range *range;
    int count;
    int size;
} range_list;

typedef struct {
    uint64_t key;
    uint8_t *data;
} page_slot;

struct rds_memory {
    page_slot *slots;
    size_t capacity;
    size_t used;
    range_list read_errors;
    range_list write_errors;
};

struct rds_system {
    rds_memory *memory;
    rds_param_set sets[RDS_NUM_SETS];
    int tb_depth;
};

static void *must(void *pointer)
{
    if (!pointer)
        abort();
    return pointer;
}

/* Sparse memory */
rds_memory *rds_mem_create(void)
{
    rds_memory *memory = (rds_memory *)must(calloc(1, sizeof(rds_memory)));

    memory->capacity = 256;
    memory->slots = (page_slot *)must(calloc(memory->capacity, sizeof(page_slot)));
    return memory;
}

void rds_mem_clear_errors(rds_memory *memory)
{
    free(memory->read_errors.range);
    free(memory->write_errors.range);
    memset(&memory->read_errors, 0, sizeof(range_list));
    memset(&memory->write_errors, 0, sizeof(range_list));
}

void rds_mem_clear(rds_memory *memory)
{
    size_t k;

    for (k = 0; k < memory->capacity; k++) {
        free(memory->slots[k].data);
        memory->slots[k].data = NULL;
    }
    memory->used = 0;
    rds_mem_clear_errors(memory);
}

void rds_mem_free(rds_memory *memory)
{
    if (!memory)
        return;
    rds_mem_clear(memory);
    free(memory->slots);
    free(memory);
}

static size_t slot_of(const rds_memory *memory, uint64_t key)
{
    uint64_t hash = key * 0x9E3779B97F4A7C15ULL;
    size_t slot = (size_t)(hash >> 20) & (memory->capacity - 1);

    while (memory->slots[slot].data && memory->slots[slot].key != key)
        slot = (slot + 1) & (memory->capacity - 1);
    return slot;
}

static void grow(rds_memory *memory)
{
    page_slot *old = memory->slots;
    size_t old_capacity = memory->capacity;
    size_t k;

    memory->capacity *= 2;
    memory->slots = (page_slot *)must(calloc(memory->capacity, sizeof(page_slot)));
    for (k = 0; k < old_capacity; k++)
        if (old[k].data)
            memory->slots[slot_of(memory, old[k].key)] = old[k];
    free(old);
}

static uint8_t *page_for_write(rds_memory *memory, uint64_t key)
{
    size_t slot;

    if (2 * (memory->used + 1) > memory->capacity)
        grow(memory);
    slot = slot_of(memory, key);
    if (!memory->slots[slot].data) {
        memory->slots[slot].key = key;
        memory->slots[slot].data = (uint8_t *)must(calloc(PAGE_SIZE, 1));
        memory->used++;
    }
    return memory->slots[slot].data;
}

void rds_mem_write(rds_memory *memory, uint64_t addr, const uint8_t *bytes,
                   size_t length)
{
    size_t k;

    for (k = 0; k < length; k++) {
        uint64_t at = addr + k;

        page_for_write(memory, at >> PAGE_BITS)[at & (PAGE_SIZE - 1)] = bytes[k];
    }
}

void rds_mem_read(const rds_memory *memory, uint64_t addr, uint8_t *bytes,
                  size_t length)
{
    size_t k;

    for (k = 0; k < length; k++) {
        uint64_t at = addr + k;
        const page_slot *slot = &memory->slots[slot_of(memory, at >> PAGE_BITS)];

        bytes[k] = slot->data ? slot->data[at & (PAGE_SIZE - 1)] : 0;
    }
}

static void range_add(range_list *list, uint64_t addr, uint64_t length)
{
    if (length == 0)
        return;
    if (list->count == list->size) {
        list->size = list->size ? 2 * list->size : 16;
        list->range = (byte_range *)must(
            realloc(list->range, (size_t)list->size * sizeof(byte_range)));
    }
    list->range[list->count].first = addr;
    list->range[list->count].last = addr + length - 1;
    list->count++;
}

static int range_hits(const range_list *list, uint64_t addr, uint64_t length)
{
    uint64_t last = addr + length - 1;
    int k;

    if (length == 0)
        return 0;
    for (k = 0; k < list->count; k++)
        if (list->range[k].first <= last && addr <= list->range[k].last)
            return 1;
    return 0;
}

void rds_mem_add_read_error(rds_memory *memory, uint64_t addr, uint64_t length)
{
    range_add(&memory->read_errors, addr, length);
}

void rds_mem_add_write_error(rds_memory *memory, uint64_t addr, uint64_t length)
{
    range_add(&memory->write_errors, addr, length);
}

/* Errors apply to whole beats, because a response covers a beat */
int rds_mem_read_fails(const rds_memory *memory, uint64_t addr, uint64_t length)
{
    uint64_t first;
    uint64_t last;

    if (length == 0)
        return 0;
    first = addr & ~(uint64_t)(BEAT_BYTES - 1);
    last = (addr + length - 1) | (BEAT_BYTES - 1);
    return range_hits(&memory->read_errors, first, last - first + 1);
}

int rds_mem_write_fails(const rds_memory *memory, uint64_t addr, uint64_t length)
{
    return range_hits(&memory->write_errors, addr, length);
}

/* Block state */
rds_system *rds_system_create(void)
{
    rds_system *system = (rds_system *)must(calloc(1, sizeof(rds_system)));

    system->memory = rds_mem_create();
    system->tb_depth = RDS_TB_DEPTH;
    return system;
}

void rds_system_free(rds_system *system)
{
    if (!system)
        return;
    rds_mem_free(system->memory);
    free(system);
}

rds_memory *rds_system_memory(rds_system *system)
{
    return system->memory;
}

rds_param_set *rds_system_set(rds_system *system, int set)
{
    if (set < 0 || set >= RDS_NUM_SETS)
        return NULL;
    return &system->sets[set];
}

void rds_system_set_tb_depth(rds_system *system, int depth)
{
    system->tb_depth = depth > 0 ? depth : RDS_TB_DEPTH;
}

void rds_outcome_init(rds_outcome *outcome)
{
    memset(outcome, 0, sizeof(*outcome));
}

void rds_outcome_free(rds_outcome *outcome)
{
    free(outcome->records);
    rds_job_free(outcome->job);
    rds_outcome_init(outcome);
}

/* Little-endian fields */
static uint64_t get_le(const uint8_t *bytes, int offset, int width)
{
    uint64_t value = 0;
    int k;

    for (k = width - 1; k >= 0; k--)
        value = (value << 8) | bytes[offset + k];
    return value;
}

static void put_le(uint8_t *bytes, int offset, int width, uint64_t value)
{
    int k;

    for (k = 0; k < width; k++) {
        bytes[offset + k] = (uint8_t)(value & 0xFF);
        value >>= 8;
    }
}

/* Residue k of a window */
static uint64_t residue_addr(uint64_t base, uint64_t k, int alphabet)
{
    return alphabet == RDS_ALPHA_DNA2 ? base + (k >> 2) : base + k;
}

static uint8_t residue_of(const rds_memory *memory, uint64_t base, uint64_t k,
                          int alphabet)
{
    uint8_t byte;

    rds_mem_read(memory, residue_addr(base, k, alphabet), &byte, 1);
    if (alphabet == RDS_ALPHA_DNA2)
        return (uint8_t)((byte >> (2 * (k & 3))) & 3);
    return (uint8_t)(byte & 31);
}

typedef struct {
    uint64_t base;
    uint64_t window;
    uint64_t start;
    int length;
} sequence_view;

/* Load one sequence and note the earliest trap it causes */
static void load_sequence(const rds_memory *memory, const sequence_view *view,
                          int alphabet, uint8_t *symbols, rds_job *job, int rows,
                          int *window_d, int *read_d)
{
    int k;

    for (k = 1; k <= view->length; k++) {
        uint64_t index = view->start + (uint64_t)(k - 1);
        int need = !job ? -1 : rows ? rds_job_row_need(job, k) : rds_job_col_need(job, k);

        if (index >= view->window) {
            if (need >= 0 && (*window_d < 0 || need < *window_d))
                *window_d = need;
            continue;
        }
        if (symbols)
            symbols[k - 1] = residue_of(memory, view->base, index, alphabet);
        if (job && rds_mem_read_fails(memory, residue_addr(view->base, index, alphabet), 1) &&
            need >= 0 && (*read_d < 0 || need < *read_d))
            *read_d = need;
    }
}

static char run_message[256];

const char *rds_run_error(void)
{
    return run_message;
}

/* Find the first aligned residue, from 1, outside its window or in a failing beat */
static int first_bad(const rds_memory *memory, const sequence_view *view, int alphabet)
{
    int k;

    for (k = 1; k <= view->length; k++) {
        uint64_t index = view->start + (uint64_t)(k - 1);

        if (index >= view->window ||
            rds_mem_read_fails(memory, residue_addr(view->base, index, alphabet), 1))
            return k;
    }
    return 0;
}

/* Screen a global job with the longer sequence on the columns, the target on a tie */
static int screen_job(const rds_memory *memory, const uint8_t *desc, const uint8_t *query,
                      const uint8_t *target, const sequence_view *query_view,
                      const sequence_view *target_view, rds_outcome *outcome)
{
    unsigned control = (unsigned)get_le(desc, DESC_CONTROL, 2);
    int query_len = query_view->length;
    int target_len = target_view->length;
    int alphabet = (int)((control >> 3) & 1);
    int query_cols = query_len > target_len;
    rds_screen_params params;
    rds_screen_result result;

    params.long_len = query_cols ? query_len : target_len;
    params.short_len = query_cols ? target_len : query_len;
    params.width = 64 << ((control >> 4) & 3);
    params.alphabet = alphabet;
    params.limit = (int)get_le(desc, DESC_LIMIT, 2);
    params.cols = query_cols ? query : target;
    params.rows = query_cols ? target : query;
    params.col_bad = 0;
    params.row_bad = 0;

    /* Look for bad residues only when the walk runs */
    if (params.long_len - params.short_len <= params.limit) {
        int query_bad = first_bad(memory, query_view, alphabet);
        int target_bad = first_bad(memory, target_view, alphabet);

        params.col_bad = query_cols ? query_bad : target_bad;
        params.row_bad = query_cols ? target_bad : query_bad;
    }

    if (rds_screen_run(&params, 1, &result) != 0) {
        snprintf(run_message, sizeof(run_message), "%s", rds_screen_error());
        return -1;
    }
    outcome->screened = 1;
    outcome->filtered = result.filtered;
    outcome->incomplete = result.incomplete;
    outcome->bound = result.bound;
    return 0;
}

/* Add the screening bits and BOUND to any record of a screened job */
static void mark_screened(uint8_t *cpl, const rds_outcome *outcome)
{
    uint64_t status = get_le(cpl, CPL_STATUS, 2);

    if (!outcome->screened)
        return;
    status |= STATUS_SCREENED;
    if (outcome->filtered)
        status |= STATUS_FILTERED;
    if (outcome->incomplete)
        status |= STATUS_INCOMPLETE;
    put_le(cpl, CPL_STATUS, 2, status);
    put_le(cpl, CPL_BOUND, 4, outcome->bound);
}

static void fill_header(uint8_t *cpl, int status, int tag, const rds_desc_context *context)
{
    memset(cpl, 0, RDS_CPL_BYTES);
    put_le(cpl, CPL_STATUS, 2, (uint64_t)status);
    put_le(cpl, CPL_TAG, 2, (uint64_t)tag);
    put_le(cpl, CPL_INDEX, 2, (uint64_t)context->index);
    put_le(cpl, CPL_SEQ, 2, (uint64_t)context->seq);
    put_le(cpl, CPL_QUEUE, 2, (uint64_t)(context->queue & 15));
}

static void fill_result(uint8_t *cpl, const rds_result *r)
{
    put_le(cpl, CPL_LAST_D, 2, r->last_d_ok ? (uint64_t)r->last_d : 0);
    put_le(cpl, CPL_SCORE, 4, (uint32_t)r->score);
    put_le(cpl, CPL_END_I, 2, (uint64_t)r->end_i);
    put_le(cpl, CPL_END_J, 2, (uint64_t)r->end_j);
    put_le(cpl, CPL_GMAX, 4, (uint32_t)r->gmax);
    put_le(cpl, CPL_GMAX_I, 2, (uint64_t)r->gmax_i);
    put_le(cpl, CPL_GMAX_J, 2, (uint64_t)r->gmax_j);
    if (r->mqe_ok) {
        put_le(cpl, CPL_MQE, 4, (uint32_t)r->mqe);
        put_le(cpl, CPL_MQE_J, 2, (uint64_t)r->mqe_j);
    }
    if (r->mte_ok) {
        put_le(cpl, CPL_MTE, 4, (uint32_t)r->mte);
        put_le(cpl, CPL_MTE_I, 2, (uint64_t)r->mte_i);
    }
    put_le(cpl, CPL_CELLS, 4, r->cells);
}

/* Apply the validation rules in order */
static int validate(const uint8_t *desc, int group_width, int *parked)
{
    unsigned control = (unsigned)get_le(desc, DESC_CONTROL, 2);
    unsigned mode = control & 3;
    unsigned band = (control >> 4) & 3;
    unsigned zdrop_en = (control >> 6) & 1;
    unsigned traceback = (control >> 2) & 1;
    unsigned alphabet = (control >> 3) & 1;
    unsigned limit = alphabet == RDS_ALPHA_DNA2 ? RDS_DNA_MAX_LEN : RDS_PROT_MAX_LEN;
    unsigned m = (unsigned)get_le(desc, DESC_QUERY_LEN, 2);
    unsigned n = (unsigned)get_le(desc, DESC_TARGET_LEN, 2);
    uint64_t result_base = get_le(desc, DESC_RESULT_BASE, 8);
    uint64_t result_size = get_le(desc, DESC_RESULT_SIZE, 4);

    *parked = 0;
    if (mode > RDS_MODE_LOCAL || band > 2)
        return RDS_CAUSE_DESC;
    if (zdrop_en && mode == RDS_MODE_GLOBAL)
        return RDS_CAUSE_DESC;
    if (m < 1 || m > limit || n < 1 || n > limit)
        return RDS_CAUSE_DESC;
    if (traceback && (result_size == 0 || (result_size & 3) != 0))
        return RDS_CAUSE_DESC;
    if (traceback && (result_base & 3) != 0)
        return RDS_CAUSE_DESC;
    if ((control & CONTROL_SCREEN) && (mode != RDS_MODE_GLOBAL || traceback))
        return RDS_CAUSE_DESC;
    if (group_width != 0 && group_width != (64 << band)) {
        *parked = 1;
        return RDS_CAUSE_NONE;
    }
    return RDS_CAUSE_NONE;
}

int rds_run_desc(rds_system *system, const uint8_t *desc, int descriptor_error,
                 const rds_desc_context *context, rds_outcome *outcome)
{
    unsigned control;
    int traceback;
    int alphabet;
    int set_number;
    int cause;
    int status;
    int parked;
    int window_d = -1;
    int read_d = -1;
    rds_job_params params;
    const rds_param_set *set;
    const rds_result *r;
    sequence_view query_view;
    sequence_view target_view;
    uint8_t *query = NULL;
    uint8_t *target = NULL;
    int k;

    rds_outcome_free(outcome);
    run_message[0] = '\0';

    /* Descriptor read error comes first */
    if (descriptor_error) {
        outcome->cause = RDS_CAUSE_AXI_READ;
        fill_header(outcome->completion, RDS_CAUSE_AXI_READ | STATUS_TRAPPED, 0, context);
        return 0;
    }

    control = (unsigned)get_le(desc, DESC_CONTROL, 2);
    traceback = (control >> 2) & 1;
    alphabet = (control >> 3) & 1;
    set_number = (control >> 8) & 7;
    status = traceback ? STATUS_TB : 0;

    /* Validate, park or trap before anti-diagonal 0 */
    cause = validate(desc, context->group_width, &parked);
    if (parked) {
        outcome->parked = 1;
        return 0;
    }
    set = &system->sets[set_number];
    if (cause == RDS_CAUSE_NONE && !set->valid)
        cause = RDS_CAUSE_SET;
    if (cause != RDS_CAUSE_NONE) {
        outcome->cause = cause;
        fill_header(outcome->completion, cause | STATUS_TRAPPED | status,
                    (int)get_le(desc, DESC_TAG, 2), context);
        return 0;
    }

    /* Build the job from the set and memory */
    rds_params_init(&params);
    params.mode = (int)(control & 3);
    params.alphabet = alphabet;
    params.width = 64 << ((control >> 4) & 3);
    params.traceback = traceback;
    params.zdrop_en = (int)((control >> 6) & 1);
    params.zdrop = (int)get_le(desc, DESC_ZDROP, 2);
    params.bonus = (int)get_le(desc, DESC_BONUS, 2);
    params.q1 = set->q1;
    params.e1 = set->e1;
    params.q2 = set->q2;
    params.e2 = set->e2;
    params.tb_depth = system->tb_depth;
    memcpy(params.sub, set->sub, sizeof(params.sub));

    query_view.base = get_le(desc, DESC_QUERY_BASE, 8);
    query_view.window = get_le(desc, DESC_QUERY_WINDOW, 4);
    query_view.start = get_le(desc, DESC_QUERY_START, 4);
    query_view.length = (int)get_le(desc, DESC_QUERY_LEN, 2);
    target_view.base = get_le(desc, DESC_TARGET_BASE, 8);
    target_view.window = get_le(desc, DESC_TARGET_WINDOW, 4);
    target_view.start = get_le(desc, DESC_TARGET_START, 4);
    target_view.length = (int)get_le(desc, DESC_TARGET_LEN, 2);
    params.query_len = query_view.length;
    params.target_len = target_view.length;

    query = (uint8_t *)must(calloc((size_t)query_view.length, 1));
    target = (uint8_t *)must(calloc((size_t)target_view.length, 1));
    load_sequence(system->memory, &query_view, alphabet, query, NULL, 1, &window_d, &read_d);
    load_sequence(system->memory, &target_view, alphabet, target, NULL, 0, &window_d, &read_d);
    params.query = query;
    params.target = target;

    /* Screen before the run, and complete a filtered job without running it */
    if (control & CONTROL_SCREEN) {
        if (screen_job(system->memory, desc, query, target, &query_view, &target_view,
                       outcome) != 0) {
            free(query);
            free(target);
            return -1;
        }
        if (outcome->filtered) {
            free(query);
            free(target);
            fill_header(outcome->completion, 0, (int)get_le(desc, DESC_TAG, 2), context);
            mark_screened(outcome->completion, outcome);
            return 0;
        }
    }

    outcome->job = rds_job_run(&params, 0);
    free(query);
    free(target);
    if (!outcome->job) {
        snprintf(run_message, sizeof(run_message), "%s", rds_job_error());
        return -1;
    }

    /* Find where a bad residue is first needed */
    load_sequence(system->memory, &query_view, alphabet, NULL, outcome->job, 1,
                  &window_d, &read_d);
    load_sequence(system->memory, &target_view, alphabet, NULL, outcome->job, 0,
                  &window_d, &read_d);
    if (window_d >= 0 && (read_d < 0 || window_d <= read_d)) {
        if (rds_job_set_trap(outcome->job, window_d, RDS_CAUSE_WINDOW) != 0)
            return -1;
    } else if (read_d >= 0) {
        if (rds_job_set_trap(outcome->job, read_d, RDS_CAUSE_AXI_READ) != 0)
            return -1;
    }
    r = rds_job_result(outcome->job);

    /* Trap during the forward pass */
    if (r->term == RDS_TERM_TRAP) {
        outcome->cause = r->cause;
        status |= r->cause | STATUS_TRAPPED;
        if (r->last_d_ok)
            status |= STATUS_LAST_OK;
        if (r->mqe_ok)
            status |= STATUS_MQE_OK;
        if (r->mte_ok)
            status |= STATUS_MTE_OK;
        fill_header(outcome->completion, status, (int)get_le(desc, DESC_TAG, 2), context);
        fill_result(outcome->completion, r);
        mark_screened(outcome->completion, outcome);
        return 0;
    }

    /* Completed forward pass */
    status |= STATUS_LAST_OK;
    if (r->term == RDS_TERM_ZDROP)
        status |= STATUS_ZDROP;
    if (r->mqe_ok)
        status |= STATUS_MQE_OK;
    if (r->mte_ok)
        status |= STATUS_MTE_OK;
    if (params.mode == RDS_MODE_EXTEND && r->mqe_ok &&
        (int64_t)r->mqe + params.bonus > r->gmax)
        status |= STATUS_BONUS;

    if (traceback) {
        int total = rds_job_num_records(outcome->job);
        uint64_t result_base = get_le(desc, DESC_RESULT_BASE, 8);
        uint64_t result_size = get_le(desc, DESC_RESULT_SIZE, 4);
        uint64_t capacity = result_size / 4;
        int count = total;
        int skip = 0;
        uint64_t first;

        /* Keep the records nearest the end cell when the buffer overflows */
        if ((uint64_t)total > capacity) {
            count = (int)capacity;
            skip = total - count;
            outcome->cause = RDS_CAUSE_RESULT_OVF;
        }
        first = count ? result_size - 4 * (uint64_t)count : 0;
        outcome->records = (uint32_t *)must(malloc((size_t)(count ? count : 1) * 4));
        for (k = 0; k < count; k++)
            outcome->records[k] = rds_job_record(outcome->job, skip + k);
        outcome->record_addr = result_base + first;
        outcome->record_count = count;

        if (rds_mem_write_fails(system->memory, outcome->record_addr, 4 * (uint64_t)count)) {
            outcome->cause = RDS_CAUSE_AXI_WRITE;
            outcome->records_undefined = 1;
        } else {
            for (k = 0; k < count; k++) {
                uint8_t word[4];

                put_le(word, 0, 4, outcome->records[k]);
                rds_mem_write(system->memory, outcome->record_addr + 4 * (uint64_t)k, word, 4);
            }
        }
        if (outcome->cause != RDS_CAUSE_NONE)
            status |= outcome->cause | STATUS_TRAPPED;

        fill_header(outcome->completion, status, (int)get_le(desc, DESC_TAG, 2), context);
        fill_result(outcome->completion, r);
        if (outcome->cause != RDS_CAUSE_AXI_WRITE) {
            put_le(outcome->completion, CPL_OP_COUNT, 4, (uint64_t)count);
            put_le(outcome->completion, CPL_FIRST, 4, first);
        }
        if (outcome->cause == RDS_CAUSE_NONE) {
            put_le(outcome->completion, CPL_START_I, 2, (uint64_t)r->start_i);
            put_le(outcome->completion, CPL_START_J, 2, (uint64_t)r->start_j);
        }
        mark_screened(outcome->completion, outcome);
        return 0;
    }

    fill_header(outcome->completion, status, (int)get_le(desc, DESC_TAG, 2), context);
    fill_result(outcome->completion, r);
    mark_screened(outcome->completion, outcome);
    return 0;
}

int rds_run_desc_at(rds_system *system, uint64_t addr, const rds_desc_context *context,
                    rds_outcome *outcome)
{
    uint8_t desc[RDS_DESC_BYTES];

    rds_mem_read(system->memory, addr, desc, RDS_DESC_BYTES);
    return rds_run_desc(system, desc, rds_mem_read_fails(system->memory, addr, RDS_DESC_BYTES),
                        context, outcome);
}

/* A squashed job adds no cells, wherever the squash found it */
uint32_t rds_stat_cells(const uint8_t *completion, int fate)
{
    if (fate == RDS_FATE_SQUASHED)
        return 0;
    return (uint32_t)get_le(completion, CPL_CELLS, 4);
}

/* Count visible records for STAT_SCREENED and STAT_FILTERED, as for STAT_JOBS */
uint32_t rds_stat_screened(const uint8_t *completion, int fate)
{
    if (fate != RDS_FATE_WRITTEN)
        return 0;
    return (get_le(completion, CPL_STATUS, 2) & STATUS_SCREENED) != 0;
}

uint32_t rds_stat_filtered(const uint8_t *completion, int fate)
{
    if (fate != RDS_FATE_WRITTEN)
        return 0;
    return (get_le(completion, CPL_STATUS, 2) & STATUS_FILTERED) != 0;
}
