// Next job after a termination

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_drain_bound_prop #(
    parameter int BOUND = 21
) (
    input logic                                  clk,
    // Dispatch into the feeder's slots
    input logic                                  load_go,
    input logic [                `RDS_JOB_W-1:0] load_job,
    input logic [                `RDS_CTX_W-1:0] load_ctx,
    input logic [           `RDS_NUM_QUEUES-1:0] squash,
    input logic [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq,
    // Stream events of the slots
    input logic                                  q_done,
    input logic                                  q_done_slot,
    input logic                                  t_done,
    input logic                                  t_done_slot,
    input logic [                           1:0] q_idle,
    input logic [                           1:0] t_idle,
    input logic [              `RDS_CAUSE_W-1:0] head_cause,
    // Residues, always waiting
    input logic [           `RDS_PROF_ROW_W-1:0] q_prow,
    input logic                                  q_bad,
    input logic [                `RDS_SYM_W-1:0] t_sym,
    input logic                                  t_bad,
    input logic                                  tbj_dir,
    // Cell values of the abstract array
    input logic                                  top_v,
    input logic                                  bot_v,
    input logic [              `RDS_SCORE_W-1:0] top_s,
    input logic [              `RDS_SCORE_W-1:0] bot_s,
    input logic [                           6:0] cell_count,
    input logic                                  max_v,
    input logic [              `RDS_SCORE_W-1:0] max_s,
    input logic [                `RDS_POS_W-1:0] max_o,
    input logic                                  lrow_v,
    input logic [              `RDS_SCORE_W-1:0] lrow_s,
    input logic                                  lcol_v,
    input logic [              `RDS_SCORE_W-1:0] lcol_s,
    // Watch the direction bytes of this cycle
    input logic                                  watch
);

  localparam int ARRAYS = `RDS_NUM_ARRAYS;
  localparam int AGE_W = 6;
  localparam int END_AGE = 12;

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Feeder slots and completion port
  logic slot_free;
  logic job_valid;
  logic job_ready;
  logic [`RDS_JOB_W-1:0] job;
  logic abort;
  logic res_valid;
  logic res_ready;
  logic [`RDS_RES_W-1:0] res;
  logic flush;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_load_slot;
  logic unused_trap_take;
  logic [1:0] unused_cut;
  logic [5:0] unused_slot_ids;
  logic [2*`RDS_SET_W-1:0] unused_slot_sets;
  logic [2:0] unused_id_new;
  logic unused_id_start;
  logic [2:0] unused_id_start_id;
  logic [7:0] unused_id_drop;
  logic [2:0] unused_head_id;
  logic unused_rows_ok;
  logic unused_cmp_valid;
  logic [`RDS_RES_W-1:0] unused_cmp_res;
  logic [`RDS_CTX_W-1:0] unused_cmp_ctx;
  logic unused_start_valid;
  logic [`RDS_QUEUE_W-1:0] unused_start_queue;
  logic [`RDS_IDX_W-1:0] unused_start_seq;
  logic unused_commit_valid;
  logic [`RDS_QUEUE_W-1:0] unused_commit_queue;
  logic [`RDS_IDX_W-1:0] unused_commit_seq;
  logic [`RDS_IDX_W-1:0] unused_commit_index;
  logic [`RDS_CAUSE_W-1:0] unused_commit_cause;
  logic unused_commit_last_ok;
  logic [`RDS_DIAG_W-1:0] unused_commit_last_d;
  logic [`RDS_SCORE_W-1:0] unused_commit_score;
  logic unused_waiting;
  logic unused_older_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  rds_feeder_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .part_i          (`RDS_PART_4X64),
      .lead_i          (1'b1),
      .group_band_i    (`RDS_BAND_64),
      .squash_i        (squash),
      .squash_seq_i    (squash_seq),
      .slot_free_o     (slot_free),
      .load_i          (load_go && slot_free),
      .load_job_i      (load_job),
      .load_ctx_i      (load_ctx),
      .load_slot_o     (unused_load_slot),
      .trap_valid_i    (1'b0),
      .trap_ctx_i      ({`RDS_CTX_W{1'b0}}),
      .trap_take_o     (unused_trap_take),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .abort_o         (abort),
      .res_valid_i     (res_valid),
      .res_ready_o     (res_ready),
      .res_i           (res),
      .flush_i         (flush),
      .q_done_i        (q_done),
      .q_done_slot_i   (q_done_slot),
      .t_done_i        (t_done),
      .t_done_slot_i   (t_done_slot),
      .q_idle_i        (q_idle),
      .t_idle_i        (t_idle),
      .cut_o           (unused_cut),
      .older_slot_o    (unused_older_slot),
      .hold_i          (2'b00),
      .screening_i     (2'b00),
      .filter_i        (2'b00),
      .screened_i      (2'b00),
      .incomplete_i    (2'b00),
      .bound_i         ({(2 * `RDS_SCREEN_BOUND_W) {1'b0}}),
      .slot_ids_o      (unused_slot_ids),
      .slot_sets_o     (unused_slot_sets),
      .id_new_o        (unused_id_new),
      .id_start_o      (unused_id_start),
      .id_start_id_o   (unused_id_start_id),
      .id_drop_o       (unused_id_drop),
      .head_id_o       (unused_head_id),
      .head_cause_i    (head_cause),
      .rows_ok_o       (unused_rows_ok),
      .cmp_valid_o     (unused_cmp_valid),
      .cmp_ready_i     (1'b1),
      .cmp_res_o       (unused_cmp_res),
      .cmp_ctx_o       (unused_cmp_ctx),
      .start_valid_o   (unused_start_valid),
      .start_queue_o   (unused_start_queue),
      .start_seq_o     (unused_start_seq),
      .commit_valid_o  (unused_commit_valid),
      .commit_queue_o  (unused_commit_queue),
      .commit_seq_o    (unused_commit_seq),
      .commit_index_o  (unused_commit_index),
      .commit_cause_o  (unused_commit_cause),
      .commit_last_ok_o(unused_commit_last_ok),
      .commit_last_d_o (unused_commit_last_d),
      .commit_score_o  (unused_commit_score),
      .waiting_o       (unused_waiting)
  );

  // Sequencer of the group led by array 0, alone in the 4x64 partition
  logic [`RDS_CMD_W-1:0] cmd;
  logic job_start;
  logic term;
  logic steer_valid;
  logic [1:0] steer_jid;
  logic [3:0] steer_slot;
  logic steer_both;
  logic steer_gt;
  logic steer_lt;
  logic [4*`RDS_COORD_W-1:0] size_store;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_q_ready;
  logic unused_t_ready;
  logic unused_tbj_start;
  logic unused_tbw_req;
  logic [`RDS_DIAG_W-1:0] unused_tbw_d;
  logic unused_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  rds_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_i       (1'b1),
      .band_i       (`RDS_BAND_64),
      .job_valid_i  (job_valid),
      .job_ready_o  (job_ready),
      .job_i        (job),
      .q_valid_i    (1'b1),
      .q_ready_o    (unused_q_ready),
      .q_prow_i     (q_prow),
      .q_bad_i      (q_bad),
      .t_valid_i    (1'b1),
      .t_ready_o    (unused_t_ready),
      .t_sym_i      (t_sym),
      .t_bad_i      (t_bad),
      .steer_valid_i(steer_valid),
      .steer_jid_i  (steer_jid),
      .steer_slot_i (steer_slot),
      .steer_both_i (steer_both),
      .steer_gt_i   (steer_gt),
      .steer_lt_i   (steer_lt),
      .term_i       (term),
      .res_wait_i   (res_valid),
      .res_done_i   (res_valid && res_ready),
      .abort_i      (abort),
      .tbj_dir_i    (tbj_dir),
      .tbj_block_i  (1'b0),
      .tbw_hold_i   (1'b0),
      .job_start_o  (job_start),
      .tbj_start_o  (unused_tbj_start),
      .tbw_req_o    (unused_tbw_req),
      .tbw_d_o      (unused_tbw_d),
      .flush_o      (flush),
      .cmd_o        (cmd),
      .size_store_o (size_store),
      .idle_o       (unused_idle)
  );

  // Array 0 reduced to its pipeline
  // The stages are those of the array: the command register, the cell stage,
  // the sample stage that presents the direction bytes, two reduction stages
  // and the partial register. The edge scores leave after the first
  // reduction stage. Cell values are free.
  logic a_valid_reg;
  logic a_real_reg;
  logic [`RDS_DIAG_W-1:0] a_d_reg;
  logic [`RDS_RED_W-1:0] a_red_reg;
  logic [1:0] a_jid_reg;
  logic b_valid_reg;
  logic b_real_reg;
  logic [`RDS_DIAG_W-1:0] b_d_reg;
  logic [`RDS_RED_W-1:0] b_red_reg;
  logic [1:0] b_jid_reg;
  logic c_valid_reg;
  logic c_real_reg;
  logic [`RDS_DIAG_W-1:0] c_d_reg;
  logic [`RDS_RED_W-1:0] c_red_reg;
  logic [1:0] c_jid_reg;
  logic d1_valid_reg;
  logic [`RDS_TAG_W-1:0] d1_tag_reg;
  logic d2_valid_reg;
  logic [`RDS_TAG_W-1:0] d2_tag_reg;
  logic part_valid_reg;
  logic [`RDS_TAG_W-1:0] part_tag_reg;

  // Job number of each command, from the sequencer's own count
  logic [1:0] cmd_jid_reg;
  always_ff @(posedge clk) begin
    if (u_seq.go || u_seq.mark) cmd_jid_reg <= u_seq.jid_reg;
  end

  wire [`RDS_RED_W-1:0] cmd_red = cmd[`RDS_CMD_RED];
  wire c_sample = c_valid_reg && c_red_reg[`RDS_RED_REAL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      b_real_reg <= 1'b0;
      b_red_reg <= '0;
      c_valid_reg <= 1'b0;
      c_real_reg <= 1'b0;
      c_red_reg <= '0;
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      part_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= cmd[`RDS_CMD_VALID];
      b_valid_reg <= a_valid_reg;
      b_real_reg <= a_valid_reg && a_real_reg;
      b_red_reg <= a_red_reg;
      c_valid_reg <= b_valid_reg;
      c_real_reg <= b_real_reg;
      c_red_reg <= b_red_reg;
      d1_valid_reg <= c_sample;
      d2_valid_reg <= d1_valid_reg;
      part_valid_reg <= d2_valid_reg;
    end
    a_real_reg <= cmd[`RDS_CMD_REAL];
    a_d_reg <= cmd[`RDS_CMD_D];
    a_red_reg <= cmd_red;
    a_jid_reg <= cmd_jid_reg;
    b_d_reg <= a_d_reg;
    b_jid_reg <= a_jid_reg;
    c_d_reg <= b_d_reg;
    c_jid_reg <= b_jid_reg;
    d1_tag_reg <= c_red_reg[`RDS_RED_TAG];
    d2_tag_reg <= d1_tag_reg;
    part_tag_reg <= d2_tag_reg;
  end

  // Direction bytes of an anti-diagonal leave the core
  wire dir_valid = c_valid_reg && c_real_reg;

  // Edge and partial bundles of array 0
  logic [`RDS_EDGE_W-1:0] edge0;
  logic [`RDS_PRT_W-1:0] part0;
  always_comb begin
    edge0 = '0;
    edge0[`RDS_EDGE_VALID] = d1_valid_reg;
    edge0[`RDS_EDGE_JID] = d1_tag_reg[`RDS_TAG_JID];
    edge0[`RDS_EDGE_SLOT] = d1_tag_reg[`RDS_TAG_SLOT];
    edge0[`RDS_EDGE_TOP_V] = top_v;
    edge0[`RDS_EDGE_TOP_S] = top_s;
    edge0[`RDS_EDGE_BOT_V] = bot_v;
    edge0[`RDS_EDGE_BOT_S] = bot_s;

    part0 = '0;
    part0[`RDS_PRT_VALID] = part_valid_reg;
    part0[`RDS_PRT_TAG] = part_tag_reg;
    part0[`RDS_PRT_COUNT] = cell_count;
    part0[`RDS_PRT_MAX_V] = max_v;
    part0[`RDS_PRT_MAX_S] = max_s;
    part0[`RDS_PRT_MAX_O] = max_o;
    part0[`RDS_PRT_LROW_V] = lrow_v;
    part0[`RDS_PRT_LROW_S] = lrow_s;
    part0[`RDS_PRT_LCOL_V] = lcol_v;
    part0[`RDS_PRT_LCOL_S] = lcol_s;
  end

  // Merge and summary of the group
  logic ads_valid;
  logic [`RDS_ADS_W-1:0] ads;

  rds_merge #(
      .LEADER(0)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_i       (1'b1),
      .member_i     (4'b0001),
      .part_i       ({{((ARRAYS - 1) * `RDS_PRT_W) {1'b0}}, part0}),
      .edge_i       ({{((ARRAYS - 1) * `RDS_EDGE_W) {1'b0}}, edge0}),
      .size_store_i (size_store),
      .steer_valid_o(steer_valid),
      .steer_jid_o  (steer_jid),
      .steer_slot_o (steer_slot),
      .steer_both_o (steer_both),
      .steer_gt_o   (steer_gt),
      .steer_lt_o   (steer_lt),
      .ads_valid_o  (ads_valid),
      .ads_o        (ads)
  );

  // Maximum and Z-drop unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`RDS_DIAG_W-1:0] unused_term_d;
  logic [`RDS_TERM_W-1:0] term_reason;
  logic [`RDS_DIAG_W-1:0] unused_commit_d;
  logic unused_commit_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  rds_maxz u_maxz (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start_i  (job_start),
      .job_i        (job),
      .abort_i      (abort),
      .ads_valid_i  (ads_valid),
      .ads_i        (ads),
      .term_o       (term),
      .term_d_o     (unused_term_d),
      .term_reason_o(term_reason),
      .commit_d_o   (unused_commit_d),
      .commit_ok_o  (unused_commit_ok),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .res_o        (res)
  );

  // Environment
  // Dispatched jobs are 64 wide, with both lengths within the specification's
  // limits and a legal mode, as the dispatch validates them.
  always_comb begin
    if (started && load_go) begin
      assume (load_job[`RDS_JOB_BAND] == `RDS_BAND_64);
      assume (load_job[`RDS_JOB_M_LEN] != 16'd0);
      assume (load_job[`RDS_JOB_N_LEN] != 16'd0);
      assume (load_job[`RDS_JOB_M_LEN] <= `RDS_DNA_MAX_LEN);
      assume (load_job[`RDS_JOB_N_LEN] <= `RDS_DNA_MAX_LEN);
      assume (load_job[`RDS_JOB_MODE] != 2'd3);
    end
  end

  // Anti-diagonal that ended each job, as the maximum unit saw it
  logic [`RDS_DIAG_W-1:0] end_d_reg;
  always_ff @(posedge clk) begin
    if (u_maxz.terminate) end_d_reg <= u_maxz.s5_d;
  end

  // The next job waits in a slot, judged and not squashed
  wire next_waiting = (u_slots.busy_reg & ~u_slots.started_reg & ~u_slots.cut_reg &
                       u_slots.judged_reg & ~u_slots.slot_squash_reg) != 2'b00;

  // A squash that cuts the waiting job ends the watch
  wire next_cut = (u_slots.cut != 2'b00) || u_slots.withdraw;

  // Watch the direction bytes of one anti-diagonal of one job, chosen freely
  logic armed;
  logic ended;
  logic next_seen;
  logic [1:0] watched_jid;
  logic [`RDS_DIAG_W-1:0] watched_d;
  logic [AGE_W-1:0] age;
  logic [1:0] watched_reason;
  logic watched_marked;

  // Job that sent the last abort marker
  logic mark_valid;
  logic [1:0] mark_jid;

  always_ff @(posedge clk) begin
    if (!rst_n) mark_valid <= 1'b0;
    else if (u_seq.mark) mark_valid <= 1'b1;
    else if (u_seq.accept && (u_seq.jid_reg + 2'd1 == mark_jid)) mark_valid <= 1'b0;
    if (u_seq.mark) mark_jid <= u_seq.jid_reg;
  end

  // Jobs taken by the sequencer whose termination has not been reported
  wire [1:0] open_count = u_seq.jid_reg + 2'd1 - u_seq.term_jid_reg;
  function automatic logic job_open(input logic [1:0] jid, input logic [1:0] term_jid,
                                    input logic [1:0] count);
    return 2'(jid - term_jid) < count;
  endfunction

  // Watch only a job that has not yet ended
  // Anti-diagonals that the sequencer issued past the one its job ended on
  // still leave the core.
  wire c_open = job_open(c_jid_reg, u_seq.term_jid_reg, open_count) &&
      !(term && (u_seq.term_jid_reg == c_jid_reg));
  wire arm = rst_n && !armed && watch && dir_valid && next_waiting && c_open;
  wire term_watched = armed && term && (u_seq.term_jid_reg == watched_jid);
  wire ended_now = term_watched && (end_d_reg == watched_d);
  wire next_beat = armed && dir_valid && (c_jid_reg == watched_jid + 2'd1) && (c_d_reg == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      ended <= 1'b0;
      next_seen <= 1'b0;
      age <= '0;
    end else if (arm) begin
      armed <= 1'b1;
      ended <= 1'b0;
      next_seen <= 1'b0;
      watched_jid <= c_jid_reg;
      watched_d <= c_d_reg;
      age <= AGE_W'(1);
    end else if (armed) begin
      if (age != '1) age <= age + AGE_W'(1);
      if (ended_now) begin
        ended <= 1'b1;
        watched_reason <= term_reason;
        watched_marked <= mark_valid && (mark_jid == watched_jid);
      end
      if (next_beat) next_seen <= 1'b1;

      // Drop the watch when the job goes on past the anti-diagonal, or when a
      // squash cuts its successor or aborts it once the job has ended
      // The summary of the watched anti-diagonal is committed when the age is
      // END_AGE - 1 (a_watch_stage below), so a job that has not ended by
      // END_AGE went on past it.
      if ((term_watched && !ended_now) || (!ended && !ended_now && age == AGE_W'(END_AGE)) ||
          (!next_seen && (next_cut || (ended && abort)))) begin
        armed <= 1'b0;
      end
    end
  end

  // The next job's anti-diagonal 0 leaves the core within the bound
  always_comb begin
    if (rst_n && armed && (ended || ended_now) && !next_seen && !next_beat) begin
      assert (age < AGE_W'(BOUND));
    end
  end

  // Reach each way a job ends, and the bound itself
  wire seen_here = armed && ended && next_beat;
  always_comb begin
    if (rst_n) begin
      cover (seen_here && (watched_reason == `RDS_TERM_END));
      cover (seen_here && (watched_reason == `RDS_TERM_ZDROP));
      cover (seen_here && (watched_reason == `RDS_TERM_TRAP) && !watched_marked);
      cover (seen_here && (age == AGE_W'(BOUND)));
      cover (seen_here && watched_marked);
    end
  end

`ifdef RDS_DRAIN_BOUND_PROOF
  // Invariants for the induction
  localparam logic [17:0] DNA_MAX = 18'(`RDS_DNA_MAX_LEN);
  wire run = (u_seq.state_reg == 1'b1);
  wire [17:0] l = u_seq.l_reg;
  wire [17:0] last_l = u_seq.last_l_reg;

  typedef struct packed {
    logic [1:0] jid;
    logic [15:0] d;
    logic last;
    logic trap;
  } tag_t;

  function automatic tag_t tag_fields(input logic [`RDS_TAG_W-1:0] tag);
    return '{tag[`RDS_TAG_JID], tag[`RDS_TAG_D], tag[`RDS_TAG_LAST], tag[`RDS_TAG_TRAP]};
  endfunction

  function automatic tag_t red_tag(input logic [`RDS_RED_W-1:0] red);
    return tag_fields(red[`RDS_RED_TAG]);
  endfunction

  // Jobs taken by the sequencer since the given one
  function automatic logic [1:0] age_of(input logic [1:0] jid);
    return u_seq.jid_reg - jid;
  endfunction

  // Pointer of the maximum unit's slot for each job
  function automatic logic [2:0] ptr_of(input logic [1:0] jid);
    return u_maxz.write_ptr_reg - 3'd1 - {1'b0, age_of(jid)};
  endfunction

  // Count, kind and job of each command in flight
  // Stage 0 is the sequencer's command register and stages 1 to 3 those of
  // the array (a, b and c).
  logic [17:0] cmd_l_reg;
  logic cmd_mark_reg;
  logic cmd_flush_reg;
  logic [17:0] a_l_reg, b_l_reg, c_l_reg;
  logic a_mark_reg, b_mark_reg, c_mark_reg;
  logic a_flush_reg, b_flush_reg, c_flush_reg;

  always_ff @(posedge clk) begin
    if (u_seq.go || u_seq.mark) begin
      cmd_l_reg <= u_seq.l_reg;
      cmd_mark_reg <= u_seq.mark;
      cmd_flush_reg <= u_seq.is_flush;
    end
    a_l_reg <= cmd_l_reg;
    a_mark_reg <= cmd_mark_reg;
    a_flush_reg <= cmd_flush_reg;
    b_l_reg <= a_l_reg;
    b_mark_reg <= a_mark_reg;
    b_flush_reg <= a_flush_reg;
    c_l_reg <= b_l_reg;
    c_mark_reg <= b_mark_reg;
    c_flush_reg <= b_flush_reg;
  end

  typedef struct packed {
    logic valid;
    logic [1:0] jid;
    logic [17:0] l;
    logic mark;
    logic flush;
    logic real_cells;
    logic [15:0] d;
    logic [`RDS_RED_W-1:0] red;
  } cmd_t;

  cmd_t stage[0:3];
  always_comb begin
    stage[0] = '{u_seq.cmd_valid_reg, cmd_jid_reg, cmd_l_reg, cmd_mark_reg, cmd_flush_reg,
                 cmd[`RDS_CMD_REAL], cmd[`RDS_CMD_D], cmd[`RDS_CMD_RED]};
    stage[1] = '{a_valid_reg, a_jid_reg, a_l_reg, a_mark_reg, a_flush_reg, a_real_reg,
                 a_d_reg, a_red_reg};
    stage[2] = '{b_valid_reg, b_jid_reg, b_l_reg, b_mark_reg, b_flush_reg, b_real_reg,
                 b_d_reg, b_red_reg};
    stage[3] = '{c_valid_reg, c_jid_reg, c_l_reg, c_mark_reg, c_flush_reg, c_real_reg,
                 c_d_reg, c_red_reg};
  end

  // Summaries in flight, from the sample stage (0) to the commit stage (10)
  logic [1:0] summary_jid_reg[4:10];
  logic summary_mark_reg[1:10];
  logic summary_valid[0:10];
  logic [1:0] summary_jid[0:10];
  logic [15:0] summary_d[0:10];
  logic summary_last[0:10];
  logic summary_trap[0:10];
  logic summary_mark[0:10];
  logic summary_epoch[4:10];

  always_ff @(posedge clk) begin
    summary_mark_reg[1] <= c_mark_reg;
    summary_jid_reg[4] <= part_tag_reg[`RDS_TAG_JID];
    for (int k = 2; k <= 10; k++) summary_mark_reg[k] <= summary_mark_reg[k-1];
    for (int k = 5; k <= 10; k++) summary_jid_reg[k] <= summary_jid_reg[k-1];
  end

  always_comb begin
    summary_valid[0] = c_sample;
    {summary_jid[0], summary_d[0], summary_last[0], summary_trap[0]} =
        tag_fields(c_red_reg[`RDS_RED_TAG]);
    summary_valid[1] = d1_valid_reg;
    {summary_jid[1], summary_d[1], summary_last[1], summary_trap[1]} = tag_fields(d1_tag_reg);
    summary_valid[2] = d2_valid_reg;
    {summary_jid[2], summary_d[2], summary_last[2], summary_trap[2]} = tag_fields(d2_tag_reg);
    summary_valid[3] = part_valid_reg;
    {summary_jid[3], summary_d[3], summary_last[3], summary_trap[3]} = tag_fields(part_tag_reg);
    summary_mark[0] = c_mark_reg;
    for (int k = 1; k <= 10; k++) summary_mark[k] = summary_mark_reg[k];
    for (int k = 4; k <= 10; k++) summary_jid[k] = summary_jid_reg[k];

    summary_valid[4] = u_merge.e_valid_reg;
    summary_d[4] = u_merge.e_d_reg;
    summary_last[4] = u_merge.e_last_reg;
    summary_trap[4] = u_merge.e_trap_reg;
    summary_epoch[4] = u_merge.e_epoch_reg;

    summary_valid[5] = u_merge.ads_valid_reg;
    summary_valid[6] = u_maxz.s1_valid_reg;
    summary_valid[7] = u_maxz.s2_valid_reg;
    summary_valid[8] = u_maxz.s3_valid_reg;
    summary_valid[9] = u_maxz.s4_valid_reg;
    summary_valid[10] = u_maxz.s5_valid_reg;
    for (int k = 5; k <= 10; k++) begin
      logic [`RDS_ADS_W-1:0] ads;
      case (k)
        5: ads = u_merge.ads_reg;
        6: ads = u_maxz.s1_ads_reg;
        7: ads = u_maxz.s2_ads_reg;
        8: ads = u_maxz.s3_ads_reg;
        9: ads = u_maxz.s4_ads_reg;
        default: ads = u_maxz.s5_ads_reg;
      endcase
      summary_d[k] = ads[`RDS_ADS_D];
      summary_last[k] = ads[`RDS_ADS_LAST];
      summary_trap[k] = ads[`RDS_ADS_TRAP];
      summary_epoch[k] = ads[`RDS_ADS_EPOCH];
    end
  end

  // Slots of the maximum unit written since reset
  logic [3:0] written;
  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (job_start) written[u_maxz.write_ptr_reg[1:0]] <= 1'b1;
  end

  // Job that ended last, as the maximum unit saw it
  logic [1:0] end_jid_reg;
  always_ff @(posedge clk) begin
    if (u_maxz.terminate) end_jid_reg <= summary_jid[10];
  end

  // Offered job of the cycle before
  logic [`RDS_JOB_W-1:0] job_last;
  always_ff @(posedge clk) job_last <= job;

  // Commands in flight
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s <= 3; s++) begin
        if (stage[s].valid) begin
          assert (stage[s].l <= 18'd65537 && stage[s].d == 16'(stage[s].l - 18'd2)
              && stage[s].real_cells == (stage[s].l >= 18'd2 && !stage[s].mark && !stage[s].flush)
              && !(stage[s].mark && stage[s].flush) && age_of(stage[s].jid) <= 2'd2);
          assert (stage[s].red[`RDS_RED_REAL] == (stage[s].l >= 18'd3 || stage[s].mark));
          if (stage[s].red[`RDS_RED_REAL]) begin
            assert (red_tag(stage[s].red).jid == stage[s].jid
                && red_tag(stage[s].red).last == stage[s].flush
                && (!stage[s].mark || red_tag(stage[s].red).trap)
                && red_tag(stage[s].red).d ==
                   ((stage[s].mark && stage[s].l <= 18'd2) ? 16'd0 : 16'(stage[s].l - 18'd3)));
          end
        end

        // Keep younger jobs behind older ones
        for (int t = s + 1; t <= 3; t++) begin
          if (stage[s].valid && stage[t].valid) begin
            assert (age_of(stage[s].jid) <= age_of(stage[t].jid));
          end
        end
        if (stage[s].valid && summary_valid[0]) begin
          assert (age_of(stage[s].jid) <= age_of(summary_jid[0]));
        end

        // An abort marker that stands in as anti-diagonal 0 comes only after
        // every older job has ended
        if (stage[s].valid && stage[s].mark && stage[s].l <= 18'd2) begin
          assert (u_seq.term_jid_reg == stage[s].jid && !term);
        end
      end
      if (run && (u_seq.abort_run_reg || u_seq.abort_start_reg)) begin
        a_abort_alone : assert (u_seq.inflight_reg == 2'd1 && open_count == 2'd1);
      end

      // Each command follows the one issued before it in the same job
      for (int s = 0; s < 3; s++) begin
        if (stage[s].valid && stage[s].l != 18'd0) begin
          assert (stage[s+1].valid && stage[s+1].jid == stage[s].jid
              && stage[s+1].l == stage[s].l - 18'd1 && !stage[s+1].mark && !stage[s+1].flush);
        end
        if (stage[s+1].valid && !stage[s+1].mark && !stage[s+1].flush &&
            job_open(stage[s+1].jid, u_seq.term_jid_reg, open_count)) begin
          assert (stage[s].valid && stage[s].jid == stage[s+1].jid
              && stage[s].l == stage[s+1].l + 18'd1);
        end
      end

      // The sequencer issues the next command of its job in every cycle
      if (run && l != 18'd0) begin
        a_seq_back : assert (stage[0].valid && stage[0].jid == u_seq.jid_reg
            && stage[0].l == l - 18'd1 && !stage[0].mark && !stage[0].flush);
      end
      if (stage[0].valid && !stage[0].mark && !stage[0].flush &&
          job_open(stage[0].jid, u_seq.term_jid_reg, open_count)) begin
        a_seq_next : assert (run && u_seq.jid_reg == stage[0].jid && l == stage[0].l + 18'd1);
      end
    end
  end

  // Summaries in flight
  // Within a job the summaries are consecutive, with none missing, and a job
  // that has not ended has its next summary right behind.
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k <= 10; k++) begin
        if (summary_valid[k]) begin
          assert (!(summary_mark[k] && !summary_trap[k]) && !(summary_mark[k] && summary_last[k])
              && summary_d[k] <= 16'd65534 && age_of(summary_jid[k]) <= 2'd2
              && written[ptr_of(summary_jid[k])[1:0]]);
        end
        if (k >= 4 && summary_valid[k]) assert (summary_epoch[k] == summary_jid[k][0]);
        for (int j = k + 1; j <= 10; j++) begin
          if (summary_valid[k] && summary_valid[j]) begin
            assert (age_of(summary_jid[k]) <= age_of(summary_jid[j]));
          end
        end

        // Keep jobs apart by the commands that carry no summary
        if (summary_valid[k] && (summary_last[k] || summary_mark[k])) begin
          for (int j = k - 2; j < k; j++) begin
            if (j >= 0) assert (!summary_valid[j]);
          end
        end
        if (summary_valid[k] && summary_d[k] == 16'd0) begin
          for (int j = k + 1; j <= k + 3; j++) begin
            if (j <= 10 && (j < k + 3 || !summary_mark[k])) assert (!summary_valid[j]);
          end
        end

        if (summary_valid[k] && summary_mark[k] && summary_d[k] == 16'd0) begin
          assert (u_seq.term_jid_reg == summary_jid[k] && !term);
        end
      end

      for (int k = 0; k < 10; k++) begin
        if (summary_valid[k] && summary_d[k] != 16'd0) begin
          assert (summary_valid[k+1] && summary_jid[k+1] == summary_jid[k]
              && summary_d[k+1] == summary_d[k] - 16'd1 && !summary_last[k+1]
              && !summary_mark[k+1]);
        end
        if (summary_valid[k+1] && !summary_last[k+1] && !summary_mark[k+1] &&
            job_open(summary_jid[k+1], u_seq.term_jid_reg, open_count)) begin
          assert (summary_valid[k] && summary_jid[k] == summary_jid[k+1]
              && summary_d[k] == summary_d[k+1] + 16'd1);
        end
      end
    end
  end

  // Front and stages of the maximum unit
  wire [1:0] front_jid = u_maxz.front_job_ptr_reg[1:0] + 2'd1;
  logic [1:0] firsts_behind;
  always_comb begin
    firsts_behind = 2'd0;
    if (rst_n) begin
      a_s1_first : assert (u_maxz.s1_first_reg == (summary_d[6] == 16'd0));
      if (summary_valid[7]) begin
        a_s2_job : assert (u_maxz.s2_first_reg == (summary_d[7] == 16'd0) && u_maxz.s2_ok_reg
            && u_maxz.s2_ptr_reg == ptr_of(summary_jid[7]));
      end
      if (summary_valid[8]) begin
        a_s3_job : assert (u_maxz.s3_first_reg == (summary_d[8] == 16'd0) && u_maxz.s3_ok_reg
            && u_maxz.s3_ptr_reg == ptr_of(summary_jid[8]));
      end
      if (summary_valid[9]) begin
        a_s4_job : assert (u_maxz.s4_first_reg == (summary_d[9] == 16'd0) && u_maxz.s4_ok_reg
            && u_maxz.s4_ptr_reg == ptr_of(summary_jid[9]));
      end
      if (summary_valid[10]) begin
        a_s5_job : assert (u_maxz.s5_first_reg == (summary_d[10] == 16'd0) && u_maxz.s5_ok_reg
            && u_maxz.s5_ptr_reg == ptr_of(summary_jid[10]));
      end
      if (u_maxz.front_live_reg) begin
        a_front_ptr : assert (u_maxz.front_ptr_reg == u_maxz.front_job_ptr_reg + 3'd1
            && u_maxz.front_job_ptr_reg == ptr_of(front_jid));
      end else begin
        a_front_none : assert (u_maxz.front_ptr_reg == 3'd0 && !u_maxz.context_any_reg);
      end
      if (summary_valid[6] && summary_d[6] != 16'd0) begin
        a_front_keep : assert (u_maxz.front_live_reg && front_jid == summary_jid[6]);
      end
      for (int k = 7; k <= 10; k++) begin
        if (summary_valid[k] && summary_d[k] == 16'd0) begin
          assert (u_maxz.front_live_reg && front_jid == summary_jid[k]);
        end
      end

      // The oldest first summary not yet past the front is the front's next job
      for (int k = 6; k >= 0; k--) begin
        if (summary_valid[k] && summary_d[k] == 16'd0) begin
          assert (u_maxz.front_ptr_reg + 3'(firsts_behind) == ptr_of(summary_jid[k]));
          firsts_behind = firsts_behind + 2'd1;
        end
      end
      for (int s = 0; s <= 3; s++) begin
        if (written[s]) assert (u_maxz.slot_epoch_reg[s] == !s[0]);
      end
    end
  end

  // Commit point and termination reports
  wire [1:0] context_jid = u_maxz.context_ptr_reg[1:0] + 2'd1;
  wire [1:0] next_start_jid = u_maxz.context_any_reg ? context_jid + 2'd1 : context_jid;
  logic front_first_past;
  always_comb begin
    front_first_past = 1'b0;
    for (int k = 7; k <= 10; k++) begin
      if (summary_valid[k] && summary_d[k] == 16'd0 && summary_jid[k] == front_jid) begin
        front_first_past = 1'b1;
      end
    end
    if (rst_n) begin
      if (u_maxz.live_reg) begin
        a_live : assert (u_maxz.context_any_reg && summary_valid[10]
            && summary_jid[10] == context_jid && summary_d[10] == u_maxz.expect_d_reg
            && summary_d[10] != 16'd0 && u_maxz.context_ptr_reg == ptr_of(context_jid) && !term
            && u_seq.term_jid_reg == context_jid);
      end
      if (term) begin
        a_term : assert (u_maxz.context_any_reg && !u_maxz.live_reg && end_jid_reg == context_jid
            && u_seq.term_jid_reg == context_jid && u_maxz.context_ptr_reg == ptr_of(context_jid));
      end
      if (u_maxz.context_any_reg && !u_maxz.live_reg && !term) begin
        a_ended : assert (u_seq.term_jid_reg == context_jid + 2'd1
            && u_maxz.context_ptr_reg == ptr_of(context_jid));
      end
      if (!u_maxz.context_any_reg) begin
        a_no_context : assert (u_seq.term_jid_reg == 2'd1 && u_maxz.context_ptr_reg == 3'd0
            && !u_maxz.live_reg && !term && u_seq.jid_reg != 2'd3 && !u_maxz.fin_valid_reg
            && !u_maxz.res_valid_reg && u_maxz.write_ptr_reg == {1'b0, u_seq.jid_reg});
      end else begin
        a_context_age : assert (age_of(context_jid) <= 2'd2);
      end
      if (u_maxz.front_live_reg) begin
        a_front_age : assert (age_of(front_jid) <= 2'd2 && (!u_maxz.context_any_reg ||
            age_of(front_jid) <= age_of(context_jid)));
        a_front_job : assert ((u_maxz.context_any_reg && front_jid == context_jid) ||
            (front_jid == next_start_jid && front_first_past));
      end
      if (summary_valid[10] && summary_d[10] != 16'd0) begin
        a_commit_job : assert (u_maxz.context_any_reg && summary_jid[10] == context_jid);
      end
      if (summary_valid[10] && summary_d[10] == 16'd0) begin
        a_commit_first : assert (!u_maxz.live_reg && summary_jid[10] == next_start_jid);
      end
    end
  end

  // Jobs taken but not yet started at the commit point
  // Each has its first summary in flight once the sequencer has formed it.
  wire [1:0] pending = u_seq.jid_reg + 2'd1 - next_start_jid;
  logic [3:0] first_in_flight;
  always_comb begin
    first_in_flight = '0;
    for (int k = 0; k <= 10; k++) begin
      if (summary_valid[k] && summary_d[k] == 16'd0) first_in_flight[summary_jid[k]] = 1'b1;
    end
    for (int s = 0; s <= 3; s++) begin
      if (stage[s].valid && stage[s].red[`RDS_RED_REAL] && red_tag(stage[s].red).d == 16'd0) begin
        first_in_flight[stage[s].jid] = 1'b1;
      end
    end
    if (u_seq.last_red_reg[`RDS_RED_REAL] && red_tag(u_seq.last_red_reg).d == 16'd0) begin
      first_in_flight[u_seq.jid_reg] = 1'b1;
    end
    if (rst_n) begin
      a_pending : assert (open_count == pending + 2'(u_maxz.live_reg || term));
      for (int k = 0; k <= 10; k++) begin
        if (summary_valid[k] && summary_d[k] == 16'd0) assert (age_of(summary_jid[k]) < pending);
      end
      for (int s = 0; s <= 3; s++) begin
        if (stage[s].valid && stage[s].red[`RDS_RED_REAL] && red_tag(stage[s].red).d == 16'd0) begin
          assert (age_of(stage[s].jid) < pending);
        end
      end
      for (int a = 0; a <= 2; a++) begin
        if (2'(a) < pending && (a != 0 || !run || l >= 18'd3)) begin
          assert (first_in_flight[u_seq.jid_reg - 2'(a)]);
        end
      end
    end
  end

  // Sequencer and the jobs in flight
  always_comb begin
    if (rst_n) begin
      a_inflight : assert (u_seq.inflight_reg <= 2'd2 && open_count <= 2'd2
          && u_slots.u_started.count_reg == {1'b0, u_seq.inflight_reg}
          && 3'(u_seq.inflight_reg) == 3'(open_count) - 3'(term) + 3'(u_maxz.fin_valid_reg)
             + 3'(u_maxz.res_valid_reg));
      a_write_ptr : assert (u_maxz.write_ptr_reg[1:0] == u_seq.jid_reg
          && u_maxz.epoch_reg == u_seq.jid_reg[0]);
      a_init_last_l : assert (u_seq.init_last_l_reg ==
          18'(job_last[`RDS_JOB_M_LEN]) + 18'(job_last[`RDS_JOB_N_LEN]));
      if (run) begin
        a_run_open : assert (job_open(u_seq.jid_reg, u_seq.term_jid_reg, open_count));
        a_run_lengths : assert (u_seq.m_reg >= 18'd1 && u_seq.m_reg <= DNA_MAX
            && u_seq.n_reg >= 18'd1 && u_seq.n_reg <= DNA_MAX
            && last_l == u_seq.m_reg + u_seq.n_reg && l <= last_l + 18'd1
            && u_seq.flush_reg == (l == last_l + 18'd1));
      end
      if (!run || l <= 18'd2) begin
        a_last_red_none : assert (!u_seq.last_red_reg[`RDS_RED_REAL]);
      end else begin
        a_last_red : assert (u_seq.last_red_reg[`RDS_RED_REAL]
            && red_tag(u_seq.last_red_reg).jid == u_seq.jid_reg
            && red_tag(u_seq.last_red_reg).d == 16'(l - 18'd3)
            && red_tag(u_seq.last_red_reg).last == u_seq.flush_reg);
      end
    end
  end

  // Feeder slots
  wire [1:0] waiting = u_slots.busy_reg & ~u_slots.started_reg;
  wire start_slot = u_slots.start_reg;
  wire next_in_start = waiting[start_slot] && u_slots.judged_reg[start_slot] &&
      !u_slots.cut_reg[start_slot];
  always_comb begin
    if (rst_n) begin
      a_part : assert (u_slots.part_seen_reg == `RDS_PART_4X64 && u_slots.part_settle_reg == 2'd0);
      for (int k = 0; k < 2; k++) begin
        if (waiting[k]) begin
          assert (u_slots.job_reg[k*`RDS_JOB_W+:16] >= 16'd1
              && u_slots.job_reg[k*`RDS_JOB_W+:16] <= 16'(DNA_MAX)
              && u_slots.job_reg[k*`RDS_JOB_W+16+:16] >= 16'd1
              && u_slots.job_reg[k*`RDS_JOB_W+16+:16] <= 16'(DNA_MAX)
              && u_slots.job_reg[k*`RDS_JOB_W+34+:2] == `RDS_BAND_64);
        end
      end
      if (u_seq.job_seen_reg && job_valid) a_offer_held : assert (job[31:0] == job_last[31:0]);
      if (u_slots.offered_reg) a_offered : assert (next_in_start);
      if (u_slots.head_judged_reg) a_head_judged : assert (u_slots.head_valid);

      // No job is screened here, so the verdict list stays empty and the
      // completion order holds one core token for each started job
      a_no_filtered : assert (u_slots.filt_reg == 2'b00 && !u_slots.unreported_reg);
      a_list_empty : assert (u_slots.u_verdicts.alloc_reg == '0 && u_slots.u_verdicts.live_reg == '0);
      a_order_count : assert (u_slots.u_verdicts.u_order.count_reg == {2'd0, u_slots.u_started.count_reg});
      a_order_tail : assert (u_slots.u_verdicts.u_order.tail_reg ==
          4'(u_slots.u_verdicts.u_order.head_reg + u_slots.u_verdicts.u_order.count_reg));
      for (int k = 0; k < 16; k++) begin
        if (k < u_slots.u_verdicts.u_order.count_reg) begin
          assert (!u_slots.u_verdicts.u_order.mem_reg[4'(u_slots.u_verdicts.u_order.head_reg + k)][3]);
        end
      end

      // The start slot holds the older waiting job, and the next job goes to
      // the start slot unless only that slot waits
      if (waiting[!start_slot]) begin
        a_slots_both : assert (waiting[start_slot] && u_slots.alloc_reg == start_slot);
      end else if (waiting[start_slot]) begin
        a_slots_one : assert (u_slots.alloc_reg != start_slot);
      end else begin
        a_slots_none : assert (u_slots.alloc_reg == start_slot);
      end
    end
  end

  // Steering results ahead of the commands that need them
  always_comb begin
    if (rst_n && run) begin
      for (int i = 10; i <= 13; i++) begin
        if (l >= 18'(i)) assert (u_seq.steer_valid_reg[4'(l - 18'(i))]);
      end
      if (l >= 18'd9) begin
        a_steer_sent : assert (u_merge.steer_valid_reg && u_merge.steer_jid_reg == u_seq.jid_reg
            && u_merge.steer_slot_reg == 4'(l - 18'd9));
      end
    end
  end

  // Watch
  // The summary of the watched anti-diagonal moves one stage a cycle, so it
  // reaches the commit stage when the age is END_AGE - 1.
  logic watched_flying;
  logic next_on_time;
  always_comb begin
    watched_flying = 1'b0;
    for (int k = 0; k <= 10; k++) begin
      if (age == AGE_W'(k + 1) && summary_valid[k] && summary_jid[k] == watched_jid &&
          summary_d[k] == watched_d) begin
        watched_flying = 1'b1;
      end
    end

    // Find the next job's anti-diagonal 0 on its way in time
    next_on_time = u_seq.jid_reg == watched_jid + 2'd1 && run && l <= 18'd2 &&
        7'(age) + 7'd6 <= 7'(BOUND) + 7'(l);
    for (int s = 0; s <= 3; s++) begin
      if (stage[s].valid && stage[s].jid == watched_jid + 2'd1 && stage[s].l == 18'd2 &&
          !stage[s].mark && !stage[s].flush && 7'(age) + 7'd3 <= 7'(BOUND) + 7'(s)) begin
        next_on_time = 1'b1;
      end
    end

    if (rst_n && armed) begin
      a_watch_age : assert (age != '0 &&
          (ended ? age > AGE_W'(END_AGE) : age <= AGE_W'(END_AGE)));
      if (ended_now && !ended) a_watch_end : assert (age == AGE_W'(END_AGE));
      if (!ended) begin
        a_watch_open : assert (job_open(watched_jid, u_seq.term_jid_reg, open_count));
        if (age < AGE_W'(END_AGE)) a_watch_stage : assert (watched_flying);
      end
    end
    if (rst_n && armed && !next_seen) begin
      a_watch_jobs : assert (age_of(watched_jid) <= 2'd2);
      if (ended) begin
        a_watch_closed : assert (!job_open(watched_jid, u_seq.term_jid_reg, open_count));
      end
      if (u_seq.jid_reg == watched_jid && age >= AGE_W'(3)) begin
        a_watch_offer : assert (next_in_start && u_seq.job_seen_reg);
      end
      if (u_seq.jid_reg != watched_jid) a_watch_next : assert (next_on_time);
    end
  end
`endif

endmodule
