// Prefilter unit testbench

`timescale 1ns / 1ps
`include "rds_defs.vh"

module tb_prefilter;
  import rds_ref_pkg::*;

  localparam int SYM_W = `RDS_SYM_W;
  localparam int COORD_W = `RDS_COORD_W;
  localparam int LIMIT_W = `RDS_LIMIT_W;
  localparam int BOUND_W = `RDS_SCREEN_BOUND_W;
  localparam int SCREEN_MAX = 32768;
  localparam int PROTEIN_MAX = 8192;
  localparam int NONE = -1;

  // A job filtered at once must show its verdict within this many cycles of its start
  localparam int AT_ONCE_CYCLES = 8;

  // Share of 4 x 64 / W columns per cycle that the rate test must reach
  localparam real RATE_SHARE = 0.95;

  import "DPI-C" function int rds_dpi_screen(
    input int cols[SCREEN_MAX],
    input int rows[SCREEN_MAX],
    input int long_len,
    input int short_len,
    input int width,
    input int alphabet,
    input int limit,
    input int col_bad,
    input int row_bad,
    output int filtered,
    output int incomplete,
    output int bound
  );
  import "DPI-C" function int rds_dpi_screen_count();
  import "DPI-C" function int rds_dpi_screen_band_dp();
  import "DPI-C" function string rds_dpi_screen_error();

  typedef int symbol_array[];

  // One job on the unit's two axes
  class pf_job;
    string name;
    int number;
    int long_len;
    int short_len;
    int width;
    int alphabet;
    int limit;
    int col_bad = NONE;
    int row_bad = NONE;
    int cols[];
    int rows[];
    int abort_after = NONE;
    bit abort_shown;
    int reset_after = NONE;
    int reset_cycles = NONE;
    bit reset_shown;
    bit measure;
    bit hand_known;
    int hand_filtered;
    int hand_incomplete;
    int hand_bound;
    int model_filtered;
    int model_incomplete;
    int model_bound;
    int model_count;
    int model_dp;

    function string describe();
      return $sformatf("%0d %s (Ls %0d, Lo %0d, W %0d, %s, E %0d, bad column %0d, bad row %0d)",
                       number, name, long_len, short_len, width, alphabet ? "protein" : "DNA",
                       limit, col_bad, row_bad);
    endfunction

    function bit at_once();
      return long_len - short_len > limit;
    endfunction
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Unit ports
  logic start_valid = 1'b0;
  logic start_ready;
  logic [1:0] start_band = '0;
  logic start_alpha = 1'b0;
  logic [COORD_W-1:0] start_long_len = '0;
  logic [COORD_W-1:0] start_short_len = '0;
  logic [LIMIT_W-1:0] start_limit = '0;
  logic abort = 1'b0;
  logic long_valid = 1'b0;
  logic long_ready;
  logic [4*SYM_W-1:0] long_sym = '0;
  logic [3:0] long_bad = '0;
  logic short_valid = 1'b0;
  logic short_ready;
  logic [4*SYM_W-1:0] short_sym = '0;
  logic [3:0] short_bad = '0;
  logic want;
  logic verdict_valid;
  logic verdict_ready = 1'b0;
  logic verdict_filtered;
  logic verdict_incomplete;
  logic [BOUND_W-1:0] verdict_bound;

  rds_prefilter dut (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid_i(start_valid),
    .start_ready_o(start_ready),
    .start_band_i(start_band),
    .start_alpha_i(start_alpha),
    .start_long_len_i(start_long_len),
    .start_short_len_i(start_short_len),
    .start_limit_i(start_limit),
    .abort_i(abort),
    .long_valid_i(long_valid),
    .long_ready_o(long_ready),
    .long_sym_i(long_sym),
    .long_bad_i(long_bad),
    .short_valid_i(short_valid),
    .short_ready_o(short_ready),
    .short_sym_i(short_sym),
    .short_bad_i(short_bad),
    .want_o(want),
    .verdict_valid_o(verdict_valid),
    .verdict_ready_i(verdict_ready),
    .verdict_filtered_o(verdict_filtered),
    .verdict_incomplete_o(verdict_incomplete),
    .verdict_bound_o(verdict_bound)
  );

  // Run settings
  string test_name;
  string seed_name;
  int job_count = 150;
  int width_setting = 64;
  int gap_pct = 20;
  int follow_want;
  int column_gap_pct = NONE;
  int row_gap_pct = NONE;
  int ready_pct = 60;
  int abort_pct = 5;
  int shown_pct = 0;
  int reset_pct = 0;
  int reset_left;
  bit reset_offers;
  int max_errors = 5;
  int watchdog_cycles = 100000;
  int progress_every = 25;
  rng_t pick;
  rng_t timing;

  // Model inputs
  int model_cols[SCREEN_MAX];
  int model_rows[SCREEN_MAX];

  // Plan and the job in the unit
  pf_job plan[$];
  int next_job;
  pf_job active;
  bit started;
  bit aborting;
  longint start_cycle;
  longint verdict_cycle;
  int long_taken;
  int short_taken;
  int long_total;
  int short_total;
  int gap_left;
  bit idle_check;

  // Verdict as last seen while waiting
  bit verdict_waiting;
  logic [BOUND_W+1:0] verdict_held;

  // Counts
  longint cycle;
  longint last_progress;
  int errors;
  int finished;
  int aborted;
  int aborted_shown;
  int resets;
  int resets_walking[1:3];
  int resets_shown[1:3];
  int filtered_at_once;
  int filtered_early;
  int passed_complete;
  int passed_incomplete;
  int hand_checked;
  int hand_total;
  int wide_from;
  int worst_at_once;
  real rate_seen[3];
  bit rate_done[3];

  function automatic void finish_fail(string why);
    $display("tb_prefilter: FAIL test=%s seed=%s errors=%0d cycle=%0d (%s)", test_name, seed_name,
             errors, cycle, why);
    $fatal(1, "tb_prefilter: %s failed", test_name);
  endfunction

  function automatic void fail(pf_job job, string what, string expected, string seen);
    errors++;
    $display("tb_prefilter: MISMATCH test=%s seed=%s cycle=%0d job=%s: %s, expected %s, seen %s",
             test_name, seed_name, cycle, job == null ? "none" : job.describe(), what, expected,
             seen);
    if (errors >= max_errors) finish_fail("too many mismatches");
  endfunction

  function automatic int band_code(int width);
    return width == 64 ? `RDS_BAND_64 : width == 128 ? `RDS_BAND_128 : `RDS_BAND_256;
  endfunction

  // Ask the model for the verdict
  function automatic void model_job(pf_job job);
    int filtered;
    int incomplete;
    int bound;
    for (int k = 0; k < job.long_len; k++) model_cols[k] = job.cols[k];
    for (int k = 0; k < job.short_len; k++) model_rows[k] = job.rows[k];
    if (rds_dpi_screen(model_cols, model_rows, job.long_len, job.short_len, job.width,
                       job.alphabet, job.limit, job.col_bad, job.row_bad, filtered, incomplete,
                       bound) != 0) begin
      fail(job, "model", "a verdict", rds_dpi_screen_error());
      return;
    end
    job.model_filtered = filtered;
    job.model_incomplete = incomplete;
    job.model_bound = bound;
    job.model_count = rds_dpi_screen_count();
    job.model_dp = rds_dpi_screen_band_dp();
    if (job.hand_known && (filtered != job.hand_filtered || incomplete != job.hand_incomplete ||
                           bound != job.hand_bound))
      fail(job, "model against the hand-derived verdict",
           $sformatf("filtered %0d incomplete %0d B %0d", job.hand_filtered, job.hand_incomplete,
                     job.hand_bound),
           $sformatf("filtered %0d incomplete %0d B %0d", filtered, incomplete, bound));
  endfunction

  // Job construction
  function automatic pf_job new_job(string name, int long_len, int short_len, int width,
                                    int alphabet, int limit);
    pf_job job = new();
    job.name = name;
    job.number = plan.size();
    job.long_len = long_len;
    job.short_len = short_len;
    job.width = width;
    job.alphabet = alphabet;
    job.limit = limit;
    job.cols = new[long_len];
    job.rows = new[short_len];
    return job;
  endfunction

  function automatic void letters(ref int symbols[], input int fill);
    foreach (symbols[k]) symbols[k] = fill;
  endfunction

  function automatic void expect_hand(pf_job job, int filtered, int incomplete, int bound);
    job.hand_known = 1'b1;
    job.hand_filtered = filtered;
    job.hand_incomplete = incomplete;
    job.hand_bound = bound;
  endfunction

  // Random sequence, and a related copy with substitutions, insertions and deletions
  function automatic symbol_array random_symbols(int length, int alphabet);
    symbol_array symbols = new[length];
    foreach (symbols[k]) symbols[k] = pick.below(alphabet ? 32 : 4);
    return symbols;
  endfunction

  function automatic symbol_array related_copy(symbol_array from, int alphabet, int permille,
                                               int length_limit);
    symbol_array to;
    int out[$];
    foreach (from[k]) begin
      int roll = pick.below(3000);
      if (out.size() >= length_limit) break;
      if (roll < permille) out.push_back(pick.below(alphabet ? 32 : 4));
      else if (roll < 2 * permille) continue;
      else if (roll < 3 * permille) begin
        out.push_back(pick.below(alphabet ? 32 : 4));
        out.push_back(from[k]);
      end else out.push_back(from[k]);
    end
    if (out.size() == 0) out.push_back(pick.below(alphabet ? 32 : 4));
    while (out.size() > length_limit) void'(out.pop_back());
    to = new[out.size()];
    foreach (out[k]) to[k] = out[k];
    return to;
  endfunction

  // Random job at one width
  function automatic void add_random(int width, bit allow_abort);
    int alphabet = pick.chance(40) ? 1 : 0;
    int limit_max = alphabet ? PROTEIN_MAX : SCREEN_MAX;
    int first_len;
    symbol_array other;
    symbol_array first;
    int roll = pick.below(100);
    pf_job job;
    int diff;

    // Lengths from 1 to a few thousand, and a few long ones
    if (roll < 45) first_len = pick.range(1, 300);
    else if (roll < 93) first_len = pick.range(300, 3000);
    else first_len = pick.range(3000, alphabet ? limit_max : 20000);
    first = random_symbols(first_len, alphabet);

    // Related pairs with a few percent of edits, or unrelated ones
    if (pick.chance(70)) begin
      other = related_copy(first, alphabet, pick.range(0, 50), limit_max);
    end else begin
      int other_len = pick.range(1, first_len + first_len / 4);
      other = random_symbols(other_len < limit_max ? other_len : limit_max, alphabet);
    end

    if (other.size() > first_len) job = new_job("random", other.size(), first_len, width, alphabet, 0);
    else job = new_job("random", first_len, other.size(), width, alphabet, 0);
    if (other.size() > first_len) begin
      job.cols = other;
      job.rows = first;
    end else begin
      job.cols = first;
      job.rows = other;
    end
    diff = job.long_len - job.short_len;

    // Bad residues, often on the first and last positions
    if (pick.chance(15)) begin
      roll = pick.below(6);
      if (roll == 0) job.col_bad = 0;
      else if (roll == 1) job.col_bad = job.long_len - 1;
      else if (roll == 2) job.row_bad = 0;
      else if (roll == 3) job.row_bad = job.short_len - 1;
      else begin
        job.col_bad = pick.below(job.long_len);
        if (pick.chance(50)) job.row_bad = pick.below(job.short_len);
      end
    end

    // Limits around the length difference and around the full count
    job.limit = 65535;
    model_job(job);
    roll = pick.below(100);
    if (roll < 15 && diff > 0) job.limit = pick.below(diff < 65536 ? diff : 65536);
    else if (roll < 40) job.limit = diff + pick.below(11);
    else if (roll < 75) begin
      int count = job.model_count > diff ? job.model_count : diff;
      job.limit = count + pick.range(-5, 5);
      if (job.limit < diff) job.limit = diff;
    end else if (roll < 90) job.limit = 65535;
    else job.limit = diff + pick.below(65536 - diff);

    if (allow_abort && pick.chance(abort_pct)) begin
      job.abort_after = pick.range(1, 10 + job.long_len * job.width / 256);
      job.abort_shown = pick.chance(shown_pct);
    end
    if (pick.chance(reset_pct)) job.reset_after = pick.range(1, 10 + job.long_len * job.width / 256);
    model_job(job);
    plan.push_back(job);
  endfunction

  // Long related DNA job that passes, so its walk covers every column
  function automatic pf_job add_long(string name, int width);
    symbol_array first = random_symbols(pick.range(1500, 3000), 0);
    symbol_array other = related_copy(first, 0, 20, SCREEN_MAX);
    pf_job job;
    if (other.size() > first.size()) begin
      job = new_job(name, other.size(), first.size(), width, 0, 65535);
      job.cols = other;
      job.rows = first;
    end else begin
      job = new_job(name, first.size(), other.size(), width, 0, 65535);
      job.cols = first;
      job.rows = other;
    end
    model_job(job);
    plan.push_back(job);
    return job;
  endfunction

  // Resets of 1 to 3 cycles in mid-walk and while a verdict waits, each
  // followed by a job that must run as usual
  function automatic void add_reset_short();
    pf_job job;
    for (int w = 64; w <= 256; w *= 2) begin
      for (int length = 1; length <= 3; length++) begin
        job = add_long($sformatf("reset_walking_w%0d_%0d", w, length), w);
        job.reset_after = pick.range(10, job.long_len * w / 512);
        job.reset_cycles = length;
        void'(add_long($sformatf("after_reset_walking_w%0d_%0d", w, length), w));
        job = add_long($sformatf("reset_shown_w%0d_%0d", w, length), w);
        job.reset_shown = 1'b1;
        job.reset_cycles = length;
        void'(add_long($sformatf("after_reset_shown_w%0d_%0d", w, length), w));
      end
    end
  endfunction

  // Cases worked out by hand from the walk's rules, at width 64
  function automatic void add_directed();
    pf_job job;
    pf_job base;

    // Equal lengths, C in columns 10 and 30: charged stops 1 and 27
    base = new_job("equal_lengths", 40, 40, 64, 0, 10);
    letters(base.cols, 0);
    base.cols[9] = 1;
    base.cols[29] = 1;
    letters(base.rows, 0);
    expect_hand(base, 0, 0, 2);
    plan.push_back(base);

    // Bad residues on the first and last positions
    for (int variant = 0; variant < 4; variant++) begin
      job = new_job(variant == 0 ? "bad_last_column" : variant == 1 ? "bad_last_row" :
                    variant == 2 ? "bad_first_column" : "bad_first_row", 40, 40, 64, 0, 10);
      job.cols = base.cols;
      job.rows = base.rows;
      if (variant == 0) job.col_bad = 39;
      if (variant == 1) job.row_bad = 39;
      if (variant == 2) job.col_bad = 0;
      if (variant == 3) job.row_bad = 0;
      expect_hand(job, 0, 1, variant == 0 ? 1 : 0);
      plan.push_back(job);
    end

    // Runs at the cap
    for (int length = 48; length <= 49; length++) begin
      job = new_job($sformatf("cap_%0d", length), length, length, 64, 0, 0);
      letters(job.cols, 0);
      letters(job.rows, 0);
      expect_hand(job, 0, 0, 0);
      plan.push_back(job);
    end

    // A longer query on the columns, D = 10 below, at and one above E
    for (int limit = 12; limit >= 9; limit--) begin
      if (limit == 11) continue;
      job = new_job($sformatf("longer_query_limit_%0d", limit), 50, 40, 64, 0, limit);
      letters(job.cols, 0);
      job.cols[19] = 1;
      letters(job.rows, 0);
      expect_hand(job, limit < 10, 0, 10);
      plan.push_back(job);
    end

    // One row, D = 19
    job = new_job("one_row", 20, 1, 64, 0, 19);
    letters(job.cols, 0);
    letters(job.rows, 0);
    expect_hand(job, 0, 0, 19);
    plan.push_back(job);

    // Single residues
    for (int variant = 0; variant < 3; variant++) begin
      job = new_job(variant == 0 ? "single_mismatch_filtered" :
                    variant == 1 ? "single_mismatch_passed" : "single_match", 1, 1, 64, 0,
                    variant == 1);
      job.cols[0] = 2;
      job.rows[0] = variant == 2 ? 2 : 1;
      expect_hand(job, variant == 0, 0, variant == 2 ? 0 : 1);
      plan.push_back(job);
    end

    // Early stop, and bad residues needed before and after the count passes E
    for (int variant = 0; variant < 3; variant++) begin
      job = new_job(variant == 0 ? "early_stop" : variant == 1 ? "bad_before_limit" :
                    "bad_after_limit", 40, 40, 64, 0, 3);
      letters(job.cols, 0);
      for (int k = 3; k < 40; k += 4) job.cols[k] = 1;
      letters(job.rows, 0);
      if (variant == 1) job.col_bad = 19;
      if (variant == 2) job.col_bad = 29;
      if (variant == 1) expect_hand(job, 0, 1, 1);
      else expect_hand(job, 1, 0, 4);
      plan.push_back(job);
    end

    // Runs ended by the band edge
    job = new_job("band_edge", 80, 40, 64, 0, 40);
    letters(job.cols, 0);
    letters(job.rows, 1);
    for (int k = 34; k < 40; k++) job.rows[k] = 0;
    expect_hand(job, 0, 0, 40);
    plan.push_back(job);

    // Protein symbols, one of each
    job = new_job("protein_identity", 32, 32, 64, 1, 0);
    foreach (job.cols[k]) job.cols[k] = k;
    foreach (job.rows[k]) job.rows[k] = k;
    expect_hand(job, 0, 0, 0);
    plan.push_back(job);
    wide_from = plan.size();

    // The same cases at the wider bands, checked against the model only
    for (int w = 128; w <= 256; w *= 2) begin
      for (int k = 0; k < wide_from; k++) begin
        job = new_job($sformatf("%s_w%0d", plan[k].name, w), plan[k].long_len,
                      plan[k].short_len, w, plan[k].alphabet, plan[k].limit);
        job.cols = plan[k].cols;
        job.rows = plan[k].rows;
        job.col_bad = plan[k].col_bad;
        job.row_bad = plan[k].row_bad;
        plan.push_back(job);
      end
    end

    // Every first bad column and row of one related pair
    base = new_job("bad_sweep", 200, 180, 64, 0, 65535);
    base.cols = random_symbols(200, 0);
    base.rows = related_copy(base.cols, 0, 20, 180);
    base.short_len = base.rows.size();
    for (int w = 64; w <= 256; w *= 2)
      for (int k = 0; k < base.long_len + base.short_len; k += w == 64 ? 1 : 3) begin
        job = new_job($sformatf("bad_sweep_w%0d_%s%0d", w, k < base.long_len ? "column" : "row",
                                k < base.long_len ? k : k - base.long_len), base.long_len,
                      base.short_len, w, 0, 65535);
        job.cols = base.cols;
        job.rows = base.rows;
        if (k < base.long_len) job.col_bad = k;
        else job.row_bad = k - base.long_len;
        plan.push_back(job);
      end

    // Longest DNA jobs, whose length encodes as 16'h8000, and a single row under them
    for (int w = 64; w <= 256; w *= 2) begin
      job = new_job($sformatf("longest_w%0d", w), SCREEN_MAX, SCREEN_MAX - 700, w, 0, 65535);
      job.cols = random_symbols(SCREEN_MAX, 0);
      job.rows = related_copy(job.cols, 0, 5, SCREEN_MAX - 700);
      job.short_len = job.rows.size();
      plan.push_back(job);
    end
    job = new_job("longest_one_row", SCREEN_MAX, 1, 64, 0, 65535);
    job.cols = random_symbols(SCREEN_MAX, 0);
    job.rows[0] = 0;
    plan.push_back(job);

    // The largest length difference, filtered at once
    job = new_job("widest_at_once", SCREEN_MAX, 1, 256, 0, 0);
    job.cols = random_symbols(SCREEN_MAX, 0);
    job.rows[0] = 0;
    expect_hand(job, 1, 0, SCREEN_MAX - 1);
    plan.push_back(job);

    // Identical protein sequences of the longest length, every stop at the cap
    job = new_job("longest_identical_protein", PROTEIN_MAX, PROTEIN_MAX, 128, 1, 0);
    job.cols = random_symbols(PROTEIN_MAX, 1);
    job.rows = job.cols;
    expect_hand(job, 0, 0, 0);
    plan.push_back(job);
    foreach (plan[k]) begin
      model_job(plan[k]);
      if (plan[k].hand_known) hand_total++;
    end
  endfunction

  // Long related DNA job per width, streams that never stall
  function automatic void add_rate(int width);
    pf_job job = new_job($sformatf("rate_w%0d", width), 16384, 16384, width, 0, 65535);
    job.cols = random_symbols(16384, 0);
    job.rows = job.cols;
    for (int k = 0; k < 160; k++) job.rows[pick.below(16384)] = pick.below(4);
    job.measure = 1'b1;
    model_job(job);
    plan.push_back(job);
  endfunction

  // Transfer g of a stream: symbols, then bad lanes
  function automatic logic [4*SYM_W-1:0] lanes_of(int symbols[], int length, int g);
    logic [4*SYM_W-1:0] value;
    for (int n = 0; n < 4; n++) begin
      int k = 4 * g + n;
      value[SYM_W*n+:SYM_W] = k < length ? symbols[k] : timing.below(32);
      if (k < length && active.alphabet == 0) value[SYM_W*n+2+:SYM_W-2] = timing.below(8);
    end
    return value;
  endfunction

  // Residues after the first bad one may or may not be bad, and lanes past the end are noise
  function automatic logic [3:0] bad_of(int first_bad, int length, int g);
    logic [3:0] value;
    for (int n = 0; n < 4; n++) begin
      int k = 4 * g + n;
      if (k >= length) value[n] = timing.chance(50);
      else if (first_bad == NONE || k < first_bad) value[n] = 1'b0;
      else if (k == first_bad) value[n] = 1'b1;
      else value[n] = timing.chance(50);
    end
    return value;
  endfunction

  // Verdict of the active job
  function automatic void take_verdict();
    pf_job job = active;
    string seen = $sformatf("filtered %0d incomplete %0d B %0d", verdict_filtered,
                            verdict_incomplete, verdict_bound);
    string expected = $sformatf("filtered %0d incomplete %0d B %0d", job.model_filtered,
                                job.model_incomplete, job.model_bound);
    if (verdict_filtered !== job.model_filtered[0] ||
        verdict_incomplete !== job.model_incomplete[0] ||
        verdict_bound !== job.model_bound[BOUND_W-1:0])
      fail(job, "verdict", expected, seen);
    if (job.hand_known) hand_checked++;
    if (job.at_once()) filtered_at_once++;
    else if (job.model_filtered) filtered_early++;
    else if (job.model_incomplete) passed_incomplete++;
    else passed_complete++;
    finished++;
    active = null;
    started = 1'b0;
    idle_check = 1'b1;
    last_progress = cycle;
    if (progress_every > 0 && finished % progress_every == 0)
      $display("tb_prefilter: %0d jobs done, %0d aborted, cycle %0d", finished, aborted, cycle);
  endfunction

  // Rate of a measured job, from the start handshake to the first cycle of its verdict
  function automatic void note_rate(pf_job job);
    int slot = job.width == 64 ? 0 : job.width == 128 ? 1 : 2;
    real target = 256.0 / job.width;
    real rate = real'(job.long_len) / real'(verdict_cycle - start_cycle);
    rate_seen[slot] = rate;
    rate_done[slot] = 1'b1;
    $display("tb_prefilter: rate W=%0d: %0d columns in %0d cycles, %0.3f columns per cycle, target %0.3f",
             job.width, job.long_len, verdict_cycle - start_cycle, rate, target);
    if (rate < RATE_SHARE * target)
      fail(job, "rate", $sformatf("at least %0.3f columns per cycle", RATE_SHARE * target),
           $sformatf("%0.3f", rate));
  endfunction

  // One clock edge: handshakes of the cycle that ends, checks, then the next cycle's inputs
  task automatic step();
    bit start_fire = start_valid && start_ready;
    bit long_fire = long_valid && long_ready;
    bit short_fire = short_valid && short_ready;
    bit verdict_fire = verdict_valid && verdict_ready;
    bit abort_fire = abort;
    pf_job job = active;
    logic [BOUND_W+1:0] verdict_now = {verdict_filtered, verdict_incomplete, verdict_bound};

    cycle++;

    // Idle after a verdict or an abort
    if (idle_check) begin
      if (start_ready !== 1'b1) fail(null, "start_ready_o after the job ended", "1", $sformatf("%b", start_ready));
      if (verdict_valid !== 1'b0) fail(null, "verdict_valid_o after the job ended", "0", "1");
      idle_check = 1'b0;
    end

    // Verdict only for a started job, and held until taken
    if (verdict_valid === 1'b1 && !(job != null && started))
      fail(job, "verdict_valid_o", "low with no job started", "high");
    if (verdict_waiting && !abort_fire) begin
      if (verdict_valid !== 1'b1) fail(job, "verdict_valid_o held until taken", "1", "0");
      else if (verdict_now !== verdict_held)
        fail(job, "verdict held until taken", $sformatf("%h", verdict_held), $sformatf("%h", verdict_now));
    end
    verdict_waiting = verdict_valid === 1'b1 && !verdict_ready && !abort_fire;
    verdict_held = verdict_now;

    // Streams of the job in the unit
    if (job != null && started && !abort_fire) begin
      if (verdict_valid === 1'b1 && verdict_cycle < 0) begin
        verdict_cycle = cycle;
        if (job.at_once() && cycle - start_cycle > worst_at_once) worst_at_once = cycle - start_cycle;
        if (job.at_once() && cycle - start_cycle > AT_ONCE_CYCLES)
          fail(job, "verdict of a job filtered at once", $sformatf("within %0d cycles", AT_ONCE_CYCLES),
               $sformatf("%0d cycles", cycle - start_cycle));
      end
      if ((job.at_once() || verdict_valid === 1'b1) && want !== 1'b0)
        fail(job, "want_o", "low", $sformatf("%b", want));
      if (job.at_once() && (long_fire || short_fire))
        fail(job, "stream transfer of a job filtered at once", "none", long_fire ? "column" : "row");
      if (long_fire) long_taken++;
      if (short_fire) short_taken++;
      if (long_fire || short_fire) last_progress = cycle;
    end

    // Abort drops the job
    if (abort_fire) begin
      aborted++;
      active = null;
      started = 1'b0;
      aborting = 1'b0;
      idle_check = 1'b1;
      last_progress = cycle;
      job = null;
    end

    // Verdict taken
    if (verdict_fire && !abort_fire && job != null && started) begin
      if (job.measure) note_rate(job);
      take_verdict();
      job = null;
    end

    // Start taken
    if (start_fire) begin
      if (job != null) fail(job, "start while a job is in the unit", "start_ready_o low", "taken");
      active = plan[next_job];
      next_job++;
      started = 1'b1;
      start_cycle = cycle;
      verdict_cycle = -1;
      long_taken = 0;
      short_taken = 0;
      long_total = (active.long_len + 3) / 4;
      short_total = (active.short_len + 3) / 4;
      gap_left = pick.below(4);
      last_progress = cycle;
    end
    job = active;

    // Next start
    abort <= 1'b0;
    if (job == null && next_job < plan.size()) begin
      if (start_valid && !start_fire) begin
        // Hold the offer
      end else if (gap_left > 0) begin
        gap_left--;
        start_valid <= 1'b0;
      end else begin
        offer_start(plan[next_job]);
      end
    end else begin
      start_valid <= 1'b0;
      start_band <= timing.below(3);
      start_alpha <= timing.below(2);
      start_long_len <= timing.below(65536);
      start_short_len <= timing.below(65536);
      start_limit <= timing.below(65536);
    end

    // Reset in mid-walk, or while the verdict waits, drops the job like an abort
    if (job != null && started &&
        (job.reset_shown ? verdict_valid === 1'b1 && verdict_cycle < cycle :
                           job.reset_after != NONE && cycle - start_cycle >= job.reset_after)) begin
      resets++;
      reset_left = job.reset_cycles != NONE ? job.reset_cycles : timing.range(1, 3);
      rst_n <= 1'b0;
      verdict_waiting = 1'b0;
      last_progress = cycle;

      // Offer every handshake through the reset, or none
      if (reset_offers) begin
        if (job.reset_shown) resets_shown[reset_left]++;
        else if (want === 1'b1 && verdict_valid !== 1'b1) resets_walking[reset_left]++;
        offer_stream(1'b1, long_fire, job);
        offer_stream(1'b0, short_fire, job);
        verdict_ready <= 1'b1;
        if (next_job < plan.size()) offer_start(plan[next_job]);
      end else begin
        start_valid <= 1'b0;
        long_valid <= 1'b0;
        short_valid <= 1'b0;
        verdict_ready <= 1'b0;
      end
      active = null;
      started = 1'b0;
      return;
    end

    // Abort in mid-walk in a cycle that cannot take the verdict, or while the verdict waits
    if (job != null && started && job.abort_after != NONE && !aborting &&
        (job.abort_shown ? verdict_valid === 1'b1 && verdict_cycle < cycle :
                           cycle - start_cycle >= job.abort_after && verdict_valid !== 1'b1)) begin
      if (job.abort_shown) aborted_shown++;
      aborting = 1'b1;
      abort <= 1'b1;
      long_valid <= 1'b0;
      short_valid <= 1'b0;
      verdict_ready <= 1'b0;
      return;
    end

    // Streams hold each transfer until taken
    // An offer still held from a reset belongs to the dropped job, so a new job replaces it.
    if (job != null && started) begin
      drive_stream(1'b1, long_fire || start_fire, job);
      drive_stream(1'b0, short_fire || start_fire, job);
      verdict_ready <= job.abort_shown || job.reset_shown ? 1'b0 : timing.below(100) < ready_pct;
    end else begin
      long_valid <= 1'b0;
      short_valid <= 1'b0;
      verdict_ready <= timing.chance(50);
    end
  endtask

  task automatic drive_stream(bit columns, bit fired, pf_job job);
    bit valid_now = columns ? long_valid : short_valid;
    int taken = columns ? long_taken : short_taken;
    int total = columns ? long_total : short_total;
    int gap = columns ? (column_gap_pct == NONE ? gap_pct : column_gap_pct) :
                        (row_gap_pct == NONE ? gap_pct : row_gap_pct);
    if (valid_now && !fired) return;
    if (taken >= total || timing.below(100) < gap || (follow_want && want !== 1'b1)) begin
      if (columns) long_valid <= 1'b0;
      else short_valid <= 1'b0;
      return;
    end
    offer_stream(columns, fired, job);
  endtask

  // Offer the start of a job
  task automatic offer_start(pf_job next);
    start_valid <= 1'b1;
    start_band <= band_code(next.width);
    start_alpha <= next.alphabet[0];
    start_long_len <= next.long_len[COORD_W-1:0];
    start_short_len <= next.short_len[COORD_W-1:0];
    start_limit <= next.limit[LIMIT_W-1:0];
  endtask

  // Hold a transfer not yet taken, or offer the next one, past the end included
  task automatic offer_stream(bit columns, bit fired, pf_job job);
    bit valid_now = columns ? long_valid : short_valid;
    int taken = columns ? long_taken : short_taken;
    if (valid_now && !fired) return;
    if (columns) begin
      long_valid <= 1'b1;
      long_sym <= lanes_of(job.cols, job.long_len, taken);
      long_bad <= bad_of(job.col_bad, job.long_len, taken);
    end else begin
      short_valid <= 1'b1;
      short_sym <= lanes_of(job.rows, job.short_len, taken);
      short_bad <= bad_of(job.row_bad, job.short_len, taken);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) step();
    else if (reset_left > 0) begin
      cycle++;

      // Nothing moves while the reset is asserted
      if (start_valid && start_ready === 1'b1) fail(null, "start during reset", "none", "taken");
      if (long_valid && long_ready === 1'b1) fail(null, "column transfer during reset", "none", "taken");
      if (short_valid && short_ready === 1'b1) fail(null, "row transfer during reset", "none", "taken");
      if (verdict_ready && verdict_valid === 1'b1) fail(null, "verdict during reset", "none", "taken");
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        idle_check = 1'b1;
      end
    end
  end

  function automatic void require(bit condition, string what);
    if (!condition) fail(null, "cover", what, "not reached");
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "prefilter_random";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = {"seed_", test_name};
    void'($value$plusargs("jobs=%d", job_count));
    void'($value$plusargs("width=%d", width_setting));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("column_gap=%d", column_gap_pct));
    void'($value$plusargs("follow_want=%d", follow_want));
    void'($value$plusargs("row_gap=%d", row_gap_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("abort=%d", abort_pct));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("progress=%d", progress_every));
    pick = new(seed_of(seed_name));
    timing = new(seed_of({seed_name, "_timing"}));

    case (test_name)
      "prefilter_random": for (int k = 0; k < job_count; k++) add_random(width_setting, 1'b1);
      "prefilter_abort": begin
        abort_pct = 50;
        shown_pct = 20;
        for (int k = 0; k < job_count; k++) add_random(64 << (k % 3), 1'b1);
      end
      "prefilter_abort_waiting": begin
        abort_pct = 40;
        shown_pct = 100;
        for (int k = 0; k < job_count; k++) add_random(64 << (k % 3), 1'b1);
      end
      "prefilter_reset": begin
        reset_pct = 40;
        for (int k = 0; k < job_count; k++) add_random(64 << (k % 3), 1'b0);
      end
      "prefilter_reset_short": begin
        reset_offers = 1'b1;
        add_reset_short();
      end
      "prefilter_directed": add_directed();
      "prefilter_rate": begin
        gap_pct = 0;
        ready_pct = 100;
        for (int w = 64; w <= 256; w *= 2) add_rate(w);
      end
      default: finish_fail({"unknown test ", test_name});
    endcase
    $display("tb_prefilter: test %s, seed %s, %0d jobs, stream gaps %0d%%, verdict ready %0d%%, aborts %0d%%",
             test_name, seed_name, plan.size(), gap_pct, ready_pct, abort_pct);

    // Reset, then run the plan
    repeat (3 + timing.below(4)) @(posedge clk);
    rst_n <= 1'b1;
    last_progress = 0;
    while (next_job < plan.size() || active != null) begin
      @(posedge clk);
      if (cycle - last_progress > watchdog_cycles)
        finish_fail($sformatf("no progress for %0d cycles: job %s, %0d of %0d column and %0d of %0d row transfers taken",
                              watchdog_cycles, active == null ? "none" : active.describe(), long_taken,
                              long_total, short_taken, short_total));
    end
    repeat (4) @(posedge clk);

    $display("tb_prefilter: %0d resets in mid-walk, %0d aborts of a waiting verdict", resets, aborted_shown);
    $display("tb_prefilter: %0d jobs done, %0d aborted: %0d filtered at once (slowest %0d cycles), %0d filtered early, %0d passed, %0d passed incomplete, %0d checked against hand values",
             finished, aborted, filtered_at_once, worst_at_once, filtered_early, passed_complete,
             passed_incomplete, hand_checked);
    if (test_name == "prefilter_random") begin
      require(filtered_at_once > 0, "a job filtered at once");
      require(filtered_early > 0, "a job filtered early");
      require(passed_complete > 0, "a passed job");
      require(passed_incomplete > 0, "a passed incomplete job");
      require(aborted > 0, "an abort");
    end
    if (test_name == "prefilter_abort") require(aborted >= job_count / 4, "aborts in mid-walk");
    if (test_name == "prefilter_abort_waiting") require(aborted_shown >= job_count / 6, "aborts of a waiting verdict");
    if (test_name == "prefilter_reset") require(resets >= job_count / 8, "resets in mid-walk");
    if (test_name == "prefilter_reset_short")
      for (int length = 1; length <= 3; length++) begin
        $display("tb_prefilter: resets of %0d cycles: %0d in mid-walk, %0d with the verdict waiting",
                 length, resets_walking[length], resets_shown[length]);
        require(resets_walking[length] == 3, $sformatf("a reset of %0d cycles in mid-walk at every width", length));
        require(resets_shown[length] == 3, $sformatf("a reset of %0d cycles with the verdict waiting at every width", length));
      end
    if (test_name == "prefilter_directed") require(hand_checked == hand_total && hand_total > 0, "every hand-derived case");
    if (test_name == "prefilter_rate")
      for (int k = 0; k < 3; k++) require(rate_done[k], "rate measured at every width");
    if (errors != 0) finish_fail("mismatches");
    $display("tb_prefilter: PASS test=%s seed=%s", test_name, seed_name);
    $finish;
  end

endmodule
