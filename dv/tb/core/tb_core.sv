// Alignment core testbench

`include "rds_defs.vh"

module tb_core;
  import rds_ref_pkg::*;
  import core_tb_pkg::*;

  localparam int ARRAYS = `RDS_NUM_ARRAYS;
  localparam int PES = `RDS_ARRAY_PES;
  localparam int JOB_W = `RDS_JOB_W;
  localparam int RES_W = `RDS_RES_W;
  localparam int SYM_W = `RDS_SYM_W;
  localparam int ROW_W = `RDS_PROF_ROW_W;
  localparam int DIAG_W = `RDS_DIAG_W;
  localparam int BEAT_W = PES * 8;
  localparam int AW = `RDS_TB_ADDR_W;
  localparam int TB_DEPTH = `RDS_TB_DEPTH;

  // Early end to the next job, from the chapter Interface, section Picking and dispatch
  localparam int FLUSH_BOUND = 21;

  // Clock, reset and partition
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`RDS_PART_W-1:0] part = '0;

  always #5 clk = ~clk;

  // Core ports
  logic [ARRAYS-1:0] idle;
  logic [ARRAYS-1:0] job_valid = '0;
  logic [ARRAYS-1:0] job_ready;
  logic [ARRAYS*JOB_W-1:0] job_bus = '0;
  logic [ARRAYS-1:0] q_valid = '0;
  logic [ARRAYS-1:0] q_ready;
  logic [ARRAYS*SYM_W-1:0] q_sym = '0;
  logic [ARRAYS*ROW_W-1:0] q_prow = '0;
  logic [ARRAYS-1:0] t_valid = '0;
  logic [ARRAYS-1:0] t_ready;
  logic [ARRAYS*SYM_W-1:0] t_sym = '0;
  logic [ARRAYS-1:0] q_bad = '0;
  logic [ARRAYS-1:0] t_bad = '0;
  logic [ARRAYS-1:0] abort_drive = '0;
  logic [ARRAYS-1:0] abort_arm = '0;
  logic [ARRAYS-1:0] abort;
  logic [ARRAYS-1:0] res_valid;
  logic [ARRAYS-1:0] res_ready = '0;
  logic [ARRAYS*RES_W-1:0] res_bus;
  logic [ARRAYS-1:0] dir_valid;
  logic [ARRAYS*DIAG_W-1:0] dir_d;
  logic [ARRAYS*BEAT_W-1:0] dir_bytes;
  logic [ARRAYS-1:0] dir_we;
  logic [ARRAYS*AW-1:0] dir_addr;
  logic [ARRAYS-1:0] flush;
  logic [ARRAYS-1:0] tbj_start;
  logic [ARRAYS-1:0] tbj_dir = '0;
  logic [ARRAYS-1:0] tbj_block = '0;
  logic [ARRAYS-1:0] tbw_req;
  logic [ARRAYS*DIAG_W-1:0] tbw_d;
  logic [ARRAYS-1:0] tbw_hold = '0;

  // An armed abort fires in the cycle its job is accepted
  assign abort = abort_drive | (abort_arm & job_valid & job_ready);

  rds_core dut (
    .clk(clk),
    .rst_n(rst_n),
    .part_i(part),
    .idle_o(idle),
    .job_valid_i(job_valid),
    .job_ready_o(job_ready),
    .job_i(job_bus),
    .q_valid_i(q_valid),
    .q_ready_o(q_ready),
    .q_sym_i(q_sym),
    .q_prow_i(q_prow),
    .q_bad_i(q_bad),
    .t_valid_i(t_valid),
    .t_ready_o(t_ready),
    .t_sym_i(t_sym),
    .t_bad_i(t_bad),
    .abort_i(abort),
    .flush_o(flush),
    .res_valid_o(res_valid),
    .res_ready_i(res_ready),
    .res_o(res_bus),
    .dir_valid_o(dir_valid),
    .dir_d_o(dir_d),
    .rd_valid_i('0),
    .rd_addr0_i('0),
    .rd_addr1_i('0),
    .rd_two_i('0),
    .rd_base_i('0),
    .rt_valid_o(),
    .rt_bytes0_o(),
    .rt_bytes1_o(),
    .tile_idle_o(),
    .tbj_start_o(tbj_start),
    .tbj_dir_i(tbj_dir),
    .tbj_block_i(tbj_block),
    .tbw_req_o(tbw_req),
    .tbw_d_o(tbw_d),
    .tbw_hold_i(tbw_hold)
  );

  // Watch the row writes of each array inside its tile, since the tile keeps
  // them from the core's ports
  for (genvar a = 0; a < ARRAYS; a++) begin : g_rows
    assign dir_bytes[a*BEAT_W+:BEAT_W] = dut.g_array[a].u_tile.dir_bytes;
    assign dir_we[a] = dut.g_array[a].u_tile.dir_we;
    assign dir_addr[a*AW+:AW] = dut.g_array[a].u_tile.dir_addr;
  end

  // Run settings
  string test_name;
  string seed_name;
  string case_folder;
  int max_errors = 5;
  int watchdog_cycles = 5000;
  int max_cycles = 3000000;
  int jobs_per_leader = -1;
  int max_len = 300;
  int holds = 1;
  int trace_beats = 0;
  bit beats_on = 1'b1;
  int abort_per_mille = 0;
  int arm_request[ARRAYS];
  int alloc_on = 1;
  bit measure_bound = 1'b0;
  rng_t rng;
  rng_t timing;
  rng_t alloc;

  // Group layout of the current partition
  bit is_leader[ARRAYS];
  int leader_of[ARRAYS];
  int width_of[ARRAYS];

  // Per leader slot
  job_item pending[ARRAYS][$];
  job_item accepted[ARRAYS][$];
  int res_index[ARRAYS];
  int q_job[ARRAYS];
  int q_pos[ARRAYS];
  int q_gap[ARRAYS];
  bit q_shown[ARRAYS];
  int t_job[ARRAYS];
  int t_pos[ARRAYS];
  int t_gap[ARRAYS];
  bit t_shown[ARRAYS];
  int job_gap[ARRAYS];
  bit job_shown[ARRAYS];
  bit res_taking[ARRAYS];
  longint last_progress[ARRAYS];

  // Per leader, the allocation unit: fill direction, block and hold
  logic [ARRAYS-1:0] fill_dir = '0;
  int block_left[ARRAYS];
  int hold_left[ARRAYS];

  // Per leader, the terminating beat of an early end, for the flush bound
  longint end_beat_cycle[ARRAYS];
  int end_beat_job[ARRAYS];

  // Per array, direction beats
  int beat_job[ARRAYS];
  int beat_next[ARRAYS];
  int beat_expect[64];
  int beat_row[64];

  // Inputs for the next cycle
  logic [ARRAYS-1:0] job_valid_plan = '0;
  logic [ARRAYS*JOB_W-1:0] job_bus_plan = '0;
  logic [ARRAYS-1:0] q_valid_plan = '0;
  logic [ARRAYS*SYM_W-1:0] q_sym_plan = '0;
  logic [ARRAYS*ROW_W-1:0] q_prow_plan = '0;
  logic [ARRAYS-1:0] t_valid_plan = '0;
  logic [ARRAYS*SYM_W-1:0] t_sym_plan = '0;
  logic [ARRAYS-1:0] res_ready_plan = '0;
  logic [ARRAYS-1:0] q_bad_plan = '0;
  logic [ARRAYS-1:0] t_bad_plan = '0;
  logic [ARRAYS-1:0] abort_drive_plan = '0;
  logic [ARRAYS-1:0] abort_arm_plan = '0;
  logic [ARRAYS-1:0] tbj_dir_plan = '0;
  logic [ARRAYS-1:0] tbj_block_plan = '0;
  logic [ARRAYS-1:0] tbw_hold_plan = '0;

  // Bookkeeping
  longint cycle = 0;
  int reset_cycles = 0;
  logic [2:0] reset_notes = '0;
  bit quiet = 1'b0;
  int errors = 0;
  int jobs_added = 0;
  int jobs_checked = 0;
  int beats_checked = 0;
  int aborts_sent = 0;
  int writes_checked = 0;
  int flushes_seen = 0;
  int bound_count = 0;
  int bound_min = -1;
  int bound_max = -1;
  int jobs_made = 0;
  longint bytes_checked = 0;
  bit engine_on = 1'b0;
  int query_buffer[MAX_LEN];
  int target_buffer[MAX_LEN];
  int cover_count[string];

  // Cover points
  covergroup job_cover with function sample (
      int mode, int width, bit zdrop_fired, bit right_run, bit down_run, bit max_tie
  );
    mode_cp: coverpoint mode {
      bins global_mode = {0};
      bins extension_mode = {1};
      bins local_mode = {2};
    }
    width_cp: coverpoint width {
      bins band_64 = {64};
      bins band_128 = {128};
      bins band_256 = {256};
    }
    zdrop_cp: coverpoint zdrop_fired {bins fired = {1};}
    right_run_cp: coverpoint right_run {bins run = {1};}
    down_run_cp: coverpoint down_run {bins run = {1};}
    max_tie_cp: coverpoint max_tie {bins tie = {1};}
    mode_width: cross mode_cp, width_cp;
  endgroup

  job_cover cover_jobs = new();

  // Report and finish
  function automatic void finish_fail(string reason);
    $display("tb_core: FAIL test=%s seed=%s errors=%0d jobs=%0d cycle=%0d (%s)", test_name,
             seed_name, errors, jobs_checked, cycle, reason);
    $fatal(1, "tb_core: %s failed", test_name);
  endfunction

  function automatic void report(job_item job, string field, string expected, string seen);
    errors++;
    if (job != null)
      $display(
          "tb_core: MISMATCH test=%s seed=%s job=%0d (%s) leader=%0d tag=%0d field=%s expected=%s seen=%s",
          test_name, seed_name, job.index, job.describe(), job.leader, job.tag, field, expected,
          seen);
    else
      $display("tb_core: MISMATCH test=%s seed=%s cycle=%0d field=%s expected=%s seen=%s",
               test_name, seed_name, cycle, field, expected, seen);
    if (errors >= max_errors) finish_fail("too many mismatches");
  endfunction

  function automatic string number(longint value);
    return $sformatf("%0d", value);
  endfunction

  // Partition layout
  function automatic void layout(int value);
    int width[ARRAYS];
    for (int a = 0; a < ARRAYS; a++) begin
      is_leader[a] = 1'b1;
      leader_of[a] = a;
      width[a] = PES;
    end
    if (value[`RDS_PART_JOINALL]) begin
      for (int a = 0; a < ARRAYS; a++) begin
        is_leader[a] = (a == 0);
        leader_of[a] = 0;
      end
      width[0] = 4 * PES;
    end else begin
      if (value[`RDS_PART_JOIN01]) begin
        is_leader[1] = 1'b0;
        leader_of[1] = 0;
        width[0] = 2 * PES;
      end
      if (value[`RDS_PART_JOIN23]) begin
        is_leader[3] = 1'b0;
        leader_of[3] = 2;
        width[2] = 2 * PES;
      end
    end
    for (int a = 0; a < ARRAYS; a++) width_of[a] = width[a];
  endfunction

  // Job bundle
  function automatic logic [JOB_W-1:0] pack_job(job_item job);
    logic [JOB_W-1:0] bundle = '0;
    bundle[`RDS_JOB_M_LEN] = 16'(job.m);
    bundle[`RDS_JOB_N_LEN] = 16'(job.n);
    bundle[`RDS_JOB_MODE] = 2'(job.mode);
    case (job.width)
      64: bundle[`RDS_JOB_BAND] = `RDS_BAND_64;
      128: bundle[`RDS_JOB_BAND] = `RDS_BAND_128;
      default: bundle[`RDS_JOB_BAND] = `RDS_BAND_256;
    endcase
    bundle[`RDS_JOB_Q1] = 6'(job.q1);
    bundle[`RDS_JOB_E1] = 6'(job.e1);
    bundle[`RDS_JOB_Q2] = 6'(job.q2);
    bundle[`RDS_JOB_E2] = 6'(job.e2);
    bundle[`RDS_JOB_ZDROP_EN] = job.zdrop_en[0];
    bundle[`RDS_JOB_ZDROP] = 16'(job.zdrop);
    bundle[`RDS_JOB_BONUS] = 16'(job.bonus);
    bundle[`RDS_JOB_TB_EN] = job.traceback[0];
    bundle[`RDS_JOB_TAG] = 16'(job.tag);
    return bundle;
  endfunction

  // Profile row of one query symbol
  function automatic logic [ROW_W-1:0] profile_row(job_item job, int symbol);
    logic [ROW_W-1:0] row = '0;
    for (int s = 0; s < ALPHA; s++) row[7*s+:7] = 7'(job.sub[symbol*ALPHA+s]);
    return row;
  endfunction

  // Random filler for idle and ignored inputs
  function automatic logic [255:0] noise();
    return {timing.next(), timing.next(), timing.next(), timing.next()};
  endfunction

  // Run the model on a job of the job's own width; returns the model handle
  function automatic int model_run(job_item job);
    int id;
    for (int k = 0; k < job.m; k++) query_buffer[k] = job.query[k];
    for (int k = 0; k < job.n; k++) target_buffer[k] = job.target[k];
    id = rds_ref_run(job.mode, job.alphabet, job.width, job.q1, job.e1, job.q2, job.e2,
                     job.zdrop_en, job.zdrop, job.bonus, job.traceback, job.m, job.n,
                     query_buffer, target_buffer, job.sub);
    if (id < 0) finish_fail($sformatf("model refused job %s: %s", job.describe(), rds_ref_error()));
    return id;
  endfunction

  // Run the model on a job and keep its expectations
  function automatic void add_job(job_item job, int leader);
    job.leader = leader;
    job.width = width_of[leader];
    job.index = jobs_added++;
    job.tag = (job.index * 40503 + 17) & 16'hffff;
    job.ref_id = model_run(job);
    job.plain_term = core_ref_field(job.ref_id, FIELD_TERM);
    job.plain_last_d = core_ref_field(job.ref_id, FIELD_LAST_D);

    // Trap where the model first needs a bad residue
    foreach (job.q_bad[k])
      if (job.q_bad[k] && core_ref_bad(job.ref_id, 1, k + 1) < -1)
        finish_fail($sformatf("model trap of job %0d: %s", job.index, rds_ref_error()));
    foreach (job.t_bad[k])
      if (job.t_bad[k] && core_ref_bad(job.ref_id, 0, k + 1) < -1)
        finish_fail($sformatf("model trap of job %0d: %s", job.index, rds_ref_error()));
    for (int f = 0; f < FIELD_COUNT; f++) job.expect_field[f] = core_ref_field(job.ref_id, f);

    // A job trapped on anti-diagonal 0 still sends the beat of 0
    job.last_d = job.expect_field[FIELD_LAST_D_OK] ? job.expect_field[FIELD_LAST_D] : 0;
    job.features = core_ref_features(job.ref_id);
    job.arrays_done = 0;
    job.result_done = 1'b0;
    pending[leader].push_back(job);
  endfunction

  function automatic void release_job(job_item job);
    if (job.ref_id >= 0 && job.result_done && (!beats_on || job.arrays_done == job.width / PES)) begin
      rds_ref_free(job.ref_id);
      job.ref_id = -1;
      job.query.delete();
      job.target.delete();
    end
  endfunction

  // Forget every job, after a reset or at the end of a phase
  function automatic void flush_all();
    for (int a = 0; a < ARRAYS; a++) begin
      for (int k = 0; k < pending[a].size(); k++)
        if (pending[a][k].ref_id >= 0) rds_ref_free(pending[a][k].ref_id);
      for (int k = 0; k < accepted[a].size(); k++)
        if (accepted[a][k].ref_id >= 0) rds_ref_free(accepted[a][k].ref_id);
      pending[a].delete();
      accepted[a].delete();
      res_index[a] = 0;
      q_job[a] = 0;
      q_pos[a] = 0;
      q_gap[a] = 0;
      q_shown[a] = 1'b0;
      t_job[a] = 0;
      t_pos[a] = 0;
      t_gap[a] = 0;
      t_shown[a] = 1'b0;
      job_gap[a] = 0;
      job_shown[a] = 1'b0;
      res_taking[a] = 1'b0;
      arm_request[a] = 0;
      beat_job[a] = 0;
      beat_next[a] = 0;
      block_left[a] = 0;
      hold_left[a] = 0;
      end_beat_job[a] = -1;
      last_progress[a] = cycle;
    end
  endfunction

  // Result check
  function automatic void check_result(int leader);
    job_item job;
    logic [RES_W-1:0] bundle;
    int seen[FIELD_COUNT];
    int seen_tag;

    if (res_index[leader] >= accepted[leader].size()) begin
      report(null, $sformatf("result of leader %0d", leader), "none", "a result with no job");
      return;
    end
    job = accepted[leader][res_index[leader]];
    res_index[leader]++;
    bundle = res_bus[leader*RES_W+:RES_W];
    seen[FIELD_SCORE] = bundle[`RDS_RES_SCORE];
    seen[FIELD_END_I] = bundle[`RDS_RES_END_I];
    seen[FIELD_END_J] = bundle[`RDS_RES_END_J];
    seen[FIELD_GMAX] = bundle[`RDS_RES_GMAX];
    seen[FIELD_GMAX_I] = bundle[`RDS_RES_GMAX_I];
    seen[FIELD_GMAX_J] = bundle[`RDS_RES_GMAX_J];
    seen[FIELD_MQE_OK] = bundle[`RDS_RES_MQE_OK];
    seen[FIELD_MQE] = bundle[`RDS_RES_MQE];
    seen[FIELD_MQE_J] = bundle[`RDS_RES_MQE_J];
    seen[FIELD_MTE_OK] = bundle[`RDS_RES_MTE_OK];
    seen[FIELD_MTE] = bundle[`RDS_RES_MTE];
    seen[FIELD_MTE_I] = bundle[`RDS_RES_MTE_I];
    seen[FIELD_TERM] = bundle[`RDS_RES_TERM];
    seen[FIELD_LAST_D_OK] = bundle[`RDS_RES_LAST_D_OK];
    seen[FIELD_LAST_D] = bundle[`RDS_RES_LAST_D];
    seen[FIELD_CELLS] = bundle[`RDS_RES_CELLS];
    seen[FIELD_CAUSE] = bundle[`RDS_RES_DEPTH] ? `RDS_CAUSE_TB_DEPTH : `RDS_CAUSE_NONE;
    seen_tag = bundle[`RDS_RES_TAG];

    // A squashed job reports a trap and its tag, and nothing else is defined
    if (job.aborted) begin
      if (seen[FIELD_TERM] != `RDS_TERM_TRAP)
        report(job, "term of aborted job", number(`RDS_TERM_TRAP), number(seen[FIELD_TERM]));
      if (seen_tag != job.tag) report(job, "tag", number(job.tag), number(seen_tag));
      job.result_done = 1'b1;
      jobs_checked++;
      cover_count["aborted job"]++;
      $display("tb_core: [%0d] job %0d aborted on leader %0d: %s term %0d", cycle, job.index,
               leader, job.describe(), seen[FIELD_TERM]);
      release_job(job);
      return;
    end

    // Compare field by field; a maximum's value and cell count only when it is valid
    for (int f = FIELD_SCORE; f <= FIELD_CELLS; f++) begin
      if ((f == FIELD_MQE || f == FIELD_MQE_J) && !job.expect_field[FIELD_MQE_OK]) continue;
      if ((f == FIELD_MTE || f == FIELD_MTE_I) && !job.expect_field[FIELD_MTE_OK]) continue;
      if (f == FIELD_LAST_D && !job.expect_field[FIELD_LAST_D_OK]) continue;
      if (seen[f] != job.expect_field[f])
        report(job, field_name(f), number(job.expect_field[f]), number(seen[f]));
    end
    if (seen_tag != job.tag) report(job, "tag", number(job.tag), number(seen_tag));

    // The depth bit stands for the depth cause, and a residue trap leaves it clear
    begin
      bit depth_expected = job.expect_field[FIELD_CAUSE] == `RDS_CAUSE_TB_DEPTH;
      bit depth_seen = seen[FIELD_CAUSE] == `RDS_CAUSE_TB_DEPTH;
      if (depth_seen != depth_expected)
        report(job, "depth", number(depth_expected), number(depth_seen));
    end

    job.result_done = 1'b1;
    jobs_checked++;
    note_cover(job);
    $display("tb_core: [%0d] job %0d done on leader %0d: %s score %0d end (%0d,%0d) term %0d at %0d",
             cycle, job.index, leader, job.describe(), seen[FIELD_SCORE], seen[FIELD_END_I],
             seen[FIELD_END_J], seen[FIELD_TERM], seen[FIELD_LAST_D]);
    release_job(job);
  endfunction

  // Cover points of a checked job
  function automatic void note_cover(job_item job);
    bit zdrop_fired = job.expect_field[FIELD_TERM] == `RDS_TERM_ZDROP;
    bit right_run = (job.features & FEATURE_RIGHT_RUN) != 0;
    bit down_run = (job.features & FEATURE_DOWN_RUN) != 0;
    bit max_tie = (job.features & (FEATURE_DIAG_TIE | FEATURE_GMAX_TIE)) != 0;
    cover_jobs.sample(job.mode, job.width, zdrop_fired, right_run, down_run, max_tie);
    cover_count[$sformatf("mode %0d", job.mode)]++;
    cover_count[$sformatf("width %0d", job.width)]++;
    if (zdrop_fired) cover_count["zdrop fired"]++;
    if (right_run) cover_count["forced right run"]++;
    if (down_run) cover_count["forced down run"]++;
    if ((job.features & FEATURE_DIAG_TIE) != 0) cover_count["tie on anti-diagonal"]++;
    if ((job.features & FEATURE_GMAX_TIE) != 0) cover_count["tie with global maximum"]++;
    if ((job.features & FEATURE_STEERED) != 0) cover_count["steered move"]++;
    if (job.flushed) cover_count["flushed job"]++;
    if (job.expect_field[FIELD_CAUSE] == `RDS_CAUSE_TB_DEPTH) cover_count["depth trap"]++;
    if (job.expect_field[FIELD_TERM] == `RDS_TERM_TRAP) begin
      cover_count["trap"]++;
      if (!job.expect_field[FIELD_LAST_D_OK]) cover_count["trap on anti-diagonal 0"]++;
      if (job.plain_term == `RDS_TERM_ZDROP && job.expect_field[FIELD_TERM_D] == job.plain_last_d)
        cover_count["trap on the Z-drop anti-diagonal"]++;
      if (job.plain_term == `RDS_TERM_END && job.expect_field[FIELD_TERM_D] == job.plain_last_d)
        cover_count["trap on the last anti-diagonal"]++;
    end else if (job.has_bad()) begin
      cover_count["bad residue never needed"]++;
      if (job.plain_term == `RDS_TERM_ZDROP) cover_count["bad residue after a Z-drop"]++;
    end
  endfunction

  // Store write of one beat: rows below the depth of traceback jobs, placed
  // by the job's fill direction
  function automatic void check_write(job_item job, int array, int d);
    bit we_expected = job.traceback != 0 && d < TB_DEPTH;
    int addr_expected = job.fill_down ? TB_DEPTH - 1 - d : d;
    int addr_seen = dir_addr[array*AW+:AW];
    if (dir_we[array] != we_expected)
      report(job, $sformatf("dir_we d=%0d array %0d", d, array), number(we_expected),
             number(dir_we[array]));
    else if (we_expected && addr_seen != addr_expected)
      report(job, $sformatf("dir_addr d=%0d array %0d fill %s", d, array, job.fill_down ? "down" :
                            "up"), number(addr_expected), number(addr_seen));
    writes_checked++;
  endfunction

  // Time the early end of a job on its leader, up to the next job's first beat
  function automatic void note_end_beat(job_item job, int array, int d);
    if (array != job.leader || job.aborted) return;
    if (job.expect_field[FIELD_TERM] == `RDS_TERM_END) return;
    if (d != job.expect_field[FIELD_TERM_D]) return;
    end_beat_cycle[array] = cycle;
    end_beat_job[array] = job.index;
  endfunction

  function automatic void note_start_beat(job_item job, job_item previous, int array);
    int gap;
    if (!measure_bound || array != job.leader || previous == null) return;
    if (end_beat_job[array] != previous.index) return;
    gap = int'(cycle - end_beat_cycle[array]);
    $display("tb_core: [%0d] job %0d ended (term %0d) on anti-diagonal %0d, job %0d began %0d later",
             cycle, previous.index, previous.expect_field[FIELD_TERM],
             previous.expect_field[FIELD_TERM_D], job.index, gap);
    bound_count++;
    if (bound_min < 0 || gap < bound_min) bound_min = gap;
    if (gap > bound_max) bound_max = gap;
    if (gap > FLUSH_BOUND)
      report(job, $sformatf("cycles from the end of job %0d to this job's first beat", previous.index),
             $sformatf("at most %0d", FLUSH_BOUND), number(gap));
  endfunction

  // Direction beat of one array
  function automatic void check_beat(int array);
    int leader = leader_of[array];
    int slice = array - leader;
    int d = dir_d[array*DIAG_W+:DIAG_W];
    int count;
    job_item job;

    if (beat_job[array] >= accepted[leader].size()) begin
      report(null, $sformatf("dir beat of array %0d", array), "none", $sformatf("d=%0d", d));
      return;
    end
    job = accepted[leader][beat_job[array]];

    // Take d = 0 after a finished job as the next job; ignore run-ahead
    // bytes, but not their store writes
    if (beat_next[array] > job.last_d) begin
      if (d != 0) begin
        if (d <= job.last_d)
          report(job, $sformatf("dir_d array %0d", array), $sformatf("above %0d", job.last_d),
                 number(d));
        check_write(job, array, d);
        note_end_beat(job, array, d);
        return;
      end
      if (beat_job[array] + 1 >= accepted[leader].size()) begin
        report(job, $sformatf("dir beat of array %0d", array), "no later job", "d=0");
        return;
      end
      beat_job[array]++;
      beat_next[array] = 0;
      note_start_beat(accepted[leader][beat_job[array]], job, array);
      job = accepted[leader][beat_job[array]];
    end else if (d == 0 && beat_next[array] > 0) begin
      report(job, $sformatf("dir_d array %0d", array), number(beat_next[array]), "0 (job cut short)");
      beat_next[array] = job.last_d + 1;
      job.arrays_done++;
      release_job(job);
      check_beat(array);
      return;
    end
    if (d != beat_next[array]) begin
      report(job, $sformatf("dir_d array %0d", array), number(beat_next[array]), number(d));
      if (d > job.last_d) return;
    end
    check_write(job, array, d);
    note_end_beat(job, array, d);

    // Compare every in-matrix byte of this array. The array computes the
    // bytes of score-only jobs too.
    count = core_ref_beat(job.ref_id, d, slice, beat_expect, beat_row);
    if (trace_beats > 0) begin
      trace_beats--;
      $display("tb_core: [%0d] beat array %0d d=%0d job %0d", cycle, array, d, job.index);
      for (int pe = 0; pe < PES; pe++)
        if (beat_expect[pe] >= 0 || dir_bytes[array*BEAT_W+pe*8+:8] != 0)
          $display("tb_core:   PE %0d row %0d expected %0d seen 0x%02h", pe, beat_row[pe],
                   beat_expect[pe], dir_bytes[array*BEAT_W+pe*8+:8]);
    end
    for (int pe = 0; pe < PES; pe++) begin
      int seen;
      if (beat_expect[pe] < 0) continue;
      seen = dir_bytes[array*BEAT_W+pe*8+:8];
      if (seen != beat_expect[pe])
        report(job, $sformatf(
               "dir byte d=%0d cell (%0d,%0d) array %0d PE %0d",
               d,
               beat_row[pe],
               d + 2 - beat_row[pe],
               array,
               pe
               ), $sformatf("0x%02h", beat_expect[pe]), $sformatf("0x%02h", seen));
    end
    bytes_checked += count;
    beats_checked++;
    beat_next[array] = d + 1;
    if (beat_next[array] > job.last_d) begin
      job.arrays_done++;
      release_job(job);
    end
  endfunction

  // Work left for one leader, or "" when its group is done
  function automatic string work_left(int leader);
    if (res_index[leader] < accepted[leader].size())
      return $sformatf("job %0d (tag %0d) has no result", accepted[leader][res_index[leader]].index,
                       accepted[leader][res_index[leader]].tag);
    if (pending[leader].size() > 0)
      return $sformatf("job %0d (tag %0d) is not accepted", pending[leader][0].index,
                       pending[leader][0].tag);
    for (int b = 0; b < ARRAYS; b++) begin
      if (!beats_on || leader_of[b] != leader || accepted[leader].size() == 0) continue;
      if (beat_job[b] < accepted[leader].size() - 1 || beat_next[b] <= accepted[leader][beat_job[b]].last_d)
        return $sformatf("job %0d has direction beats of array %0d up to d=%0d only",
                         accepted[leader][beat_job[b]].index, b, beat_next[b] - 1);
    end
    return "";
  endfunction

  // One clock edge: sample the handshakes, then drive the next cycle
  task automatic engine_step();
    logic [ARRAYS-1:0] job_valid_next;
    logic [ARRAYS*JOB_W-1:0] job_bus_next;
    logic [ARRAYS-1:0] q_valid_next;
    logic [ARRAYS*SYM_W-1:0] q_sym_next;
    logic [ARRAYS*ROW_W-1:0] q_prow_next;
    logic [ARRAYS-1:0] t_valid_next;
    logic [ARRAYS*SYM_W-1:0] t_sym_next;
    logic [ARRAYS-1:0] res_ready_next;
    logic [ARRAYS-1:0] q_bad_next;
    logic [ARRAYS-1:0] t_bad_next;
    logic [ARRAYS-1:0] abort_drive_next;
    logic [ARRAYS-1:0] abort_arm_next;
    logic [ARRAYS-1:0] block_next;
    logic [ARRAYS-1:0] hold_next;
    bit in_reset = !rst_n;

    if (in_reset) begin
      reset_cycles++;
      if (reset_cycles == 1) reset_notes = 0;

      // Note outputs that are active in reset, once a reset. These ports are
      // internal, and the job accounting catches a transfer the core acted on.
      if (reset_cycles >= 2) begin
        if ((job_ready | q_ready | t_ready) != '0 && !reset_notes[0]) begin
          reset_notes[0] = 1'b1;
          $display("tb_core: [%0d] note: ready in reset, job %b q %b t %b", cycle, job_ready, q_ready,
                   t_ready);
        end
        if ((res_valid | dir_valid) != '0 && !reset_notes[1]) begin
          reset_notes[1] = 1'b1;
          $display("tb_core: [%0d] note: valid in reset, res %b dir %b", cycle, res_valid, dir_valid);
        end
        if (idle != '1 && !reset_notes[2]) begin
          reset_notes[2] = 1'b1;
          $display("tb_core: [%0d] note: idle_o %b in reset", cycle, idle);
        end
      end
    end else begin
      reset_cycles = 0;

      // Sample the handshakes of each slot
      for (int a = 0; a < ARRAYS; a++) begin
        if (!is_leader[a]) begin
          if (!quiet && (job_ready[a] || q_ready[a] || t_ready[a] || res_valid[a] || flush[a] ||
              tbj_start[a] || tbw_req[a]))
            report(null, $sformatf("outputs of non-leader slot %0d", a), "idle", $sformatf(
                   "job_ready %b q_ready %b t_ready %b res_valid %b flush %b tbj_start %b tbw_req %b",
                   job_ready[a],
                   q_ready[a],
                   t_ready[a],
                   res_valid[a],
                   flush[a],
                   tbj_start[a],
                   tbw_req[a]
                   ));
          continue;
        end
        if (flush[a]) take_flush(a);
        if (tbw_req[a] && tbw_hold[a]) cover_count["hold on a store write"]++;
        if (job_shown[a] && pending[a][0].traceback != 0 && tbj_block[a])
          cover_count["block on a traceback job"]++;
        if (job_shown[a] && job_ready[a]) begin
          job_item job = pending[a].pop_front();
          if (q_job[a] < accepted[a].size() || t_job[a] < accepted[a].size())
            report(job, "residues of earlier jobs at acceptance", "none", $sformatf(
                   "query of job %0d, target of job %0d left, no flush",
                   q_job[a] < accepted[a].size() ? accepted[a][q_job[a]].index : -1,
                   t_job[a] < accepted[a].size() ? accepted[a][t_job[a]].index : -1));
          if (job.traceback != 0 && tbj_block[a])
            report(job, "acceptance of a traceback job", "blocked", "accepted");
          if (tbj_start[a] != (job.traceback != 0))
            report(job, "tbj_start at acceptance", number(job.traceback != 0), number(tbj_start[a]));
          job.fill_down = tbj_dir[a];
          if (abort_arm[a]) begin
            job.aborted = 1'b1;
            aborts_sent++;
            cover_count["abort on acceptance"]++;
            if (arm_request[a] > 0) arm_request[a]--;
            $display("tb_core: [%0d] abort job %0d on leader %0d as it is accepted", cycle,
                     job.index, a);
          end
          job.accept_cycle = cycle;
          accepted[a].push_back(job);
          job_shown[a] = 1'b0;
          job_gap[a] = pending[a].size() > 0 ? timing.range(0, pending[a][0].job_gap) : 0;
          last_progress[a] = cycle;
        end else if (tbj_start[a]) begin
          report(null, $sformatf("tbj_start of leader %0d", a), "an accepted traceback job",
                 "no acceptance");
        end

        // Flip the fill direction at each traceback start
        if (tbj_start[a]) fill_dir[a] = !fill_dir[a];
        if (q_shown[a] && q_ready[a]) begin
          job_item job = accepted[a][q_job[a]];
          q_shown[a] = 1'b0;
          q_pos[a]++;
          if (q_pos[a] == job.m) begin
            q_job[a]++;
            q_pos[a] = 0;
          end
          q_gap[a] = timing.chance(job.q_hold) ? timing.range(1, job.max_gap) : 0;
          last_progress[a] = cycle;
        end
        if (t_shown[a] && t_ready[a]) begin
          job_item job = accepted[a][t_job[a]];
          t_shown[a] = 1'b0;
          t_pos[a]++;
          if (t_pos[a] == job.n) begin
            t_job[a]++;
            t_pos[a] = 0;
          end
          t_gap[a] = timing.chance(job.t_hold) ? timing.range(1, job.max_gap) : 0;
          last_progress[a] = cycle;
        end
        if (res_valid[a] && res_taking[a]) begin
          check_result(a);
          last_progress[a] = cycle;
        end
      end

      // Direction beats
      for (int b = 0; b < ARRAYS; b++) begin
        if (dir_valid[b]) begin
          if (beats_on) check_beat(b);
          last_progress[leader_of[b]] = cycle;
        end else if (dir_we[b]) begin
          report(null, $sformatf("dir_we of array %0d", b), "only with a beat", "without one");
        end
      end

      // Watchdog
      for (int a = 0; a < ARRAYS; a++) begin
        string left;
        if (!is_leader[a]) continue;
        left = work_left(a);
        if (left == "") last_progress[a] = cycle;
        else if (cycle - last_progress[a] > watchdog_cycles)
          finish_fail($sformatf("watchdog: leader %0d made no progress for %0d cycles, %s", a,
                                watchdog_cycles, left));
      end
    end

    // Drive the next cycle
    job_valid_next = '0;
    job_bus_next = '0;
    q_valid_next = '0;
    q_sym_next = '0;
    q_prow_next = '0;
    t_valid_next = '0;
    t_sym_next = '0;
    res_ready_next = '0;
    q_bad_next = '0;
    t_bad_next = '0;
    abort_drive_next = '0;
    abort_arm_next = '0;
    block_next = '0;
    hold_next = '0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (!is_leader[a]) begin
        // Give ignored inputs noise, but not around a partition change
        logic [255:0] fill = quiet ? '0 : noise();
        block_next[a] = fill[7];
        hold_next[a] = fill[8];
        job_valid_next[a] = fill[0];
        job_bus_next[a*JOB_W+:JOB_W] = JOB_W'({fill, fill});
        q_valid_next[a] = fill[1];
        q_sym_next[a*SYM_W+:SYM_W] = fill[12:8];
        q_prow_next[a*ROW_W+:ROW_W] = ROW_W'(fill);
        t_valid_next[a] = fill[2];
        t_sym_next[a*SYM_W+:SYM_W] = fill[20:16];
        res_ready_next[a] = fill[3];
        q_bad_next[a] = fill[4];
        t_bad_next[a] = fill[5];
        abort_drive_next[a] = fill[6];
        continue;
      end

      // Offer the next job, in reset too
      if (!job_shown[a] && pending[a].size() > 0) begin
        if (job_gap[a] > 0 && !in_reset) job_gap[a]--;
        else job_shown[a] = 1'b1;
      end
      if (job_shown[a]) begin
        job_valid_next[a] = 1'b1;
        job_bus_next[a*JOB_W+:JOB_W] = pack_job(pending[a][0]);
      end
      if (in_reset) continue;

      // Block and hold of the allocation unit, each high now and then for a few cycles
      if (block_left[a] == 0 && alloc_on != 0 && alloc.chance(2)) block_left[a] = alloc.range(1, 6);
      if (hold_left[a] == 0 && alloc_on != 0 && alloc.chance(4)) hold_left[a] = alloc.range(1, 4);
      block_next[a] = block_left[a] > 0;
      hold_next[a] = hold_left[a] > 0;
      if (block_left[a] > 0) block_left[a]--;
      if (hold_left[a] > 0) hold_left[a]--;

      // Query and target residues of accepted jobs
      if (!q_shown[a] && q_job[a] < accepted[a].size()) begin
        if (q_gap[a] > 0) q_gap[a]--;
        else q_shown[a] = 1'b1;
      end
      if (q_shown[a]) begin
        job_item job = accepted[a][q_job[a]];
        int symbol = job.query[q_pos[a]];
        q_valid_next[a] = 1'b1;
        q_sym_next[a*SYM_W+:SYM_W] = SYM_W'(symbol);
        q_prow_next[a*ROW_W+:ROW_W] = profile_row(job, symbol);
        q_bad_next[a] = q_pos[a] < job.q_bad.size() && job.q_bad[q_pos[a]];
      end
      if (!t_shown[a] && t_job[a] < accepted[a].size()) begin
        if (t_gap[a] > 0) t_gap[a]--;
        else t_shown[a] = 1'b1;
      end
      if (t_shown[a]) begin
        job_item job = accepted[a][t_job[a]];
        t_valid_next[a] = 1'b1;
        t_sym_next[a*SYM_W+:SYM_W] = SYM_W'(job.target[t_pos[a]]);
        t_bad_next[a] = t_pos[a] < job.t_bad.size() && job.t_bad[t_pos[a]];
      end

      // Result backpressure
      if (res_index[a] < accepted[a].size())
        res_taking[a] = !timing.chance(accepted[a][res_index[a]].res_hold);
      else res_taking[a] = timing.chance(50);

      // Abort the oldest job without a taken result, and take no result in
      // that cycle so the target is known. A job can ask to be aborted a set
      // number of cycles after its acceptance, or once its result waits. Arm
      // an abort on acceptance only when no older job is waiting.
      if (res_index[a] < accepted[a].size() && (accepted[a][res_index[a]].abort_waiting ||
          accepted[a][res_index[a]].abort_after >= 0) && !accepted[a][res_index[a]].aborted) begin
        job_item target = accepted[a][res_index[a]];
        bit due = target.abort_waiting ? res_valid[a] == 1'b1 :
            cycle - target.accept_cycle >= target.abort_after;
        res_taking[a] = 1'b0;
        if (due) begin
          abort_drive_next[a] = 1'b1;
          target.aborted = 1'b1;
          aborts_sent++;
          cover_count[res_valid[a] ? "abort of a waiting result" : "abort of a running job"]++;
          $display("tb_core: [%0d] abort job %0d on leader %0d, %0d cycles after acceptance", cycle,
                   target.index, a, cycle - target.accept_cycle);
        end
      end else if (abort_per_mille > 0 && res_index[a] < accepted[a].size() &&
          timing.below(1000) < abort_per_mille) begin
        job_item target = accepted[a][res_index[a]];
        abort_drive_next[a] = 1'b1;
        res_taking[a] = 1'b0;
        if (target.aborted) cover_count["repeated abort"]++;
        else aborts_sent++;
        target.aborted = 1'b1;
        cover_count[res_valid[a] ? "abort of a waiting result" : "abort of a running job"]++;
        $display("tb_core: [%0d] abort job %0d on leader %0d", cycle, target.index, a);
      end
      abort_arm_next[a] = arm_request[a] > 0 && res_index[a] == accepted[a].size() &&
          pending[a].size() > 0;
      res_ready_next[a] = res_taking[a];
    end

    job_valid_plan = job_valid_next;
    job_bus_plan = job_bus_next;
    q_valid_plan = q_valid_next;
    q_sym_plan = q_sym_next;
    q_prow_plan = q_prow_next;
    t_valid_plan = t_valid_next;
    t_sym_plan = t_sym_next;
    res_ready_plan = res_ready_next;
    q_bad_plan = q_bad_next;
    t_bad_plan = t_bad_next;
    abort_drive_plan = abort_drive_next;
    abort_arm_plan = abort_arm_next;
    tbj_dir_plan = fill_dir;
    tbj_block_plan = block_next;
    tbw_hold_plan = hold_next;
  endtask

  // A flush ends the sequences of the running job, the last one accepted.
  // The sequencer takes none of its residues from the pulse on.
  function automatic void take_flush(int leader);
    job_item job;
    bit any = 1'b0;
    if (accepted[leader].size() == 0) begin
      report(null, $sformatf("flush of leader %0d", leader), "a running job", "none");
      return;
    end
    job = accepted[leader][accepted[leader].size()-1];
    if (q_job[leader] < accepted[leader].size() && accepted[leader][q_job[leader]] == job) begin
      q_job[leader]++;
      q_pos[leader] = 0;
      q_shown[leader] = 1'b0;
      any = 1'b1;
    end
    if (t_job[leader] < accepted[leader].size() && accepted[leader][t_job[leader]] == job) begin
      t_job[leader]++;
      t_pos[leader] = 0;
      t_shown[leader] = 1'b0;
      any = 1'b1;
    end
    if (!any) report(job, "flush", "residues left", "none left");
    if (job.flushed) report(job, "flush", "one", "a second");
    job.flushed = 1'b1;
    flushes_seen++;
    last_progress[leader] = cycle;
  endfunction

  // Sample at the falling edge and drive just after the rising edge, so no
  // simulator's ordering of same-edge events can change what is seen.
  always @(negedge clk) begin
    cycle++;
    if (cycle > max_cycles) finish_fail("cycle limit");
    if (engine_on) engine_step();
  end

  always @(posedge clk) begin
    #1;
    job_valid = job_valid_plan;
    job_bus = job_bus_plan;
    q_valid = q_valid_plan;
    q_sym = q_sym_plan;
    q_prow = q_prow_plan;
    t_valid = t_valid_plan;
    t_sym = t_sym_plan;
    res_ready = res_ready_plan;
    q_bad = q_bad_plan;
    t_bad = t_bad_plan;
    abort_drive = abort_drive_plan;
    abort_arm = abort_arm_plan;
    tbj_dir = tbj_dir_plan;
    tbj_block = tbj_block_plan;
    tbw_hold = tbw_hold_plan;
  end

  // Control steps, taken after the inputs change
  task automatic control_edge();
    @(posedge clk);
    #2;
  endtask

  function automatic bit phase_done();
    for (int a = 0; a < ARRAYS; a++) if (is_leader[a] && work_left(a) != "") return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_idle(string where);
    int waited = 0;
    while (idle != '1) begin
      control_edge();
      waited++;
      if (waited > 1000) begin
        report(null, $sformatf("idle_o after %s", where), "1111", $sformatf("%b", idle));
        return;
      end
    end
  endtask

  task automatic set_partition(int value);
    quiet = 1'b1;
    repeat (2) control_edge();
    wait_idle("the last phase");
    part = value[`RDS_PART_W-1:0];
    layout(value);
    $display("tb_core: [%0d] partition %0d, leaders %0d%0d%0d%0d, widths %0d %0d %0d %0d", cycle,
             value, is_leader[0], is_leader[1], is_leader[2], is_leader[3], width_of[0],
             width_of[1], width_of[2], width_of[3]);
    repeat (4) control_edge();
    quiet = 1'b0;
  endtask

  task automatic run_phase(string label);
    int jobs = 0;
    for (int a = 0; a < ARRAYS; a++) jobs += pending[a].size();
    $display("tb_core: [%0d] phase %s, %0d jobs", cycle, label, jobs);
    while (!phase_done()) control_edge();
    wait_idle(label);
    repeat (20) control_edge();
    flush_all();
  endtask

  // The partition returns to 4x64 with reset, as at the top level
  task automatic reset_core(int cycles);
    control_edge();
    rst_n = 1'b0;
    flush_all();
    fill_dir = '0;
    part = `RDS_PART_4X64;
    layout(`RDS_PART_4X64);
    repeat (cycles) control_edge();
  endtask

  task automatic release_reset();
    control_edge();
    rst_n = 1'b1;
  endtask

  // Job makers
  function automatic void hold_profile(job_item job, int level);
    int percent[4] = '{0, 10, 30, 60};
    bit on = level != 0 && holds != 0;
    job.q_hold = on ? percent[rng.below(4)] : 0;
    job.t_hold = on ? percent[rng.below(4)] : 0;
    job.res_hold = on ? percent[rng.below(3)] : 0;
    job.max_gap = rng.range(1, 4);
    job.job_gap = on ? (rng.chance(50) ? 0 : rng.range(1, 30)) : 0;
  endfunction

  function automatic void mutate(job_item job, int alphabet_size, int length);
    int source = 0;
    job.target = new[length];
    for (int k = 0; k < length; k++) begin
      int draw = rng.below(100);
      if (source >= job.m) job.target[k] = rng.below(alphabet_size);
      else if (draw < 8) begin
        job.target[k] = rng.below(alphabet_size);
        source++;
      end else if (draw < 10) job.target[k] = rng.below(alphabet_size);
      else if (draw < 12) begin
        source++;
        job.target[k] = source < job.m ? job.query[source] : rng.below(alphabet_size);
        source++;
      end else begin
        job.target[k] = job.query[source];
        source++;
      end
    end
  endfunction

  function automatic job_item random_job(int width);
    job_item job = new();
    int alphabet_size;
    int table_kind;
    int shape;

    job.name = "random";
    job.mode = rng.below(3);
    job.alphabet = rng.below(2);
    alphabet_size = job.alphabet ? rng.range(20, 32) : 4;
    job.width = width;

    // Substitution table
    table_kind = rng.below(10);
    if (table_kind < 5) job.set_simple(rng.range(1, 10), -rng.range(1, 20));
    else if (table_kind < 8) begin
      for (int a = 0; a < ALPHA; a++)
        for (int b = 0; b < ALPHA; b++) job.sub[a*ALPHA+b] = (a == b) ? rng.range(1, 15) : rng.range(-20, 5);
    end else begin
      for (int k = 0; k < ALPHA * ALPHA; k++) job.sub[k] = rng.range(-64, 63);
    end

    // Gaps
    if (rng.chance(75)) begin
      job.q1 = rng.range(0, 12);
      job.e1 = rng.range(1, 6);
      job.q2 = rng.range(job.q1, 40);
      job.e2 = rng.range(0, job.e1);
    end else begin
      job.q1 = rng.range(0, 63);
      job.e1 = rng.range(0, 63);
      job.q2 = rng.range(0, 63);
      job.e2 = rng.range(0, 63);
    end
    job.zdrop_en = job.mode != `RDS_MODE_GLOBAL && rng.chance(40);
    job.zdrop = rng.chance(50) ? rng.range(0, 30) : rng.range(30, 600);
    job.bonus = rng.chance(50) ? 0 : rng.range(0, 200);

    // Every fourth random job is score-only, which writes no store row
    job.traceback = (jobs_made % 4) != 3;
    jobs_made++;

    // Lengths: short, independent, similar, or one 10% longer than the other
    shape = rng.below(10);
    if (shape < 2) begin
      job.m = rng.range(1, 24);
      job.n = rng.range(1, 24);
    end else if (shape < 4) begin
      job.m = rng.range(1, max_len);
      job.n = rng.range(1, max_len);
    end else if (shape < 8) begin
      job.m = rng.range(16, max_len);
      job.n = job.m + rng.range(-job.m / 10, job.m / 10);
      if (job.n > max_len) job.n = max_len;
    end else begin
      job.m = rng.range(40, max_len * 10 / 11);
      job.n = job.m + job.m / 10;
      if (shape == 9) begin
        int swap = job.m;
        job.m = job.n;
        job.n = swap;
      end
    end

    // Sequences, mostly related
    job.query = new[job.m];
    foreach (job.query[k]) job.query[k] = rng.below(alphabet_size);
    if (shape >= 4 && rng.chance(85)) mutate(job, alphabet_size, job.n);
    else begin
      job.target = new[job.n];
      foreach (job.target[k]) job.target[k] = rng.below(alphabet_size);
    end
    hold_profile(job, 1);
    return job;
  endfunction

  function automatic int dna_symbol(byte letter);
    case (letter)
      "A", "a": return 0;
      "C", "c": return 1;
      "G", "g": return 2;
      default: return 3;
    endcase
  endfunction

  // DNA job with the scoring of the directed cases
  function automatic job_item dna_job(string name, int mode, string query, string target);
    job_item job = new();
    job.name = name;
    job.mode = mode;
    job.alphabet = `RDS_ALPHA_DNA2;
    job.set_simple(2, -4);
    job.q1 = 4;
    job.e1 = 2;
    job.q2 = 24;
    job.e2 = 1;
    job.traceback = 1;
    job.m = query.len();
    job.n = target.len();
    job.query = new[job.m];
    job.target = new[job.n];
    foreach (job.query[k]) job.query[k] = dna_symbol(query[k]);
    foreach (job.target[k]) job.target[k] = dna_symbol(target[k]);
    hold_profile(job, 0);
    return job;
  endfunction

  // Case file from the shared folder; returns null when it cannot be read
  function automatic job_item case_job(string file);
    job_item job;
    string path = {case_folder, "/", file};
    if (rds_ref_case_load(path) != 0) begin
      report(null, "case file", path, rds_ref_error());
      return null;
    end
    job = new();
    job.name = rds_ref_case_name();
    job.mode = rds_ref_case_param(0);
    job.alphabet = rds_ref_case_param(1);
    job.width = rds_ref_case_param(2);
    job.q1 = rds_ref_case_param(3);
    job.e1 = rds_ref_case_param(4);
    job.q2 = rds_ref_case_param(5);
    job.e2 = rds_ref_case_param(6);
    job.zdrop_en = rds_ref_case_param(7);
    job.zdrop = rds_ref_case_param(8);
    job.bonus = rds_ref_case_param(9);
    job.traceback = rds_ref_case_param(10);
    job.m = rds_ref_case_param(11);
    job.n = rds_ref_case_param(12);
    job.query = new[job.m];
    job.target = new[job.n];
    foreach (job.query[k]) job.query[k] = rds_ref_case_query(k);
    foreach (job.target[k]) job.target[k] = rds_ref_case_target(k);
    for (int a = 0; a < ALPHA; a++)
      for (int b = 0; b < ALPHA; b++) job.sub[a*ALPHA+b] = rds_ref_case_sub(a, b);
    hold_profile(job, 1);
    return job;
  endfunction

  // Find the case folder from the run folder of either simulator
  function automatic void find_case_folder();
    string candidates[5] = '{"dv/tests/cases", "../dv/tests/cases", "../../dv/tests/cases",
                             "../../../dv/tests/cases", "../../../../dv/tests/cases"};
    if ($value$plusargs("cases=%s", case_folder)) return;
    foreach (candidates[k]) begin
      int handle = $fopen({candidates[k], "/model_global_ca_vs_a.txt"}, "r");
      if (handle != 0) begin
        $fclose(handle);
        case_folder = candidates[k];
        return;
      end
    end
    finish_fail("case folder dv/tests/cases not found; give +cases=DIR");
  endfunction

  // Spread random jobs over the leaders of the current partition
  function automatic void add_random_jobs(int count);
    for (int a = 0; a < ARRAYS; a++)
      if (is_leader[a]) for (int k = 0; k < count; k++) add_job(random_job(width_of[a]), a);
  endfunction

  // Tests
  task automatic test_random(int value, int count, string label);
    set_partition(value);
    add_random_jobs(count);
    run_phase(label);
  endtask

  task automatic test_directed();
    string model_cases[12] = '{
        "model_global_ca_vs_a.txt",
        "model_local_a_vs_a.txt",
        "model_zdrop_first_diagonal.txt",
        "model_tie_same_diagonal.txt",
        "model_tie_later_diagonal.txt",
        "model_tie_end_bonus.txt",
        "model_corner_square.txt",
        "model_corner_tall.txt",
        "model_target_longer.txt",
        "model_query_longer.txt",
        "model_protein_steering.txt",
        "model_short_query_wide_band.txt"
    };
    string core_cases[6] = '{
        "core_short_query_128.txt",
        "core_corner_wide_128.txt",
        "core_seam_local_128_low.txt",
        "core_seam_local_128_high.txt",
        "core_seam_local_128_long.txt",
        "core_seam_local_256.txt"
    };
    job_item by_width[int][$];
    int slot = 0;

    find_case_folder();
    foreach (model_cases[k]) begin
      job_item job = case_job(model_cases[k]);
      if (job != null) by_width[job.width].push_back(job);
    end
    foreach (core_cases[k]) begin
      job_item job = case_job(core_cases[k]);
      if (job != null) by_width[job.width].push_back(job);
    end

    // Band 64: the cases spread over four arrays, the first ones offered in reset,
    // then back-to-back unrelated jobs on one array
    layout(`RDS_PART_4X64);
    if (by_width.exists(64))
      for (int k = 0; k < by_width[64].size(); k++) begin
        add_job(by_width[64][k], slot);
        slot = (slot + 1) % ARRAYS;
      end
    for (int k = 0; k < 6; k++) begin
      job_item job = random_job(64);
      job.name = "back_to_back";
      job.mode = k % 3;
      job.zdrop_en = 0;
      hold_profile(job, 0);
      add_job(job, 3);
    end
    // Short jobs back to back while their results are held
    for (int k = 0; k < 4; k++) begin
      job_item job = random_job(64);
      job.name = "result_held";
      job.m = rng.range(1, 30);
      job.n = rng.range(1, 30);
      job.query = new[job.m];
      job.target = new[job.n];
      foreach (job.query[i]) job.query[i] = rng.below(4);
      foreach (job.target[i]) job.target[i] = rng.below(4);
      job.alphabet = `RDS_ALPHA_DNA2;
      hold_profile(job, 0);
      job.res_hold = 90;
      add_job(job, 2);
    end
    release_reset();
    run_phase("directed band 64");

    // Band 128 on both pairs, with the seam cases
    set_partition(`RDS_PART_2X128);
    slot = 0;
    if (by_width.exists(128))
      for (int k = 0; k < by_width[128].size(); k++) begin
        add_job(by_width[128][k], slot);
        slot = 2 - slot;
      end
    run_phase("directed band 128");

    // Band 256
    set_partition(`RDS_PART_1X256);
    if (by_width.exists(256))
      for (int k = 0; k < by_width[256].size(); k++) add_job(by_width[256][k], 0);
    run_phase("directed band 256");

    // Each cover point of the plan must be reached
    if (!cover_count.exists("zdrop fired")) report(null, "cover", "zdrop fired", "none");
    if (!cover_count.exists("forced right run")) report(null, "cover", "forced right run", "none");
    if (!cover_count.exists("forced down run")) report(null, "cover", "forced down run", "none");
    if (!cover_count.exists("tie on anti-diagonal")) report(null, "cover", "tie on anti-diagonal", "none");
    if (!cover_count.exists("tie with global maximum"))
      report(null, "cover", "tie with global maximum", "none");
  endtask

  // Mark bad residues: a few rows or columns, often near either end
  function automatic void add_bad(job_item job, int count);
    job.q_bad = new[job.m];
    job.t_bad = new[job.n];
    for (int k = 0; k < count; k++) begin
      bit row = rng.chance(50);
      int length = row ? job.m : job.n;
      int draw = rng.below(10);
      int index;
      if (draw < 2) index = rng.range(1, length < 3 ? length : 3);
      else if (draw < 4) index = rng.range(length > 3 ? length - 2 : 1, length);
      else index = rng.range(1, length);
      if (row) job.q_bad[index-1] = 1'b1;
      else job.t_bad[index-1] = 1'b1;
    end
  endfunction

  function automatic job_item trap_job(int width);
    job_item job = random_job(width);
    job.name = "trap_random";
    if (rng.chance(60)) add_bad(job, rng.range(1, 3));
    return job;
  endfunction

  // Short DNA job with one bad residue, row (1) or column (0) at index
  function automatic job_item one_bad_job(string name, int width, int mode, int m, int n, bit row,
                                          int index);
    job_item job = random_job(width);
    job.name = name;
    job.mode = mode;
    job.zdrop_en = 0;
    job.m = m;
    job.n = n;
    job.query = new[m];
    job.target = new[n];
    foreach (job.query[k]) job.query[k] = rng.below(4);
    foreach (job.target[k]) job.target[k] = k < m && rng.chance(80) ? job.query[k] : rng.below(4);
    job.alphabet = `RDS_ALPHA_DNA2;
    job.q_bad = new[m];
    job.t_bad = new[n];
    if (row) job.q_bad[index-1] = 1'b1;
    else job.t_bad[index-1] = 1'b1;
    return job;
  endfunction

  // Find the residue the model needs on anti-diagonal d (or never, for -1).
  // Returns 1 and the residue, or 0 when no residue fits.
  function automatic bit find_need(int id, job_item job, int d, output bit row, output int index);
    for (int i = 1; i <= job.m; i++)
      if (core_ref_need(id, 1, i) == d) begin
        row = 1'b1;
        index = i;
        return 1'b1;
      end
    for (int j = 1; j <= job.n; j++)
      if (core_ref_need(id, 0, j) == d) begin
        row = 1'b0;
        index = j;
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // Draw Z-drop jobs until one ends early; gives its Z-drop anti-diagonal
  function automatic job_item zdrop_job(int width, string name, output int id, output int z);
    for (int attempt = 0; attempt < 400; attempt++) begin
      job_item job = random_job(width);
      job.name = name;
      job.mode = rng.chance(50) ? `RDS_MODE_LOCAL : `RDS_MODE_EXTEND;
      job.zdrop_en = 1;
      job.zdrop = rng.range(0, 40);
      id = model_run(job);
      z = core_ref_field(id, FIELD_LAST_D);
      if (core_ref_field(id, FIELD_TERM) == `RDS_TERM_ZDROP && z >= 2) return job;
      rds_ref_free(id);
    end
    finish_fail("no Z-drop job found");
    return null;
  endfunction

  // Residue traps at the edges of the rules, on one leader of each width
  function automatic void add_directed_traps(int leader);
    int width = width_of[leader];
    int id;
    int z;
    bit row;
    int index;
    job_item job;

    // Needed on anti-diagonal 0, in every mode
    for (int mode = 0; mode < 3; mode++) begin
      add_job(one_bad_job("trap_row_1", width, mode, rng.range(1, 40), rng.range(1, 40), 1'b1, 1),
              leader);
      add_job(one_bad_job("trap_column_1", width, mode, rng.range(1, 40), rng.range(1, 40), 1'b0,
                          1), leader);
    end

    // Needed on the last anti-diagonal, which a single column or row allows
    job = one_bad_job("trap_last_row", width, rng.below(3), rng.range(2, 120), 1, 1'b1, 1);
    job.q_bad[0] = 1'b0;
    job.q_bad[job.m-1] = 1'b1;
    add_job(job, leader);
    job = one_bad_job("trap_last_column", width, rng.below(3), 1, rng.range(2, 120), 1'b0, 1);
    job.t_bad[0] = 1'b0;
    job.t_bad[job.n-1] = 1'b1;
    add_job(job, leader);

    // Needed in the middle of a long job
    add_job(one_bad_job("trap_middle_row", width, rng.below(3), 250, 260, 1'b1, 120), leader);
    add_job(one_bad_job("trap_middle_column", width, rng.below(3), 260, 250, 1'b0, 140), leader);

    // Needed on the anti-diagonal where Z-drop would fire
    for (int attempt = 0; attempt < 20; attempt++) begin
      job = zdrop_job(width, "trap_on_zdrop", id, z);
      if (find_need(id, job, z, row, index)) begin
        job.q_bad = new[job.m];
        job.t_bad = new[job.n];
        if (row) job.q_bad[index-1] = 1'b1;
        else job.t_bad[index-1] = 1'b1;
        rds_ref_free(id);
        add_job(job, leader);
        break;
      end
      rds_ref_free(id);
    end

    // Never needed, because Z-drop ends the job first
    job = zdrop_job(width, "bad_after_zdrop", id, z);
    job.q_bad = new[job.m];
    job.t_bad = new[job.n];
    if (find_need(id, job, z + 1, row, index)) begin
      if (row) job.q_bad[index-1] = 1'b1;
      else job.t_bad[index-1] = 1'b1;
    end
    if (core_ref_need(id, 1, job.m) > z) job.q_bad[job.m-1] = 1'b1;
    if (core_ref_need(id, 0, job.n) > z) job.t_bad[job.n-1] = 1'b1;
    rds_ref_free(id);
    add_job(job, leader);

    // Two bad residues; the one needed first wins
    job = random_job(width);
    job.name = "trap_two";
    add_bad(job, 2);
    add_job(job, leader);
  endfunction

  // Residue traps, then aborts, on every leader of one partition
  task automatic trap_partition(int value, int count, bit directed, string label);
    set_partition(value);
    for (int a = 0; a < ARRAYS; a++)
      if (is_leader[a]) begin
        if (directed) add_directed_traps(a);
        for (int k = 0; k < count; k++) add_job(trap_job(width_of[a]), a);
      end
    run_phase({label, " traps"});

    // Aborts at random times, with results held back, one on acceptance
    beats_on = 1'b0;
    abort_per_mille = directed ? 6 : 3;
    for (int a = 0; a < ARRAYS; a++)
      if (is_leader[a]) begin
        for (int k = 0; k < count; k++) begin
          job_item job = trap_job(width_of[a]);
          job.name = "abort_random";
          if (rng.chance(30)) job.res_hold = 90;
          if (rng.chance(30)) job.q_hold = 60;
          add_job(job, a);
        end
        arm_request[a] = directed ? 2 : 1;

        // Aborts at set times after acceptance, and of a waiting result
        if (directed) begin
          int delays[8] = '{0, 1, 2, 3, 6, 20, 80, 300};
          foreach (delays[k]) begin
            job_item job = random_job(width_of[a]);
            job.name = $sformatf("abort_after_%0d", delays[k]);
            job.abort_after = delays[k];
            add_job(job, a);
          end
          for (int k = 0; k < 2; k++) begin
            job_item job = trap_job(width_of[a]);
            job.name = "abort_waiting";
            job.abort_waiting = 1'b1;
            add_job(job, a);
          end

          // Sweep the abort over every cycle of a short job without holds, so it
          // lands on each step from acceptance to the result
          if (a == 0)
            for (int delay = 0; delay < 48; delay++) begin
              job_item job = one_bad_job($sformatf("abort_sweep_%0d", delay), width_of[a],
                                         delay % 3, 6, 5, 1'b1, 1);
              job.q_bad[0] = 1'b0;
              hold_profile(job, 0);
              job.abort_after = delay;
              add_job(job, a);
            end
        end
      end
    run_phase({label, " aborts"});
    abort_per_mille = 0;
    beats_on = 1'b1;
  endtask

  task automatic test_trap(bit directed);
    int partitions[4] = '{`RDS_PART_4X64, `RDS_PART_2X128, `RDS_PART_1X256, `RDS_PART_64_64_128};
    string labels[4] = '{"4x64", "2x128", "1x256", "64+64+128"};
    int count = jobs_per_leader > 0 ? jobs_per_leader : (directed ? 2 : 8);
    foreach (partitions[k]) trap_partition(partitions[k], count, directed, labels[k]);
    $display("tb_core: %0d aborts sent", aborts_sent);

    // Each rule of the trap must be reached
    if (directed) begin
      string points[10] = '{"trap", "trap on anti-diagonal 0", "trap on the Z-drop anti-diagonal",
                            "trap on the last anti-diagonal", "bad residue never needed",
                            "bad residue after a Z-drop", "aborted job", "abort of a running job",
                            "abort of a waiting result", "abort on acceptance"};
      foreach (points[k]) if (!cover_count.exists(points[k])) report(null, "cover", points[k], "none");
    end
  endtask

  // Reset in the middle of jobs, then a job in the first cycle after reset
  task automatic test_reset_mid();
    int partitions[4] = '{`RDS_PART_4X64, `RDS_PART_2X128, `RDS_PART_1X256, `RDS_PART_128_64_64};
    foreach (partitions[k]) begin
      int cut;
      set_partition(partitions[k]);
      add_random_jobs(3);
      cut = rng.range(50, 900);
      $display("tb_core: [%0d] reset in %0d cycles", cycle, cut);
      repeat (cut) control_edge();
      reset_core(rng.range(1, 6));
      add_random_jobs(2);
      release_reset();
      run_phase($sformatf("after reset %0d", k));
    end
  endtask

  // Long DNA job on related sequences
  function automatic job_item long_job(int width, string name, int mode, int m, int n);
    job_item job = new();
    job.name = name;
    job.mode = mode;
    job.alphabet = `RDS_ALPHA_DNA2;
    job.width = width;
    job.set_simple(2, -4);
    job.q1 = 4;
    job.e1 = 2;
    job.q2 = 24;
    job.e2 = 1;
    job.traceback = 1;
    job.m = m;
    job.n = n;
    job.query = new[m];
    foreach (job.query[k]) job.query[k] = rng.below(4);
    mutate(job, 4, n);
    hold_profile(job, 1);
    return job;
  endfunction

  function automatic bit zdrop_try(job_item job, int base[], int rows, int zdrop, int d);
    int id;
    bit hit;
    foreach (job.query[k]) job.query[k] = k < rows ? base[k] : 0;
    foreach (job.target[k]) job.target[k] = k < rows ? base[k] : 1;
    job.zdrop = zdrop;
    id = model_run(job);
    hit = core_ref_field(id, FIELD_TERM) == `RDS_TERM_ZDROP && core_ref_field(id, FIELD_LAST_D) == d;
    rds_ref_free(id);
    return hit;
  endfunction

  // Z-drop exactly on anti-diagonal d. The sequences are equal up to some row
  // and never match after it, so the score falls from anti-diagonal 2*rows - 2
  // on, and the threshold sets how many anti-diagonals later Z-drop fires.
  function automatic job_item zdrop_at(int width, int d);
    job_item job = long_job(width, $sformatf("depth_zdrop_%0d", d), `RDS_MODE_EXTEND, 4300, 4300);
    int base[] = new[job.m];
    int zdrops[4] = '{5, 7, 8, 9};
    foreach (base[k]) base[k] = job.query[k];
    job.target = new[job.n];
    job.zdrop_en = 1;
    for (int offset = 3; offset <= 6; offset++)
      if ((d + 2 - offset) % 2 == 0 &&
          zdrop_try(job, base, (d + 2 - offset) / 2, zdrops[offset-3], d))
        return job;
    for (int rows = (d - 20) / 2; rows <= d / 2; rows++)
      for (int zdrop = 5; zdrop <= 16; zdrop++) if (zdrop_try(job, base, rows, zdrop, d)) return job;
    finish_fail($sformatf("no job Z-drops on anti-diagonal %0d", d));
    return null;
  endfunction

  // Long job with a bad residue first needed on anti-diagonal d
  function automatic job_item long_bad_job(int width, string name, int d);
    job_item job = long_job(width, name, `RDS_MODE_GLOBAL, 4200, 4200);
    int id = model_run(job);
    bit row;
    int index;
    if (!find_need(id, job, d, row, index))
      finish_fail($sformatf("no residue is first needed on anti-diagonal %0d", d));
    rds_ref_free(id);
    job.q_bad = new[job.m];
    job.t_bad = new[job.n];
    if (row) job.q_bad[index-1] = 1'b1;
    else job.t_bad[index-1] = 1'b1;
    return job;
  endfunction

  // Short traceback job, to turn the fill direction of the jobs after it
  function automatic job_item turn_job(int width);
    job_item job = random_job(width);
    job.name = "turn";
    job.traceback = 1;
    return job;
  endfunction

  // Jobs at the depth of the traceback store, then the flush bound
  task automatic test_depth();
    int last = TB_DEPTH - 1;
    int saved_holds = holds;
    int saved_alloc = alloc_on;

    // Z-drop on each of the last six stored anti-diagonals, in both fill
    // directions: leader 1 starts with the other direction
    set_partition(`RDS_PART_4X64);
    add_job(turn_job(64), 1);
    for (int d = TB_DEPTH - 6; d < TB_DEPTH; d++) begin
      add_job(zdrop_at(64, d), 0);
      add_job(zdrop_at(64, d), 1);
    end

    // The last stored anti-diagonal completes and the next one traps, in
    // both directions, also with a residue trap on the same or an earlier
    // anti-diagonal, and a score-only job runs past the depth
    add_job(long_job(64, "depth_last_stored", `RDS_MODE_GLOBAL, 4096, last + 2 - 4096), 2);
    add_job(long_job(64, "depth_first_unstored", `RDS_MODE_GLOBAL, 4097, last + 3 - 4097), 2);
    add_job(long_bad_job(64, "depth_and_bad_residue", TB_DEPTH), 2);
    begin
      job_item job = long_job(64, "depth_score_only", `RDS_MODE_EXTEND, 4300, 4300);
      job.traceback = 0;
      add_job(job, 2);
    end
    add_job(long_job(64, "depth_first_unstored", `RDS_MODE_GLOBAL, 4000, last + 3 - 4000), 3);
    add_job(long_job(64, "depth_last_stored", `RDS_MODE_LOCAL, 4100, last + 2 - 4100), 3);
    add_job(long_bad_job(64, "bad_residue_before_depth", last), 3);
    add_job(long_job(64, "depth_long", `RDS_MODE_LOCAL, 4300, 4300), 3);
    run_phase("depth 4x64");

    // The same edge on a group of four arrays
    set_partition(`RDS_PART_1X256);
    add_job(long_job(256, "depth_last_stored", `RDS_MODE_GLOBAL, 4096, last + 2 - 4096), 0);
    add_job(long_job(256, "depth_first_unstored", `RDS_MODE_GLOBAL, 4097, last + 3 - 4097), 0);
    add_job(zdrop_at(256, last), 0);
    run_phase("depth 1x256");

    // Early ends back to back, with nothing else holding the next job
    holds = 0;
    alloc_on = 0;
    measure_bound = 1'b1;
    set_partition(`RDS_PART_4X64);
    for (int a = 0; a < ARRAYS; a++) begin
      for (int k = 0; k < 4; k++) begin
        int id;
        int z;
        job_item job = zdrop_job(64, "bound_zdrop", id, z);
        rds_ref_free(id);
        hold_profile(job, 0);
        add_job(job, a);
        job = one_bad_job("bound_trap", 64, k % 3, 200, 210, k[0], 60 + 10 * k);
        hold_profile(job, 0);
        add_job(job, a);
      end
      add_job(random_job(64), a);
    end
    run_phase("flush bound");
    measure_bound = 1'b0;
    holds = saved_holds;
    alloc_on = saved_alloc;
    if (bound_count == 0) report(null, "flush bound", "measured", "no early end followed by a job");
    $display("tb_core: flush bound over %0d early ends: %0d to %0d cycles, limit %0d", bound_count,
             bound_min, bound_max, FLUSH_BOUND);

    // Each case of the store edge must be reached
    begin
      string points[3] = '{"depth trap", "flushed job", "zdrop fired"};
      foreach (points[k]) if (!cover_count.exists(points[k])) report(null, "cover", points[k], "none");
    end
  endtask

  initial begin
    string seed_text;
    if (!$value$plusargs("test=%s", test_name)) test_name = "core_random_64";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = {"seed_", test_name};
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("jobs=%d", jobs_per_leader));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("holds=%d", holds));
    void'($value$plusargs("trace_beats=%d", trace_beats));
    void'($value$plusargs("alloc=%d", alloc_on));
    // Draw job contents and handshake timing from separate streams, so that
    // every simulator runs the same jobs
    rng = new(seed_of(seed_name));
    timing = new(seed_of({seed_name, "/timing"}));
    alloc = new(seed_of({seed_name, "/alloc"}));
    $display("tb_core: test %s, seed %s", test_name, seed_name);

    // Reset with the first jobs already offered
    layout(`RDS_PART_4X64);
    flush_all();
    engine_on = 1'b1;
    repeat (5) control_edge();

    // Run each test in a fork of its own, which Verilator builds as a coroutine of
    // its own. With every test in one coroutine, that one C++ file took more than
    // five minutes to compile.
    case (test_name)
      "core_random_64": fork begin
        add_random_jobs(jobs_per_leader > 0 ? jobs_per_leader : 16);
        release_reset();
        run_phase("4x64");
      end join
      "core_random_128": fork begin
        release_reset();
        test_random(`RDS_PART_2X128, jobs_per_leader > 0 ? jobs_per_leader : 10, "2x128");
        test_random(`RDS_PART_128_64_64, jobs_per_leader > 0 ? jobs_per_leader : 5, "128+64+64");
        test_random(`RDS_PART_64_64_128, jobs_per_leader > 0 ? jobs_per_leader : 5, "64+64+128");
      end join
      "core_random_256": fork begin
        release_reset();
        test_random(`RDS_PART_1X256, jobs_per_leader > 0 ? jobs_per_leader : 8, "1x256");
      end join
      "core_directed": fork begin
        test_directed();
      end join
      "core_reset_mid": fork begin
        add_random_jobs(1);
        release_reset();
        test_reset_mid();
      end join
      "core_trap_random": fork begin
        release_reset();
        test_trap(1'b0);
      end join
      "core_trap_directed": fork begin
        release_reset();
        test_trap(1'b1);
      end join
      "core_tb_depth": fork begin
        release_reset();
        test_depth();
      end join
      default: finish_fail({"unknown test ", test_name});
    endcase

    foreach (cover_count[name]) $display("tb_core: cover %s: %0d", name, cover_count[name]);
    if (jobs_checked == 0) finish_fail("no job was checked");
    if (errors > 0) finish_fail("mismatches");
    $display("tb_core: %0d jobs, %0d beats, %0d direction bytes checked in %0d cycles", jobs_checked,
             beats_checked, bytes_checked, cycle);
    $display("tb_core: %0d store writes checked, %0d flushes", writes_checked, flushes_seen);
    $display("tb_core: PASS test=%s seed=%s", test_name, seed_name);
    $finish;
  end

endmodule
