// Feeder job slots and completion

`include "rds_defs.vh"

module rds_feeder_slots #(
    parameter ID_W = 3,
    parameter IDS  = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`RDS_PART_W-1:0] part_i,
    input wire                   lead_i,
    input wire [            1:0] group_band_i,

    // Squashes of the queues
    input wire [           `RDS_NUM_QUEUES-1:0] squash_i,
    input wire [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,

    // Dispatch
    output wire                  slot_free_o,
    input  wire                  load_i,
    input  wire [`RDS_JOB_W-1:0] load_job_i,
    input  wire [`RDS_CTX_W-1:0] load_ctx_i,
    output wire                  load_slot_o,
    input  wire                  trap_valid_i,
    input  wire [`RDS_CTX_W-1:0] trap_ctx_i,
    output wire                  trap_take_o,

    // Core job and result
    output wire                  job_valid_o,
    input  wire                  job_ready_i,
    output wire [`RDS_JOB_W-1:0] job_o,
    output wire                  abort_o,
    input  wire                  res_valid_i,
    output wire                  res_ready_o,
    input  wire [`RDS_RES_W-1:0] res_i,
    input  wire                  flush_i,

    // Streams
    input  wire       q_done_i,
    input  wire       q_done_slot_i,
    input  wire       t_done_i,
    input  wire       t_done_slot_i,
    input  wire [1:0] q_idle_i,
    input  wire [1:0] t_idle_i,
    output wire [1:0] cut_o,

    // Screening of the slot jobs
    output wire                             older_slot_o,
    input  wire [                      1:0] hold_i,
    input  wire [                      1:0] screening_i,
    input  wire [                      1:0] filter_i,
    input  wire [                      1:0] screened_i,
    input  wire [                      1:0] incomplete_i,
    input  wire [2*`RDS_SCREEN_BOUND_W-1:0] bound_i,

    // Job numbers of the slots and their events
    output wire [      2*ID_W-1:0] slot_ids_o,
    output wire [2*`RDS_SET_W-1:0] slot_sets_o,
    output wire [        ID_W-1:0] id_new_o,
    output wire                    id_start_o,
    output wire [        ID_W-1:0] id_start_id_o,
    output wire [         IDS-1:0] id_drop_o,
    output wire [        ID_W-1:0] head_id_o,
    input  wire [`RDS_CAUSE_W-1:0] head_cause_i,
    output wire                    rows_ok_o,

    // Completion
    output wire                  cmp_valid_o,
    input  wire                  cmp_ready_i,
    output wire [`RDS_RES_W-1:0] cmp_res_o,
    output wire [`RDS_CTX_W-1:0] cmp_ctx_o,

    // Job starts and trap commits, to the queues
    output wire                    start_valid_o,
    output wire [`RDS_QUEUE_W-1:0] start_queue_o,
    output wire [  `RDS_IDX_W-1:0] start_seq_o,
    output wire                    commit_valid_o,
    output wire [`RDS_QUEUE_W-1:0] commit_queue_o,
    output wire [  `RDS_IDX_W-1:0] commit_seq_o,
    output wire [  `RDS_IDX_W-1:0] commit_index_o,
    output wire [`RDS_CAUSE_W-1:0] commit_cause_o,
    output wire                    commit_last_ok_o,
    output wire [ `RDS_DIAG_W-1:0] commit_last_d_o,
    output wire [`RDS_SCORE_W-1:0] commit_score_o,

    // A job validated for the partition in force still waits to start
    output wire waiting_o
);

  localparam SLOTS = 2;
  localparam CTX_DEPTH = 4;
  localparam CTX_COUNT_W = 3;
  localparam BOUND_W = `RDS_SCREEN_BOUND_W;
  localparam SCREEN_W = BOUND_W + 2;
  localparam HEAD_W = SCREEN_W + `RDS_CTX_W + ID_W;
  localparam AHEAD_W = 4;
  localparam QUEUES = `RDS_NUM_QUEUES;
  localparam IDX_W = `RDS_IDX_W;

  integer k;

  // A job is squashed while its queue squashes from its sequence number on
  function squashed;
    input [`RDS_QUEUE_W-1:0] queue;
    input [IDX_W-1:0] seq;
    input [QUEUES-1:0] squash;
    input [QUEUES*IDX_W-1:0] squash_seq;
    reg [IDX_W-1:0] from_squash;
    begin
      from_squash = seq - squash_seq[queue*IDX_W+:IDX_W];
      squashed = squash[queue] && !from_squash[IDX_W-1];
    end
  endfunction

  // Job slots
  reg alloc_reg;
  reg alloc_next;
  reg start_reg;
  reg start_next;
  reg [SLOTS-1:0] busy_reg;
  reg [SLOTS-1:0] busy_next;
  reg [SLOTS-1:0] started_reg;
  reg [SLOTS-1:0] started_next;
  reg [SLOTS-1:0] q_done_reg;
  reg [SLOTS-1:0] q_done_next;
  reg [SLOTS-1:0] t_done_reg;
  reg [SLOTS-1:0] t_done_next;
  reg [SLOTS*`RDS_JOB_W-1:0] job_reg;
  reg [SLOTS*`RDS_JOB_W-1:0] job_next;
  reg [SLOTS*`RDS_CTX_W-1:0] ctx_reg;
  reg [SLOTS*`RDS_CTX_W-1:0] ctx_next;
  reg [SLOTS*ID_W-1:0] slot_id_reg;
  reg [SLOTS*ID_W-1:0] slot_id_next;
  reg [ID_W-1:0] next_id_reg;
  reg [ID_W-1:0] next_id_next;

  // Squash verdicts of the slots, a cycle old
  reg [SLOTS-1:0] judged_reg;
  reg [SLOTS-1:0] slot_squash_reg;
  reg [SLOTS-1:0] cut_reg;
  reg [SLOTS-1:0] cut_next;

  // Filtered jobs waiting for their turn to enter the verdict list
  reg [SLOTS-1:0] filt_reg;
  reg [SLOTS-1:0] filt_next;

  // Filtered job in the list whose start is reported once it fits the group
  // A job validated for a pending partition leaves its slot at once, so the
  // group can pick during the drain, but its queue hears of its start only
  // after the switch. Its record stays in the list until then, and no job
  // starts before that report.
  reg unreported_reg;
  reg unreported_next;
  reg [`RDS_CTX_W-1:0] unreported_ctx_reg;
  reg [`RDS_CTX_W-1:0] unreported_ctx_next;
  reg [1:0] unreported_band_reg;
  reg [1:0] unreported_band_next;
  reg unreported_squash_reg;

  // Dropped job waiting for the completion port
  reg drop_valid_reg;
  reg drop_valid_next;
  reg [`RDS_CTX_W-1:0] drop_ctx_reg;
  reg [`RDS_CTX_W-1:0] drop_ctx_next;

  // Reports to the queues
  reg start_valid_reg;
  reg [`RDS_CTX_W-1:0] start_ctx_reg;
  reg [`RDS_CTX_W-1:0] start_ctx_next;
  reg commit_valid_reg;
  reg commit_valid_next;
  reg [`RDS_CTX_W-1:0] commit_ctx_reg;
  reg [`RDS_CTX_W-1:0] commit_ctx_next;
  reg commit_last_ok_reg;
  reg commit_last_ok_next;
  reg [`RDS_DIAG_W-1:0] commit_last_d_reg;
  reg [`RDS_DIAG_W-1:0] commit_last_d_next;
  reg [`RDS_SCORE_W-1:0] commit_score_reg;
  reg [`RDS_SCORE_W-1:0] commit_score_next;

  // Number and slot of the job started last, which a flush ends
  reg [ID_W-1:0] last_id_reg;
  reg last_slot_reg;

  // Squash verdict and abort mark of the oldest started job
  reg head_judged_reg;
  reg head_squash_reg;
  reg head_abort_reg;

  // Query streams ended minus results taken
  // Both follow dispatch order, so the count is -1 exactly while the job being
  // unpacked has already passed its result on and its flush has not arrived.
  // Its set can be released and republished from then on, so its remaining
  // residues read no profile rows.
  reg [AHEAD_W-1:0] q_ahead_reg;
  reg [AHEAD_W-1:0] q_ahead_next;

  // Completion register
  reg cmp_valid_reg;
  reg cmp_valid_next;
  reg [`RDS_RES_W-1:0] cmp_res_reg;
  reg [`RDS_RES_W-1:0] cmp_res_next;
  reg [`RDS_CTX_W-1:0] cmp_ctx_reg;
  reg [`RDS_CTX_W-1:0] cmp_ctx_next;

  // Offer no job for a few cycles after the partition changes
  // The core registers the partition and sizes a job from it in the cycle
  // before it takes the job, so an early offer would run at the old width.
  localparam [1:0] PART_SETTLE = 2'd3;
  reg [`RDS_PART_W-1:0] part_seen_reg;
  reg [1:0] part_settle_reg;
  wire part_steady = (part_i == part_seen_reg) && (part_settle_reg == 2'd0);

  // Contexts of started jobs, oldest first
  wire [HEAD_W-1:0] head;
  wire [CTX_COUNT_W-1:0] unused_started_count;
  wire started_full;
  wire [`RDS_CTX_W-1:0] head_ctx = head[ID_W+:`RDS_CTX_W];
  wire [ID_W-1:0] head_id = head[ID_W-1:0];
  wire [SCREEN_W-1:0] head_screen = head[ID_W+`RDS_CTX_W+:SCREEN_W];
  wire head_valid;

  // Verdict list and the order of completions
  wire list_room;
  wire list_reported;
  wire core_turn;
  wire list_head_valid;
  wire [`RDS_CTX_W-1:0] list_head_ctx;
  wire [BOUND_W-1:0] list_head_bound;
  wire list_drop_valid;
  wire [`RDS_CTX_W-1:0] list_drop_ctx;

  // Withdraw an offered job in the cycle its squash verdict shows
  // The verdict is a cycle old, so the offer falls on registers alone and
  // job_valid_o never waits on job_ready_i. A take in the cycle before, when
  // the squash first reached squash_i, wins, and that job is aborted once it
  // runs. The withdrawn job is cut like one that was never offered.
  reg offered_reg;
  wire withdraw = offered_reg && slot_squash_reg[start_reg];
  wire [SLOTS-1:0] cut = busy_reg & ~started_reg & judged_reg & slot_squash_reg & ~cut_reg;

  // Cut the streams of a filtered job as for a dropped one
  wire [SLOTS-1:0] filter_cut = filter_i & busy_reg & ~started_reg & ~cut_reg & ~cut;
  wire [SLOTS-1:0] filt_live = filt_reg & ~slot_squash_reg;

  // Stop the streams of a flushed job that still holds its slot
  // Its residues already queued are dropped by job number.
  wire flush_hit = flush_i && busy_reg[last_slot_reg] && started_reg[last_slot_reg] &&
      !cut_reg[last_slot_reg] && slot_id_reg[last_slot_reg*ID_W+:ID_W] == last_id_reg;
  wire [SLOTS-1:0] flush_cut = {flush_hit && last_slot_reg, flush_hit && !last_slot_reg};
  wire flush_q_end = flush_hit && !q_done_reg[last_slot_reg];

  // Queue, sequence number and band of the job in each slot
  wire [`RDS_QUEUE_W-1:0] slot_queue[0:SLOTS-1];
  wire [IDX_W-1:0] slot_seq[0:SLOTS-1];
  wire [1:0] slot_band[0:SLOTS-1];
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // Only these fields are judged here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`RDS_CTX_W-1:0] ctx = ctx_reg[g*`RDS_CTX_W+:`RDS_CTX_W];
      wire [`RDS_JOB_W-1:0] job = job_reg[g*`RDS_JOB_W+:`RDS_JOB_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign slot_queue[g] = ctx[`RDS_CTX_QUEUE];
      assign slot_seq[g] = ctx[`RDS_CTX_SEQ];
      assign slot_band[g] = job[`RDS_JOB_BAND];
      assign slot_sets_o[g*`RDS_SET_W+:`RDS_SET_W] = ctx[`RDS_CTX_SET];
    end
  endgenerate

  wire [`RDS_JOB_W-1:0] start_job = job_reg[start_reg*`RDS_JOB_W+:`RDS_JOB_W];
  wire unreported_fits = lead_i && (unreported_band_reg == group_band_i);

  // Give the slot of a job that leaves unstarted to the next dispatch
  // The other slot may hold a running job for a whole forward pass. Hand over
  // only while it does, because a free other slot may already have a dispatch
  // on its way, which would then land in the slot being freed.
  wire hand_over = alloc_reg != start_reg && busy_reg[alloc_reg] && !load_i;

  // Work signals
  reg job_take;
  reg skip;
  reg cmp_load;
  reg res_take;
  reg [`RDS_RES_W-1:0] trap_res;
  reg head_trap;
  reg [ID_W-1:0] start_id;
  reg [IDS-1:0] id_drop;
  reg enlist;
  reg report;
  reg enlist_fits;
  reg list_take;
  reg list_drop_take;
  reg [`RDS_RES_W-1:0] filtered_res;

  always @(*) begin
    alloc_next = alloc_reg;
    start_next = start_reg;
    busy_next = busy_reg;
    started_next = started_reg;
    job_next = job_reg;
    ctx_next = ctx_reg;
    slot_id_next = slot_id_reg;
    cut_next = cut_reg;
    filt_next = filt_reg;
    unreported_next = unreported_reg;
    unreported_ctx_next = unreported_ctx_reg;
    unreported_band_next = unreported_band_reg;
    next_id_next = next_id_reg;
    drop_valid_next = drop_valid_reg;
    drop_ctx_next = drop_ctx_reg;
    cmp_valid_next = cmp_valid_reg;
    cmp_res_next = cmp_res_reg;
    cmp_ctx_next = cmp_ctx_reg;
    start_ctx_next = start_ctx_reg;
    commit_valid_next = 1'b0;
    commit_ctx_next = commit_ctx_reg;
    commit_last_ok_next = commit_last_ok_reg;
    commit_last_d_next = commit_last_d_reg;
    commit_score_next = commit_score_reg;
    job_take = 1'b0;
    skip = 1'b0;
    cmp_load = 1'b0;
    res_take = 1'b0;
    trap_res = {`RDS_RES_W{1'b0}};
    head_trap = res_i[`RDS_RES_TERM] == `RDS_TERM_TRAP;
    start_id = slot_id_reg[start_reg*ID_W+:ID_W];
    id_drop = {IDS{1'b0}};
    enlist = 1'b0;
    report = 1'b0;
    enlist_fits = lead_i && part_steady && (start_job[`RDS_JOB_BAND] == group_band_i);
    list_take = 1'b0;
    list_drop_take = 1'b0;
    filtered_res = {`RDS_RES_W{1'b0}};

    // Fill the free slot with a dispatched job
    if (load_i) begin
      busy_next[alloc_reg] = 1'b1;
      started_next[alloc_reg] = 1'b0;
      cut_next[alloc_reg] = 1'b0;
      filt_next[alloc_reg] = 1'b0;
      job_next[alloc_reg*`RDS_JOB_W+:`RDS_JOB_W] = load_job_i;
      ctx_next[alloc_reg*`RDS_CTX_W+:`RDS_CTX_W] = load_ctx_i;
      slot_id_next[alloc_reg*ID_W+:ID_W] = next_id_reg;
      next_id_next = next_id_reg + 1'b1;
      alloc_next = !alloc_reg;
    end

    // Drop a squashed job that has not started: its streams stop at once
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (cut[k]) begin
        cut_next[k] = 1'b1;
        id_drop[slot_id_reg[k*ID_W+:ID_W]] = 1'b1;
      end
    end

    // Stop the streams of a filtered job, which keeps its slot until its turn
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (filter_cut[k]) begin
        cut_next[k]  = 1'b1;
        filt_next[k] = 1'b1;
        id_drop[slot_id_reg[k*ID_W+:ID_W]] = 1'b1;
      end
    end

    // Drop what is left of a flushed job
    if (flush_i) begin
      id_drop[last_id_reg] = 1'b1;
    end
    if (flush_hit) begin
      cut_next[last_slot_reg] = 1'b1;
    end

    // Start the oldest dispatched job, or pass a dropped one to the completion port
    if (job_valid_o) begin
      job_take = job_ready_i;
    end
    if (job_take) begin
      started_next[start_reg] = 1'b1;
      start_next = !start_reg;
      start_ctx_next = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
    end
    if (busy_reg[start_reg] && !started_reg[start_reg] && cut_reg[start_reg] && filt_live[start_reg] &&
        judged_reg[start_reg] && list_room && !unreported_reg) begin
      // Pass a filtered job into the verdict list in its turn to start
      enlist = 1'b1;
      started_next[start_reg] = 1'b1;
      start_next = !start_reg;
      if (enlist_fits) begin
        start_ctx_next = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
      end else begin
        unreported_next = 1'b1;
        unreported_ctx_next = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
        unreported_band_next = start_job[`RDS_JOB_BAND];
      end
      if (hand_over) begin
        start_next = start_reg;
        alloc_next = start_reg;
      end
    end else if (busy_reg[start_reg] && !started_reg[start_reg] && cut_reg[start_reg] &&
                 !filt_live[start_reg] && !drop_valid_reg) begin
      skip = 1'b1;
      started_next[start_reg] = 1'b1;
      start_next = !start_reg;
      drop_valid_next = 1'b1;
      drop_ctx_next = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];

      if (hand_over) begin
        start_next = start_reg;
        alloc_next = start_reg;
      end
    end

    // Free a slot once its job has started and both streams are unpacked or
    // dropped
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (busy_reg[k] && started_reg[k] &&
          (cut_reg[k] ? (q_idle_i[k] && t_idle_i[k]) : (q_done_reg[k] && t_done_reg[k]))) begin
        busy_next[k] = 1'b0;
      end
    end

    // Pass on a dispatch trap first, then a dropped job, then the core result
    trap_res[`RDS_RES_TERM] = `RDS_TERM_TRAP;
    trap_res[`RDS_RES_TAG] = trap_valid_i ? trap_ctx_i[`RDS_CTX_TAG] :
        drop_valid_reg ? drop_ctx_reg[`RDS_CTX_TAG] : list_drop_ctx[`RDS_CTX_TAG];
    filtered_res[`RDS_RES_TERM] = `RDS_TERM_END;
    filtered_res[`RDS_RES_TAG] = list_head_ctx[`RDS_CTX_TAG];
    filtered_res[`RDS_RES_SCREENED] = 1'b1;
    filtered_res[`RDS_RES_FILTERED] = 1'b1;
    filtered_res[`RDS_RES_BOUND] = list_head_bound;
    cmp_load = !cmp_valid_reg || cmp_ready_i;
    if (cmp_valid_reg && cmp_ready_i) begin
      cmp_valid_next = 1'b0;
    end
    if (cmp_load && trap_valid_i) begin
      cmp_valid_next = 1'b1;
      cmp_res_next = trap_res;
      cmp_ctx_next = trap_ctx_i;
    end else if (cmp_load && drop_valid_reg) begin
      cmp_valid_next = 1'b1;
      cmp_res_next = trap_res;
      cmp_ctx_next = drop_ctx_reg;
      drop_valid_next = 1'b0;
    end else if (cmp_load && list_drop_valid) begin
      // A squashed filtered job leaves at once, like a dropped one
      list_drop_take = 1'b1;
      cmp_valid_next = 1'b1;
      cmp_res_next = trap_res;
      cmp_ctx_next = list_drop_ctx;
    end else if (cmp_load && list_head_valid) begin
      list_take = 1'b1;
      cmp_valid_next = 1'b1;
      cmp_res_next = filtered_res;
      cmp_ctx_next = list_head_ctx;
    end else if (cmp_load && res_valid_i && head_valid && head_judged_reg && core_turn) begin
      res_take = 1'b1;
      cmp_valid_next = 1'b1;
      cmp_res_next = res_i;
      cmp_res_next[`RDS_RES_SCREENED] = head_screen[BOUND_W+1];
      cmp_res_next[`RDS_RES_INCOMPLETE] = head_screen[BOUND_W];
      cmp_res_next[`RDS_RES_BOUND] = head_screen[BOUND_W-1:0];
      cmp_ctx_next = head_ctx;
      cmp_ctx_next[`RDS_CTX_RAN] = 1'b1;

      // A trap of a job that is not squashed commits here
      // The store depth is reached on the same anti-diagonal as any bad
      // residue, and its lower code wins.
      if (head_trap && !head_squash_reg) begin
        cmp_ctx_next[`RDS_CTX_CAUSE] = res_i[`RDS_RES_DEPTH] ? `RDS_CAUSE_TB_DEPTH : head_cause_i;
        commit_valid_next = 1'b1;
        commit_ctx_next = cmp_ctx_next;
        commit_last_ok_next = res_i[`RDS_RES_LAST_D_OK];
        commit_last_d_next = res_i[`RDS_RES_LAST_D_OK] ? res_i[`RDS_RES_LAST_D] : {`RDS_DIAG_W{1'b0}};
        commit_score_next = res_i[`RDS_RES_LAST_D_OK] ? res_i[`RDS_RES_SCORE] : {`RDS_SCORE_W{1'b0}};
      end
    end

    // Report the start of a listed job once it fits, or drop the report with
    // the job
    if (unreported_reg && unreported_squash_reg) begin
      unreported_next = 1'b0;
    end else if (unreported_reg && unreported_fits && part_steady) begin
      report = 1'b1;
      unreported_next = 1'b0;
      start_ctx_next = unreported_ctx_reg;
    end
  end

  // Note the end of each stream
  // A dropped job whose query stream had ended counts as a result taken, and
  // a flush ends the query stream of its job.
  always @(*) begin
    q_done_next = q_done_reg;
    t_done_next = t_done_reg;
    if (load_i) begin
      q_done_next[alloc_reg] = 1'b0;
      t_done_next[alloc_reg] = 1'b0;
    end
    if (q_done_i) begin
      q_done_next[q_done_slot_i] = 1'b1;
    end
    if (t_done_i) begin
      t_done_next[t_done_slot_i] = 1'b1;
    end
    q_ahead_next = q_ahead_reg + {3'd0, q_done_i} + {3'd0, flush_q_end} - {3'd0, res_take} -
        {3'd0, (skip || enlist) && q_done_reg[start_reg]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= 1'b0;
      start_reg <= 1'b0;
      busy_reg <= {SLOTS{1'b0}};
      started_reg <= {SLOTS{1'b0}};
      q_done_reg <= {SLOTS{1'b0}};
      t_done_reg <= {SLOTS{1'b0}};
      judged_reg <= {SLOTS{1'b0}};
      slot_squash_reg <= {SLOTS{1'b0}};
      cut_reg <= {SLOTS{1'b0}};
      filt_reg <= {SLOTS{1'b0}};
      unreported_reg <= 1'b0;
      unreported_squash_reg <= 1'b0;
      next_id_reg <= {ID_W{1'b0}};
      last_id_reg <= {ID_W{1'b0}};
      last_slot_reg <= 1'b0;
      drop_valid_reg <= 1'b0;
      offered_reg <= 1'b0;
      part_seen_reg <= `RDS_PART_4X64;
      part_settle_reg <= 2'd0;
      head_judged_reg <= 1'b0;
      head_squash_reg <= 1'b0;
      head_abort_reg <= 1'b0;
      q_ahead_reg <= {AHEAD_W{1'b0}};
      cmp_valid_reg <= 1'b0;
      start_valid_reg <= 1'b0;
      commit_valid_reg <= 1'b0;
    end else begin
      alloc_reg <= alloc_next;
      start_reg <= start_next;
      busy_reg <= busy_next;
      started_reg <= started_next;
      q_done_reg <= q_done_next;
      t_done_reg <= t_done_next;
      judged_reg <= busy_reg;
      slot_squash_reg[0] <= squashed(slot_queue[0], slot_seq[0], squash_i, squash_seq_i);
      slot_squash_reg[1] <= squashed(slot_queue[1], slot_seq[1], squash_i, squash_seq_i);
      cut_reg <= cut_next;
      filt_reg <= filt_next;
      unreported_reg <= unreported_next;
      unreported_squash_reg <= squashed(
          unreported_ctx_next[`RDS_CTX_QUEUE], unreported_ctx_next[`RDS_CTX_SEQ], squash_i, squash_seq_i
      );
      next_id_reg <= next_id_next;
      if (job_take) begin
        last_id_reg   <= start_id;
        last_slot_reg <= start_reg;
      end
      drop_valid_reg <= drop_valid_next;
      offered_reg <= job_valid_o && !job_ready_i;
      part_seen_reg <= part_i;
      if (part_i != part_seen_reg) part_settle_reg <= PART_SETTLE;
      else if (part_settle_reg != 2'd0) part_settle_reg <= part_settle_reg - 2'd1;
      head_judged_reg <= head_valid && !res_take;
      head_squash_reg <= squashed(
          head_ctx[`RDS_CTX_QUEUE], head_ctx[`RDS_CTX_SEQ], squash_i, squash_seq_i
      );

      // An abort always hits the oldest job whose result is not taken
      if (abort_o) head_abort_reg <= 1'b1;
      else if (res_take) head_abort_reg <= 1'b0;
      q_ahead_reg <= q_ahead_next;
      cmp_valid_reg <= cmp_valid_next;
      start_valid_reg <= job_take || (enlist && enlist_fits) || report;
      commit_valid_reg <= commit_valid_next;
    end
  end

  // Job and report payloads need no reset
  always @(posedge clk) begin
    drop_ctx_reg <= drop_ctx_next;
    job_reg <= job_next;
    ctx_reg <= ctx_next;
    slot_id_reg <= slot_id_next;
    cmp_res_reg <= cmp_res_next;
    cmp_ctx_reg <= cmp_ctx_next;
    start_ctx_reg <= start_ctx_next;
    unreported_ctx_reg <= unreported_ctx_next;
    unreported_band_reg <= unreported_band_next;
    commit_ctx_reg <= commit_ctx_next;
    commit_last_ok_reg <= commit_last_ok_next;
    commit_last_d_reg <= commit_last_d_next;
    commit_score_reg <= commit_score_next;
  end

  // Keep the contexts of started jobs until their results
  rds_fifo #(
      .WIDTH(HEAD_W),
      .DEPTH(CTX_DEPTH)
  ) u_started (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (job_take),
      .push_data_i({
        screened_i[start_reg],
        incomplete_i[start_reg],
        bound_i[start_reg*BOUND_W+:BOUND_W],
        ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W],
        start_id
      }),
      .pop_i      (res_take),
      .valid_o    (head_valid),
      .head_o     (head),
      .full_o     (started_full),
      .count_o    (unused_started_count),
      .drop_i     (2'b00)
  );

  rds_feeder_verdicts u_verdicts (
      .clk         (clk),
      .rst_n       (rst_n),
      .squash_i    (squash_i),
      .squash_seq_i(squash_seq_i),
      .core_start_i(job_take),
      .push_i      (enlist),
      .push_ctx_i  (ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W]),
      .push_bound_i(bound_i[start_reg*BOUND_W+:BOUND_W]),
      .push_unreported_i(!enlist_fits),
      .report_i    (report),
      .room_o      (list_room),
      .reported_o  (list_reported),
      .core_turn_o (core_turn),
      .core_done_i (res_take),
      .head_valid_o(list_head_valid),
      .head_ctx_o  (list_head_ctx),
      .head_bound_o(list_head_bound),
      .head_take_i (list_take),
      .drop_valid_o(list_drop_valid),
      .drop_ctx_o  (list_drop_ctx),
      .drop_take_i (list_drop_take)
  );

  // Pick nothing new while a job waits in the next-job slot for its verdict,
  // or while a filtered job waits for a place in the full list
  wire filt_blocked = (filt_live & busy_reg & ~started_reg) != {SLOTS{1'b0}} && !list_room;
  assign slot_free_o = !busy_reg[alloc_reg] && !filt_blocked && (screening_i == {SLOTS{1'b0}});
  assign load_slot_o = alloc_reg;
  assign trap_take_o = cmp_load && trap_valid_i;

  // Start only a judged job that is not squashed and fits the group in force
  assign job_valid_o = (offered_reg && !withdraw) ||
      (busy_reg[start_reg] && !started_reg[start_reg] && judged_reg[start_reg] &&
      !slot_squash_reg[start_reg] && !cut_reg[start_reg] && !hold_i[start_reg] && !unreported_reg &&
      lead_i && part_steady &&
      (start_job[`RDS_JOB_BAND] == group_band_i) && !started_full);
  assign job_o = start_job;

  // Abort a squashed job that the core still runs
  // Only the oldest job is aborted, and never while a result is out.
  assign abort_o = head_valid && head_judged_reg && head_squash_reg && !head_abort_reg && !res_valid_i;
  assign res_ready_o = res_take;

  assign cut_o = cut | flush_cut | filter_cut;
  assign older_slot_o = start_reg;
  assign slot_ids_o = slot_id_reg;
  assign id_new_o = next_id_reg;
  assign id_start_o = job_take;
  assign id_start_id_o = start_id;
  assign id_drop_o = id_drop;
  assign head_id_o = head_id;
  assign rows_ok_o = q_ahead_reg != {AHEAD_W{1'b1}};

  assign cmp_valid_o = cmp_valid_reg;
  assign cmp_res_o = cmp_res_reg;
  assign cmp_ctx_o = cmp_ctx_reg;

  // Reports
  assign start_valid_o = start_valid_reg;
  assign start_queue_o = start_ctx_reg[`RDS_CTX_QUEUE];
  assign start_seq_o = start_ctx_reg[`RDS_CTX_SEQ];
  assign commit_valid_o = commit_valid_reg;
  assign commit_queue_o = commit_ctx_reg[`RDS_CTX_QUEUE];
  assign commit_seq_o = commit_ctx_reg[`RDS_CTX_SEQ];
  assign commit_index_o = commit_ctx_reg[`RDS_CTX_DIDX];
  assign commit_cause_o = commit_ctx_reg[`RDS_CTX_CAUSE];
  assign commit_last_ok_o = commit_last_ok_reg;
  assign commit_last_d_o = commit_last_d_reg;
  assign commit_score_o = commit_score_reg;

  // Jobs that the partition in force still has to run before it may change
  wire [SLOTS-1:0] slot_fits = {slot_band[1] == group_band_i, slot_band[0] == group_band_i};
  // A screened job counts once it may start, a filtered one until it is in the
  // list, and a listed one until it leaves. A listed job whose start is not
  // reported counts only once it fits, because it was validated for the
  // pending partition and waits for the switch.
  wire [SLOTS-1:0] slot_waits = busy_reg & ~started_reg & ((~cut_reg & ~hold_i) | filt_live) & slot_fits;
  assign waiting_o = (lead_i && (slot_waits != {SLOTS{1'b0}})) || list_reported ||
      (unreported_reg && unreported_fits);

endmodule
