// Partition chain, halting and live steering tests

  // Loaders on queues 0 to 3, fitting jobs on 4 to 7 and jobs of another width on 8 to 11
  localparam int FIT_QUEUE = 4;
  localparam int OTHER_QUEUE = 8;
  localparam int OTHER_QUEUES = 4;
  localparam int CHAIN_CHANGES = 20;

  // Partition before each change: a closed walk that takes every ordered pair once
  function automatic logic [2:0] chain_code(int step);
    string path = "ABACADAEBCBDBECDCEDEA";
    case (path[step])
      "B": return `RDS_PART_128_64_64;
      "C": return `RDS_PART_64_64_128;
      "D": return `RDS_PART_2X128;
      "E": return `RDS_PART_1X256;
      default: return `RDS_PART_4X64;
    endcase
  endfunction

  task automatic chain_bring_up();
    clear_figures();
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    for (int q = 0; q < QUEUES; q++) sw.queue_setup(q, 4, 4, q % ARRAYS);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.start_pollers();
  endtask

  // Empty a queue whose jobs never run: disable it, wait for idle, then RESET and enable it again
  task automatic drop_queue(int queue_id, string label);
    logic [31:0] value;
    bit met;
    queue_command(queue_id, 32'h0);
    wait_queue_state(queue_id, `RDS_QSTATE_IDLE, 5000, {label, ": disabled"}, met);
    queue_command(queue_id, QUEUE_RESET);
    read_queue(queue_id, `RDS_QREG_STATUS, value);
    if (value[`RDS_QSTATUS_STATE] != `RDS_QSTATE_IDLE || value[`RDS_QSTATUS_PARKED] ||
        value[`RDS_QSTATUS_IGNORED])
      record_error($sformatf("%s: queue %0d STATUS 0x%03h after RESET", label, queue_id, value));
    forget_queue(queue_id);
    queue_command(queue_id, QUEUE_ENABLE);
  endtask

  // One change with every array loaded. Each unaffected group runs a long job across it and each
  // old group of the affected arrays a medium job, whose end sets the drain. The fitting job of
  // each new group is parked before the write, or with unknown_fit rung right after it, behind
  // jobs of the old width on other queues of the group.
  task automatic chain_step(logic [2:0] from_code, logic [2:0] to_code, bit unknown_fit,
                            int drain_length);
    logic [3:0] affected = affected_arrays(from_code, to_code);
    string label = {partition_name(from_code), " to ", partition_name(to_code)};
    int leaders[$];
    job_item fits[$];
    int others[$];
    job_item other_jobs[$];
    logic [31:0] value;
    bit met;
    $display("tb_top: change %s, cycle %0d", label, axil.cycle);

    // Queue a long or medium job on each old group
    for (int a = 0; a < ARRAYS; a++) begin
      int band = band_code(partition_width(from_code, a));
      if (group_leader(from_code, a) != a) continue;
      if (affected[a]) enqueue_full(full_job(a, "medium", drain_length, band));
      else enqueue_full(full_job(a, "long", drain_length + 400, band));
    end

    // Queue the fitting job of each new group
    for (int a = 0; a < ARRAYS; a++) begin
      job_item job;
      if (!affected[a] || group_leader(to_code, a) != a) continue;
      job = full_job(FIT_QUEUE + a, "fitting", AFTER_LENGTH,
                     band_code(partition_width(to_code, a)));
      enqueue_full(job);
      watch_job(job);
      leaders.push_back(a);
      fits.push_back(job);
    end

    // Spread jobs of the old width over the new groups
    if (unknown_fit)
      for (int k = 0; k < OTHER_QUEUES; k++) begin
        int queue_id = OTHER_QUEUE + k;
        int leader = leaders[k%leaders.size()];
        job_item job = full_job(queue_id, "other_width", AFTER_LENGTH,
                                band_code(partition_width(from_code, leader)));
        sw.bus.write(queue_reg(queue_id, `RDS_QREG_STEER), leader);
        sw.home[queue_id] = leader;
        enqueue_full(job);
        watch_job(job);
        others.push_back(queue_id);
        other_jobs.push_back(job);
      end

    // Park the fitting jobs first, because an old group fetches and parks one descriptor at a
    // time, and the drain must leave the new leaders time to fetch them again
    if (!unknown_fit)
      foreach (fits[k]) begin
        sw.doorbell(fits[k].queue);
        sw.bus.poll(queue_reg(fits[k].queue, `RDS_QREG_STATUS), PARKED_FIELDS,
                    QUEUE_PARKED | (32'(fits[k].band) << 5), 5000, met, value);
        if (!met)
          record_error($sformatf("%s: queue %0d not parked on its fitting job: STATUS 0x%03h",
                                 label, fits[k].queue, value));
      end

    // Start the loaders, then ring the old-width jobs behind them
    for (int a = 0; a < ARRAYS; a++) if (group_leader(from_code, a) == a) sw.doorbell(a);
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
    if (!met) record_error($sformatf("%s: ACTIVE reads 0x%h, not every array started", label,
                                     value[`RDS_STATUS_ACTIVE]));
    if (unknown_fit) begin
      foreach (others[k]) sw.doorbell(others[k]);
      repeat (400) @(posedge clk);
      foreach (others[k]) begin
        read_queue(others[k], `RDS_QREG_STATUS, value);
        if (value[`RDS_QSTATUS_PARKED])
          record_error($sformatf("%s: queue %0d parked before the change, its width fits the old group",
                                 label, others[k]));
      end
      foreach (leaders[k]) ring_after_write.push_back(FIT_QUEUE + leaders[k]);
    end

    timed_change(label, to_code, leaders, fits);

    // Count the old-width queues that the new leaders parked, then drop them
    if (unknown_fit) begin
      int parked = 0;
      foreach (others[k]) begin
        read_queue(others[k], `RDS_QREG_STATUS, value);
        if (value[`RDS_QSTATUS_PARKED]) parked++;
      end
      $display("tb_top: %s: %0d of %0d queues of the old width parked once the new groups ran",
               label, parked, others.size());
      foreach (other_jobs[k])
        $display("tb_top: %s: descriptor of queue %0d job %0d (home %0d) read at%s", label,
                 other_jobs[k].queue, other_jobs[k].index, sw.home[other_jobs[k].queue],
                 descriptor_reads(other_jobs[k]));

      // Each new leader has eligible queues from the write on, so it must fetch a descriptor
      // before the drain ends
      foreach (leaders[k]) begin
        int entry = return_labels.size() - leaders.size() + k;
        longint write_cycle = return_writes[entry];
        longint drain_end = write_cycle + return_drains[entry];
        longint first = descriptor_done(fits[k], write_cycle + 1);
        foreach (other_jobs[j]) begin
          longint done = descriptor_done(other_jobs[j], write_cycle + 1);
          if (sw.home[other_jobs[j].queue] == leaders[k] && done >= 0 && (first < 0 || done < first))
            first = done;
        end
        $display("tb_top: %s: group led by %0d fetched its first descriptor at %0d, %0d cycles after the write, drain from %0d to %0d",
                 label, leaders[k], first, first - write_cycle, write_cycle, drain_end);
        if (first < 0 || first >= drain_end)
          record_error($sformatf("%s: group led by array %0d fetched no descriptor in the drain of %0d cycles, the first arrived at %0d, %0d after the drain end",
                                 label, leaders[k], return_drains[entry], first, first - drain_end));
      end
      foreach (others[k]) drop_queue(others[k], label);
    end
    sw.drain(label);
    unwatch_all();
  endtask

  // Returns of the new groups against 64 cycles. With premise_only, a return whose first job was
  // not in before the drain ended is printed and not judged.
  function automatic void judge_returns(bit premise_only);
    longint worst = -1;
    longint worst_unjudged = -1;
    string worst_label = "none";
    string unjudged_label = "none";
    foreach (return_labels[k]) begin
      string verdict = return_low[k] > RETURN_LIMIT ? "FAIL" :
          return_high[k] > RETURN_LIMIT ? "UNDECIDED" : "PASS";
      if (premise_only && !return_prefetched[k]) begin
        $display("tb_top: return of the %s: %0d to %0d cycles after a drain of %0d, first job not in by the drain end, not judged",
                 return_labels[k], return_low[k], return_high[k], return_drains[k]);
        if (return_high[k] > worst_unjudged) begin
          worst_unjudged = return_high[k];
          unjudged_label = return_labels[k];
        end
        continue;
      end
      $display("tb_top: return of the %s: %0d to %0d cycles after a drain of %0d (limit %0d) %s",
               return_labels[k], return_low[k], return_high[k], return_drains[k], RETURN_LIMIT,
               verdict);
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
    $display("tb_top: worst judged return %0d cycles, %s", worst, worst_label);
    if (premise_only)
      $display("tb_top: worst return not judged %0d cycles, %s", worst_unjudged, unjudged_label);
  endfunction

  // Every ordered pair of partitions with a parked fitting job
  task automatic test_reconf_every_change();
    int changes = jobs_wanted > 0 && jobs_wanted < CHAIN_CHANGES ? jobs_wanted : CHAIN_CHANGES;
    chain_bring_up();
    steady_writes = 1'b1;
    for (int step = 0; step < changes; step++)
      chain_step(chain_code(step), chain_code(step + 1), 1'b0, 500);
    sw.stop_pollers();
    check_statistics_extra("every change", 0);
    judge_idle();
    judge_returns(1'b0);
  endtask

  // Every ordered pair again, with the fitting job rung after the write behind old-width jobs
  task automatic test_reconf_unknown_fit();
    int changes = jobs_wanted > 0 && jobs_wanted < CHAIN_CHANGES ? jobs_wanted : CHAIN_CHANGES;
    chain_bring_up();
    steady_writes = 1'b1;
    for (int step = 0; step < changes; step++)
      chain_step(chain_code(step), chain_code(step + 1), 1'b1, 1100);
    sw.stop_pollers();
    check_statistics_extra("unknown fit", 0);
    judge_idle();
    judge_returns(1'b1);
  endtask

  // Trap registers and state of a halting queue, which a change must leave alone
  task automatic check_halting_queue(job_item bad, bit enable, string what);
    logic [31:0] value;
    read_queue(bad.queue, `RDS_QREG_STATUS, value);
    if (value[`RDS_QSTATUS_STATE] != `RDS_QSTATE_HALTING &&
        value[`RDS_QSTATUS_STATE] != `RDS_QSTATE_HALTED)
      record_error($sformatf("%s: queue %0d is %s, expected halting or halted", what, bad.queue,
                             state_name(value[`RDS_QSTATUS_STATE])));
    read_queue(bad.queue, `RDS_QREG_CTRL, value);
    if (value[`RDS_QCTRL_ENABLE] != enable)
      record_error($sformatf("%s: queue %0d ENABLE reads %0d, expected %0d", what, bad.queue,
                             value[`RDS_QCTRL_ENABLE], enable));
    check_fetch(bad, bad.index, bad.seq + 1, what);
    check_trap_registers(bad, 1'b0);
  endtask

  // A younger job traps at dispatch while the older one waits to start on an array that a change
  // written at that moment affects. The memory holds back the older job's sequence reads, because
  // a job that waits behind another job holds its group's one next-job slot, so nothing younger
  // of its queue is picked. Before a SKIP, ENABLE is cleared while the queue halts and must
  // stay stored across the change.
  task automatic halting_case(int array, logic [2:0] code, bit resume);
    int queue_id = array;
    int leader = group_leader(code, array);
    int band = band_code(partition_width(code, array));
    string label = $sformatf("halting queue %0d, 4x64 to %s", queue_id, partition_name(code));
    job_item older = full_job(queue_id, "older", 120, `RDS_BAND_64);
    job_item bad = full_job(queue_id, "bad_band", 40, 3);
    job_item fitting = null;
    job_item misfit;
    logic [31:0] cells_before[ARRAYS];
    logic [31:0] busy_at_write;
    logic [31:0] value;
    longint drained_cells;
    longint write_cycle;
    longint start;
    bit met;
    $display("tb_top: %s, %s", label, resume ? "RESUME" : "SKIP");
    for (int a = 0; a < ARRAYS; a++) sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), cells_before[a]);

    // Queue the older job with its sequences held, the trapping job and jobs behind it
    sw.poll_pause[queue_id] = 1'b1;
    enqueue_full(older);
    memory.hold_reads(older.query_base, window_bytes(older.alphabet, older.query_window));
    memory.hold_reads(older.target_base, window_bytes(older.alphabet, older.target_window));
    sw.enqueue(bad);
    if (!resume) begin
      fitting = full_job(queue_id, "fits_new", 80, band);
      enqueue_full(fitting);
    end
    misfit = full_job(queue_id, "misfit", 60, `RDS_BAND_64);
    enqueue_full(misfit);
    sw.doorbell(queue_id);

    // Write the change as soon as the queue is seen halting
    start = axil.cycle;
    do read_queue(queue_id, `RDS_QREG_STATUS, value);
    while (value[`RDS_QSTATUS_STATE] == `RDS_QSTATE_RUNNING && axil.cycle - start < 5000);
    sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, code}, write_cycle);
    $display("tb_top: %s: queue %s at %0d, change written at %0d", label,
             state_name(value[`RDS_QSTATUS_STATE]), axil.cycle, write_cycle);
    if (value[`RDS_QSTATUS_STATE] != `RDS_QSTATE_HALTING)
      record_error($sformatf("%s: queue %0d is %s before the write, expected halting", label,
                             queue_id, state_name(value[`RDS_QSTATUS_STATE])));

    sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * array), busy_at_write);
    sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, PART_PENDING, {label, ": pending"});
    check_halting_queue(bad, 1'b1, {label, ": at the write"});
    if (!resume) queue_command(queue_id, 32'h0);

    // Check that the change waits for the older job, which is not squashed back
    repeat (300) @(posedge clk);
    sw.bus.check(`RDS_REG_PART_STATUS, PART_FIELDS, PART_PENDING,
                 {label, ": pending while the older job waits"});
    check_halting_queue(bad, resume, {label, ": older job waiting"});
    sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * array), value);
    if (value != busy_at_write)
      record_error($sformatf("%s: array %0d advanced %0d anti-diagonals with the older job's reads held",
                             label, array, value - busy_at_write));
    memory.release_held_reads();
    sw.bus.poll(`RDS_REG_PART_STATUS, PART_FIELDS, {29'd0, code}, 20000, met, value);
    if (!met) record_error($sformatf("%s: PART_STATUS 0x%03h, change not in force", label, value));
    drained_cells = cpl_field(older.expect_record, CPL_CELLS);
    sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * array), value);
    $display("tb_top: %s: in force at %0d, STAT_CELLS[%0d] grew by %0d, expected %0d", label,
             axil.cycle, array, value - cells_before[array], drained_cells);
    if (longint'(value - cells_before[array]) != drained_cells)
      record_error($sformatf("%s: STAT_CELLS[%0d] grew by %0d when the change took effect, expected %0d with the older job's",
                             label, array, value - cells_before[array], drained_cells));
    check_halting_queue(bad, resume, {label, ": after the change"});
    sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, RECONF_BIT, {label, ": RECONF"});
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);

    // Expect the older job's record, then the trap record
    expect_trap_halt(bad, 20000);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_CTRL), QUEUE_ENABLE, resume ? QUEUE_ENABLE : 32'h0,
                 {label, ": ENABLE when halted"});
    if (sw.finished[queue_id].size() < 2 || sw.finished[queue_id][$-1] != older)
      record_error($sformatf("%s: the older job's record is not the one before the trap record",
                             label));
    clear_queue_irq(queue_id);

    // Run the jobs behind on the new group of the home array, or park them
    for (int a = 0; a < ARRAYS; a++) sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), cells_before[a]);
    if (resume) begin
      bad.band = band;
      sw.write_descriptor(bad);
      resume_trapped(bad);
      fitting = sw.pending[queue_id][0];
    end else begin
      skip_trapped(queue_id);
    end
    sw.poll_pause[queue_id] = 1'b0;
    start = axil.cycle;
    while (sw.pending[queue_id].size() > 1 && axil.cycle - start < 20000) @(posedge clk);
    sw.bus.poll(queue_reg(queue_id, `RDS_QREG_STATUS), PARKED_FIELDS | 32'h7,
                QUEUE_PARKED | (32'(`RDS_BAND_64) << 5) | `RDS_QSTATE_RUNNING, 5000, met, value);
    if (!met)
      record_error($sformatf("%s: queue %0d not parked on its 64-wide job: STATUS 0x%03h", label,
                             queue_id, value));
    for (int a = 0; a < ARRAYS; a++) begin
      longint expected = a == leader ? cpl_field(fitting.expect_record, CPL_CELLS) : 0;
      sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), value);
      if (longint'(value - cells_before[a]) != expected)
        record_error($sformatf("%s: STAT_CELLS[%0d] grew by %0d after %s, expected %0d", label, a,
                               value - cells_before[a], resume ? "RESUME" : "SKIP", expected));
    end

    // Return to 4x64, where the parked job runs
    set_partition(`RDS_PART_4X64);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.drain(label);
  endtask

  task automatic test_reconf_halting();
    chain_bring_up();
    halting_case(0, `RDS_PART_128_64_64, 1'b1);
    halting_case(3, `RDS_PART_64_64_128, 1'b0);
    halting_case(1, `RDS_PART_1X256, 1'b1);
    halting_case(2, `RDS_PART_2X128, 1'b0);
    sw.stop_pollers();
    check_statistics_extra("halting", 0);
  endtask

  // Steer one queue with a job in flight while every array runs. The job waits behind the
  // source array's long job, or with running set is the one the source array runs. A second
  // target, when it differs, replaces the first while the move is pending.
  task automatic steer_round(int source, int first_target, int final_target, bit running);
    int queue_id = FIT_QUEUE + source;
    logic [3:0] counted = ~((4'h1 << source) | (4'h1 << final_target));
    string label = $sformatf("queue %0d from array %0d to %0d", queue_id, source, final_target);
    job_item loaders[ARRAYS];
    job_item moving;
    job_item moved[$];
    logic [31:0] cells_before[ARRAYS];
    logic [31:0] busy_before[ARRAYS];
    longint cycle_before[ARRAYS];
    logic [31:0] value;
    longint write_cycle;
    longint clear_cycle;
    longint unsigned slot;
    bit met;
    if (first_target != final_target)
      label = {label, $sformatf(", first to %0d", first_target)};
    $display("tb_top: steering %s, cycle %0d", label, axil.cycle);
    for (int a = 0; a < ARRAYS; a++) sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), cells_before[a]);

    // Load every array, the source with the moving job itself or a loader ahead of it
    for (int a = 0; a < ARRAYS; a++) begin
      if (a == source && running) continue;
      loaders[a] = full_job(a, "long", a == source ? 400 : 1400, `RDS_BAND_64);
      enqueue_full(loaders[a]);
      sw.doorbell(a);
    end
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0 & ~(32'h10 << source), 32'hF0 & ~(32'h10 << source), 8000,
                met, value);
    moving = full_job(queue_id, "in_flight", running ? 400 : 150, `RDS_BAND_64);
    enqueue_full(moving);
    sw.doorbell(queue_id);
    slot = sw.cpl_slot(queue_id, moving.seq);
    sw.bus.poll(queue_reg(queue_id, `RDS_QREG_FETCH), 32'hFFFF, (moving.index + 1) % 65536, 5000,
                met, value);
    if (!met) record_error($sformatf("%s: the job was never picked", label));
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
    if (!met) record_error($sformatf("%s: ACTIVE reads 0x%h, not every array started", label,
                                     value[`RDS_STATUS_ACTIVE]));

    // Write with the counted arrays in their stride, then ring two jobs behind the moving one
    wait_steady(counted, label);
    for (int a = 0; a < ARRAYS; a++)
    if (counted[a]) timed_read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy_before[a], cycle_before[a]);
    sw.bus.write_at(queue_reg(queue_id, `RDS_QREG_STEER), first_target, write_cycle);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), STEER_WAITING, STEER_WAITING,
                 {label, ": STEER_PENDING on the write"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STEER), 32'h3, first_target,
                 {label, ": STEER after the write"});
    if (memory.write_done.exists(slot))
      record_error($sformatf("%s: the moving job completed before the write", label));
    for (int k = 0; k < 2; k++) begin
      job_item job = full_job(queue_id, $sformatf("moved_%0d", k), 100, `RDS_BAND_64);
      enqueue_full(job);
      moved.push_back(job);
    end
    sw.doorbell(queue_id);
    repeat (60) @(posedge clk);
    check_fetch(moving, moving.index + 1, moving.seq + 1, {label, ": pending"});
    if (first_target != final_target) begin
      sw.bus.write(queue_reg(queue_id, `RDS_QREG_STEER), final_target);
      sw.bus.check(queue_reg(queue_id, `RDS_QREG_STEER), 32'h3, final_target,
                   {label, ": STEER after the second write"});
      sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), STEER_WAITING, STEER_WAITING,
                   {label, ": STEER_PENDING after the second write"});
    end
    sw.home[queue_id] = final_target;

    // Wait for the move, which must follow the return of the moving job's record
    sw.bus.poll(queue_reg(queue_id, `RDS_QREG_STATUS), STEER_WAITING, 32'h0, 20000, met, value);
    clear_cycle = axil.cycle;
    if (!met) record_error($sformatf("%s: STEER_PENDING never cleared", label));
    if (!memory.write_done.exists(slot) || memory.write_done[slot] > clear_cycle)
      record_error($sformatf("%s: STEER_PENDING seen clear at %0d before the moving job's record returned",
                             label, clear_cycle));
    for (int a = 0; a < ARRAYS; a++) begin
      logic [31:0] busy_after;
      longint cycle_after;
      longint idle;
      if (!counted[a]) continue;
      timed_read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy_after, cycle_after);
      idle = (cycle_after - cycle_before[a]) - longint'(busy_after - busy_before[a]);
      idle_labels.push_back($sformatf("array %0d across the steering of %s", a, label));
      idle_counts.push_back(idle);
      idle_windows.push_back(cycle_after - cycle_before[a]);
    end
    sw.bus.read(`RDS_REG_STATUS, value);
    for (int a = 0; a < ARRAYS; a++) if (counted[a]) idle_covered.push_back(value[4+a]);
    $display("tb_top: %s: written at %0d, the job's record returned at %0d, STEER_PENDING seen clear at %0d",
             label, write_cycle, memory.write_done.exists(slot) ? memory.write_done[slot] : -1,
             clear_cycle);
    sw.drain(label);

    // Check the cells of each array: its loader, the moving job on the source and the moved
    // jobs on the target
    for (int a = 0; a < ARRAYS; a++) begin
      longint expected = 0;
      if (loaders[a] != null) expected += cpl_field(loaders[a].expect_record, CPL_CELLS);
      if (a == source) expected += cpl_field(moving.expect_record, CPL_CELLS);
      if (a == final_target) foreach (moved[k]) expected += cpl_field(moved[k].expect_record, CPL_CELLS);
      sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), value);
      if (longint'(value - cells_before[a]) != expected)
        record_error($sformatf("%s: STAT_CELLS[%0d] grew by %0d, expected %0d", label, a,
                               value - cells_before[a], expected));
    end
  endtask

  task automatic test_steer_live();
    chain_bring_up();
    steer_round(0, 1, 1, 1'b0);
    steer_round(1, 3, 2, 1'b1);
    steer_round(2, 3, 0, 1'b0);
    steer_round(3, 2, 2, 1'b1);
    sw.stop_pollers();
    check_statistics_extra("steering", 0);
    judge_idle();
  endtask
