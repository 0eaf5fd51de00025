// Prefilter target tests

  localparam int SCREEN_UTIL_TARGET = 85;
  localparam int SCREEN_DIAGONALS = 64;
  localparam int SCREEN_GROUP_COLUMNS = 4;
  localparam int SCREEN_RUN_CAP = 16;
  localparam int SCREEN_RATE_SLACK = 4;
  localparam int SCREEN_READY_MARGIN = 32;
  localparam int SCREEN_NO_LIMIT = 65535;
  localparam int RATE_SHORT_PREFIX = 1024;
  localparam int RATE_LONG_PREFIX = 9216;
  localparam int RATE_TAIL = 256;

  // Limit written into each screened descriptor, by queue and descriptor index
  int screen_limits[int];

  function automatic int screen_key(job_item job);
    return job.queue * 65536 + job.index % 65536;
  endfunction

  function automatic bit screen_filtered(job_item job);
    return job.expect_record[`RDS_CPL_FILTERED];
  endfunction

  function automatic longint screen_bound_of(job_item job);
    return longint'(job.expect_record[`RDS_CPL_BOUND]);
  endfunction

  function automatic int longer_length(job_item job);
    return job.m > job.n ? job.m : job.n;
  endfunction

  // Set SCREEN and LIMIT in the descriptor in memory, which the model reads too
  function automatic void mark_screened(job_item job, int limit);
    longint unsigned slot = sw.desc_slot(job.queue, job.index);
    job.desc[`RDS_DESC_SCREEN] = 1'b1;
    job.desc[`RDS_DESC_LIMIT] = limit[15:0];
    memory.write_byte(slot, job.desc[7:0]);
    memory.write_byte(slot + 44, job.desc[359:352]);
    memory.write_byte(slot + 45, job.desc[367:360]);
    screen_limits[screen_key(job)] = limit;
  endfunction

  // Take a ring slot for a screened job and ask the model for its record
  task automatic enqueue_screened(job_item job, int limit);
    sw.enqueue(job, 1'b1);
    mark_screened(job, limit);
    sw.expect_job(job);
    if (!job.expect_record[`RDS_CPL_SCREENED])
      record_error($sformatf("the model does not screen %s with LIMIT %0d", job.describe(), limit));
  endtask

  // Screen again with a new limit before the doorbell
  function automatic void rescreen(job_item job, int limit);
    mark_screened(job, limit);
    sw.expect_job(job);
  endfunction

  function automatic string verdict_text(job_item job);
    return $sformatf("FILTERED %0d INCOMPLETE %0d BOUND %0d",
                     job.expect_record[`RDS_CPL_FILTERED], job.expect_record[`RDS_CPL_INCOMPLETE],
                     screen_bound_of(job));
  endfunction

  // Residue of a row or column as the walk compares it, and whether it is bad
  function automatic int walk_residue(job_item job, bit on_query, int position, output bit bad);
    int start = on_query ? job.query_start : job.target_start;
    int window = on_query ? job.query_window : job.target_window;
    int index = start + position - 1;
    longint unsigned addr = residue_address(job, on_query, position);
    byte unsigned value = memory.read_byte(addr);
    bad = index >= window || memory.read_fails(addr & ~64'hF);
    if (job.alphabet) return int'(value & 8'h1F);
    return int'((value >> (2 * (index % 4))) & 8'h3);
  endfunction

  // The walk of the bound, run here on the job's memory image to place its last column
  typedef struct {
    bit filtered;
    bit incomplete;
    int bound;
    int count;
    int last_column;
  } screen_walk_t;

  function automatic screen_walk_t screen_walk(job_item job, int limit);
    screen_walk_t result = '{default: 0};
    bit query_columns = job.m > job.n;
    int long_length = query_columns ? job.m : job.n;
    int short_length = query_columns ? job.n : job.m;
    int difference = long_length - short_length;
    int half = (SCREEN_DIAGONALS << job.band) / 2;
    int column[];
    int row[];
    int shift[];
    int first_bad_column = long_length + 1;
    int first_bad_row = short_length + 1;
    int accumulator = 0;
    int p = 1;
    int count = 0;
    bit bad;

    // Filtered at once on the length difference
    if (difference > limit) begin
      result.filtered = 1'b1;
      result.bound = difference;
      return result;
    end

    // Residues, bad marks and the band shift of each column
    column = new[long_length + 1];
    row = new[short_length + 1];
    shift = new[long_length + 1];
    for (int j = 1; j <= long_length; j++) begin
      column[j] = walk_residue(job, query_columns, j, bad);
      if (bad && first_bad_column > long_length) first_bad_column = j;
    end
    for (int i = 1; i <= short_length; i++) begin
      row[i] = walk_residue(job, !query_columns, i, bad);
      if (bad && first_bad_row > short_length) first_bad_row = i;
    end
    shift[0] = 0;
    for (int j = 1; j <= long_length; j++) begin
      accumulator += difference;
      shift[j] = shift[j-1];
      if (accumulator >= long_length) begin
        accumulator -= long_length;
        shift[j]++;
      end
    end

    // Stops
    while (p <= long_length) begin
      int last = p + SCREEN_RUN_CAP - 1 > long_length ? long_length : p + SCREEN_RUN_CAP - 1;
      int top = last - shift[last] + half;
      int best = 0;
      if (top > short_length) top = short_length;
      if (first_bad_column <= last || first_bad_row <= top) begin
        result.incomplete = 1'b1;
        break;
      end
      for (int k = shift[p] - half; k <= shift[p] + half - 1; k++) begin
        int run = 0;
        for (int j = p; j <= last; j++) begin
          int i = j - k;
          if (k < shift[j] - half || k > shift[j] + half - 1 || i < 1 || i > short_length ||
              column[j] != row[i])
            break;
          run++;
        end
        if (run > best) best = run;
      end
      if (p + best > long_length) break;
      if (best == SCREEN_RUN_CAP) begin
        p += SCREEN_RUN_CAP;
      end else begin
        p += best + 1;
        count++;
        if (count > limit) begin
          result.filtered = 1'b1;
          result.bound = limit + 1;
          result.count = count;
          result.last_column = p - 1;
          return result;
        end
      end
    end
    result.count = count;
    result.bound = count > difference ? count : difference;
    result.last_column = p - 1 > long_length ? long_length : p - 1;
    return result;
  endfunction

  // Compare the model's outcome with the walk run here
  function automatic void compare_walk(job_item job, screen_walk_t walk);
    if (walk.filtered != job.expect_record[`RDS_CPL_FILTERED] ||
        walk.incomplete != job.expect_record[`RDS_CPL_INCOMPLETE] ||
        longint'(walk.bound) != screen_bound_of(job))
      record_error($sformatf("%s: the model gives %s, the walk here FILTERED %0d INCOMPLETE %0d BOUND %0d",
                             job.describe(), verdict_text(job), walk.filtered, walk.incomplete,
                             walk.bound));
  endfunction

  // Screening fields of every record still in its slot, and of the model for screened jobs
  function automatic void check_screen_fields(string phase);
    int compared = 0;
    int reused = 0;
    for (int q = 0; q < QUEUES; q++)
    for (int k = 0; k < sw.finished[q].size(); k++) begin
      job_item job = sw.finished[q][k];
      longint unsigned slot = sw.cpl_slot(job.queue, job.seq);
      logic [`RDS_CPL_W-1:0] seen;
      logic [`RDS_CPL_W-1:0] expected = job.expect_record;
      for (int b = 0; b < 64; b++) seen[8*b+:8] = memory.read_byte(slot + b);
      if (screen_limits.exists(screen_key(job)) && !expected[`RDS_CPL_SCREENED])
        record_error($sformatf("%s: the model gives SCREENED 0 for a screened job", phase));
      if (seen[`RDS_CPL_SEQ] != job.seq[15:0]) begin
        reused++;
        continue;
      end
      compared++;
      if (seen[`RDS_CPL_FILTERED] != expected[`RDS_CPL_FILTERED])
        report.mismatch(job, "FILTERED", expected[`RDS_CPL_FILTERED], seen[`RDS_CPL_FILTERED]);
      if (seen[`RDS_CPL_SCREENED] != expected[`RDS_CPL_SCREENED])
        report.mismatch(job, "SCREENED", expected[`RDS_CPL_SCREENED], seen[`RDS_CPL_SCREENED]);
      if (seen[`RDS_CPL_INCOMPLETE] != expected[`RDS_CPL_INCOMPLETE])
        report.mismatch(job, "INCOMPLETE", expected[`RDS_CPL_INCOMPLETE],
                        seen[`RDS_CPL_INCOMPLETE]);
      if (seen[`RDS_CPL_BOUND] != expected[`RDS_CPL_BOUND])
        report.mismatch(job, "BOUND", longint'(expected[`RDS_CPL_BOUND]),
                        longint'(seen[`RDS_CPL_BOUND]));
    end
    $display("tb_top: %s: screening fields of %0d records compared, %0d slots reused", phase,
             compared, reused);
  endfunction

  // STAT_SCREENED and STAT_FILTERED against the records made visible
  task automatic check_screen_statistics(string phase);
    logic [31:0] value;
    int screened = 0;
    int filtered = 0;
    for (int q = 0; q < QUEUES; q++)
    for (int k = 0; k < sw.finished[q].size(); k++) begin
      screened += int'(sw.finished[q][k].expect_record[`RDS_CPL_SCREENED]);
      filtered += int'(sw.finished[q][k].expect_record[`RDS_CPL_FILTERED]);
    end
    sw.bus.read(`RDS_REG_STAT_SCREENED, value);
    $display("tb_top: %s: STAT_SCREENED %0d, %0d screened records", phase, value, screened);
    if (value != screened)
      record_error($sformatf("%s: STAT_SCREENED %0d, %0d screened records seen", phase, value,
                             screened));
    sw.bus.read(`RDS_REG_STAT_FILTERED, value);
    $display("tb_top: %s: STAT_FILTERED %0d, %0d filtered records", phase, value, filtered);
    if (value != filtered)
      record_error($sformatf("%s: STAT_FILTERED %0d, %0d filtered records seen", phase, value,
                             filtered));
  endtask

  // Unrelated pair of given lengths
  function automatic job_item unrelated_job(int queue_id, string name, int alphabet, int m, int n);
    int query[];
    int target[];
    random_sequence(rng, alphabet, m, query);
    random_sequence(rng, alphabet, n, target);
    return sw.make_job(queue_id, name, `RDS_MODE_GLOBAL, alphabet, alphabet, query, target);
  endfunction

  // Walk rate

  // The walk of the prefilter of array 0, from its first stream transfer to its verdict. These
  // are names inside the feeder, because the ports place a walk only to within the order in which
  // the memory returns the slot's and the screening reads.
  longint walk_first_transfer = -1;
  longint walk_verdict = -1;
  longint walk_starved = 0;
  longint walk_start = -1;
  bit walk_open = 1'b0;
  string walk_history[$];

`ifndef RDS_GATE_LEVEL
  always @(posedge clk) begin
    logic [1:0] valid;
    logic [1:0] ready;
    if (rst_n) begin
      valid = dut.g_feeder[0].u_feeder.u_screen.sym_valid;
      ready = dut.g_feeder[0].u_feeder.u_screen.sym_ready;
      if (dut.g_feeder[0].u_feeder.u_screen.start_take) begin
        walk_start = axil.cycle;
        walk_open = 1'b1;
        walk_first_transfer = -1;
        walk_verdict = -1;
        walk_starved = 0;
      end else if (walk_open) begin
        if (walk_first_transfer < 0 && (valid & ready) != 2'b00) walk_first_transfer = axil.cycle;
        if (walk_first_transfer >= 0 && (ready & ~valid) != 2'b00) walk_starved++;
        if (dut.g_feeder[0].u_feeder.u_screen.pf_verdict_valid) begin
          walk_verdict = axil.cycle;
          walk_open = 1'b0;
          walk_history.push_back($sformatf("start %0d, first transfer %0d, verdict %0d",
                                           walk_start, walk_first_transfer, walk_verdict));
        end
      end
    end
  end
`endif

  // DNA residues at the start of a fresh 4 KiB page, so that every timed walk reads its
  // sequences in bursts of the same places and sizes
  function automatic void place_on_page(input int symbols[], output longint unsigned base,
                                        output int window);
    int count = symbols.size();
    longint unsigned bytes = window_bytes(0, count);
    base = (sw.sequence_next + 64'hFFF) & ~64'hFFF;
    sw.sequence_next = base + bytes + 64;
    for (longint unsigned k = 0; k < bytes; k++) begin
      byte unsigned value = 0;
      for (int slot = 0; slot < 4; slot++) begin
        int index = 4 * int'(k) + slot;
        int symbol = index < count ? symbols[index] : 0;
        value[2*slot+:2] = 2'(symbol);
      end
      memory.write_byte(base + k, value);
    end
    memory.mark_readable(base, bytes);
    window = count;
  endfunction

  // DNA pair that matches with sparse substitutions for a prefix of columns, then ends in the
  // unrelated tail of its width, in which the walk is filtered
  function automatic job_item rate_job(string name, int band, int prefix, input int tail_query[],
                                       input int tail_target[]);
    int query[];
    int target[];
    int length = prefix + tail_query.size();
    job_item job = new();
    random_sequence(rng, 0, length, query);
    target = new[length];
    for (int j = 0; j < length; j++) begin
      if (j >= prefix) begin
        query[j] = tail_query[j-prefix];
        target[j] = tail_target[j-prefix];
      end else begin
        target[j] = rng.chance(3) ? (query[j] + 1 + rng.below(3)) % 4 : query[j];
      end
    end
    job.name = name;
    job.queue = 0;
    job.mode = `RDS_MODE_GLOBAL;
    job.alphabet = 0;
    job.set = 0;
    job.band = band;
    job.tag = rng.below(65536);
    job.m = query.size();
    job.n = target.size();
    place_on_page(query, job.query_base, job.query_window);
    place_on_page(target, job.target_base, job.target_window);
    return job;
  endfunction

  // Time one filtered walk inside the feeder, and give its last column
  task automatic rate_case(int width, int prefix, input int tail_query[], input int tail_target[],
                           output longint cycles, output int columns);
    job_item job = rate_job($sformatf("rate_%0d_%0d", width, prefix), band_code(width), prefix,
                            tail_query, tail_target);
    screen_walk_t walk;
    longint busy_before;
    longint busy_after;
    longint port_cycles;
    int limit;

    // Place the filter in the tail
    walk = screen_walk(job, SCREEN_NO_LIMIT);
    limit = walk.count - 20;
    walk = screen_walk(job, limit);
    if (!walk.filtered || walk.last_column <= prefix)
      record_error($sformatf("%s: LIMIT %0d does not filter it in the tail (last column %0d)",
                             job.describe(), limit, walk.last_column));
    read_busy(0, busy_before);
    enqueue_screened(job, limit);
    compare_walk(job, walk);
    watch_job(job);
    sw.doorbell(0);
    sw.drain(job.name);
    show_stream_reads(job);
    unwatch_all();

    // Time the walk inside the feeder, and between the ports for comparison
    port_cycles = memory.write_issued[sw.cpl_slot(0, job.seq)] -
        memory.read_done[sw.desc_slot(0, job.index)];
    cycles = walk_verdict - walk_first_transfer;
    columns = walk.last_column;
    read_busy(0, busy_after);
    $display("tb_top: %s: LIMIT %0d, filtered after column %0d, %0d cycles from the first stream transfer to the verdict (%0d with a stream empty), %0d from the descriptor to the record",
             job.describe(), limit, columns, cycles, walk_starved, port_cycles);
    if (walk_first_transfer < 0 || walk_verdict < 0)
      record_error($sformatf("%s: the walk of array 0's prefilter was not seen", job.describe()));
    if (busy_after != busy_before)
      record_error($sformatf("%s: STAT_BUSY[0] rose %0d for a filtered job", job.describe(),
                             busy_after - busy_before));
  endtask

  // Read bursts of a job's sequences: how many, how long, and how many were open at once
  function automatic void show_stream_reads(job_item job);
    int bursts = 0;
    int beats = 0;
    int widest = 0;
    longint first_issue = -1;
    longint last_done = -1;
    foreach (read_bursts[k]) begin
      int open = 0;
      bursts++;
      beats += read_bursts[k].beats;
      if (first_issue < 0 || read_bursts[k].issued < first_issue) first_issue = read_bursts[k].issued;
      if (read_bursts[k].done > last_done) last_done = read_bursts[k].done;
      foreach (read_bursts[other])
      if (read_bursts[other].issued <= read_bursts[k].issued &&
          (read_bursts[other].done < 0 || read_bursts[other].done > read_bursts[k].issued))
        open++;
      if (open > widest) widest = open;
    end
    $display("tb_top: %s: %0d read bursts of its descriptor and sequences, %0d beats, at most %0d open, issued from %0d, last in at %0d",
             job.name, bursts, beats, widest, first_issue, last_done);
  endfunction

  // Two short and two long walks on the group of array 0 at one width
  task automatic rate_round(logic [2:0] code, int width, ref int misses);
    longint short_cycles[2];
    longint long_cycles[2];
    int short_columns[2];
    int long_columns[2];
    real extra_cycles;
    real extra_columns;
    real rate;
    real target = real'(SCREEN_GROUP_COLUMNS * SCREEN_DIAGONALS) / real'(width);
    real allowed;
    string verdict;
    int tail_query[];
    int tail_target[];
    set_partition(code);
    random_sequence(rng, 0, RATE_TAIL, tail_query);
    random_sequence(rng, 0, RATE_TAIL, tail_target);
    for (int k = 0; k < 2; k++) begin
      rate_case(width, RATE_SHORT_PREFIX, tail_query, tail_target, short_cycles[k],
                short_columns[k]);
      rate_case(width, RATE_LONG_PREFIX, tail_query, tail_target, long_cycles[k],
                long_columns[k]);
    end

    // Fixed costs cancel between the two lengths
    extra_cycles = real'(long_cycles[0] + long_cycles[1] - short_cycles[0] - short_cycles[1]) / 2.0;
    extra_columns = real'(long_columns[0] + long_columns[1] - short_columns[0] -
                          short_columns[1]) / 2.0;
    rate = extra_cycles > 0.0 ? extra_columns / extra_cycles : 0.0;
    allowed = extra_columns / target + SCREEN_RATE_SLACK;
    verdict = extra_cycles <= allowed ? "PASS" : "FAIL";
    $display("tb_top: screening rate at W = %0d: %.0f more columns in %.1f more cycles, %.3f columns a cycle (target %.3f) %s",
             width, extra_columns, extra_cycles, rate, target, verdict);
    if (extra_cycles > allowed) begin
      misses++;
      record_error($sformatf("screening rate at W = %0d is %.3f columns a cycle, target %.3f",
                             width, rate, target));
    end
  endtask

  task automatic test_screen_rate();
    int misses = 0;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();
    rate_round(`RDS_PART_4X64, 64, misses);
    rate_round(`RDS_PART_2X128, 128, misses);
    rate_round(`RDS_PART_1X256, 256, misses);
    sw.stop_pollers();
    sw.check_statistics("screening rate");
    check_screen_fields("screening rate");
    check_screen_statistics("screening rate");
    $display("tb_top: screening rate: %0d of 3 widths miss the target", misses);
  endtask

  // Screening load

  // Related DNA pairs of the utilization load as global jobs, each followed on its queue by an
  // unrelated pair of the same lengths, every job screened with a limit of a sixth of its longer
  // sequence
  task automatic test_screen_util(int count);
    int per_queue = (2 * count + ARRAYS - 1) / ARRAYS;
    int ring_log2 = $clog2(per_queue < 2 ? 2 : per_queue);
    int passed = 0;
    int filtered = 0;
    longint window_start = 0;
    longint window_end = -1;
    longint run_start = -1;
    longint run_end = 0;
    real useful_window = 0.0;
    real useful_total = 0.0;
    real window_share;
    real run_share;
    string verdict;
    logic [31:0] busy;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, ring_log2, ring_log2, q);

    // Build every job before the first doorbell
    $display("tb_top: building %0d related and %0d unrelated screened DNA global jobs", count,
             count);
    for (int k = 0; k < count; k++) begin
      int query[];
      int target[];
      int m = rng.range(1000, 6000);
      int low = m - m / 10;
      int high = m + m / 10;
      job_item related;
      job_item unrelated;
      random_sequence(rng, 0, m, query);
      mutate(rng, 0, 10, query, target);
      if (target.size() > high) target = new[high] (target);
      if (target.size() < low) begin
        int grown = target.size();
        target = new[low] (target);
        for (int j = grown; j < low; j++) target[j] = rng.below(4);
      end
      related = sw.make_job(k % ARRAYS, $sformatf("related_%0d", k), `RDS_MODE_GLOBAL, 0, 0, query,
                            target);
      enqueue_screened(related, longer_length(related) / 6);
      unrelated = unrelated_job(k % ARRAYS, $sformatf("unrelated_%0d", k), 0, related.m,
                                related.n);
      enqueue_screened(unrelated, longer_length(unrelated) / 6);
      if (screen_filtered(related))
        record_error($sformatf("the model filters %s (%s)", related.describe(),
                               verdict_text(related)));
      if (!screen_filtered(unrelated))
        record_error($sformatf("the model passes %s (%s)", unrelated.describe(),
                               verdict_text(unrelated)));
    end
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    sw.poll_gap = 64;
    sw.start_pollers();
    sw.drain("screening load");
    sw.stop_pollers();
    sw.check_statistics("screening load");
    check_screen_fields("screening load");
    check_screen_statistics("screening load");

    // Window in which every array has a job waiting or running
    for (int q = 0; q < ARRAYS; q++) begin
      longint last = sw.finished[q][sw.finished[q].size()-1].done_cycle;
      if (sw.first_doorbell[q] > window_start) window_start = sw.first_doorbell[q];
      if (run_start < 0 || sw.first_doorbell[q] < run_start) run_start = sw.first_doorbell[q];
      if (window_end < 0 || last < window_end) window_end = last;
      if (last > run_end) run_end = last;
    end

    // Spread each job's cells over the time since the previous completion on its array
    for (int q = 0; q < ARRAYS; q++) begin
      longint begin_cycle = sw.first_doorbell[q];
      for (int k = 0; k < sw.finished[q].size(); k++) begin
        job_item job = sw.finished[q][k];
        longint end_cycle = job.done_cycle;
        real cells = real'(cpl_field(job.expect_record, CPL_CELLS));
        longint low = begin_cycle > window_start ? begin_cycle : window_start;
        longint high = end_cycle < window_end ? end_cycle : window_end;
        if (screen_filtered(job)) filtered++;
        else passed++;
        useful_total += cells;
        if (end_cycle > begin_cycle && high > low)
          useful_window += cells * real'(high - low) / real'(end_cycle - begin_cycle);
        begin_cycle = end_cycle;
      end
    end
    window_share = 100.0 * useful_window / (real'(ARRAYS * PES) * real'(window_end - window_start));
    run_share = 100.0 * useful_total / (real'(ARRAYS * PES) * real'(run_end - run_start));

    // Cycles of each passed job beyond its anti-diagonals, from the previous completion
    for (int a = 0; a < ARRAYS; a++) begin
      longint previous = sw.first_doorbell[a];
      longint first_extra = -1;
      longint later_extra = 0;
      int later_jobs = 0;
      for (int k = 0; k < sw.finished[a].size(); k++) begin
        job_item job = sw.finished[a][k];
        longint extra = job.done_cycle - previous - (job.m + job.n - 1);
        if (!screen_filtered(job)) begin
          if (first_extra < 0) begin
            first_extra = extra;
          end else begin
            later_extra += extra;
            later_jobs++;
          end
        end
        previous = job.done_cycle;
      end
      sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy);
      $display("tb_top: array %0d: %0d records, STAT_BUSY %0d cycles, first job %0d cycles beyond its anti-diagonals, later jobs %0d on average",
               a, sw.finished[a].size(), busy, first_extra,
               later_jobs > 0 ? later_extra / later_jobs : 0);
    end
    $display("tb_top: screening load: %0d jobs passed, %0d filtered", passed, filtered);
    verdict = window_share >= SCREEN_UTIL_TARGET ? "PASS" : "FAIL";
    $display("tb_top: screening load utilization window cycles %0d to %0d: %.1f%% (target %0d%%) %s, whole run cycles %0d to %0d: %.1f%% (not judged)",
             window_start, window_end, window_share, SCREEN_UTIL_TARGET, verdict, run_start,
             run_end, run_share);
    if (window_share < SCREEN_UTIL_TARGET)
      record_error($sformatf("screening load utilization %.1f%% below the target of %0d%%",
                             window_share, SCREEN_UTIL_TARGET));
  endtask

  // Screening traffic

  // Protein pair that the walk reads far into before it is filtered, or filtered at once
  task automatic enqueue_filtered_protein(job_item template);
    job_item job = new template;
    int limit;
    job.doorbell_cycle = 0;
    job.done_cycle = 0;
    if (job.n - job.m > 8) begin
      enqueue_screened(job, job.n - job.m - 8);
    end else begin
      enqueue_screened(job, SCREEN_NO_LIMIT);
      limit = int'(screen_bound_of(job)) * 9 / 10;
      if (limit >= screen_bound_of(job)) limit = int'(screen_bound_of(job)) - 1;
      rescreen(job, limit < 0 ? 0 : limit);
    end
    if (!screen_filtered(job))
      record_error($sformatf("the model passes %s (%s)", job.describe(), verdict_text(job)));
  endtask

  // Run copies of the global jobs, with or without the filtered jobs between them
  task automatic traffic_pass(job_item plain[$], job_item screened[$], bit with_screening,
                              output longint busy[ARRAYS], output longint elapsed);
    longint busy_start[ARRAYS];
    longint after;
    longint start;
    int next_screened = 0;
    for (int a = 0; a < ARRAYS; a++) read_busy(a, busy_start[a]);
    start = axil.cycle;
    foreach (plain[k]) begin
      job_item job = new plain[k];
      job.doorbell_cycle = 0;
      job.done_cycle = 0;
      sw.enqueue(job);
      while (with_screening && next_screened < screened.size() &&
             screened[next_screened].queue == job.queue) begin
        enqueue_filtered_protein(screened[next_screened]);
        next_screened++;
      end
    end
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    sw.drain(with_screening ? "pass with screening" : "pass without screening");
    elapsed = axil.cycle - start;
    for (int a = 0; a < ARRAYS; a++) begin
      read_busy(a, after);
      busy[a] = after - busy_start[a];
    end
  endtask

  task automatic test_screen_traffic();
    job_item plain[$];
    job_item screened[$];
    longint quiet[ARRAYS];
    longint loud[ARRAYS];
    longint expected[ARRAYS] = '{default: 0};
    longint quiet_cycles;
    longint loud_cycles;
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, 5, 5, q);
    sw.start_pollers();

    // Global protein jobs, and after each of them two that the walk filters
    for (int k = 0; k < 4 * ARRAYS; k++) begin
      int queue_id = k % ARRAYS;
      int m = rng.range(300, 700);
      job_item job = paired_job(queue_id, $sformatf("global_%0d", k), `RDS_MODE_GLOBAL, 1, m,
                                m + rng.range(-30, 30), 5);
      plain.push_back(job);
      expected[queue_id] += job.m + job.n - 1;
      for (int f = 0; f < 2; f++) begin
        int length = rng.range(600, 1500);
        int other = (k + f) % 4 == 0 ? length + rng.range(40, 80) : length + rng.range(-20, 20);
        screened.push_back(paired_job(queue_id, $sformatf("filtered_%0d_%0d", k, f),
                                      `RDS_MODE_GLOBAL, 1, length, other, 8));
      end
    end

    // Run the load twice
    $display("tb_top: %0d global protein jobs without screened jobs", plain.size());
    traffic_pass(plain, screened, 1'b0, quiet, quiet_cycles);
    $display("tb_top: the same jobs with %0d filtered protein jobs between them", screened.size());
    traffic_pass(plain, screened, 1'b1, loud, loud_cycles);

    // Compare busy cycles array by array
    for (int a = 0; a < ARRAYS; a++) begin
      string verdict = quiet[a] == loud[a] && quiet[a] == expected[a] ? "PASS" : "FAIL";
      $display("tb_top: array %0d: STAT_BUSY rose %0d without and %0d with screening, %0d anti-diagonals run %s",
               a, quiet[a], loud[a], expected[a], verdict);
      if (quiet[a] != loud[a] || quiet[a] != expected[a])
        record_error($sformatf("array %0d: %0d busy cycles with screening, %0d without, %0d expected",
                               a, loud[a], quiet[a], expected[a]));
    end
    $display("tb_top: passes took %0d and %0d cycles from the first doorbell (not judged)",
             quiet_cycles, loud_cycles);

    sw.stop_pollers();
    sw.check_statistics("screening traffic");
    check_screen_fields("screening traffic");
    check_screen_statistics("screening traffic");
  endtask

  // Return to service

  // Screened jobs that are first on a new group and must have passed by the drain end
  job_item ready_jobs[$];
  string ready_labels[$];
  int ready_figures[$];
  job_item filtered_firsts[$];

  // Latest arrival before a cycle of a beat, or -1
  function automatic longint arrival_before(longint unsigned addr, longint since, longint limit);
    longint latest = -1;
    foreach (beat_notes[k])
    if (beat_notes[k].cycle >= since && beat_notes[k].cycle < limit &&
        beat_notes[k].addr >> 4 == addr >> 4)
      latest = beat_notes[k].cycle;
    return latest;
  endfunction

  // Last arrival before the drain end of the beats a passing walk reads, or -1 if one is missing
  function automatic longint walk_data_in(job_item job, longint since, longint limit);
    longint last = since;
    for (int i = 1; i <= job.m; i++) begin
      longint seen = arrival_before(residue_address(job, 1'b1, i), since, limit);
      if (seen < 0) return -1;
      if (seen > last) last = seen;
    end
    for (int j = 1; j <= job.n; j++) begin
      longint seen = arrival_before(residue_address(job, 1'b0, j), since, limit);
      if (seen < 0) return -1;
      if (seen > last) last = seen;
    end
    return last;
  endfunction

  // Filtered DNA job of a band width
  function automatic job_item filtered_first(int queue_id, int band);
    job_item job = unrelated_job(queue_id, "filtered_first", 0, 300, 300);
    return with_band(job, band);
  endfunction

  // A change from 4x64 and back with every array loaded. With filtered_forward the new wide
  // group's first job is filtered and a plain job follows, and the return's first jobs are
  // screened jobs that pass; otherwise the other way round.
  task automatic screen_change_pair(logic [2:0] code, bit filtered_forward, int drain_length);
    logic [3:0] affected = affected_arrays(`RDS_PART_4X64, code);
    int joined = affected[0] ? 0 : 2;
    int wide_queue = 4 + joined;
    int forward_leaders[$];
    int return_leaders[$];
    job_item forward_jobs[$];
    job_item return_jobs[$];
    job_item job;
    int first_return;
    logic [31:0] value;
    bit met;
    string name = partition_name(code);
    $display("tb_top: change to %s and back, %s first on the way there", name,
             filtered_forward ? "a filtered job" : "a screened job that passes");

    // Long jobs on unaffected arrays, medium ones on the affected arrays
    for (int a = 0; a < ARRAYS; a++)
    enqueue_full(full_job(a, affected[a] ? "medium" : "long",
                          affected[a] ? drain_length : 2 * drain_length + 400, `RDS_BAND_64));

    // First jobs of the wide group, which park until the change
    forward_leaders.push_back(joined);
    if (filtered_forward) begin
      job = filtered_first(wide_queue, `RDS_BAND_128);
      enqueue_screened(job, 10);
      if (!screen_filtered(job)) record_error($sformatf("the model passes %s", job.describe()));
      filtered_firsts.push_back(job);
      watch_job(job);
      job = full_job(wide_queue, "wide", drain_length, `RDS_BAND_128);
      enqueue_full(job);
    end else begin
      job = full_job(wide_queue, "wide_screened", drain_length, `RDS_BAND_128);
      enqueue_screened(job, longer_length(job) / 6);
      if (screen_filtered(job)) record_error($sformatf("the model filters %s", job.describe()));
      ready_jobs.push_back(job);
      ready_labels.push_back({"4x64 to ", name});
    end
    forward_jobs.push_back(job);
    watch_job(job);

    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    sw.doorbell(wide_queue);

    // Forward change once every array runs
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
    if (!met) record_error($sformatf("ACTIVE reads 0x%h, not every array started", value[7:4]));
    first_return = return_labels.size();
    timed_change({"4x64 to ", name}, code, forward_leaders, forward_jobs);
    if (!filtered_forward)
      ready_figures.push_back(return_labels.size() > first_return ? first_return : -1);

    // First jobs of the 64-wide groups on the way back, rung only now. Rung earlier, they would
    // park at the wide leader's picks during the first drain and hold back the job behind a
    // filtered first job.
    for (int a = 0; a < ARRAYS; a++) begin
      if (!affected[a]) continue;
      return_leaders.push_back(a);
      if (filtered_forward) begin
        job = full_job(a, "after_screened", AFTER_LENGTH, `RDS_BAND_64);
        enqueue_screened(job, longer_length(job) / 6);
        if (screen_filtered(job)) record_error($sformatf("the model filters %s", job.describe()));
        ready_jobs.push_back(job);
        ready_labels.push_back({name, " to 4x64"});
      end else begin
        job = filtered_first(a, `RDS_BAND_64);
        enqueue_screened(job, 10);
        if (!screen_filtered(job)) record_error($sformatf("the model passes %s", job.describe()));
        filtered_firsts.push_back(job);
        watch_job(job);
        job = full_job(a, "after", AFTER_LENGTH, `RDS_BAND_64);
        enqueue_full(job);
      end
      return_jobs.push_back(job);
      watch_job(job);
    end
    for (int a = 0; a < ARRAYS; a++) if (affected[a]) sw.doorbell(a);

    // Return while the wide job runs
    sw.bus.poll(`RDS_REG_STATUS, {24'd0, affected, 4'd0}, {24'd0, affected, 4'd0}, 6000, met,
                value);
    if (!met) record_error($sformatf("the wide job is not running under %s", name));
    first_return = return_labels.size();
    timed_change({name, " to 4x64"}, `RDS_PART_4X64, return_leaders, return_jobs);
    if (filtered_forward)
      foreach (return_leaders[k])
      ready_figures.push_back(return_labels.size() == first_return + return_leaders.size() ?
                              first_return + k : -1);
    sw.drain({name, " and back"});
  endtask

  // Each screened first job must have had its data in by the drain end, less its walk
  function automatic void judge_ready();
    foreach (ready_jobs[k]) begin
      job_item job = ready_jobs[k];
      int figure = ready_figures[k];
      longint drain_end;
      longint walk_cycles;
      longint data_in;
      bit ready;
      if (figure < 0) begin
        record_error($sformatf("%s: no return figure for the screened first job", ready_labels[k]));
        continue;
      end
      drain_end = return_writes[figure] + return_drains[figure];
      walk_cycles = longint'(longer_length(job)) * (SCREEN_DIAGONALS << job.band) /
          (SCREEN_GROUP_COLUMNS * SCREEN_DIAGONALS);
      data_in = walk_data_in(job, return_writes[figure] - 20000, drain_end);
      ready = data_in >= 0 && data_in + walk_cycles + SCREEN_READY_MARGIN <= drain_end;
      $display("tb_top: %s: screened first job %s: its sequences in by %0d, walk %0d cycles, drain end %0d %s",
               ready_labels[k], job.describe(), data_in, walk_cycles, drain_end,
               ready ? "PASS" : "FAIL");
      if (!ready)
        record_error($sformatf("%s: the screened first job was not ready when the drain ended",
                               ready_labels[k]));
    end
  endfunction

  task automatic test_screen_return();
    longint worst = -1;
    string worst_label = "";
    reconf_bring_up();
    watch_writes = 1'b1;
    steady_writes = 1'b0;
    ready_jobs.delete();
    ready_labels.delete();
    ready_figures.delete();
    filtered_firsts.delete();
    screen_change_pair(`RDS_PART_128_64_64, 1'b1, 600);
    screen_change_pair(`RDS_PART_64_64_128, 1'b0, 600);
    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("screened return", 0);
    check_screen_fields("screened return");
    check_screen_statistics("screened return");

    // Verdicts
    foreach (filtered_firsts[k]) begin
      job_item job = filtered_firsts[k];
      longint unsigned slot = sw.cpl_slot(job.queue, job.seq);
      $display("tb_top: filtered first job of queue %0d (index %0d): descriptor in at%s, record address at %0d",
               job.queue, job.index, descriptor_reads(job),
               memory.write_issued.exists(slot) ? memory.write_issued[slot] : -1);
    end
    foreach (walk_history[k]) $display("tb_top: walk of array 0's prefilter: %s", walk_history[k]);
    judge_ready();
    unwatch_all();
    foreach (return_labels[k]) begin
      string verdict = return_low[k] > RETURN_LIMIT ? "FAIL" :
          return_high[k] > RETURN_LIMIT ? "UNDECIDED" : "PASS";
      $display("tb_top: return of the %s: %0d to %0d cycles (limit %0d) %s", return_labels[k],
               return_low[k], return_high[k], RETURN_LIMIT, verdict);
      if (return_high[k] > worst) begin
        worst = return_high[k];
        worst_label = return_labels[k];
      end
      if (!return_prefetched[k])
        record_error($sformatf("%s: the first job was not prefetched in the drain of %0d cycles",
                               return_labels[k], return_drains[k]));
      if (return_low[k] > RETURN_LIMIT)
        record_error($sformatf("%s starts %0d to %0d cycles after the end, limit %0d",
                               return_labels[k], return_low[k], return_high[k], RETURN_LIMIT));
      else if (return_high[k] > RETURN_LIMIT)
        record_error($sformatf("%s starts %0d to %0d cycles after the end, which the samples cannot place against the limit of %0d",
                               return_labels[k], return_low[k], return_high[k], RETURN_LIMIT));
    end
    $display("tb_top: worst return with screening %0d cycles, %s", worst, worst_label);
  endtask

  // Trap latency after an INCOMPLETE pass

  // Earliest start of anti-diagonal d from the sequence beats. Screening reads some beats a second
  // time, so only the first arrival of each beat is used, which keeps the bound a lower one.
  function automatic longint first_arrival_bound(job_item job, int trap_d, longint since);
    int need[longint unsigned];
    longint first_in[longint unsigned];
    logic [`RDS_CPL_W-1:0] record;
    int records;
    longint bound = -1;
    probe(job, record, records);
    for (int i = 1; i <= job.m && job.query_start + i - 1 < job.query_window; i++) begin
      longint unsigned key = residue_address(job, 1'b1, i) >> 4;
      int first = rds_dpi_core_row_need(i);
      if (!need.exists(key) || first < need[key]) need[key] = first;
    end
    for (int j = 1; j <= job.n && job.target_start + j - 1 < job.target_window; j++) begin
      longint unsigned key = residue_address(job, 1'b0, j) >> 4;
      int first = rds_dpi_core_col_need(j);
      if (!need.exists(key) || first < need[key]) need[key] = first;
    end
    foreach (beat_notes[k]) begin
      longint unsigned key = beat_notes[k].addr >> 4;
      if (beat_notes[k].cycle >= since && !first_in.exists(key))
        first_in[key] = beat_notes[k].cycle;
    end
    foreach (first_in[key])
    if (need.exists(key) && need[key] <= trap_d && first_in[key] + trap_d - need[key] > bound)
      bound = first_in[key] + trap_d - need[key];
    return bound;
  endfunction

  // Queue 0 traps in the run of a screened job whose walk ended INCOMPLETE. The fault point is
  // bounded from below by the last descriptor beat plus the trap's anti-diagonal, the first
  // arrival of the sequence beats and STAT_BUSY of array 0, and the latest bound is used.
  task automatic screen_latency_case(string cause, int expected_cause, job_item job,
                                     job_item follower);
    longint base;
    longint since;
    longint done;
    longint fault;
    longint descriptor_at;
    longint sequence_at;
    longint busy_at = -1;
    int first;
    int trap_d;
    $display("tb_top: trap record latency after an INCOMPLETE pass, %s: %s", cause,
             job.describe());
    read_busy(0, base);
    sw.poll_pause[0] = 1'b1;
    enqueue_screened(job, longer_length(job) / 6);
    sw.enqueue(follower);
    check_cause(job, expected_cause);
    if (!job.expect_record[`RDS_CPL_INCOMPLETE] || screen_filtered(job))
      record_error($sformatf("%s: the model gives %s, the case needs an INCOMPLETE pass", cause,
                             verdict_text(job)));
    watch_job(job);
    first = burst_notes.size();
    start_busy_samples(0);
    since = axil.cycle;
    sw.doorbell(0);
    wait_record(job, first, 30000, cause, done);
    stop_busy_samples();
    expect_trap_halt(job, 30000);

    // Fault point
    trap_d = cpl_field(job.expect_record, CPL_LAST_OK) ?
        int'(cpl_field(job.expect_record, CPL_LAST_D)) + 1 : 0;
    descriptor_at = descriptor_done(job, since);
    sequence_at = first_arrival_bound(job, trap_d, since);
    if (trap_d > 0 && advance_latest(base, trap_d - 1) >= 0)
      busy_at = advance_earliest(base, trap_d - 1) + 1;
    if (descriptor_at < 0) begin
      record_error($sformatf("%s: no descriptor read of job %0d seen", cause, job.index));
      descriptor_at = since;
    end
    fault = descriptor_at + trap_d;
    if (sequence_at > fault) fault = sequence_at;
    if (busy_at > fault) fault = busy_at;
    $display("tb_top: %s: trap at anti-diagonal %0d, fault point bounded at cycle %0d by the descriptor %0d, sequence beats %0d, STAT_BUSY %0d (%s)",
             cause, trap_d, fault, descriptor_at, sequence_at, busy_at, sample_spacing());
    $display("tb_top: %s: last trap record beat at %0d, %0d cycles after the fault point", cause,
             done, done - fault);
    if (done >= 0)
      note_latency(cause, job.name, done - fault,
                   "after an INCOMPLETE pass, first beat arrivals, descriptor and STAT_BUSY");

    clear_queue_irq(0);
    memory.clear_errors();
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    wait_queue_empty(0);
    unwatch_all();
  endtask

  task automatic test_screen_trap_latency();
    job_item job;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    for (int q = 1; q < QUEUES; q++) sw.queue_setup(q, 3, 3, 1 + q % (ARRAYS - 1));
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    watch_writes = 1'b1;
    sw.poll_gap = 64;
    sw.start_pollers();
    start_load(0, 200, 40);
    repeat (1000) @(posedge clk);

    // Read errors the walk meets
    job = related_job(0, "target_error", `RDS_MODE_GLOBAL, 1, 250, 300);
    memory.add_read_error(residue_address(job, 1'b0, job.n / 2), 1);
    screen_latency_case("AXI_READ target", `RDS_CAUSE_AXI_READ, job,
                        related_job(0, "after_target_error", `RDS_MODE_GLOBAL, 1, 40, 80));
    job = related_job(0, "query_error", `RDS_MODE_GLOBAL, 0, 400, 500);
    memory.add_read_error(residue_address(job, 1'b1, job.m / 2), 1);
    screen_latency_case("AXI_READ query", `RDS_CAUSE_AXI_READ, job,
                        related_job(0, "after_query_error", `RDS_MODE_GLOBAL, 0, 40, 80));

    // Windows the walk runs past
    job = related_job(0, "target_window", `RDS_MODE_GLOBAL, 0, 300, 360);
    cut_window(job, 1'b0, 200);
    screen_latency_case("WINDOW target", `RDS_CAUSE_WINDOW, job,
                        related_job(0, "after_target_window", `RDS_MODE_GLOBAL, 0, 40, 80));
    job = related_job(0, "query_window", `RDS_MODE_GLOBAL, 1, 300, 360);
    cut_window(job, 1'b1, 150);
    screen_latency_case("WINDOW query", `RDS_CAUSE_WINDOW, job,
                        related_job(0, "after_query_window", `RDS_MODE_GLOBAL, 1, 40, 80));

    stop_load();
    sw.drain("screened trap latency");
    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("screened trap latency", 0);
    check_screen_fields("screened trap latency");
    check_screen_statistics("screened trap latency");

    $display("tb_top: worst trap record latency after an INCOMPLETE pass, limit %0d cycles:",
             TRAP_RECORD_LIMIT);
    foreach (latency_causes[k]) begin
      string cause = latency_causes[k];
      string verdict = latency_worst[cause] <= TRAP_RECORD_LIMIT ? "PASS" : "FAIL";
      $display("tb_top:   %s: worst %0d cycles (%s) over %0d traps, %s", cause,
               latency_worst[cause], latency_job[cause], latency_traps[cause], verdict);
      if (latency_worst[cause] > TRAP_RECORD_LIMIT)
        record_error($sformatf("%s trap record written %0d cycles after its fault point, limit %0d",
                               cause, latency_worst[cause], TRAP_RECORD_LIMIT));
    end
  endtask

  // Each test in a fork of its own
  task automatic run_screen_test(string name);
    case (name)
      "top_screen_rate": fork
        test_screen_rate();
      join
      "top_screen_util": fork
        test_screen_util(jobs_wanted > 0 ? jobs_wanted : 120);
      join
      "top_screen_util_short": fork
        test_screen_util(jobs_wanted > 0 ? jobs_wanted : 32);
      join
      "top_screen_traffic": fork
        test_screen_traffic();
      join
      "top_screen_return": fork
        test_screen_return();
      join
      "top_screen_trap_latency": fork
        test_screen_trap_latency();
      join
      default: report.fail({"unknown test ", name});
    endcase
  endtask
