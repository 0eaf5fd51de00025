// Partition change race tests

  localparam int RACE_CHANGE_LIMIT = 6000;

  // Partition controller watch
  // PENDING and the switch are taken from the controller's checker, to tell which write of a
  // train was accepted and how many cycles after the switch. The register port could show it
  // only with reads between the writes. A netlist keeps none of these names.
  longint race_switch_cycle = -1;
  longint race_accept_cycles[$];
  longint race_accept_gaps[$];
  int race_rejects = 0;

`ifndef RDS_GATE_LEVEL
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_qmgr.u_reconf.u_rds_reconf_chk.switch_o) race_switch_cycle = axil.cycle;
      if (axil.awvalid && axil.wvalid && axil.awready && axil.wready &&
          axil.awaddr == `RDS_REG_PARTITION) begin
        if (dut.u_qmgr.u_reconf.u_rds_reconf_chk.pending_o) begin
          race_rejects++;
        end else begin
          race_accept_cycles.push_back(axil.cycle);
          race_accept_gaps.push_back(race_switch_cycle < 0 ? -1 : axil.cycle - race_switch_cycle);
        end
      end
    end
  end
`endif

  // Partitions that give a home array's group a band width, tried in table order after the
  // preferred one
  function automatic bit race_fits(logic [2:0] code, int home_array, int band);
    return band_code(partition_width(code, home_array)) == band;
  endfunction

  function automatic logic [2:0] race_fitting(logic [2:0] preferred, int home_array, int band);
    logic [2:0] codes[5] = '{`RDS_PART_4X64, `RDS_PART_128_64_64, `RDS_PART_64_64_128,
                             `RDS_PART_2X128, `RDS_PART_1X256};
    if (race_fits(preferred, home_array, band)) return preferred;
    foreach (codes[k]) if (race_fits(codes[k], home_array, band)) return codes[k];
    return preferred;
  endfunction

  // Change the partition and wait until it is in force. A change that never takes effect
  // leaves the block wedged, so it ends the test.
  task automatic race_change(logic [2:0] code, string label);
    logic [31:0] value;
    longint written;
    bit met;
    sw.bus.read(`RDS_REG_PART_STATUS, value);
    if (value[`RDS_PART_STATUS_PENDING])
      record_error($sformatf("%s: a change from %s is still pending", label,
                             partition_name(value[2:0])));
    if (value[2:0] == code && !value[`RDS_PART_STATUS_PENDING]) return;
    sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, code}, written);
    sw.bus.poll(`RDS_REG_PART_STATUS, PART_PENDING | 32'h7, {29'd0, code}, RACE_CHANGE_LIMIT, met, value);
    if (!met) begin
      sw.bus.read(`RDS_REG_STATUS, value);
      sw.show_queues();
      report.fail($sformatf("%s: %s still pending %0d cycles after its write at %0d, STATUS 0x%08h",
                            label, partition_name(code), RACE_CHANGE_LIMIT, written, value));
    end
    sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, RECONF_BIT, {label, ": RECONF"});
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
    $display("tb_top: %s: %s in force, written at %0d, cycle %0d", label, partition_name(code),
             written, axil.cycle);
  endtask

  // Run every outstanding job. Whenever each queue with work is parked, change to a partition
  // that fits the first of them, the preferred one if it does.
  task automatic race_settle(logic [2:0] preferred, string label);
    int changes = 0;
    while (sw.jobs_outstanding > 0) begin
      logic [31:0] value;
      logic [31:0] part;
      int parked_queue = -1;
      int parked_band = 0;
      bit all_parked = 1'b1;
      sw.bus.read(`RDS_REG_PART_STATUS, part);
      for (int q = 0; q < QUEUES; q++) begin
        if (sw.pending[q].size() == 0) continue;
        read_queue(q, `RDS_QREG_STATUS, value);
        if (!value[`RDS_QSTATUS_PARKED]) begin
          all_parked = 1'b0;
        end else begin
          if (!part[`RDS_PART_STATUS_PENDING] &&
              race_fits(part[2:0], sw.home[q], int'(value[`RDS_QSTATUS_PARKED_BAND])))
            record_error($sformatf("%s: queue %0d parked on band code %0d, which its group has under %s",
                                   label, q, value[`RDS_QSTATUS_PARKED_BAND],
                                   partition_name(part[2:0])));
          if (parked_queue < 0) begin
            parked_queue = q;
            parked_band = int'(value[`RDS_QSTATUS_PARKED_BAND]);
          end
        end
      end
      if (all_parked && parked_queue >= 0) begin
        changes++;
        if (changes > 12) report.fail($sformatf("%s: jobs still parked after 12 changes", label));
        race_change(race_fitting(preferred, sw.home[parked_queue], parked_band),
                    $sformatf("%s, queue %0d parked", label, parked_queue));
      end else begin
        repeat (64) @(posedge clk);
      end
    end
  endtask

  // Offsets of a sweep from +offset_low and +offset_high, one step each
  task automatic race_offsets(int low_default, int high_default, output int low, output int high);
    low = low_default;
    high = high_default;
    void'($value$plusargs("offset_low=%d", low));
    void'($value$plusargs("offset_high=%d", high));
    if (high < low) report.fail($sformatf("offset range %0d to %0d is empty", low, high));
  endtask

  // Wait for the first beat of a job's descriptor, and give its cycle
  task automatic race_first_beat(job_item job, string label, output longint first_beat);
    longint unsigned slot = sw.desc_slot(job.queue, job.index);
    longint start = axil.cycle;
    first_beat = -1;
    while (first_beat < 0 && axil.cycle - start < 5000) begin
      @(posedge clk);
      foreach (beat_notes[k])
      if (first_beat < 0 && beat_notes[k].addr == slot) first_beat = beat_notes[k].cycle;
    end
    if (first_beat < 0) begin
      memory.release_held_reads();
      report.fail($sformatf("%s: the descriptor of queue %0d job %0d was never read", label,
                            job.queue, job.index));
    end
  endtask

  // Slot handover: a squash-back cuts the job waiting in the start slot of feeder 0 while a
  // dispatch heads for its free slot. Under 64+64+128, queue 3 (home 0) runs a short job and
  // has a second one behind it whose sequence reads are held, so that it waits to start in the
  // second slot once the first has ended. The first slot, freed, takes the pick of the queue's
  // 128-wide third job. Queue 6 (home 0) parks a 128-wide job, and array 1 runs a long job.
  // PARTITION 2x128 is written at a swept offset from the last beat of the third job's
  // descriptor, with the four beats back to back at full ready.
  task automatic test_reconf_slot_handover();
    int low;
    int high;
    logic [31:0] value;
    bit met;
    race_offsets(6, 21, low, high);
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(3, 4, 4, 0);
    sw.queue_setup(6, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.start_pollers();
    race_change(`RDS_PART_64_64_128, "bring-up");

    for (int offset = low; offset <= high; offset++) begin
      string label = $sformatf("offset %0d", offset);
      job_item parked_wide = full_job(6, "parked_wide", 60, `RDS_BAND_128);
      job_item ended = full_job(3, "ended", 100, `RDS_BAND_64);
      job_item waiting = full_job(3, "waiting", 60, `RDS_BAND_64);
      job_item wide_next = full_job(3, "wide_next", 60, `RDS_BAND_128);
      job_item beside = full_job(1, "beside", 300, `RDS_BAND_64);
      longint first_beat;
      longint written;
      longint arrived;

      // Park the wide job of queue 6
      $display("tb_top: %s: write 2x128 %0d cycles after the third descriptor, cycle %0d", label,
               offset, axil.cycle);
      enqueue_full(parked_wide);
      sw.doorbell(6);
      sw.bus.poll(queue_reg(6, `RDS_QREG_STATUS), PARKED_FIELDS,
                  QUEUE_PARKED | (32'(`RDS_BAND_128) << 5), 5000, met, value);
      if (!met) record_error($sformatf("%s: queue 6 not parked on its 128-wide job: STATUS 0x%03h",
                                       label, value));

      // Ring queue 3 with the second job's reads held, and array 1 beside it
      enqueue_full(ended);
      enqueue_full(waiting);
      enqueue_full(wide_next);
      enqueue_full(beside);
      watch_job(wide_next);
      memory.hold_reads(waiting.query_base,
                        window_bytes(waiting.alphabet, waiting.query_window));
      memory.hold_reads(waiting.target_base,
                        window_bytes(waiting.alphabet, waiting.target_window));
      sw.doorbell(3);
      sw.doorbell(1);

      // Write the change against the third job's descriptor
      race_first_beat(wide_next, label, first_beat);
      sw.bus.start_in(first_beat + 3 + offset);
      sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, `RDS_PART_2X128}, written);
      sw.bus.read(`RDS_REG_STATUS, value);
      repeat (40) @(posedge clk);
      memory.release_held_reads();
      arrived = descriptor_done(wide_next, first_beat);
      $display("tb_top: %s: third descriptor in at %0d, change written at %0d (%0d cycles after), ACTIVE 0x%h after the write",
               label, arrived, written, written - arrived, value[`RDS_STATUS_ACTIVE]);
      sw.bus.check(`RDS_REG_PART_STATUS, PART_REJECTED, 32'h0, {label, ": change accepted"});

      // Wait for the change and for queue 6's job, which fits the new group of array 0
      race_change_wait(`RDS_PART_2X128, written, label);
      race_wide_done(parked_wide, label);

      // Run every other job under the partitions that its parked jobs need
      race_settle(`RDS_PART_64_64_128, label);
      race_change(`RDS_PART_64_64_128, {label, ": return"});
      unwatch_all();
    end
    sw.stop_pollers();
    check_statistics_extra("slot handover", 0);
  endtask

  // Wait for a job that fits the partition in force. If it never completes, show whether the
  // block still takes a partition change, then end the test.
  task automatic race_wide_done(job_item job, string label);
    logic [31:0] status;
    logic [31:0] fetch;
    logic [31:0] part;
    longint start = axil.cycle;
    bit met;
    while (sw.pending[job.queue].size() > 0 && axil.cycle - start < 4000) @(posedge clk);
    if (sw.pending[job.queue].size() == 0) return;
    sw.bus.read(`RDS_REG_STATUS, status);
    read_queue(job.queue, `RDS_QREG_FETCH, fetch);
    sw.show_queues();
    sw.bus.write(`RDS_REG_PARTITION, {29'd0, `RDS_PART_64_64_128});
    sw.bus.poll(`RDS_REG_PART_STATUS, PART_FIELDS, {29'd0, `RDS_PART_64_64_128}, 3000, met, part);
    report.fail($sformatf("%s: queue %0d job %0d (%s) not complete 4000 cycles after 2x128 took effect, FETCH 0x%08h, STATUS 0x%08h, and a change to 64+64+128 then reads PART_STATUS 0x%03h after 3000 cycles",
                          label, job.queue, job.index, job.describe(), fetch, status, part));
  endtask

  // Wait for a change already written to take effect
  task automatic race_change_wait(logic [2:0] code, longint written, string label);
    logic [31:0] value;
    bit met;
    sw.bus.poll(`RDS_REG_PART_STATUS, PART_PENDING | 32'h7, {29'd0, code}, RACE_CHANGE_LIMIT, met, value);
    if (!met) begin
      logic [31:0] status;
      sw.bus.read(`RDS_REG_STATUS, status);
      sw.show_queues();
      report.fail($sformatf("%s: %s not in force %0d cycles after its write at %0d: PART_STATUS 0x%03h, STATUS 0x%08h",
                            label, partition_name(code), RACE_CHANGE_LIMIT, written, value,
                            status));
    end
    sw.bus.check(`RDS_REG_IRQ_STATUS, RECONF_BIT, RECONF_BIT, {label, ": RECONF"});
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
    $display("tb_top: %s: %s in force, cycle %0d", label, partition_name(code), axil.cycle);
  endtask

  // Dispatch during a drain: 4x64 in force with every array idle, one 64-wide job on queue 1
  // (home 1), and PARTITION 1x256 written at a swept offset from its descriptor's last beat.
  // Whether the job was validated before the write and squashed back, or after it against
  // width 256, it must park, and nothing may hold its set once the change is in force.
  task automatic test_reconf_dispatch_drain();
    int low;
    int high;
    race_offsets(6, 21, low, high);
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(1, 4, 4, 1);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.start_pollers();

    for (int offset = low; offset <= high; offset++) begin
      string label = $sformatf("offset %0d", offset);
      job_item job = full_job(1, "narrow", 60, `RDS_BAND_64);
      logic [31:0] busy_before[ARRAYS];
      logic [31:0] cells_before[ARRAYS];
      logic [31:0] value;
      logic [31:0] part;
      logic [31:0] count;
      longint first_beat;
      longint written;
      longint arrived;
      longint part_cycle;
      longint count_cycle;
      longint start;
      bit switched = 1'b0;
      bit met;
      $display("tb_top: %s: write 1x256 %0d cycles after the descriptor, cycle %0d", label,
               offset, axil.cycle);
      race_change(`RDS_PART_4X64, {label, ": 4x64"});
      sw.bus.check(`RDS_REG_STATUS, 32'hF1, 32'h1, {label, ": idle before the job"});
      for (int a = 0; a < ARRAYS; a++) begin
        sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy_before[a]);
        sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), cells_before[a]);
      end

      // Ring the job and write the change against its descriptor, whose four beats come back
      // to back at full ready
      sw.poll_pause[1] = 1'b1;
      enqueue_full(job);
      watch_job(job);
      sw.doorbell(1);
      race_first_beat(job, label, first_beat);
      sw.bus.start_in(first_beat + 3 + offset);
      sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, `RDS_PART_1X256}, written);

      // Check that nothing holds the job's set once the change is in force
      start = axil.cycle;
      while (!switched && axil.cycle - start < RACE_CHANGE_LIMIT) begin
        timed_read(`RDS_REG_PART_STATUS, part, part_cycle);
        timed_read(`RDS_REG_SET_STATUS + 16'(4 * job.set), count, count_cycle);
        if (part[2:0] == `RDS_PART_1X256 && !part[`RDS_PART_STATUS_PENDING]) begin
          switched = 1'b1;
          if (count[`RDS_SET_STATUS_COUNT] != 0)
            record_error($sformatf("%s: set %0d held by %0d jobs at %0d, with 1x256 in force at %0d",
                                   label, job.set, count[`RDS_SET_STATUS_COUNT], count_cycle,
                                   part_cycle));
        end
      end
      arrived = descriptor_done(job, first_beat);
      $display("tb_top: %s: descriptor in at %0d, 1x256 written at %0d (%0d cycles after), in force by %0d",
               label, arrived, written, written - arrived, part_cycle);
      if (!switched) report.fail($sformatf("%s: 1x256 never took effect", label));
      if (part[`RDS_PART_STATUS_REJECTED])
        record_error($sformatf("%s: the write of 1x256 was rejected", label));
      sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);

      // Check that the 64-wide job parks under 1x256 and runs nowhere
      sw.bus.poll(queue_reg(1, `RDS_QREG_STATUS), PARKED_FIELDS | 32'h7,
                  QUEUE_PARKED | (32'(`RDS_BAND_64) << 5) | `RDS_QSTATE_RUNNING, 3000, met, value);
      if (!met)
        record_error($sformatf("%s: queue 1 not parked on its 64-wide job under 1x256: STATUS 0x%03h",
                               label, value));
      repeat (100) @(posedge clk);
      sw.bus.check(queue_reg(1, `RDS_QREG_STATUS), PARKED_FIELDS, QUEUE_PARKED,
                   {label, ": still parked"});
      check_fetch(job, job.index, job.seq, {label, ": parked"});
      check_cpl_prod(job, job.seq, {label, ": parked"});
      sw.bus.check(`RDS_REG_SET_STATUS + 16'(4 * job.set), 32'hFF, 32'h0,
                   {label, ": set free while parked"});
      for (int a = 0; a < ARRAYS; a++) begin
        sw.bus.check(`RDS_REG_STAT_BUSY + 16'(4 * a), 32'hFFFF_FFFF, busy_before[a],
                     $sformatf("%s: STAT_BUSY[%0d] while parked", label, a));
        sw.bus.check(`RDS_REG_STAT_CELLS + 16'(4 * a), 32'hFFFF_FFFF, cells_before[a],
                     $sformatf("%s: STAT_CELLS[%0d] while parked", label, a));
      end

      // Return to 4x64, where the job runs
      sw.poll_pause[1] = 1'b0;
      race_change(`RDS_PART_4X64, {label, ": return"});
      sw.bus.check(queue_reg(1, `RDS_QREG_STATUS), PARKED_FIELDS, 32'h0,
                   {label, ": unparked under 4x64"});
      wait_queue_empty(1);
      unwatch_all();
    end
    sw.stop_pollers();
    check_statistics_extra("dispatch drain", 0);
  endtask

  // Back-to-back changes: with every array loaded, a change from 4x64 is written, then 4x64
  // again and again until a write is accepted. Each step has its own spacing and phase of the
  // train, and a hit is an acceptance in the first cycle with PENDING clear after the switch.
  task automatic test_reconf_back_to_back();
    int steps = jobs_wanted > 0 ? jobs_wanted : 20;
    logic [2:0] codes[4] = '{`RDS_PART_128_64_64, `RDS_PART_64_64_128, `RDS_PART_2X128,
                             `RDS_PART_1X256};
    int hits = 0;
    string hit_steps = "";
    logic [31:0] value;
    bit met;
`ifdef RDS_GATE_LEVEL
    report.fail("the write train needs the partition controller's names, which a netlist lacks");
`endif
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, 4, 4, q);
    sw.queue_setup(4, 4, 4, 0);
    sw.queue_setup(6, 4, 4, 2);
    sw.queue_setup(8, 4, 4, 0);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.start_pollers();

    for (int step = 0; step < steps; step++) begin
      logic [2:0] code = codes[step % 4];
      logic [3:0] affected = affected_arrays(`RDS_PART_4X64, code);
      int spacing = 2 + step % 3;
      int phase = (step / 3) % spacing;
      string label = $sformatf("step %0d, 4x64 to %s and back", step, partition_name(code));
      int rejects_before;
      int accepts_before;
      int writes = 0;
      longint written;
      longint accepted = -1;
      longint gap;
      $display("tb_top: %s, train every %0d cycles from %0d, cycle %0d", label, spacing, phase,
               axil.cycle);
      race_change(`RDS_PART_4X64, {label, ": 4x64"});

      // Load every array, the affected ones for the drain and the others across both changes
      for (int a = 0; a < ARRAYS; a++) begin
        job_item job = full_job(a, affected[a] ? "draining" : "across",
                                affected[a] ? rng.range(100, 200) : rng.range(300, 400),
                                `RDS_BAND_64);
        enqueue_full(job);
        sw.doorbell(a);
      end

      // Park the first jobs of the new wide groups until the change
      for (int a = 0; a < ARRAYS; a++) begin
        int width = partition_width(code, a);
        int queue_id;
        if (!affected[a] || group_leader(code, a) != a) continue;
        queue_id = width == 256 ? 8 : (a == 0 ? 4 : 6);
        enqueue_full(full_job(queue_id, "wide", 60, band_code(width)));
        sw.doorbell(queue_id);
      end
      sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
      if (!met) record_error($sformatf("%s: ACTIVE reads 0x%h, not every array started", label,
                                       value[`RDS_STATUS_ACTIVE]));

      // Write the change, then the train of writes of 4x64
      pause_pollers(1'b1);
      accepts_before = race_accept_cycles.size();
      sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, code}, written);
      if (race_accept_cycles.size() != accepts_before + 1)
        record_error($sformatf("%s: the write of %s at %0d was not accepted", label,
                               partition_name(code), written));
      rejects_before = race_rejects;
      accepts_before = race_accept_cycles.size();
      repeat (phase) @(posedge clk);
      while (accepted < 0 && writes < 3000) begin
        sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, `RDS_PART_4X64}, written);
        writes++;
        if (race_accept_cycles.size() > accepts_before) accepted = written;
        else repeat (spacing - 2) @(posedge clk);
      end
      pause_pollers(1'b0);
      if (accepted < 0) report.fail($sformatf("%s: no write of 4x64 accepted in %0d", label,
                                              writes));
      gap = race_accept_gaps[$];
      $display("tb_top: %s: %0d writes rejected, accepted at %0d, %0d cycles after the switch%s",
               label, race_rejects - rejects_before, accepted, gap,
               gap == 1 ? ", first cycle with PENDING clear" : "");
      if (gap == 1) begin
        hits++;
        hit_steps = {hit_steps, $sformatf(" %0d", step)};
      end

      // Check REJECTED against the rejected writes, and the accepted one against PARTITION
      sw.bus.read(`RDS_REG_PART_STATUS, value);
      if (value[`RDS_PART_STATUS_REJECTED] != (race_rejects > rejects_before))
        record_error($sformatf("%s: REJECTED reads %0d after %0d rejected writes", label,
                               value[`RDS_PART_STATUS_REJECTED], race_rejects - rejects_before));
      sw.bus.write(`RDS_REG_PART_STATUS, PART_REJECTED);
      sw.bus.check(`RDS_REG_PARTITION, 32'h7, `RDS_PART_4X64, {label, ": PARTITION"});
      race_change_wait(`RDS_PART_4X64, accepted, label);
    end

    // Run the wide jobs that the returns parked
    race_settle(`RDS_PART_4X64, "end");
    race_change(`RDS_PART_4X64, "end");
    sw.drain("back to back");
    sw.stop_pollers();
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, 32'h0, "STAT_IGNORED");
    check_statistics_extra("back to back", 0);
    $display("tb_top: %0d of %0d steps accepted a write in the first cycle after the switch:%s",
             hits, steps, hits > 0 ? hit_steps : " none");
    if (hits == 0)
      record_error("no step accepted a write in the first cycle with PENDING clear");
  endtask
