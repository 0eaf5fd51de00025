// Reconfiguration tests

  localparam int RETURN_LIMIT = 64;
  localparam logic [31:0] PART_PENDING = 32'h1 << `RDS_PART_STATUS_PENDING;
  localparam logic [31:0] PART_REJECTED = 32'h1 << `RDS_PART_STATUS_REJECTED;
  localparam logic [31:0] PART_FIELDS = PART_PENDING | PART_REJECTED | 32'h7;
  localparam logic [31:0] STEER_WAITING = 32'h1 << `RDS_QSTATUS_STEER_PENDING;
  localparam int AFTER_LENGTH = 60;
  localparam int SETTLE_CYCLES = 20;

  // Register reads at the port: accept cycle by address, and logs of STATUS and STAT_BUSY
  longint read_accepted[logic [15:0]];
  logic [15:0] noted_read_addr = '0;
  longint noted_read_cycle = 0;
  bit read_logging = 1'b0;
  busy_sample_t status_log[$];
  busy_sample_t busy_log[ARRAYS][$];

  always @(posedge clk) begin
    busy_sample_t sample;
    if (rst_n) begin
      if (read_logging && axil.rvalid && axil.rready) begin
        sample.cycle = noted_read_cycle;
        sample.value = longint'(axil.rdata);
        if (noted_read_addr == `RDS_REG_STATUS) status_log.push_back(sample);
        for (int a = 0; a < ARRAYS; a++)
        if (noted_read_addr == `RDS_REG_STAT_BUSY + 16'(4 * a)) busy_log[a].push_back(sample);
      end
      if (axil.arvalid && axil.arready) begin
        noted_read_addr = axil.araddr;
        noted_read_cycle = axil.cycle;
        read_accepted[axil.araddr] = axil.cycle;
      end
    end
  end

  // Read a register and give the cycle whose contents it returned
  task automatic timed_read(logic [15:0] addr, output logic [31:0] value, output longint cycle);
    sw.bus.read(addr, value);
    cycle = read_accepted.exists(addr) ? read_accepted[addr] : -1;
  endtask

  // Back-to-back reads of STATUS and of STAT_BUSY of each leader in turn
  bit sampler_run = 1'b0;
  int samplers_alive = 0;

  task automatic register_sampler(logic [15:0] addresses[$]);
    logic [31:0] value;
    samplers_alive++;
    while (sampler_run) foreach (addresses[k]) sw.bus.read(addresses[k], value);
    samplers_alive--;
  endtask

  task automatic start_sampling(int leaders[$]);
    logic [15:0] addresses[$];
    status_log.delete();
    for (int a = 0; a < ARRAYS; a++) busy_log[a].delete();
    addresses.push_back(`RDS_REG_STATUS);
    foreach (leaders[k]) begin
      if (k > 0) addresses.push_back(`RDS_REG_STATUS);
      addresses.push_back(`RDS_REG_STAT_BUSY + 16'(4 * leaders[k]));
    end
    read_logging = 1'b1;
    sampler_run = 1'b1;
    fork
      register_sampler(addresses);
    join_none
    #0;
  endtask

  task automatic stop_sampling();
    sampler_run = 1'b0;
    while (samplers_alive > 0) @(posedge clk);
    read_logging = 1'b0;
  endtask

  function automatic void pause_pollers(bit pause);
    for (int q = 0; q < QUEUES; q++) sw.poll_pause[q] = pause;
  endfunction

  // Bounds of the cycle of advance k of an array, counted from reset, from its STAT_BUSY log
  function automatic void advance_bounds(int array, longint k, output longint low,
                                         output longint high);
    busy_samples = busy_log[array];
    low = advance_earliest(0, k);
    high = advance_latest(0, k);
  endfunction

  // Last active cycle of a set of arrays from the STATUS log: the last fall of their ACTIVE bits
  // after since that is seen by limit. Without a fall the gap was shorter than the sample spacing.
  function automatic void activity_end(logic [3:0] arrays, longint since, longint limit,
                                       output longint low, output longint high,
                                       output bit fall_seen);
    longint last_active = -1;
    bit was_active = 1'b0;
    low = -1;
    high = -1;
    fall_seen = 1'b0;
    foreach (status_log[k]) begin
      logic [31:0] value = status_log[k].value[31:0];
      bit active = (value[`RDS_STATUS_ACTIVE] & arrays) != 0;
      if (status_log[k].cycle > limit) break;
      if (active) begin
        last_active = status_log[k].cycle;
      end else if (was_active && status_log[k].cycle >= since) begin
        low = last_active;
        high = status_log[k].cycle - 1;
        fall_seen = 1'b1;
      end
      was_active = active;
    end
    if (!fall_seen) begin
      low = last_active;
      high = limit;
    end
  endfunction

  // Figures kept for the verdict
  string idle_labels[$];
  longint idle_counts[$];
  longint idle_windows[$];
  bit idle_covered[$];
  string return_labels[$];
  longint return_low[$];
  longint return_high[$];
  bit return_prefetched[$];
  longint return_drains[$];
  longint return_writes[$];
  bit steady_writes = 1'b1;

  // Queues whose doorbells timed_change rings right after its PARTITION write
  int ring_after_write[$];

  function automatic void clear_figures();
    idle_labels.delete();
    idle_counts.delete();
    idle_windows.delete();
    idle_covered.delete();
    return_labels.delete();
    return_low.delete();
    return_high.delete();
    return_prefetched.delete();
    return_drains.delete();
    return_writes.delete();
  endfunction

  function automatic logic [3:0] affected_arrays(logic [2:0] from_code, logic [2:0] to_code);
    logic [3:0] arrays = '0;
    for (int a = 0; a < ARRAYS; a++)
    for (int b = 0; b < ARRAYS; b++)
    if ((group_leader(from_code, a) == group_leader(from_code, b)) !=
        (group_leader(to_code, a) == group_leader(to_code, b)))
      arrays[a] = 1'b1;
    return arrays;
  endfunction

  // DNA global job that runs to its last anti-diagonal
  function automatic job_item full_job(int queue_id, string name, int length, int band);
    job_item job = paired_job(queue_id, name, `RDS_MODE_GLOBAL, 0, length, length, 6);
    job.band = band;
    return job;
  endfunction

  task automatic enqueue_full(job_item job);
    sw.enqueue(job);
    if (cpl_field(job.expect_record, CPL_TRAPPED) ||
        cpl_field(job.expect_record, CPL_LAST_D) != job.m + job.n - 2)
      record_error($sformatf("model does not run %s to its last anti-diagonal", job.describe()));
  endtask

  // Wait until each array of a set advances in every cycle of a 32-cycle window, because an array
  // shows ACTIVE while its first residues are still on their way
  task automatic wait_steady(logic [3:0] arrays, string label);
    logic [31:0] first_value[ARRAYS];
    logic [31:0] second_value[ARRAYS];
    longint first_cycle[ARRAYS];
    longint second_cycle[ARRAYS];
    longint start = axil.cycle;
    bit steady;
    do begin
      steady = 1'b1;
      for (int a = 0; a < ARRAYS; a++)
      if (arrays[a]) timed_read(`RDS_REG_STAT_BUSY + 16'(4 * a), first_value[a], first_cycle[a]);
      repeat (32) @(posedge clk);
      for (int a = 0; a < ARRAYS; a++)
      if (arrays[a]) begin
        timed_read(`RDS_REG_STAT_BUSY + 16'(4 * a), second_value[a], second_cycle[a]);
        if (longint'(second_value[a] - first_value[a]) != second_cycle[a] - first_cycle[a])
          steady = 1'b0;
      end
    end while (!steady && axil.cycle - start < 3000);
    if (!steady)
      record_error($sformatf("%s: arrays 0x%h never advanced in every cycle of 32 before the write",
                             label, arrays));
    else
      $display("tb_top: %s: arrays 0x%h advance in every cycle by %0d", label, arrays, axil.cycle);
  endtask

  // Cycles of every descriptor read of a job, from the watched beats
  function automatic string descriptor_reads(job_item job);
    longint unsigned slot = sw.desc_slot(job.queue, job.index);
    string text = "";
    foreach (beat_notes[k])
    if (beat_notes[k].last && beat_notes[k].addr >= slot && beat_notes[k].addr < slot + 64)
      text = {text, $sformatf(" %0d", beat_notes[k].cycle)};
    return text.len() > 0 ? text : " none";
  endfunction

  // Change the partition with the arrays busy. Counts the idle cycles of each unaffected array from
  // the write to PENDING clearing, and bounds the start of the first anti-diagonal of each new
  // group's first job (first_jobs[k] on leader leaders[k]).
  task automatic timed_change(string label, logic [2:0] code, int leaders[$],
                              job_item first_jobs[$]);
    logic [31:0] value;
    logic [31:0] part_before;
    logic [3:0] affected;
    logic [31:0] busy_before[ARRAYS];
    longint cycle_before[ARRAYS];
    longint write_cycle;
    longint clear_cycle;
    longint start;
    bit met;
    bit started;
    sw.bus.read(`RDS_REG_PART_STATUS, part_before);
    affected = affected_arrays(part_before[2:0], code);
    $display("tb_top: %s: affected arrays 0x%h, cycle %0d", label, affected, axil.cycle);
    pause_pollers(1'b1);
    start_sampling(leaders);
    repeat (12) @(posedge clk);

    // Write with every array active and, for an idle count, the unaffected ones in their stride
    if (steady_writes) wait_steady(~affected, label);
    sw.bus.read(`RDS_REG_STATUS, value);
    if (value[`RDS_STATUS_ACTIVE] != 4'hF)
      record_error($sformatf("%s: ACTIVE reads 0x%h before the write, not every array", label,
                             value[`RDS_STATUS_ACTIVE]));
    for (int a = 0; a < ARRAYS; a++)
    if (!affected[a]) timed_read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy_before[a], cycle_before[a]);
    sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, code}, write_cycle);
    foreach (ring_after_write[k]) sw.doorbell(ring_after_write[k]);
    ring_after_write.delete();
    sw.bus.read(`RDS_REG_PART_STATUS, value);
    if ((value & PART_FIELDS) != (PART_PENDING | {29'd0, part_before[2:0]}))
      record_error($sformatf("%s: PART_STATUS 0x%03h after the write, expected %s pending", label,
                             value, partition_name(part_before[2:0])));

    // Until PENDING clears
    sw.bus.poll(`RDS_REG_PART_STATUS, PART_PENDING | 32'h7, {29'd0, code}, 20000, met, value);
    clear_cycle = read_accepted[`RDS_REG_PART_STATUS];
    if (!met)
      record_error($sformatf("%s: PART_STATUS 0x%03h 20000 cycles after the write", label, value));
    for (int a = 0; a < ARRAYS; a++) begin
      logic [31:0] busy_after;
      longint cycle_after;
      longint idle;
      if (affected[a]) continue;
      timed_read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy_after, cycle_after);
      idle = (cycle_after - cycle_before[a]) - longint'(busy_after - busy_before[a]);
      idle_labels.push_back($sformatf("array %0d across %s", a, label));
      idle_counts.push_back(idle);
      idle_windows.push_back(cycle_after - cycle_before[a]);
    end
    sw.bus.read(`RDS_REG_STATUS, value);
    for (int a = 0; a < ARRAYS; a++)
    if (!affected[a]) idle_covered.push_back(value[4+a]);
    $display("tb_top: %s: written at %0d, PENDING seen clear at %0d, ACTIVE 0x%h after", label,
             write_cycle, clear_cycle, value[`RDS_STATUS_ACTIVE]);
    sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, RECONF_BIT, {label, ": RECONF"});
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);

    // Until every new leader has advanced past its count at the drain end
    start = axil.cycle;
    do begin
      repeat (8) @(posedge clk);
      started = 1'b1;
      foreach (leaders[k]) begin
        longint settled = -1;
        longint seen = -1;
        for (int s = 0; s < busy_log[leaders[k]].size(); s++) begin
          if (settled < 0 && busy_log[leaders[k]][s].cycle >= clear_cycle + SETTLE_CYCLES)
            settled = busy_log[leaders[k]][s].value;
          seen = busy_log[leaders[k]][s].value;
        end
        if (settled < 0 || seen <= settled + 2) started = 1'b0;
      end
    end while (!started && axil.cycle - start < 5000);
    stop_sampling();
    pause_pollers(1'b0);

    // Return figure of each new group
    foreach (leaders[k]) begin
      longint start_low;
      longint start_high;
      longint end_low;
      longint end_high;
      longint ready;
      longint settled = -1;
      int margin;
      bit fall_seen;
      string how;
      activity_end(affected, write_cycle, clear_cycle, end_low, end_high, fall_seen);
      how = fall_seen ? "ACTIVE fell" : "ACTIVE never seen low";

      // The count just after the drain end holds every advance of the old jobs. An array that
      // followed in a chained group gets 20 cycles more, because its count can run past the
      // leader's. A new job that started before that sample puts the bound at the sample.
      margin = group_leader(part_before[2:0], leaders[k]) == leaders[k] ? 0 : SETTLE_CYCLES;
      for (int s = 0; s < busy_log[leaders[k]].size(); s++)
      if (settled < 0 && busy_log[leaders[k]][s].cycle >= end_high + 1 + margin)
        settled = busy_log[leaders[k]][s].value;
      if (settled >= 0) advance_bounds(leaders[k], settled, start_low, start_high);
      if (settled < 0 || start_low < 0 || start_high < 0) begin
        record_error($sformatf("%s: STAT_BUSY[%0d] never advanced after the drain, so the first anti-diagonal of the new group was not seen",
                               label, leaders[k]));
        continue;
      end
      ready = first_residues_at(first_jobs[k], write_cycle);
      if (margin > 0) how = {how, ", follower count"};
      $display("tb_top: %s: drain ended between %0d and %0d (%s), the new job's descriptor and first residues were in at %0d, group led by %0d started between %0d and %0d",
               label, end_low + 1, end_high + 1, how, ready, leaders[k], start_low, start_high);

      // The bound holds for a job whose descriptor and first residues arrived during the drain
      if (ready < 0 || ready > end_low)
        $display("tb_top: %s: descriptor of queue %0d job %0d read at%s", label,
                 first_jobs[k].queue, first_jobs[k].index, descriptor_reads(first_jobs[k]));
      return_prefetched.push_back(ready >= 0 && ready <= end_low);
      return_drains.push_back(end_low + 1 - write_cycle);
      return_writes.push_back(write_cycle);
      return_labels.push_back($sformatf("group led by array %0d after %s", leaders[k], label));
      return_low.push_back(start_low - end_high - 1 < 0 ? 0 : start_low - end_high - 1);
      return_high.push_back(start_high - end_low - 1);
    end
  endtask

  // A change from 4x64 and its return with every array loaded: a long job on each unaffected array
  // and, on each affected array, a medium job, then the joined group's wide job, then a short job.
  // The medium and wide jobs set the length of the two drains.
  task automatic change_pair(logic [2:0] code, bit walk_end, int drain_length);
    logic [3:0] affected = affected_arrays(`RDS_PART_4X64, code);
    int joined = affected[0] ? 0 : 2;
    int wide_queue = 4 + joined;
    int forward_leaders[$];
    int return_leaders[$];
    job_item forward_jobs[$];
    job_item return_jobs[$];
    job_item wide;
    logic [31:0] value;
    bit met;
    string name = partition_name(code);
    $display("tb_top: change to %s and back%s", name, walk_end ? ", ending on walks" : "");

    // Long and medium jobs
    for (int a = 0; a < ARRAYS; a++) begin
      job_item job;
      if (affected[a]) begin
        job = full_job(a, "medium", drain_length, `RDS_BAND_64);
        if (walk_end) sw.add_traceback(job);
      end else begin
        job = full_job(a, "long", 2 * drain_length + 400, `RDS_BAND_64);
      end
      enqueue_full(job);
    end

    // The wide job, which parks until the change, and a short job for each array after it
    forward_leaders.push_back(joined);
    wide = full_job(wide_queue, "wide", drain_length, `RDS_BAND_128);
    if (walk_end) sw.add_traceback(wide);
    enqueue_full(wide);
    forward_jobs.push_back(wide);
    watch_job(wide);
    for (int a = 0; a < ARRAYS; a++) begin
      job_item after;
      if (!affected[a]) continue;
      after = full_job(a, "after", AFTER_LENGTH, `RDS_BAND_64);
      return_leaders.push_back(a);
      return_jobs.push_back(after);
      enqueue_full(after);
      watch_job(after);
    end
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    sw.doorbell(wide_queue);

    // Forward change once every array runs
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
    if (!met) record_error($sformatf("ACTIVE reads 0x%h, not every array started", value[7:4]));
    timed_change({"4x64 to ", name}, code, forward_leaders, forward_jobs);

    // Return while the wide job runs
    sw.bus.poll(`RDS_REG_STATUS, {24'd0, affected, 4'd0}, {24'd0, affected, 4'd0}, 4000, met,
                value);
    if (!met) record_error($sformatf("the wide job is not running under %s", name));
    timed_change({name, " to 4x64"}, `RDS_PART_4X64, return_leaders, return_jobs);
    sw.drain({name, " and back"});
    unwatch_all();
  endtask

  task automatic reconf_bring_up();
    clear_figures();
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, 4, 4, q);
    sw.queue_setup(4, 4, 4, 0);
    sw.queue_setup(6, 4, 4, 2);

    // Expect every job at its own band width, because a job only runs on a group of that width
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.start_pollers();
  endtask

  // Idle cycles kept by timed_change or a steering round, each of which must be 0
  function automatic void judge_idle();
    foreach (idle_labels[k]) begin
      string verdict = idle_counts[k] == 0 && idle_covered[k] ? "PASS" : "FAIL";
      $display("tb_top: idle cycles of %s: %0d in %0d cycles %s", idle_labels[k], idle_counts[k],
               idle_windows[k], verdict);
      if (!idle_covered[k])
        record_error($sformatf("%s: the array had no job left at the end of the window", idle_labels[k]));
      else if (idle_counts[k] != 0)
        record_error($sformatf("%s: %0d idle cycles, expected none", idle_labels[k],
                               idle_counts[k]));
    end
  endfunction

  // Unaffected arrays lose no cycle across a change and its return
  task automatic test_reconf_zero_loss();
    reconf_bring_up();
    change_pair(`RDS_PART_128_64_64, 1'b0, 150);
    change_pair(`RDS_PART_64_64_128, 1'b0, 150);
    sw.stop_pollers();
    check_statistics_extra("zero loss", 0);

    judge_idle();
    foreach (return_labels[k])
    $display("tb_top: return of the %s: %0d to %0d cycles after a drain of %0d, not judged here",
             return_labels[k], return_low[k], return_high[k], return_drains[k]);
  endtask

  // Each new group starts within 64 cycles of the end of the last forward pass or walk
  task automatic test_reconf_return();
    longint worst = -1;
    string worst_label = "";
    reconf_bring_up();
    steady_writes = 1'b0;
    change_pair(`RDS_PART_128_64_64, 1'b0, 320);
    change_pair(`RDS_PART_64_64_128, 1'b1, 320);
    sw.stop_pollers();
    check_statistics_extra("return", 0);
    traceback_summary("return");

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
    $display("tb_top: worst return %0d cycles, %s", worst, worst_label);
  endtask

  // Change rows 0 to 3 and the first gap pair of the staging area, which every DNA job reads
  task automatic stage_variant(int flavour);
    for (int a = 0; a < 4; a++) begin
      logic [31:0] word;
      for (int b = 0; b < 4; b++) begin
        sw.staging.sub[a][b] = (a == b) ? 1 + (flavour + a) % 6 : -1 - (flavour + a + b) % 5;
        word[8*b+:8] = 8'(sw.staging.sub[a][b]);
      end
      sw.bus.write(`RDS_REG_MATRIX + 16'(32 * a), word);
    end
    sw.staging.q1 = 2 + flavour % 7;
    sw.staging.e1 = 1 + flavour % 3;
    sw.bus.write(`RDS_REG_GAPS, (sw.staging.e2 << 24) | (sw.staging.q2 << 16) |
                 (sw.staging.e1 << 8) | sw.staging.q1);
  endtask

  // Stress: sets 0 to 5 carry jobs, 6 is never published and 7 is raced against one job at a time
  localparam int UNPUBLISHED_SET = 6;
  localparam int RACED_SET = 7;
  bit set_open[SETS];
  bit stress_run = 1'b0;
  int stress_queues_alive = 0;
  int stress_helpers_alive = 0;
  int traps_left = 0;
  int stress_changes = 0;
  int stress_same_code = 0;
  int stress_steers = 0;
  int publishes_done = 0;
  int races_accepted = 0;
  int races_rejected = 0;
  int traps_run = 0;

  function automatic int preferred_band(int queue_id);
    if (queue_id < 8) return int'(`RDS_BAND_64);
    if (queue_id < 14) return int'(`RDS_BAND_128);
    return int'(`RDS_BAND_256);
  endfunction

  function automatic bit set_in_use(int set);
    for (int q = 0; q < QUEUES; q++)
    for (int k = 0; k < sw.pending[q].size(); k++) if (sw.pending[q][k].set == set) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int open_set();
    int choices[$];
    for (int s = 0; s < UNPUBLISHED_SET; s++) if (set_open[s]) choices.push_back(s);
    return choices[rng.below(choices.size())];
  endfunction

  function automatic job_item stress_job(int queue_id, int longest);
    job_item job = random_job(queue_id, longest, 30);
    job.set = open_set();
    job.band = rng.chance(90) ? preferred_band(queue_id) : rng.below(3);
    return job;
  endfunction

  // A job that traps (bad band, unpublished set or a short target window) with one behind it,
  // then SKIP, or RESUME once the descriptor is mended
  task automatic stress_trap(int queue_id, int longest);
    job_item bad = stress_job(queue_id, longest);
    job_item follower = stress_job(queue_id, longest);
    int cause = rng.below(3);
    bad.name = "injected";
    case (cause)
      0: bad.band = 3;
      1: bad.set = UNPUBLISHED_SET;
      default: cut_window(bad, 1'b0, rng.range(1, bad.n));
    endcase
    if (sw.rung_index[queue_id] != sw.next_index[queue_id]) sw.doorbell(queue_id);
    wait_queue_empty(queue_id);

    // Wait while either set is being republished. Both jobs took their sets before the wait for an
    // empty queue, and the model must run them on the contents that they will be dispatched with.
    while ((bad.set != UNPUBLISHED_SET && !set_open[bad.set]) || !set_open[follower.set])
      @(posedge clk);
    sw.poll_pause[queue_id] = 1'b1;
    sw.enqueue(bad);
    sw.enqueue(follower);
    sw.doorbell(queue_id);
    if (cpl_field(bad.expect_record, CPL_TRAPPED)) begin
      traps_run++;
      $display("tb_top: stress: queue %0d traps %s with cause %0d, cycle %0d", queue_id,
               bad.describe(), cpl_field(bad.expect_record, CPL_CAUSE), axil.cycle);
      expect_trap_halt(bad, 60000);
      clear_queue_irq(queue_id);
      if (cause < 2 && rng.chance(50)) begin
        bad.band = preferred_band(queue_id);
        bad.set = open_set();
        sw.write_descriptor(bad);
        resume_trapped(bad);
      end else begin
        skip_trapped(queue_id);
      end
    end
    sw.poll_pause[queue_id] = 1'b0;
  endtask

  task automatic stress_queue(int queue_id, int count, int longest);
    stress_queues_alive++;
    for (int k = 0; k < count; k++) begin
      if (traps_left > 0 && rng.chance(15)) begin
        traps_left--;
        stress_trap(queue_id, longest);
      end else begin
        sw.enqueue(stress_job(queue_id, longest));
        if (rng.chance(60)) sw.doorbell(queue_id);
      end
      repeat (rng.below(300)) @(posedge clk);
    end
    if (sw.rung_index[queue_id] != sw.next_index[queue_id]) sw.doorbell(queue_id);
    stress_queues_alive--;
  endtask

  // Random partitions, each waited for, and now and then the code in force
  task automatic stress_partitions();
    logic [2:0] codes[5] = '{`RDS_PART_4X64, `RDS_PART_128_64_64, `RDS_PART_64_64_128,
                             `RDS_PART_2X128, `RDS_PART_1X256};
    logic [31:0] value;
    bit met;
    stress_helpers_alive++;
    while (stress_run) begin
      logic [2:0] code = codes[rng.below(5)];
      int waiting[$];
      repeat (rng.range(300, 900)) @(posedge clk);
      if (!stress_run) break;

      // Mostly serve the oldest job of a random queue, so that parked queues drain
      for (int q = 0; q < QUEUES; q++) if (sw.pending[q].size() > 0) waiting.push_back(q);
      if (waiting.size() > 0 && rng.chance(70)) begin
        int queue_id = waiting[rng.below(waiting.size())];
        int band = sw.pending[queue_id][0].band;
        logic [2:0] fits[$];
        foreach (codes[c])
        if (band < 3 && band_code(partition_width(codes[c], sw.home[queue_id])) == band)
          fits.push_back(codes[c]);
        if (fits.size() > 0) code = fits[rng.below(fits.size())];
      end
      sw.bus.read(`RDS_REG_PART_STATUS, value);
      sw.bus.write(`RDS_REG_PARTITION, {29'd0, code});
      if (code == value[2:0]) begin
        stress_same_code++;
        sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, {29'd0, code}, "write of the code in force");
        continue;
      end
      sw.bus.poll(`RDS_REG_PART_STATUS, PART_PENDING | 32'h7, {29'd0, code}, 30000, met, value);
      if (!met)
        record_error($sformatf("stress: %s not in force 30000 cycles after its write: PART_STATUS 0x%03h",
                               partition_name(code), value));
      sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, RECONF_BIT, "RECONF after a change");
      sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
      stress_changes++;
      $display("tb_top: stress: %s in force, cycle %0d, %0d jobs outstanding", partition_name(code),
               axil.cycle, sw.jobs_outstanding);
    end
    stress_helpers_alive--;
  endtask

  // Random homes, some written twice so that the second replaces a pending first
  task automatic stress_steering();
    stress_helpers_alive++;
    while (stress_run) begin
      int queue_id;
      int home;
      repeat (rng.range(300, 900)) @(posedge clk);
      if (!stress_run) break;
      queue_id = rng.below(QUEUES);
      home = rng.below(ARRAYS);
      sw.bus.write(queue_reg(queue_id, `RDS_QREG_STEER), home);
      if (rng.chance(30)) begin
        home = rng.below(ARRAYS);
        sw.bus.write(queue_reg(queue_id, `RDS_QREG_STEER), home);
      end
      sw.home[queue_id] = home;
      sw.bus.check(queue_reg(queue_id, `RDS_QREG_STEER), 32'h3, home, "STEER after a write");
      stress_steers++;
    end
    stress_helpers_alive--;
  endtask

  // Republish a set once no job uses it, or race a publish against one job on the raced set
  task automatic stress_publishes(int longest);
    bit republish = 1'b1;
    stress_helpers_alive++;
    while (stress_run) begin
      repeat (rng.range(200, 600)) @(posedge clk);
      if (!stress_run) break;
      republish = !republish;
      if (republish) begin
        int set = open_set();
        set_open[set] = 1'b0;
        while (set_in_use(set)) @(posedge clk);
        stage_variant(rng.below(100));
        sw.publish(set);
        set_open[set] = 1'b1;
        publishes_done++;
        $display("tb_top: stress: set %0d republished, cycle %0d", set, axil.cycle);
      end else begin
        int queue_id = rng.below(QUEUES);
        job_item job = stress_job(queue_id, longest);
        logic [31:0] value;
        longint unsigned slot;
        longint answered;
        bit accepted;
        longint when;

        // Wait for the previous raced job here and not right after its race. Its queue can keep
        // parking so that it completes last, which would leave no turn for a republish.
        while (set_in_use(RACED_SET) && stress_run) @(posedge clk);
        if (!stress_run) break;
        job.name = "raced";
        job.set = RACED_SET;
        sw.bus.read(`RDS_REG_PART_STATUS, value);
        job.band = band_code(partition_width(value[2:0], sw.home[queue_id]));
        stage_variant(rng.below(100));
        sw.enqueue(job, 1'b1);
        slot = sw.cpl_slot(queue_id, job.seq);
        answered = memory.write_done.exists(slot) ? memory.write_done[slot] : -1;
        sw.doorbell(queue_id);
        repeat (rng.below(800)) @(posedge clk);

        // Expect the old contents, and the new ones only if the publish is taken before the job
        // has released the set, because a job that already completed also leaves the set free
        sw.expect_job(job);
        job.expect_ready = 1'b0;
        sw.publish_at(RACED_SET, accepted, when);
        if (accepted && !(memory.write_done.exists(slot) && memory.write_done[slot] != answered &&
                          memory.write_done[slot] < when))
          sw.expect_job(job);
        else job.expect_ready = 1'b1;
        if (accepted) races_accepted++;
        else races_rejected++;
        $display("tb_top: stress: publish of set %0d at %0d %s, raced against queue %0d job %0d",
                 RACED_SET, when, accepted ? "accepted" : "rejected", queue_id, job.index);
      end
    end
    stress_helpers_alive--;
  endtask

  // Random partitions, steering, publishes and traps under traffic on 16 queues
  task automatic test_reconf_stress();
    int count = jobs_wanted > 0 ? jobs_wanted : 3;
    int longest = max_len > 0 ? max_len : 120;
    logic [31:0] value;
    sw.bring_up();
    sw.stage(sw.protein_set());
    for (int s = 0; s < SETS; s++) begin
      if (s == UNPUBLISHED_SET) continue;
      stage_variant(s);
      sw.publish(s);
      set_open[s] = s < UNPUBLISHED_SET;
    end
    for (int q = 0; q < QUEUES; q++) begin
      sw.queue_setup(q, 4, 3, q % ARRAYS);
      sw.bus.write(queue_reg(q, `RDS_QREG_COALESCE), 32'h0);
    end
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    traps_left = 6;
    sw.start_pollers();

    // Helpers, then one submitter a queue
    stress_run = 1'b1;
    fork
      stress_partitions();
      stress_steering();
      stress_publishes(longest);
    join_none
    for (int q = 0; q < QUEUES; q++) begin
      automatic int queue_id = q;
      fork
        stress_queue(queue_id, count, longest);
      join_none
    end
    #0;
    while (stress_queues_alive > 0) @(posedge clk);
    $display("tb_top: stress: every job submitted, cycle %0d", axil.cycle);
    sw.drain("stress");
    stress_run = 1'b0;
    while (stress_helpers_alive > 0) @(posedge clk);
    sw.drain("stress helpers");
    sw.stop_pollers();

    // Each job exactly once: indices and sequence numbers end where software put them
    for (int q = 0; q < QUEUES; q++) begin
      job_item probe_job = new();
      probe_job.queue = q;
      probe_job.name = "end of stress";
      check_fetch(probe_job, sw.next_index[q], sw.next_seq[q], "end");
      check_cpl_prod(probe_job, sw.next_seq[q], "end");
      read_queue(q, `RDS_QREG_STATUS, value);
      if (value[`RDS_QSTATUS_STATE] != `RDS_QSTATE_RUNNING || value[`RDS_QSTATUS_PARKED] ||
          value[`RDS_QSTATUS_STEER_PENDING])
        record_error($sformatf("queue %0d STATUS 0x%03h at the end", q, value));
    end
    check_statistics_extra("stress", 0);
    traceback_summary("stress");
    $display("tb_top: stress: %0d changes, %0d writes of the code in force, %0d steering writes, %0d publishes, races %0d accepted and %0d rejected, %0d traps",
             stress_changes, stress_same_code, stress_steers, publishes_done, races_accepted,
             races_rejected, traps_run);
    if (stress_changes < 3) record_error($sformatf("only %0d partition changes", stress_changes));
    if (traps_run == 0) record_error("no trap was injected");
    if (publishes_done == 0 || races_accepted + races_rejected == 0)
      record_error("no publish to a freed set, or no raced publish");
  endtask

  // Publish swept across the dispatch of a new group's first job, which a change unparks
  task automatic publish_sweep(int steps);
    int set = 5;
    logic [2:0] current = `RDS_PART_4X64;
    longint offsets_accepted[$];
    longint offsets_rejected[$];
    longint dispatch_low = -1;
    longint dispatch_high = -1;
    int first = 0;
    logic [31:0] value;
    bit met;
    stage_variant(0);
    sw.publish(set);
    for (int step = -1; step < steps; step++) begin
      logic [2:0] target = (current == `RDS_PART_4X64) ? `RDS_PART_128_64_64 : `RDS_PART_4X64;
      job_item job = full_job(4, $sformatf("unparked_%0d", step + 1), 12, band_code(
                                 partition_width(target, 0)));
      longint unsigned slot;
      longint start;
      job.set = set;
      stage_variant(step + 1);
      sw.enqueue(job, 1'b1);
      slot = sw.desc_slot(4, job.index);
      sw.doorbell(4);
      sw.bus.poll(queue_reg(4, `RDS_QREG_STATUS), QUEUE_PARKED, QUEUE_PARKED, 5000, met, value);
      if (!met) record_error($sformatf("step %0d: queue 4 not parked under %s", step,
                                       partition_name(current)));

      // The change unparks the job, and the new group fetches its descriptor again
      memory.read_done.delete(slot);
      sw.bus.write(`RDS_REG_PARTITION, {29'd0, target});
      start = axil.cycle;
      while (!memory.read_done.exists(slot) && axil.cycle - start < 5000) @(posedge clk);
      if (!memory.read_done.exists(slot)) begin
        record_error($sformatf("step %0d: descriptor not fetched again after the change", step));
        memory.read_done[slot] = axil.cycle;
      end
      if (step < 0) begin
        // Find the dispatch from the set's count, read back to back
        longint previous = memory.read_done[slot];
        longint cycle = -1;
        do begin
          if (cycle >= 0) previous = cycle;
          timed_read(`RDS_REG_SET_STATUS + 16'(4 * set), value, cycle);
        end while (value[`RDS_SET_STATUS_COUNT] == 0 && cycle - start < 5000);
        dispatch_low = previous - memory.read_done[slot];
        dispatch_high = cycle - 1 - memory.read_done[slot];
        first = dispatch_low - steps / 2 - 1 > 0 ? int'(dispatch_low) - steps / 2 - 1 : 0;
        $display("tb_top: dispatch %0d to %0d cycles after the descriptor, publish swept from %0d cycles",
                 dispatch_low, dispatch_high, first);
        sw.expect_job(job);
      end else begin
        bit accepted;
        longint when;
        string outcome;
        repeat (first + step) @(posedge clk);
        sw.publish_at(set, accepted, when);
        sw.expect_job(job);
        outcome = accepted ? "accepted" : "rejected";
        $display("tb_top: step %0d: publish %0d cycles after the descriptor, %s", step,
                 when - memory.read_done[slot], outcome);
        if (accepted) offsets_accepted.push_back(when - memory.read_done[slot]);
        else offsets_rejected.push_back(when - memory.read_done[slot]);
      end
      wait_queue_empty(4);
      sw.bus.poll(`RDS_REG_PART_STATUS, PART_PENDING | 32'h7, {29'd0, target}, 5000, met, value);
      if (!met) record_error($sformatf("step %0d: %s not in force", step, partition_name(target)));
      sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
      current = target;
    end

    // A publish before the dispatch is taken, one in or after its cycle is refused
    if (offsets_accepted.size() == 0 || offsets_rejected.size() == 0) begin
      record_error($sformatf("sweep gave %0d accepted and %0d rejected publishes, not both",
                             offsets_accepted.size(), offsets_rejected.size()));
    end else begin
      longint latest_accepted = offsets_accepted[0];
      longint earliest_rejected = offsets_rejected[0];
      foreach (offsets_accepted[k])
      if (offsets_accepted[k] > latest_accepted) latest_accepted = offsets_accepted[k];
      foreach (offsets_rejected[k])
      if (offsets_rejected[k] < earliest_rejected) earliest_rejected = offsets_rejected[k];
      $display("tb_top: latest accepted publish at %0d, earliest rejected at %0d, dispatch %0d to %0d",
               latest_accepted, earliest_rejected, dispatch_low, dispatch_high);
      if (latest_accepted >= earliest_rejected)
        record_error($sformatf("publish accepted at %0d cycles after the descriptor but rejected at %0d",
                               latest_accepted, earliest_rejected));
    end
  endtask

  // Change requested while another is pending, and codes outside the table
  task automatic expect_rejected(logic [2:0] code, logic [2:0] requested, string what);
    sw.bus.write(`RDS_REG_PARTITION, {29'd0, code});
    sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, PART_REJECTED | PART_PENDING, what);
    sw.bus.check(`RDS_REG_PARTITION, 32'h7, {29'd0, requested}, {what, ": PARTITION"});
    sw.bus.write(`RDS_REG_PART_STATUS, PART_REJECTED);
    sw.bus.check(`RDS_REG_PART_STATUS, PART_REJECTED, 32'h0, {what, ": REJECTED cleared"});
  endtask

  task automatic test_reconf_corners();
    int steps = jobs_wanted > 0 ? jobs_wanted : 6;
    job_item long_job;
    job_item bad;
    job_item parker;
    job_item steered[$];
    logic [31:0] cells_before[ARRAYS];
    logic [31:0] value;
    longint steered_cells = 0;
    bit met;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.queue_setup(2, 4, 4, 2);
    sw.queue_setup(4, 4, 4, 0);
    sw.queue_setup(5, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.start_pollers();

    // Code in force while jobs run
    $display("tb_top: write of the code in force");
    long_job = full_job(5, "steered_long", 500, `RDS_BAND_64);
    sw.submit(long_job);
    sw.submit(full_job(2, "beside", 200, `RDS_BAND_64));
    sw.bus.poll(`RDS_REG_STATUS, 32'h60, 32'h60, 5000, met, value);
    if (!met) record_error("arrays 1 and 2 not active");
    sw.bus.write(`RDS_REG_PARTITION, `RDS_PART_4X64);
    sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, 32'h0, "code in force: PART_STATUS");
    sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, 32'h0, "code in force: no RECONF");
    sw.bus.check(`RDS_REG_STATUS, 32'h60, 32'h60, "code in force: arrays 1 and 2 still active");

    // Second steering write while the first waits for the queue's job
    $display("tb_top: steering replaced while pending");
    sw.bus.write(queue_reg(5, `RDS_QREG_STEER), 2);
    sw.bus.check(queue_reg(5, `RDS_QREG_STATUS), STEER_WAITING, STEER_WAITING, "STEER_PENDING");
    sw.bus.check(queue_reg(5, `RDS_QREG_STEER), 32'h3, 2, "STEER after the first write");
    for (int k = 0; k < 2; k++) begin
      job_item job = full_job(5, $sformatf("steered_%0d", k), 80, `RDS_BAND_64);
      sw.enqueue(job);
      steered.push_back(job);
      steered_cells += cpl_field(job.expect_record, CPL_CELLS);
    end
    sw.doorbell(5);
    repeat (100) @(posedge clk);
    check_fetch(long_job, long_job.index + 1, long_job.seq + 1, "steering pending");
    sw.bus.write(queue_reg(5, `RDS_QREG_STEER), 3);
    sw.bus.check(queue_reg(5, `RDS_QREG_STEER), 32'h3, 3, "STEER after the second write");
    sw.bus.check(queue_reg(5, `RDS_QREG_STATUS), STEER_WAITING, STEER_WAITING,
                 "STEER_PENDING after the second write");
    sw.home[5] = 3;
    wait_queue_empty(2);
    for (int a = 0; a < ARRAYS; a++) sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), cells_before[a]);
    sw.bus.poll(queue_reg(5, `RDS_QREG_STATUS), STEER_WAITING, 32'h0, 20000, met, value);
    if (!met) record_error("STEER_PENDING of queue 5 never cleared");
    sw.drain("steering");
    for (int a = 1; a < ARRAYS; a++) begin
      longint expected = a == 1 ? cpl_field(long_job.expect_record, CPL_CELLS) :
          a == 3 ? steered_cells : 0;
      sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), value);
      if (longint'(value - cells_before[a]) != expected)
        record_error($sformatf("STAT_CELLS[%0d] grew by %0d across the steering change, expected %0d",
                               a, value - cells_before[a], expected));
    end

    // Queue 0 halted on array 0 while a change drains array 1
    $display("tb_top: change with a halted queue on an affected array");
    bad = full_job(0, "bad_band", 40, 3);
    parker = full_job(0, "parks", 60, `RDS_BAND_64);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(bad);
    sw.enqueue(parker);
    sw.doorbell(0);
    expect_trap_halt(bad);
    clear_queue_irq(0);
    long_job = full_job(1, "draining", 400, `RDS_BAND_64);
    sw.submit(long_job);
    sw.bus.poll(`RDS_REG_STATUS, 32'h20, 32'h20, 5000, met, value);
    if (!met) record_error("array 1 not active");
    sw.bus.write(`RDS_REG_PARTITION, `RDS_PART_128_64_64);
    sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, PART_PENDING, "pending behind array 1");
    sw.bus.check(queue_reg(0, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_HALTED, "halted while pending");

    // Requests while pending are refused and change nothing
    $display("tb_top: requests while a change is pending");
    expect_rejected(`RDS_PART_64_64_128, `RDS_PART_128_64_64, "second request");
    expect_rejected(3'b100, `RDS_PART_128_64_64, "code 4 while pending");
    expect_rejected(`RDS_PART_4X64, `RDS_PART_128_64_64, "old code while pending");
    sw.bus.poll(`RDS_REG_PART_STATUS, PART_FIELDS, {29'd0, `RDS_PART_128_64_64}, 20000, met, value);
    if (!met) record_error($sformatf("128+64+64 not in force: PART_STATUS 0x%03h", value));
    sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, RECONF_BIT, "RECONF after the change");
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
    sw.bus.check(queue_reg(0, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_HALTED, "halted after the change");
    sw.bus.write(`RDS_REG_PARTITION, 3'b110);
    sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, PART_REJECTED | `RDS_PART_128_64_64,
                 "code 6 rejected");
    sw.bus.write(`RDS_REG_PART_STATUS, PART_REJECTED);

    // After RESUME the mended job runs 128 wide and the 64-wide one parks
    bad.band = `RDS_BAND_128;
    sw.write_descriptor(bad);
    resume_trapped(bad);
    sw.poll_pause[0] = 1'b0;
    while (sw.pending[0].size() > 1) @(posedge clk);
    sw.bus.poll(queue_reg(0, `RDS_QREG_STATUS), PARKED_FIELDS, QUEUE_PARKED, 5000, met, value);
    if (!met) record_error($sformatf("queue 0 not parked with band 64: STATUS 0x%03h", value));
    set_partition(`RDS_PART_4X64);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.drain("halted across a change");

    // Publish and dispatch in one cycle
    $display("tb_top: publish swept across a dispatch after a change");
    publish_sweep(steps);

    sw.stop_pollers();
    check_statistics_extra("corners", 0);
  endtask
