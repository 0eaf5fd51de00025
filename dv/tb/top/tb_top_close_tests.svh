// Band move, publish, halting, failed record and trap race tests

  localparam int CLOSE_COVERS = 4;
  localparam int CLOSE_STALL_CYCLES = 400;

  // Watch four cover conditions of the bound checkers, because the simulator counts no cover
  // property. The watch decides no result and drives nothing.
  string close_cover_name[CLOSE_COVERS] = '{
      "rds_trap_chk c_traps_together",
      "rds_trap_chk c_two_commits",
      "rds_tbpack_chk c_withdraw",
      "rds_wrback_chk c_record_drop"
  };
  int close_cover_hits[CLOSE_COVERS];
  longint close_cover_first[CLOSE_COVERS];

  function automatic void note_cover(int which);
    if (close_cover_hits[which] == 0) begin
      close_cover_first[which] = axil.cycle;
      $display("tb_top: cover %s reached at cycle %0d", close_cover_name[which], axil.cycle);
    end
    close_cover_hits[which]++;
  endfunction

  function automatic void show_covers();
`ifdef VERILATOR
    $display("tb_top: cover properties are counted by the coverage build");
`else
    for (int k = 0; k < CLOSE_COVERS; k++)
    $display("tb_top: cover %s: %0d hits", close_cover_name[k], close_cover_hits[k]);
`endif
  endfunction

  // Watch the checkers on the RTL only, because a netlist keeps no checker
`ifndef VERILATOR
`ifndef RDS_GATE_LEVEL
  bit cover_trace = $test$plusargs("cover_trace");
  logic [ARRAYS-1:0] header_waiting;
  logic [ARRAYS-1:0] header_now;
  logic [ARRAYS-1:0] header_blocked;

  assign header_now = {
    dut.u_tb.g_arrays[3].u_engine.u_pack.u_rds_tbpack_chk.header_valid,
    dut.u_tb.g_arrays[2].u_engine.u_pack.u_rds_tbpack_chk.header_valid,
    dut.u_tb.g_arrays[1].u_engine.u_pack.u_rds_tbpack_chk.header_valid,
    dut.u_tb.g_arrays[0].u_engine.u_pack.u_rds_tbpack_chk.header_valid
  };
  assign header_blocked = header_now & ~{
    dut.u_tb.g_arrays[3].u_engine.u_pack.u_rds_tbpack_chk.rb_ready_i,
    dut.u_tb.g_arrays[2].u_engine.u_pack.u_rds_tbpack_chk.rb_ready_i,
    dut.u_tb.g_arrays[1].u_engine.u_pack.u_rds_tbpack_chk.rb_ready_i,
    dut.u_tb.g_arrays[0].u_engine.u_pack.u_rds_tbpack_chk.rb_ready_i
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      header_waiting <= '0;
    end else begin
      if (cover_trace && dut.u_trap.u_rds_trap_chk.halt != '0)
        $display("tb_top: trace: halts 0x%04h at cycle %0d", dut.u_trap.u_rds_trap_chk.halt,
                 axil.cycle);
      if (cover_trace && dut.u_trap.u_rds_trap_chk.commit_valid_i != '0)
        $display("tb_top: trace: commits 0x%02h at cycle %0d",
                 dut.u_trap.u_rds_trap_chk.commit_valid_i, axil.cycle);
      if ($countones(dut.u_trap.u_rds_trap_chk.halt) > 1) note_cover(0);
      if (dut.u_trap.u_rds_trap_chk.commit_hit != '0 &&
          $countones(dut.u_trap.u_rds_trap_chk.commit_valid_i) >
          $countones(dut.u_trap.u_rds_trap_chk.commit_hit))
        note_cover(1);
      if ((header_waiting & ~header_now) != '0) note_cover(2);
      if (dut.u_wrback.u_rds_wrback_chk.cpl_path_drop) note_cover(3);
      header_waiting <= header_blocked;
    end
  end
`endif
`endif

  // Job with a query of m and a target of n, so that the band is forced right or down
  function automatic job_item band_job(int queue_id, string name, int mode, int alphabet, int m,
                                       int n, bit traceback);
    job_item job = paired_job(queue_id, name, mode, alphabet, m, n, 6);
    if (mode != `RDS_MODE_GLOBAL && rng.chance(30)) begin
      job.zdrop_en = 1;
      job.zdrop = rng.range(60, 200);
    end
    if (traceback) sw.add_traceback(job);
    return job;
  endfunction

  // Runs of forced right and down moves in every mode, in 4x64 and in 2x128
  task automatic test_close_band_moves();
    int m;
    int n;
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, 4, 4, q);
    sw.start_pollers();

    // Submit targets 10% to three times longer than their queries
    $display("tb_top: targets longer than queries, band forced right");
    for (int k = 0; k < 12; k++) begin
      m = rng.range(60, 400);
      n = m + m / 10 + 1 + rng.below(2 * m);
      sw.submit(band_job(k % ARRAYS, $sformatf("right_%0d", k), k % 3, (k / 3) % 2, m, n,
                         k % 4 == 3));
    end
    sw.drain("forced right moves");

    // Submit queries longer than their targets
    $display("tb_top: queries longer than targets, band forced down");
    for (int k = 0; k < 12; k++) begin
      n = rng.range(60, 400);
      m = n + n / 10 + 1 + rng.below(2 * n);
      sw.submit(band_job(k % ARRAYS, $sformatf("down_%0d", k), k % 3, (k / 3) % 2, m, n,
                         k % 4 == 1));
    end
    sw.drain("forced down moves");

    // Submit both kinds to 128-wide groups
    $display("tb_top: forced moves in 2x128");
    set_partition(`RDS_PART_2X128);
    for (int k = 0; k < 8; k++) begin
      job_item job;
      int shorter = rng.range(100, 300);
      int longer = shorter + shorter / 10 + 1 + rng.below(2 * shorter);
      if (k % 2 == 0) job = band_job(2 * (k / 2 % 2), $sformatf("wide_right_%0d", k), k % 3, 0,
                                     shorter, longer, k % 4 == 2);
      else job = band_job(2 * (k / 2 % 2), $sformatf("wide_down_%0d", k), k % 3, 1, longer,
                          shorter, k % 4 == 3);
      job.band = `RDS_BAND_128;
      sw.submit(job);
    end
    sw.drain("forced moves in 2x128");

    sw.stop_pollers();
    sw.check_statistics("band moves");
  endtask

  // Publishes to sets 4 to 7, which no job names, while a pass runs
  bit close_publishing = 1'b0;
  int close_publishers_alive = 0;
  int close_publishes = 0;

  task automatic close_publisher();
    int set = 4;
    close_publishers_alive++;
    while (close_publishing) begin
      sw.publish(set);
      close_publishes++;
      set = (set == SETS - 1) ? 4 : set + 1;
      repeat (rng.below(40)) @(posedge clk);
    end
    close_publishers_alive--;
  endtask

  // Run copies of the same jobs and give each array's STAT_BUSY increase
  task automatic close_busy_pass(job_item templates[$], bit publishing, output longint busy[ARRAYS],
                                 output longint elapsed);
    longint busy_start[ARRAYS];
    longint after;
    longint start;
    for (int a = 0; a < ARRAYS; a++) read_busy(a, busy_start[a]);
    start = axil.cycle;
    foreach (templates[k]) begin
      job_item job = new templates[k];
      job.doorbell_cycle = 0;
      job.done_cycle = 0;
      sw.enqueue(job);
    end
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    if (publishing) begin
      close_publishes = 0;
      close_publishing = 1'b1;
      fork
        close_publisher();
      join_none
      #0;
    end
    sw.drain(publishing ? "pass with publishes" : "pass without publishes");
    close_publishing = 1'b0;
    while (close_publishers_alive > 0) @(posedge clk);
    elapsed = axil.cycle - start;
    for (int a = 0; a < ARRAYS; a++) begin
      read_busy(a, after);
      busy[a] = after - busy_start[a];
    end
  endtask

  // The same 4x64 load with and without publishes, which must not change any array's busy cycles
  task automatic test_close_publish_busy();
    job_item templates[$];
    longint quiet[ARRAYS];
    longint loud[ARRAYS];
    longint quiet_cycles;
    longint loud_cycles;
    sw.bring_up();
    publish_standard_sets();
    sw.stage(sw.protein_set());
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, 4, 4, q);
    sw.start_pollers();

    // Build the load, without Z-drop so that every anti-diagonal is computed
    for (int k = 0; k < 4 * ARRAYS; k++) begin
      int alphabet = (k / ARRAYS) % 2;
      int m = rng.range(300, 700);
      templates.push_back(paired_job(k % ARRAYS, $sformatf("load_%0d", k), k % 3, alphabet, m,
                                     m + rng.range(-30, 30), 5));
    end

    // Run the load twice
    $display("tb_top: load of %0d jobs without publishes", templates.size());
    close_busy_pass(templates, 1'b0, quiet, quiet_cycles);
    $display("tb_top: the same load with publishes to sets 4 to 7");
    close_busy_pass(templates, 1'b1, loud, loud_cycles);
    $display("tb_top: %0d publishes during the second pass", close_publishes);
    if (close_publishes < 8)
      record_error($sformatf("only %0d publishes met the load", close_publishes));

    // Compare busy cycles array by array
    for (int a = 0; a < ARRAYS; a++) begin
      $display("tb_top: array %0d: STAT_BUSY rose %0d without and %0d with publishes", a,
               quiet[a], loud[a]);
      if (quiet[a] != loud[a])
        record_error($sformatf("array %0d: %0d busy cycles with publishes, %0d without", a,
                               loud[a], quiet[a]));
    end
    $display("tb_top: passes took %0d and %0d cycles from the first doorbell", quiet_cycles,
             loud_cycles);

    sw.stop_pollers();
    sw.check_statistics("publish during a run");
  endtask

  // Ring a long traceback job on queue 0 and wait for its forward pass to end
  task automatic close_start_walk(job_item older, output longint busy_end);
    longint base;
    longint value;
    longint start;
    int diagonals = older.m + older.n - 1;
    read_busy(0, base);
    sw.enqueue(older);
    sw.doorbell(0);
    start = axil.cycle;
    do begin
      repeat (16) @(posedge clk);
      read_busy(0, value);
    end while (value - base < diagonals && axil.cycle - start < 30000);
    repeat (32) @(posedge clk);
    read_busy(0, busy_end);
    if (busy_end - base != diagonals)
      record_error($sformatf("STAT_BUSY counted %0d anti-diagonals for a job of %0d",
                             busy_end - base, diagonals));
    $display("tb_top: forward pass of %s over at cycle %0d, its walk runs", older.describe(),
             axil.cycle);
  endtask

  // Record bursts of a job's result buffer issued from a cycle on
  function automatic int bursts_after(job_item job, longint cycle);
    int count = 0;
    foreach (burst_notes[k]) if (burst_in_buffer(k, job) && burst_notes[k].issued >= cycle) count++;
    return count;
  endfunction

  // A younger job traps while the older job of its queue walks; the queue must stay halting
  // until the older record and the trap record are both visible
  task automatic close_halting_case(string label, job_item bad, bit resume);
    job_item older;
    longint busy_end;
    longint halting_at;
    bit met;
    $display("tb_top: %s: queue halting with a walk in flight", label);
    older = paired_job(0, {label, "_older_walk"}, `RDS_MODE_GLOBAL, 0, 1000, 1100, 6);
    sw.add_traceback(older);
    sw.poll_pause[0] = 1'b1;
    memory.hold_write_responses(sw.cpl_slot(0, sw.next_seq[0]), 64);
    close_start_walk(older, busy_end);
    sw.enqueue(bad);
    sw.doorbell(0);

    // Check the halting state while the older job walks
    wait_queue_state(0, `RDS_QSTATE_HALTING, 6000, label, met);
    halting_at = axil.cycle;
    $display("tb_top: %s: queue 0 halting at cycle %0d", label, halting_at);
    check_cpl_prod(older, older.seq, "halting");
    check_queue_irq(bad, 1'b0, "halting");
    expect_ignored(0, QUEUE_ENABLE | QUEUE_RESUME, `RDS_QSTATE_HALTING, "RESUME while halting");
    expect_ignored(0, QUEUE_ENABLE | QUEUE_SKIP, `RDS_QSTATE_HALTING, "SKIP while halting");
    expect_ignored(0, QUEUE_ENABLE | QUEUE_RESET, `RDS_QSTATE_HALTING, "RESET while halting");

    // Release the older record once it is written, and judge the walk from its bursts
    while (!memory.write_issued.exists(sw.cpl_slot(0, older.seq)) ||
           memory.write_issued[sw.cpl_slot(0, older.seq)] < halting_at)
      @(posedge clk);
    $display("tb_top: %s: %0d record bursts of the older job issued after the halting state was seen",
             label, bursts_after(older, halting_at));
    if (bursts_after(older, halting_at) == 0)
      report.mismatch(older, "record bursts after the queue was seen halting", 1, 0);
    check_cpl_prod(older, older.seq, "older record held");
    sw.bus.check(queue_reg(0, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_HALTING,
                 "halting while the older record is held");
    memory.release_write_responses();
    expect_trap_halt(bad);
    if (sw.finished[0].size() < 2 || sw.finished[0][$-1] != older)
      record_error($sformatf("%s: older record not visible before the trap record", label));

    clear_queue_irq(0);
    if (resume) begin
      bad.band = `RDS_BAND_64;
      bad.set = bad.alphabet;
      sw.write_descriptor(bad);
      resume_trapped(bad);
    end else begin
      skip_trapped(0);
    end
    sw.poll_pause[0] = 1'b0;
    wait_queue_empty(0);
  endtask

  task automatic test_close_halting_walk();
    job_item bad;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    watch_writes = 1'b1;
    sw.start_pollers();
    start_submitters(1, 1, 6, 300, 200);

    // Dispatch trap, then RESUME
    bad = related_job(0, "bad_band", `RDS_MODE_GLOBAL, 0, 100, 200);
    bad.band = 3;
    close_halting_case("band code 3", bad, 1'b1);

    // Unpublished set, then RESUME on set 0
    bad = related_job(0, "unpublished_set", `RDS_MODE_EXTEND, 0, 100, 200);
    bad.set = 6;
    close_halting_case("unpublished set", bad, 1'b1);

    // Trap in the forward pass, then SKIP
    bad = related_job(0, "target_window", `RDS_MODE_LOCAL, 1, 200, 260);
    cut_window(bad, 1'b0, 120);
    close_halting_case("target window", bad, 1'b0);

    wait_submitters();
    sw.drain("halting with a walk");
    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("halting with a walk", 0);
  endtask

  // Statistics after squashes: STAT_CELLS may hold the cells of squashed jobs whose pass ended
  task automatic close_statistics(string phase, longint extra_cells, longint squashed_cells,
                                  int extra_halts);
    logic [31:0] value;
    longint cells_seen = extra_cells;
    longint cells_counted = 0;
    int records = 0;
    for (int q = 0; q < QUEUES; q++)
    for (int k = 0; k < sw.finished[q].size(); k++) begin
      cells_seen += cpl_field(sw.finished[q][k].expect_record, CPL_CELLS);
      records++;
    end
    for (int a = 0; a < ARRAYS; a++) begin
      sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), value);
      cells_counted += value;
    end
    $display("tb_top: %s: STAT_CELLS sum %0d, records and failed records %0d, squashed jobs %0d",
             phase, cells_counted, cells_seen, squashed_cells);
    if (cells_counted < cells_seen || cells_counted > cells_seen + squashed_cells)
      record_error($sformatf("%s: STAT_CELLS sum %0d outside %0d to %0d", phase, cells_counted,
                             cells_seen, cells_seen + squashed_cells));
    sw.bus.read(`RDS_REG_STAT_JOBS, value);
    if (value != records)
      record_error($sformatf("%s: STAT_JOBS %0d, %0d records seen", phase, value, records));
    sw.bus.read(`RDS_REG_STAT_TRAPS, value);
    $display("tb_top: %s: STAT_TRAPS %0d, %0d halts caused and %0d more possible", phase, value,
             traps_caused, extra_halts);
    if (value < traps_caused || value > traps_caused + extra_halts)
      record_error($sformatf("%s: STAT_TRAPS %0d outside %0d to %0d", phase, value, traps_caused,
                             traps_caused + extra_halts));
  endtask

  // Cells of every pending job of a queue
  function automatic longint pending_cells(int queue_id);
    longint cells = 0;
    for (int k = 0; k < sw.pending[queue_id].size(); k++)
    cells += cpl_field(sw.pending[queue_id][k].expect_record, CPL_CELLS);
    return cells;
  endfunction

  // RESET of a halted queue after its failed record, then a clean restart
  task automatic close_reset_failed(job_item failed, inout longint squashed_cells);
    logic [31:0] value;
    squashed_cells += pending_cells(0) - cpl_field(failed.expect_record, CPL_CELLS);
    memory.clear_errors();
    queue_command(0, QUEUE_RESET);
    forget_queue(0);
    sw.bus.check(queue_reg(0, `RDS_QREG_STATUS), 32'h1F7, `RDS_QSTATE_IDLE, "idle after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_CTRL), 32'hF, 32'h0, "CTRL after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_DESC_PROD), 32'hFFFF, 32'h0, "DESC_PROD after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_FETCH), 32'hFFFF_FFFF, 32'h0, "FETCH after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_CPL_PROD), 32'hFFFF, 32'h0, "CPL_PROD after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_CPL_CONS), 32'hFFFF, 32'h0, "CPL_CONS after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_TRAP_INFO), 32'hFFFF_FFFF, 32'h0, "TRAP_INFO after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_TRAP_POS), 32'hFFFF_FFFF, 32'h0, "TRAP_POS after RESET");
    sw.bus.check(queue_reg(0, `RDS_QREG_TRAP_SCORE), 32'hFFFF_FFFF, 32'h0,
                 "TRAP_SCORE after RESET");
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1, 32'h0, "queue 0 interrupt after RESET");
    sw.bus.read(`RDS_REG_SET_STATUS + 16'(4 * failed.set), value);
    compare_field(failed, "SET_STATUS.COUNT after RESET", 0, value[`RDS_SET_STATUS_COUNT]);
    expect_ignored(0, QUEUE_RESUME, `RDS_QSTATE_IDLE, "RESUME after RESET");

    // Restart the queue from index 0
    sw.bus.write(queue_reg(0, `RDS_QREG_CTRL), QUEUE_ENABLE);
    sw.poll_pause[0] = 1'b0;
    for (int k = 0; k < 3; k++)
    sw.submit(related_job(0, $sformatf("after_reset_%0d", k), k % 3, k % 2, 80, 200));
    wait_queue_empty(0);
  endtask

  // Traceback jobs with many records on queues 1 to last
  task automatic submit_writers(int last, int length, int percent);
    for (int q = 1; q <= last; q++)
    for (int k = 0; k < 2; k++) begin
      job_item writer = paired_job(q, $sformatf("writer_%0d", k), `RDS_MODE_GLOBAL, 0, length,
                                   length + 20, percent);
      sw.add_traceback(writer);
      sw.enqueue(writer);
      sw.doorbell(q);
    end
  endtask

  task automatic wait_record_issued(job_item job, longint since);
    while (!(memory.write_issued.exists(sw.cpl_slot(job.queue, job.seq)) &&
             memory.write_issued[sw.cpl_slot(job.queue, job.seq)] >= since) &&
           axil.cycle - since < 20000)
      @(posedge clk);
  endtask

  task automatic wait_writes_open(int wanted, int limit);
    longint start = axil.cycle;
    while (memory_model.writes_open < wanted && axil.cycle - start < limit) @(posedge clk);
    $display("tb_top: %0d writes outstanding at cycle %0d", memory_model.writes_open, axil.cycle);
  endtask

  // Failed completion records followed by RESET
  task automatic test_close_cpl_reset();
    job_item failed;
    job_item behind;
    job_item trapped;
    job_item blocker;
    longint unsigned error_addr;
    bit met;
    longint extra_cells = 0;
    longint squashed_cells = 0;
    longint since;
    longint base;
    longint value;
    int diagonals;
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < 2 * ARRAYS; q++) sw.queue_setup(q, 4, 4, q % ARRAYS);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    sw.start_pollers();

    // Failed record with younger jobs in flight, then RESET
    $display("tb_top: failed record, then queue reset");
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(short_dna_job(0, 0, 60, 120));
    failed = short_dna_job(0, 0, 150, 200);
    failed.name = "failed_then_reset";
    sw.enqueue(failed);
    sw.enqueue(short_dna_job(0, 0, 300, 400));
    sw.enqueue(short_dna_job(0, 0, 60, 120));
    extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
    memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
    sw.doorbell(0);
    expect_record_failure(failed);
    close_reset_failed(failed, squashed_cells);

    // Failed record held while the other arrays' record bursts queue behind it and the next job
    // of the queue ends its forward pass
    $display("tb_top: failed record with record bursts behind it, then queue reset");
    sw.poll_pause[0] = 1'b1;
    read_busy(0, base);
    failed = short_dna_job(0, 2, 60, 100);
    failed.name = "failed_bursts_behind";
    sw.enqueue(failed);
    behind = paired_job(0, "behind_long", `RDS_MODE_GLOBAL, 0, 1500, 1500, 6);
    behind.set = 2;
    sw.enqueue(behind);
    sw.enqueue(short_dna_job(0, 2, 60, 120));
    diagonals = failed.m + failed.n - 1 + behind.m + behind.n - 1;
    extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
    memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
    memory.hold_write_responses(sw.cpl_slot(0, failed.seq), 64);
    since = axil.cycle;
    sw.doorbell(0);
    submit_writers(ARRAYS - 1, 500, 25);
    wait_record_issued(failed, since);
    wait_writes_open(`RDS_AXI_MAX_WRITES - 1, 20000);
    do begin
      repeat (16) @(posedge clk);
      read_busy(0, value);
    end while (value - base < diagonals && axil.cycle - since < 30000);
    repeat (CLOSE_STALL_CYCLES) @(posedge clk);
    $display("tb_top: long job's pass over, %0d writes outstanding at release, cycle %0d",
             memory_model.writes_open, axil.cycle);
    memory.release_write_responses();
    expect_record_failure(failed);
    close_reset_failed(failed, squashed_cells);

    // Failed record held while the next job of the queue traps, so that its trap record waits
    // behind the failed one. The trap comes from a held sequence beat, because a held descriptor
    // read also held back the descriptor fetch of queue 3 when this was tried.
    $display("tb_top: failed record with a younger trap record waiting, then queue reset");
    sw.poll_pause[0] = 1'b1;
    failed = short_dna_job(0, 2, 60, 100);
    failed.name = "failed_trap_waiting";
    sw.enqueue(failed);
    trapped = related_job(0, "read_error_waiting", `RDS_MODE_GLOBAL, 0, 150, 200);
    error_addr = residue_address(trapped, 1'b0, trapped.n / 2);
    memory.add_read_error(error_addr, 1);
    memory.hold_reads(error_addr, 1);
    sw.enqueue(trapped);
    extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
    memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
    memory.hold_write_responses(sw.cpl_slot(0, failed.seq), 64);
    since = axil.cycle;
    sw.doorbell(0);
    submit_writers(ARRAYS - 2, 900, 30);
    wait_record_issued(failed, since);
    wait_writes_open(`RDS_AXI_MAX_WRITES - 1, 20000);

    // Fill the write kept for completion records with a trap record of queue 3, whose array is idle
    blocker = related_job(ARRAYS - 1, "bad_band_blocker", `RDS_MODE_GLOBAL, 0, 100, 200);
    blocker.band = 3;
    sw.poll_pause[ARRAYS-1] = 1'b1;
    sw.submit(blocker);
    wait_writes_open(`RDS_AXI_MAX_WRITES, 6000);

    // Let the younger job of queue 0 trap, and fail the older record once its trap record waits
    memory.release_held_reads();
    wait_queue_state(0, `RDS_QSTATE_HALTING, 6000, "younger trap", met);
    traps_caused++;
    repeat (CLOSE_STALL_CYCLES) @(posedge clk);
    $display("tb_top: younger job trapped, %0d writes outstanding at release, cycle %0d",
             memory_model.writes_open, axil.cycle);
    memory.release_write_responses();
    expect_record_failure(failed);
    expect_trap_halt(blocker);
    clear_queue_irq(ARRAYS - 1);
    skip_trapped(ARRAYS - 1);
    sw.poll_pause[ARRAYS-1] = 1'b0;
    close_reset_failed(failed, squashed_cells);

    sw.drain("failed records reset");
    sw.stop_pollers();
    close_statistics("failed records reset", extra_cells, squashed_cells, 0);
    show_covers();
  endtask

  // Free held reads and held write responses offset cycles apart, reads first when positive
  task automatic release_apart(int offset);
    $display("tb_top: releases %0d cycles apart from cycle %0d", offset, axil.cycle);
    if (offset >= 0) begin
      memory.release_held_reads();
      repeat (offset) @(posedge clk);
      memory.release_write_responses();
    end else begin
      memory.release_write_responses();
      repeat (-offset) @(posedge clk);
      memory.release_held_reads();
    end
  endtask

  // Sweep offsets between the halt of a failed record on queue 0 and a read error trap on queue 1
  task automatic test_close_traps_together();
    int low = 60;
    int high = 110;
    job_item failed_template;
    job_item faulty_template;
    longint unsigned error_addr;
    longint extra_cells = 0;
    longint since;
    void'($value$plusargs("offset_low=%d", low));
    void'($value$plusargs("offset_high=%d", high));
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(queue_reg(1, `RDS_QREG_COALESCE), 32'h0);
    sw.start_pollers();
    $display("tb_top: offsets %0d to %0d between the two releases", low, high);

    // Build one pair of jobs and run copies of it, so that every round has the same timing
    failed_template = short_dna_job(0, 2, 40, 60);
    faulty_template = related_job(1, "read_error", `RDS_MODE_GLOBAL, 0, 150, 200);
    error_addr = residue_address(faulty_template, 1'b0, faulty_template.n / 2);

    for (int offset = low; offset <= high; offset++) begin
      job_item failed = new failed_template;
      job_item faulty = new faulty_template;
      sw.poll_pause[0] = 1'b1;
      sw.poll_pause[1] = 1'b1;
      failed.name = $sformatf("failed_record_%0d", offset);
      failed.doorbell_cycle = 0;
      sw.enqueue(failed);
      extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
      memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
      memory.hold_write_responses(sw.cpl_slot(0, failed.seq), 64);
      faulty.name = $sformatf("read_error_%0d", offset);
      faulty.doorbell_cycle = 0;
      memory.add_read_error(error_addr, 1);
      memory.hold_reads(error_addr, 1);
      sw.enqueue(faulty);
      since = axil.cycle;
      sw.doorbell(0);
      sw.doorbell(1);

      // Wait until both transfers are held and the trapping job has stalled on its beat
      while (!(memory.write_issued.exists(sw.cpl_slot(0, failed.seq)) &&
               memory.write_issued[sw.cpl_slot(0, failed.seq)] >= since && memory.held_reads > 0) &&
             axil.cycle - since < 20000)
        @(posedge clk);
      repeat (CLOSE_STALL_CYCLES) @(posedge clk);
      release_apart(offset);
      expect_record_failure(failed);
      expect_trap_halt(faulty);

      // Clear both queues for the next offset
      memory.clear_errors();
      clear_queue_irq(0);
      clear_queue_irq(1);
      skip_failed(failed);
      sw.consumed_index[0] = failed.index + 1;
      skip_trapped(1);
      sw.poll_pause[0] = 1'b0;
      sw.poll_pause[1] = 1'b0;
      if ((offset - low) % 10 == 9)
        $display("tb_top: offset %0d done, cycle %0d", offset, axil.cycle);
    end

    sw.drain("traps together");
    sw.stop_pollers();
    check_statistics_extra("traps together", extra_cells);
    show_covers();
  endtask

  // Sweep offsets between a failed completion record on queue 0 and a read error trap of the next
  // job of the queue, so that the failed record squashes the trap record between its take and
  // its address
  task automatic test_close_record_drop();
    int low = 60;
    int high = 130;
    int extra_halts = 0;
    job_item failed_template;
    job_item faulty_template;
    longint unsigned error_addr;
    longint extra_cells = 0;
    longint squashed_cells = 0;
    longint since;
    void'($value$plusargs("offset_low=%d", low));
    void'($value$plusargs("offset_high=%d", high));
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.start_pollers();
    $display("tb_top: offsets %0d to %0d between the two releases", low, high);

    // Build one pair of jobs and run copies of it, so that every round has the same timing
    failed_template = short_dna_job(0, 2, 40, 60);
    faulty_template = related_job(0, "read_error", `RDS_MODE_GLOBAL, 0, 150, 200);
    error_addr = residue_address(faulty_template, 1'b0, faulty_template.n / 2);

    for (int offset = low; offset <= high; offset++) begin
      job_item failed = new failed_template;
      job_item faulty = new faulty_template;
      sw.poll_pause[0] = 1'b1;
      failed.name = $sformatf("failed_record_%0d", offset);
      failed.doorbell_cycle = 0;
      sw.enqueue(failed);
      extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
      memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
      memory.hold_write_responses(sw.cpl_slot(0, failed.seq), 64);
      faulty.name = $sformatf("read_error_%0d", offset);
      faulty.doorbell_cycle = 0;
      memory.add_read_error(error_addr, 1);
      memory.hold_reads(error_addr, 1);
      sw.enqueue(faulty);
      squashed_cells += cpl_field(faulty.expect_record, CPL_CELLS);
      extra_halts++;
      since = axil.cycle;
      sw.doorbell(0);

      // Wait until both transfers are held and the trapping job has stalled on its beat
      while (!(memory.write_issued.exists(sw.cpl_slot(0, failed.seq)) &&
               memory.write_issued[sw.cpl_slot(0, failed.seq)] >= since && memory.held_reads > 0) &&
             axil.cycle - since < 20000)
        @(posedge clk);
      repeat (CLOSE_STALL_CYCLES) @(posedge clk);
      release_apart(offset);
      expect_record_failure(failed);

      // Run the next job again without its error in the failed slot
      memory.clear_errors();
      clear_queue_irq(0);
      skip_failed(failed);
      sw.consumed_index[0] = failed.index + 1;
      sw.poll_pause[0] = 1'b0;
      wait_queue_empty(0);
      if ((offset - low) % 10 == 9)
        $display("tb_top: offset %0d done, cycle %0d", offset, axil.cycle);
    end

    sw.drain("record drop");
    sw.stop_pollers();
    close_statistics("record drop", extra_cells, squashed_cells, extra_halts);
    show_covers();
  endtask

  // New result buffer of the same size whose top lies at the same place in its 4 KiB page, so
  // that the record bursts of every copy split alike
  function automatic void fresh_buffer(job_item job);
    longint unsigned top = ((sw.result_next + job.result_size) | 64'hFFF) + 1 + 2048;
    job.result_base = top - job.result_size;
    sw.result_next = ((top + 64) | 64'h3F) + 1;
    memory.fill(job.result_base, job.result_size, GUARD_BYTE);
    memory.mark_writable(job.result_base, job.result_size);
  endfunction

  // Sweep offsets between a record write error of a walking job and a read error trap of the
  // next job of its queue, so that both commit for queue 0
  task automatic test_close_two_commits();
    int low = 80;
    int high = 140;
    int records;
    job_item older_template;
    job_item younger_template;
    longint unsigned error_addr;
    int extra_halts = 0;
    longint squashed_cells = 0;
    longint since;
    longint released;
    void'($value$plusargs("offset_low=%d", low));
    void'($value$plusargs("offset_high=%d", high));
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    watch_writes = 1'b1;
    sw.start_pollers();
    $display("tb_top: offsets %0d to %0d between the two releases", low, high);

    // Build one pair of jobs and run copies of it, so that every round has the same timing
    older_template = paired_job(0, "record_error", `RDS_MODE_GLOBAL, 0, 120, 130, 10);
    sw.add_traceback(older_template);
    records = full_record_count(older_template);
    younger_template = related_job(0, "read_error", `RDS_MODE_GLOBAL, 0, 150, 200);
    error_addr = residue_address(younger_template, 1'b0, younger_template.n / 2);

    for (int offset = low; offset <= high; offset++) begin
      job_item older = new older_template;
      job_item younger = new younger_template;
      int first;
      bit issued;
      sw.poll_pause[0] = 1'b1;
      older.name = $sformatf("record_error_%0d", offset);
      older.doorbell_cycle = 0;
      fresh_buffer(older);
      break_record(older, records, records - 1);
      memory.hold_write_responses(older.result_base, older.result_size);
      younger.name = $sformatf("read_error_%0d", offset);
      younger.doorbell_cycle = 0;
      memory.add_read_error(error_addr, 1);
      memory.hold_reads(error_addr, 1);
      sw.enqueue(older);
      sw.enqueue(younger);
      first = burst_notes.size();
      since = axil.cycle;
      sw.doorbell(0);

      // Wait for the older job's first record burst and the younger job's held beat
      do begin
        @(posedge clk);
        issued = 1'b0;
        for (int k = first; k < burst_notes.size(); k++) if (burst_in_buffer(k, older)) issued = 1'b1;
      end while (!(issued && memory.held_reads > 0) && axil.cycle - since < 20000);
      repeat (CLOSE_STALL_CYCLES) @(posedge clk);
      released = axil.cycle;
      release_apart(offset);
      expect_write_error_halt(older);

      // A younger trap that commits first halts the queue too and may count its cells, so both
      // figures get a range
      if (memory.write_issued.exists(sw.cpl_slot(0, younger.seq)) &&
          memory.write_issued[sw.cpl_slot(0, younger.seq)] >= released)
        $display("tb_top: offset %0d: the younger job's trap record was written", offset);
      extra_halts++;
      squashed_cells += cpl_field(younger.expect_record, CPL_CELLS);

      // Run the younger job again without its error
      memory.clear_errors();
      sw.expect_job(younger);
      clear_queue_irq(0);
      skip_trapped(0);
      sw.poll_pause[0] = 1'b0;
      wait_queue_empty(0);
      if ((offset - low) % 10 == 9)
        $display("tb_top: offset %0d done, cycle %0d", offset, axil.cycle);
    end

    sw.drain("two commits");
    watch_writes = 1'b0;
    sw.stop_pollers();
    close_statistics("two commits", 0, squashed_cells, extra_halts);
    show_covers();
  endtask

  // Traceback job of at least a given number of records
  function automatic job_item many_records_job(int queue_id, string name, int wanted,
                                               output int records);
    job_item job;
    int length = 600;
    do begin
      job = paired_job(queue_id, name, `RDS_MODE_GLOBAL, 0, length, length, 30);
      records = full_record_count(job);
      length += 300;
    end while (records < wanted && length < 3000);
    sw.add_traceback(job);
    return job;
  endfunction

  // Record headers withdrawn from the writer: on the job's own write error, and on a squash
  task automatic test_close_record_withdraw();
    job_item job;
    job_item failed;
    int records;
    int first;
    int seen;
    int stable;
    longint since;
    longint base;
    longint value;
    longint extra_cells = 0;
    longint squashed_cells = 0;
    int diagonals;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    watch_writes = 1'b1;
    sw.start_pollers();

    // Write error on the first burst of a walk that holds more bursts than the port takes
    $display("tb_top: write error with record headers waiting");
    sw.poll_pause[0] = 1'b1;
    job = many_records_job(0, "many_records", 1000, records);
    $display("tb_top: %s writes %0d records", job.describe(), records);
    break_record(job, records, records - 1);
    memory.hold_write_responses(job.result_base, job.result_size);
    sw.enqueue(job);
    first = burst_notes.size();
    since = axil.cycle;
    sw.doorbell(0);
    seen = 0;
    stable = 0;
    while (stable < CLOSE_STALL_CYCLES && axil.cycle - since < 40000) begin
      int count = 0;
      @(posedge clk);
      for (int k = first; k < burst_notes.size(); k++) if (burst_in_buffer(k, job)) count++;
      if (count > 0 && count == seen) stable++;
      else stable = 0;
      seen = count;
    end
    $display("tb_top: %0d record bursts issued before the walk stopped, cycle %0d", seen,
             axil.cycle);
    memory.release_write_responses();
    expect_write_error_halt(job);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;

    // Failed completion record of a score-only job while the next job of the queue walks
    $display("tb_top: failed record while the next job walks");
    sw.poll_pause[0] = 1'b1;
    read_busy(0, base);
    failed = short_dna_job(0, 0, 60, 100);
    failed.name = "failed_before_walk";
    sw.enqueue(failed);
    job = many_records_job(0, "walk_behind", 200, records);
    sw.enqueue(job);
    squashed_cells += cpl_field(job.expect_record, CPL_CELLS);
    diagonals = failed.m + failed.n - 1 + job.m + job.n - 1;
    extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
    memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
    memory.hold_write_responses(sw.cpl_slot(0, failed.seq), 64);
    since = axil.cycle;
    sw.doorbell(0);
    do begin
      repeat (16) @(posedge clk);
      read_busy(0, value);
    end while (value - base < diagonals && axil.cycle - since < 30000);
    repeat (CLOSE_STALL_CYCLES) @(posedge clk);
    $display("tb_top: walk of the next job under way, cycle %0d", axil.cycle);
    memory.release_write_responses();
    expect_record_failure(failed);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_failed(failed);
    sw.poll_pause[0] = 1'b0;

    sw.drain("record withdraw");
    watch_writes = 1'b0;
    sw.stop_pollers();
    close_statistics("record withdraw", extra_cells, squashed_cells, 0);
    show_covers();
  endtask

  // TB_DEPTH behind an older traceback job of the queue. The store holds the rows of both jobs,
  // so the younger job reaches the end of the store only after the older walk has read every row.
  // The older job has therefore left flight by the fault point, which the test prints.
  task automatic close_depth_behind(job_item job, int depth);
    job_item older;
    longint busy_end;
    longint done;
    longint fault;
    $display("tb_top: trap record latency, TB_DEPTH behind an older traceback job: %s",
             job.describe());
    older = stored_job(depth, 0, "older_before_depth", `RDS_MODE_GLOBAL, 0, 1000, 1100, 6);
    sw.add_traceback(older);
    sw.poll_pause[0] = 1'b1;
    close_start_walk(older, busy_end);
    measure_trap("TB_DEPTH", `RDS_CAUSE_TB_DEPTH, job, null, busy_end, 40000, done, fault);
    if (memory.write_done.exists(sw.cpl_slot(0, older.seq)))
      $display("tb_top: TB_DEPTH: older completion record answered at %0d, fault point at %0d",
               memory.write_done[sw.cpl_slot(0, older.seq)], fault);
  endtask

  // A walk trap of a job rung while the older job of its queue walks. Its records wait for the
  // older completion record, so its fault point always follows the older job's completion.
  task automatic close_walk_trap_behind(string cause, int expected_cause, job_item job, int depth);
    job_item older;
    longint busy_end;
    older = stored_job(depth, 0, {cause, "_older_walk"}, `RDS_MODE_GLOBAL, 0, 1000, 1100, 6);
    sw.add_traceback(older);
    sw.poll_pause[0] = 1'b1;
    close_start_walk(older, busy_end);
    latency_walk_trap(cause, expected_cause, job);
    if (sw.finished[0].size() < 2 || sw.finished[0][$-1] != older)
      record_error($sformatf("%s: older record not visible before the trap record", cause));
  endtask

  // Trap record latency of every cause with an older job of the queue walking
  task automatic test_close_latency_walk();
    int depth;
    int records;
    job_item job;
    sw.bring_up();
    read_depth(depth);
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    for (int q = 1; q < QUEUES; q++) sw.queue_setup(q, 3, 3, 1 + q % (ARRAYS - 1));
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    watch_writes = 1'b1;
    sw.poll_gap = 64;
    sw.start_pollers();
    start_load(0, depth / 2 < 200 ? depth / 2 : 200, 40);
    repeat (1000) @(posedge clk);

    // Causes before anti-diagonal 0
    job = related_job(0, "bad_band_behind", `RDS_MODE_GLOBAL, 0, 100, 200);
    job.band = 3;
    latency_behind_walk("DESC", `RDS_CAUSE_DESC, job, depth, 1'b1);
    job = related_job(0, "unpublished_set_behind", `RDS_MODE_EXTEND, 1, 100, 200);
    job.set = 5;
    latency_behind_walk("SET", `RDS_CAUSE_SET, job, depth, 1'b1);
    memory.add_read_error(sw.desc_slot(0, sw.next_index[0] + 1) + 16, 16);
    job = related_job(0, "descriptor_error_behind", `RDS_MODE_LOCAL, 0, 100, 200);
    latency_behind_walk("AXI_READ descriptor", `RDS_CAUSE_AXI_READ, job, depth, 1'b1);

    // Causes on an anti-diagonal of the forward pass, within the walk of a shorter store
    job = related_job(0, "query_window_behind", `RDS_MODE_GLOBAL, 0, 300, 360);
    cut_window(job, 1'b1, depth / 8 < 200 ? depth / 8 : 200);
    latency_behind_walk("WINDOW", `RDS_CAUSE_WINDOW, job, depth, 1'b0);
    job = related_job(0, "target_error_behind", `RDS_MODE_GLOBAL, 1, 250, 300);
    memory.add_read_error(residue_address(job, 1'b0, depth / 8 < job.n / 2 ? depth / 8 : job.n / 2),
                          1);
    latency_behind_walk("AXI_READ sequence", `RDS_CAUSE_AXI_READ, job, depth, 1'b0);
    job = paired_job(0, "past_the_store_behind", `RDS_MODE_GLOBAL, 0, depth / 2, depth / 2 + 2, 5);
    sw.add_traceback(job);
    close_depth_behind(job, depth);

    // Causes in the walk
    job = stored_job(depth, 0, "one_record_short_behind", `RDS_MODE_GLOBAL, 0, 300, 320, 8);
    records = full_record_count(job);
    sw.add_traceback(job, 4 * (records - 1));
    close_walk_trap_behind("RESULT_OVF", `RDS_CAUSE_RESULT_OVF, job, depth);
    job = stored_job(depth, 0, "record_error_behind", `RDS_MODE_EXTEND, 0, 400, 420, 8);
    sw.add_traceback(job);
    records = full_record_count(job);
    break_record(job, records, records / 2);
    close_walk_trap_behind("AXI_WRITE", `RDS_CAUSE_AXI_WRITE, job, depth);

    stop_load();
    sw.drain("trap latency behind a walk");
    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("trap latency behind a walk", 0);

    $display("tb_top: worst trap record latency behind a walk by cause, limit %0d cycles:",
             TRAP_RECORD_LIMIT);
    foreach (latency_causes[k]) begin
      string cause = latency_causes[k];
      string verdict = latency_worst[cause] <= TRAP_RECORD_LIMIT ? "PASS" : "FAIL";
      $display("tb_top:   %s: worst %0d cycles (%s) over %0d traps, %s, %s", cause,
               latency_worst[cause], latency_job[cause], latency_traps[cause],
               latency_basis[cause], verdict);
      if (latency_worst[cause] > TRAP_RECORD_LIMIT)
        record_error($sformatf("%s trap record written %0d cycles after its fault point, limit %0d",
                               cause, latency_worst[cause], TRAP_RECORD_LIMIT));
    end
  endtask
