// Trap, queue command and partition tests

  localparam logic [31:0] QUEUE_ENABLE = 32'h1 << `RDS_QCTRL_ENABLE;
  localparam logic [31:0] QUEUE_RESUME = 32'h1 << `RDS_QCTRL_RESUME;
  localparam logic [31:0] QUEUE_SKIP = 32'h1 << `RDS_QCTRL_SKIP;
  localparam logic [31:0] QUEUE_RESET = 32'h1 << `RDS_QCTRL_RESET;
  localparam logic [31:0] QUEUE_IGNORED = 32'h1 << `RDS_QSTATUS_IGNORED;
  localparam logic [31:0] QUEUE_PARKED = 32'h1 << `RDS_QSTATUS_PARKED;
  localparam logic [31:0] PARKED_FIELDS = 32'h7 << `RDS_QSTATUS_PARKED;

  // Halts that the test has caused and waited for, to compare with STAT_TRAPS
  int traps_caused = 0;

  function automatic string state_name(int state);
    case (state)
      0: return "idle";
      1: return "running";
      2: return "halting";
      3: return "halted";
      4: return "draining";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  function automatic void compare_field(job_item job, string field, longint expected,
                                        longint seen);
    if (expected != seen) report.mismatch(job, field, expected, seen);
  endfunction

  task automatic read_queue(int queue_id, logic [5:0] offset, output logic [31:0] value);
    sw.bus.read(queue_reg(queue_id, offset), value);
  endtask

  task automatic queue_command(int queue_id, logic [31:0] command);
    sw.bus.write(queue_reg(queue_id, `RDS_QREG_CTRL), command);
  endtask

  // Poll a queue until it reaches a state
  task automatic wait_queue_state(int queue_id, int state, int limit, string what,
                                  output bit met);
    logic [31:0] value;
    sw.bus.poll(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, state, limit, met, value);
    if (!met)
      record_error($sformatf("%s: queue %0d is %s after %0d cycles, expected %s", what, queue_id,
                             state_name(value[2:0]), limit, state_name(state)));
  endtask

  // Wait until only the jobs of one queue are outstanding
  task automatic drain_others(int queue_id, string phase);
    while (sw.jobs_outstanding > sw.pending[queue_id].size()) @(posedge clk);
    $display("tb_top: %s: other queues drained, cycle %0d", phase, axil.cycle);
  endtask

  task automatic check_cpl_prod(job_item job, int expected, string what);
    logic [31:0] value;
    read_queue(job.queue, `RDS_QREG_CPL_PROD, value);
    compare_field(job, {what, " CPL_PROD"}, expected % 65536, value[15:0]);
  endtask

  task automatic check_fetch(job_item job, int index, int seq, string what);
    logic [31:0] value;
    read_queue(job.queue, `RDS_QREG_FETCH, value);
    compare_field(job, {what, " FETCH.INDEX"}, index % 65536, value[`RDS_FETCH_INDEX]);
    compare_field(job, {what, " FETCH.SEQ"}, seq % 65536, value[`RDS_FETCH_SEQ]);
  endtask

  // Trap registers against the job's expected record
  task automatic check_trap_registers(job_item job, bit record_failed);
    logic [31:0] info;
    logic [31:0] position;
    logic [31:0] score;
    longint cause = cpl_field(job.expect_record, CPL_CAUSE);
    if (record_failed && cause == 0) cause = `RDS_CAUSE_AXI_WRITE;
    read_queue(job.queue, `RDS_QREG_TRAP_INFO, info);
    read_queue(job.queue, `RDS_QREG_TRAP_POS, position);
    read_queue(job.queue, `RDS_QREG_TRAP_SCORE, score);
    compare_field(job, "TRAP_INFO.CAUSE", cause, info[`RDS_TRAP_INFO_CAUSE]);
    compare_field(job, "TRAP_INFO.LAST_OK", cpl_field(job.expect_record, CPL_LAST_OK),
                  info[`RDS_TRAP_INFO_LAST_OK]);
    compare_field(job, "TRAP_INFO.RECORD_FAILED", record_failed,
                  info[`RDS_TRAP_INFO_RECORD_FAILED]);
    compare_field(job, "TRAP_INFO.INDEX", job.index % 65536, info[`RDS_TRAP_INFO_INDEX]);
    compare_field(job, "TRAP_POS.LAST_D", cpl_field(job.expect_record, CPL_LAST_D),
                  position[`RDS_TRAP_POS_LAST_D]);
    compare_field(job, "TRAP_POS.SEQ", job.seq % 65536, position[`RDS_TRAP_POS_SEQ]);
    compare_field(job, "TRAP_SCORE", cpl_field(job.expect_record, CPL_SCORE),
                  longint'($signed(score)));
  endtask

  // Pending interrupt bit of the job's queue, and the line when it is enabled
  task automatic check_queue_irq(job_item job, bit expected, string what);
    logic [31:0] status;
    logic [31:0] enable;
    sw.bus.read(`RDS_REG_IRQ_STATUS, status);
    sw.bus.read(`RDS_REG_IRQ_ENABLE, enable);
    compare_field(job, {what, " IRQ_STATUS"}, expected, status[job.queue]);
    if (enable[job.queue]) compare_field(job, {what, " irq"}, expected, irq);
  endtask

  task automatic clear_queue_irq(int queue_id);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1 << queue_id);
  endtask

  // A trapped job writes nothing into its result buffer
  function automatic void check_buffer_untouched(job_item job);
    if (!job.traceback || cpl_field(job.expect_record, CPL_OP_COUNT) != 0) return;
    for (int k = 0; k < job.result_size; k++)
    if (memory.read_byte(job.result_base + k) != GUARD_BYTE) begin
      report.mismatch(job, $sformatf("RESULT_BYTE[%0d] of a trapped job", k), GUARD_BYTE,
                      memory.read_byte(job.result_base + k));
      break;
    end
  endfunction

  // Wait for the queue to halt on a trapped job and check what software sees
  task automatic expect_trap_halt(job_item job, int limit = 6000);
    int queue_id = job.queue;
    bit met;
    wait_queue_state(queue_id, `RDS_QSTATE_HALTED, limit, "trap", met);
    traps_caused++;
    if (met)
      $display("tb_top: queue %0d halted on job %0d (cause %0d, LAST_D %0d), cycle %0d", queue_id,
               job.index, cpl_field(job.expect_record, CPL_CAUSE),
               cpl_field(job.expect_record, CPL_LAST_D), axil.cycle);
    check_cpl_prod(job, job.seq + 1, "halted");
    sw.consume(queue_id);
    if (sw.finished[queue_id].size() == 0 || sw.finished[queue_id][$] != job)
      record_error($sformatf("trap record of queue %0d job %0d not visible at the halt", queue_id,
                             job.index));
    check_buffer_untouched(job);
    check_fetch(job, job.index, job.seq + 1, "halted");
    check_trap_registers(job, 1'b0);
    check_queue_irq(job, 1'b1, "halted");
  endtask

  // Wait for the queue to halt after a failed completion record
  task automatic expect_record_failure(job_item job, int limit = 6000);
    int queue_id = job.queue;
    logic [31:0] value;
    bit met;
    wait_queue_state(queue_id, `RDS_QSTATE_HALTED, limit, "failed record", met);

    // Count two halts for a failed trap record, one for the trap and one for the failed write
    traps_caused += cpl_field(job.expect_record, CPL_TRAPPED) ? 2 : 1;
    if (met)
      $display("tb_top: queue %0d halted on the failed record of job %0d, cycle %0d", queue_id,
               job.index, axil.cycle);
    check_queue_irq(job, 1'b1, "failed record");
    check_trap_registers(job, 1'b1);
    check_cpl_prod(job, job.seq, "failed record");
    sw.consume(queue_id);
    if (sw.pending[queue_id].size() == 0 || sw.pending[queue_id][0] != job)
      record_error($sformatf("queue %0d: job %0d is not the oldest left after its failed record",
                             queue_id, job.index));
    check_fetch(job, job.index, job.seq, "failed record");
    sw.bus.read(`RDS_REG_SET_STATUS + 16'(4 * job.set), value);
    compare_field(job, "SET_STATUS.COUNT after the halt", 0, value[`RDS_SET_STATUS_COUNT]);
  endtask

  // A command that must be ignored changes nothing, sets IGNORED and is counted
  task automatic expect_ignored(int queue_id, logic [31:0] command, int state, string what);
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] status;
    sw.bus.write(queue_reg(queue_id, `RDS_QREG_STATUS), QUEUE_IGNORED);
    sw.bus.read(`RDS_REG_STAT_IGNORED, count_before);
    queue_command(queue_id, command);
    read_queue(queue_id, `RDS_QREG_STATUS, status);
    sw.bus.read(`RDS_REG_STAT_IGNORED, count_after);
    $display("tb_top: %s on queue %0d: STATUS 0x%03h, STAT_IGNORED %0d to %0d", what, queue_id,
             status, count_before, count_after);
    if (!status[`RDS_QSTATUS_IGNORED])
      record_error($sformatf("%s on queue %0d: STATUS.IGNORED not set", what, queue_id));
    if (status[`RDS_QSTATUS_STATE] != state)
      record_error($sformatf("%s on queue %0d: state %s, expected %s", what, queue_id,
                             state_name(status[`RDS_QSTATUS_STATE]), state_name(state)));
    if (count_after != count_before + 1)
      record_error($sformatf("%s on queue %0d: STAT_IGNORED %0d, expected %0d", what, queue_id,
                             count_after, count_before + 1));
    sw.bus.write(queue_reg(queue_id, `RDS_QREG_STATUS), QUEUE_IGNORED);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), QUEUE_IGNORED, 32'h0,
                 "IGNORED cleared by a write of 1");
  endtask

  // Move past the trapped job, whose successors keep their numbers
  task automatic skip_trapped(int queue_id);
    queue_command(queue_id, QUEUE_ENABLE | QUEUE_SKIP);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_RUNNING,
                 "running after SKIP");
    sw.note_progress();
  endtask

  // Run the trapped job again in a new slot, one ahead of its successors
  task automatic resume_trapped(job_item job);
    int queue_id = job.queue;
    job_item rerun = new job;
    rerun.name = {job.name, "_again"};
    rerun.seq = job.seq + 1;
    rerun.expect_ready = 1'b0;
    for (int k = 0; k < sw.pending[queue_id].size(); k++) sw.pending[queue_id][k].seq++;
    sw.next_seq[queue_id]++;
    sw.pending[queue_id].push_front(rerun);
    sw.jobs_outstanding++;
    for (int k = 0; k < sw.pending[queue_id].size(); k++) sw.expect_job(sw.pending[queue_id][k]);
    queue_command(queue_id, QUEUE_ENABLE | QUEUE_RESUME);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_RUNNING,
                 "running after RESUME");
    sw.note_progress();
  endtask

  // Run the job of a failed record again in the same slot
  task automatic resume_failed(job_item job);
    int queue_id = job.queue;
    for (int k = 0; k < sw.pending[queue_id].size(); k++) sw.expect_job(sw.pending[queue_id][k]);
    queue_command(queue_id, QUEUE_ENABLE | QUEUE_RESUME);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_RUNNING,
                 "running after RESUME");
    sw.note_progress();
  endtask

  // Drop the job of a failed record; the next job takes its slot
  task automatic skip_failed(job_item job);
    int queue_id = job.queue;
    void'(sw.pending[queue_id].pop_front());
    sw.jobs_outstanding--;
    for (int k = 0; k < sw.pending[queue_id].size(); k++) sw.pending[queue_id][k].seq--;
    sw.next_seq[queue_id]--;
    for (int k = 0; k < sw.pending[queue_id].size(); k++) sw.expect_job(sw.pending[queue_id][k]);
    queue_command(queue_id, QUEUE_ENABLE | QUEUE_SKIP);
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_RUNNING,
                 "running after SKIP");
    sw.note_progress();
  endtask

  // Software view of a queue after its RESET command
  function automatic void forget_queue(int queue_id);
    sw.jobs_outstanding -= sw.pending[queue_id].size();
    sw.pending[queue_id].delete();
    sw.next_index[queue_id] = 0;
    sw.rung_index[queue_id] = 0;
    sw.next_seq[queue_id] = 0;
    sw.consumed_index[queue_id] = 0;
    sw.cpl_cons[queue_id] = 0;
  endfunction

  // Statistics when some forward passes ended without a visible record
  task automatic check_statistics_extra(string phase, longint extra_cells);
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
    if (cells_counted != cells_seen)
      record_error($sformatf("%s: STAT_CELLS sum %0d, expected %0d", phase, cells_counted,
                             cells_seen));
    sw.bus.read(`RDS_REG_STAT_JOBS, value);
    if (value != records)
      record_error($sformatf("%s: STAT_JOBS %0d, %0d records seen", phase, value, records));
    sw.check_screen_counts(phase);
    sw.bus.read(`RDS_REG_STAT_TRAPS, value);
    $display("tb_top: %s: STAT_TRAPS %0d, %0d halts caused", phase, value, traps_caused);
    if (value != traps_caused)
      record_error($sformatf("%s: STAT_TRAPS %0d, %0d halts caused", phase, value, traps_caused));
  endtask

  // Short job of either alphabet whose target is a mutated query
  function automatic job_item related_job(int queue_id, string name, int mode, int alphabet,
                                          int low, int high);
    int query[];
    int target[];
    random_sequence(rng, alphabet, rng.range(low, high), query);
    mutate(rng, alphabet, 8, query, target);
    return sw.make_job(queue_id, name, mode, alphabet, alphabet, query, target);
  endfunction

  // Byte address of query row or target column position
  function automatic longint unsigned residue_address(job_item job, bit on_query, int position);
    longint unsigned base = on_query ? job.query_base : job.target_base;
    int index = (on_query ? job.query_start : job.target_start) + position - 1;
    return job.alphabet ? base + index : base + index / 4;
  endfunction

  // Shorten a window so that rows or columns from first_out on lie outside it
  function automatic void cut_window(job_item job, bit on_query, int first_out);
    int start = on_query ? job.query_start : job.target_start;
    int length = on_query ? job.m : job.n;
    bit kept[longint unsigned];
    if (on_query) job.query_window = start + first_out - 1;
    else job.target_window = start + first_out - 1;

    // Take beats that hold only residues past the window out of the readable map
    for (int position = 1; position < first_out; position++)
      kept[residue_address(job, on_query, position) >> 4] = 1'b1;
    for (int position = first_out; position <= length; position++) begin
      longint unsigned key = residue_address(job, on_query, position) >> 4;
      if (!kept.exists(key)) memory.readable.delete(key);
    end
  endfunction

  // Run a job with a normal one behind it, and skip it if the model says it traps
  task automatic run_trap_case(job_item job, job_item follower);
    int queue_id = job.queue;
    sw.poll_pause[queue_id] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(follower);
    sw.doorbell(queue_id);
    if (cpl_field(job.expect_record, CPL_TRAPPED)) begin
      $display("tb_top: %s: model traps with cause %0d, LAST_OK %0d, LAST_D %0d", job.describe(),
               cpl_field(job.expect_record, CPL_CAUSE), cpl_field(job.expect_record, CPL_LAST_OK),
               cpl_field(job.expect_record, CPL_LAST_D));
      expect_trap_halt(job);
      skip_trapped(queue_id);
    end else begin
      $display("tb_top: %s: model completes it at LAST_D %0d", job.describe(),
               cpl_field(job.expect_record, CPL_LAST_D));
    end
    sw.poll_pause[queue_id] = 1'b0;
    sw.drain(job.name);
  endtask

  // Descriptor traps, queue commands and the other queues
  task automatic test_trap_desc();
    job_item older;
    job_item bad;
    job_item younger[$];
    logic [31:0] fetch_at_halt;
    logic [31:0] value;
    bit met;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.queue_setup(2, 4, 4, 2);
    sw.queue_setup(4, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    sw.poll_pause[0] = 1'b1;
    sw.start_pollers();

    // Commands that idle and running queues refuse
    $display("tb_top: commands refused by idle and running queues");
    expect_ignored(5, QUEUE_RESUME, `RDS_QSTATE_IDLE, "RESUME while idle");
    expect_ignored(5, QUEUE_SKIP, `RDS_QSTATE_IDLE, "SKIP while idle");
    expect_ignored(5, QUEUE_SKIP | QUEUE_RESET, `RDS_QSTATE_IDLE, "two commands while idle");
    sw.submit(related_job(1, "bystander", `RDS_MODE_GLOBAL, 0, 600, 800));
    expect_ignored(1, QUEUE_ENABLE | QUEUE_RESUME, `RDS_QSTATE_RUNNING, "RESUME while running");
    expect_ignored(1, QUEUE_ENABLE | QUEUE_SKIP, `RDS_QSTATE_RUNNING, "SKIP while running");
    expect_ignored(1, QUEUE_ENABLE | QUEUE_RESET, `RDS_QSTATE_RUNNING, "RESET while running");
    sw.drain("refused commands");

    // Band code 3 in the middle of queue 0, then SKIP
    $display("tb_top: band out of range, skipped");
    sw.enqueue(related_job(0, "first", `RDS_MODE_GLOBAL, 0, 200, 300));
    sw.enqueue(related_job(0, "second", `RDS_MODE_LOCAL, 1, 100, 150));
    bad = related_job(0, "bad_band", `RDS_MODE_GLOBAL, 0, 100, 200);
    bad.band = 3;
    sw.enqueue(bad);
    younger.delete();
    for (int k = 0; k < 3; k++) begin
      younger.push_back(related_job(0, $sformatf("behind_%0d", k), `RDS_MODE_EXTEND, 0, 80, 160));
      sw.enqueue(younger[k]);
    end
    check_queue_irq(bad, 1'b0, "before the trap");
    memory.hold_write_responses(sw.cpl_slot(0, bad.seq), 64);
    sw.doorbell(0);
    start_submitters(1, 2, 3, 200, 100);

    // Commands that a halting queue refuses, while its trap record is held
    wait_queue_state(0, `RDS_QSTATE_HALTING, 6000, "band trap", met);
    expect_ignored(0, QUEUE_ENABLE | QUEUE_RESUME, `RDS_QSTATE_HALTING, "RESUME while halting");
    expect_ignored(0, QUEUE_ENABLE | QUEUE_SKIP, `RDS_QSTATE_HALTING, "SKIP while halting");
    expect_ignored(0, QUEUE_ENABLE | QUEUE_RESET, `RDS_QSTATE_HALTING, "RESET while halting");
    check_queue_irq(bad, 1'b0, "halting");
    memory.release_write_responses();
    expect_trap_halt(bad);
    expect_ignored(0, QUEUE_ENABLE | QUEUE_RESUME | QUEUE_SKIP, `RDS_QSTATE_HALTED,
                   "two commands while halted");
    clear_queue_irq(0);
    check_queue_irq(bad, 1'b0, "cleared");

    // Other queues, queue 4 on the same array among them, run while queue 0 stays halted
    read_queue(0, `RDS_QREG_FETCH, fetch_at_halt);
    wait_submitters();
    for (int k = 0; k < 4; k++) sw.submit(related_job(4, $sformatf("same_array_%0d", k),
                                                     `RDS_MODE_GLOBAL, 0, 150, 300));
    drain_others(0, "queue 0 halted");
    check_cpl_prod(bad, bad.seq + 1, "halted while others ran");
    foreach (younger[k])
    if (memory.write_issued.exists(sw.cpl_slot(0, younger[k].seq)))
      report.mismatch(younger[k], "record written while its queue is halted", 0, 1);
    read_queue(0, `RDS_QREG_FETCH, value);
    compare_field(bad, "FETCH while halted", fetch_at_halt, value);
    sw.bus.check(queue_reg(0, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_HALTED, "still halted");
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    sw.drain("band trap skipped");

    // A set never published, fixed in memory, then RESUME
    $display("tb_top: unpublished set, fixed and resumed");
    sw.poll_pause[0] = 1'b1;
    older = related_job(0, "before_set", `RDS_MODE_GLOBAL, 0, 150, 250);
    sw.enqueue(older);
    bad = related_job(0, "bad_set", `RDS_MODE_EXTEND, 0, 100, 200);
    bad.set = 5;
    sw.enqueue(bad);
    for (int k = 0; k < 2; k++) sw.enqueue(related_job(0, $sformatf("after_set_%0d", k),
                                                       `RDS_MODE_GLOBAL, 1, 60, 120));
    sw.doorbell(0);
    start_submitters(1, 2, 2, 200, 100);
    expect_trap_halt(bad);
    bad.set = 0;
    sw.write_descriptor(bad);
    resume_trapped(bad);
    sw.poll_pause[0] = 1'b0;
    wait_submitters();
    sw.drain("set trap resumed");

    // Mode 3, then RESET from halted
    $display("tb_top: mode out of range, then queue reset");
    sw.poll_pause[0] = 1'b1;
    clear_queue_irq(0);
    bad = related_job(0, "bad_mode", `RDS_MODE_GLOBAL, 1, 60, 120);
    bad.mode = 3;
    sw.enqueue(bad);
    sw.enqueue(related_job(0, "after_mode", `RDS_MODE_GLOBAL, 0, 60, 120));
    sw.doorbell(0);
    expect_trap_halt(bad);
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
    sw.bus.check(queue_reg(0, `RDS_QREG_DESC_BASE_HI), 32'hFFFF_FFFF, DESC_RING_BASE[63:32],
                 "DESC_BASE kept");
    sw.bus.check(queue_reg(0, `RDS_QREG_RING_SIZE), 32'hF0F, 32'h404, "RING_SIZE kept");
    sw.bus.check(queue_reg(0, `RDS_QREG_COALESCE), 32'hFFFF_FFFF, 32'h0, "COALESCE kept");
    expect_ignored(0, QUEUE_RESUME, `RDS_QSTATE_IDLE, "RESUME after RESET");
    sw.bus.write(queue_reg(0, `RDS_QREG_CTRL), QUEUE_ENABLE);
    sw.poll_pause[0] = 1'b0;
    sw.submit(related_job(0, "after_reset", `RDS_MODE_LOCAL, 0, 100, 200));
    sw.drain("queue reset");

    sw.stop_pollers();
    check_statistics_extra("descriptor traps", 0);
  endtask

  // Windows shorter than start plus length
  task automatic test_trap_window();
    job_item job;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.start_pollers();

    // Query window ends inside the query, DNA global
    $display("tb_top: short query window");
    job = related_job(0, "query_window", `RDS_MODE_GLOBAL, 0, 200, 260);
    cut_window(job, 1'b1, 150);
    run_trap_case(job, related_job(0, "after_query_window", `RDS_MODE_GLOBAL, 0, 40, 80));

    // Target window ends inside the target, protein local with traceback
    $display("tb_top: short target window");
    job = related_job(0, "target_window", `RDS_MODE_LOCAL, 1, 150, 200);
    sw.add_traceback(job);
    cut_window(job, 1'b0, 90);
    run_trap_case(job, related_job(0, "after_target_window", `RDS_MODE_LOCAL, 1, 40, 80));

    // Both windows short, on array 1, the lower anti-diagonal decides
    $display("tb_top: both windows short");
    job = related_job(1, "both_windows", `RDS_MODE_EXTEND, 0, 300, 360);
    cut_window(job, 1'b1, 250);
    cut_window(job, 1'b0, 200);
    run_trap_case(job, related_job(1, "after_both_windows", `RDS_MODE_EXTEND, 0, 40, 80));

    // Empty query window, trap at anti-diagonal 0
    $display("tb_top: empty query window");
    job = related_job(0, "empty_window", `RDS_MODE_GLOBAL, 1, 30, 60);
    cut_window(job, 1'b1, 1);
    run_trap_case(job, related_job(0, "after_empty_window", `RDS_MODE_GLOBAL, 0, 40, 80));

    // Short window never reached, because Z-drop ends the job first
    $display("tb_top: short window behind a Z-drop");
    begin
      int query[];
      int target[];
      random_sequence(rng, 0, 400, query);
      random_sequence(rng, 0, 400, target);
      job = sw.make_job(0, "zdrop_window", `RDS_MODE_EXTEND, 0, 0, query, target);
      job.zdrop_en = 1;
      job.zdrop = 12;
      cut_window(job, 1'b0, 300);
      run_trap_case(job, related_job(0, "after_zdrop_window", `RDS_MODE_GLOBAL, 0, 40, 80));
      if (cpl_field(job.expect_record, CPL_TRAPPED))
        record_error("the Z-drop case traps in the model, so the untrapped path was not tested");
    end

    sw.stop_pollers();
    check_statistics_extra("window traps", 0);
  endtask

  // Error responses on descriptor and sequence reads
  task automatic test_read_error();
    job_item job;
    longint unsigned slot;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(2, 4, 4, 2);
    sw.start_pollers();

    // Descriptor beat in error, then RESUME once the memory answers
    $display("tb_top: descriptor read error, resumed");
    slot = sw.desc_slot(0, sw.next_index[0]);
    memory.add_read_error(slot + 32, 16);
    job = related_job(0, "desc_error", `RDS_MODE_LOCAL, 1, 80, 120);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(related_job(0, "after_desc_error", `RDS_MODE_GLOBAL, 0, 80, 120));
    sw.doorbell(0);
    expect_trap_halt(job);
    compare_field(job, "TAG of an unread descriptor", 0, cpl_field(job.expect_record, CPL_TAG));
    memory.clear_errors();
    resume_trapped(job);
    sw.poll_pause[0] = 1'b0;
    sw.drain("descriptor error");

    // Target beat in error in the middle of a protein job
    $display("tb_top: target read error");
    job = related_job(0, "target_error", `RDS_MODE_GLOBAL, 1, 200, 260);
    memory.add_read_error(residue_address(job, 1'b0, job.n / 2), 1);
    run_trap_case(job, related_job(0, "after_target_error", `RDS_MODE_GLOBAL, 1, 40, 80));
    memory.clear_errors();

    // Query beat in error near the end of a DNA traceback job, on array 2
    $display("tb_top: query read error");
    job = related_job(2, "query_error", `RDS_MODE_EXTEND, 0, 300, 400);
    sw.add_traceback(job);
    memory.add_read_error(residue_address(job, 1'b1, job.m - 20), 1);
    run_trap_case(job, related_job(2, "after_query_error", `RDS_MODE_EXTEND, 0, 40, 80));
    memory.clear_errors();

    // Error on the first query beat, needed at anti-diagonal 0
    $display("tb_top: first query beat in error");
    job = related_job(0, "first_beat_error", `RDS_MODE_GLOBAL, 0, 100, 140);
    memory.add_read_error(residue_address(job, 1'b1, 1), 1);
    run_trap_case(job, related_job(0, "after_first_beat_error", `RDS_MODE_GLOBAL, 0, 40, 80));
    memory.clear_errors();

    // Error on a beat that Z-drop makes unneeded
    $display("tb_top: read error behind a Z-drop");
    begin
      int query[];
      int target[];
      random_sequence(rng, 1, 300, query);
      random_sequence(rng, 1, 300, target);
      job = sw.make_job(0, "zdrop_error", `RDS_MODE_EXTEND, 1, 1, query, target);
      job.zdrop_en = 1;
      job.zdrop = 10;
      memory.add_read_error(residue_address(job, 1'b0, 280), 1);
      run_trap_case(job, related_job(0, "after_zdrop_error", `RDS_MODE_GLOBAL, 0, 40, 80));
      memory.clear_errors();
      if (cpl_field(job.expect_record, CPL_TRAPPED))
        record_error("the Z-drop case traps in the model, so the untrapped path was not tested");
    end

    sw.stop_pollers();
    check_statistics_extra("read errors", 0);
  endtask

  // Error responses on completion record writes
  task automatic test_cpl_write_error();
    job_item failed;
    job_item bad;
    param_set changed = new();
    longint extra_cells = 0;
    logic [31:0] value;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(2);
    sw.publish(3);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    sw.start_pollers();

    // Record of a finished job fails with younger jobs in flight, then RESUME on new contents
    $display("tb_top: failed record of a finished job, resumed");
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(short_dna_job(0, 2, 60, 120));
    failed = short_dna_job(0, 2, 150, 200);
    failed.name = "failed_finished";
    sw.enqueue(failed);
    sw.enqueue(short_dna_job(0, 2, 300, 400));
    sw.enqueue(short_dna_job(0, 2, 60, 120));
    extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
    memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
    sw.submit(short_dna_job(1, 3, 100, 200));
    sw.doorbell(0);
    expect_record_failure(failed);
    memory.clear_errors();
    changed.simple(3, -3, 5, 2, 20, 1);
    sw.stage(changed);
    sw.publish(2);
    clear_queue_irq(0);
    check_queue_irq(failed, 1'b0, "cleared");
    resume_failed(failed);
    sw.poll_pause[0] = 1'b0;
    sw.drain("failed record resumed");
    check_statistics_extra("failed record resumed", extra_cells);

    // Trap record of a bad descriptor fails, then SKIP
    $display("tb_top: failed trap record, skipped");
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(short_dna_job(0, 2, 60, 120));
    bad = short_dna_job(0, 2, 60, 120);
    bad.name = "failed_trap";
    bad.band = 3;
    sw.enqueue(bad);
    sw.enqueue(short_dna_job(0, 2, 200, 300));
    sw.enqueue(short_dna_job(0, 2, 60, 120));
    memory.add_write_error(sw.cpl_slot(0, bad.seq), 64);
    sw.doorbell(0);
    expect_record_failure(bad);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_failed(bad);
    sw.poll_pause[0] = 1'b0;
    sw.drain("failed trap record skipped");
    check_statistics_extra("failed trap record skipped", extra_cells);

    // Record of a finished job fails, then SKIP gives its slot to the next job
    $display("tb_top: failed record of a finished job, skipped");
    sw.poll_pause[0] = 1'b1;
    failed = short_dna_job(0, 2, 100, 150);
    failed.name = "failed_skipped";
    sw.enqueue(failed);
    sw.enqueue(short_dna_job(0, 2, 300, 400));
    sw.enqueue(short_dna_job(0, 2, 60, 120));
    extra_cells += cpl_field(failed.expect_record, CPL_CELLS);
    memory.add_write_error(sw.cpl_slot(0, failed.seq), 64);
    sw.doorbell(0);
    expect_record_failure(failed);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_failed(failed);
    sw.poll_pause[0] = 1'b0;
    sw.drain("failed record skipped");

    sw.bus.check(`RDS_REG_SET_STATUS + 16'd8, 32'h3FF, 32'h100, "set 2 valid and free at the end");
    sw.stop_pollers();
    check_statistics_extra("failed records", extra_cells);
  endtask

  // Trap of a younger job while an older one still streams its sequences
  task automatic test_squash_older_job();
    int rounds_reached = 0;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();

    for (int round = 0; round < 2; round++) begin
      job_item long_job;
      job_item bad;
      longint unsigned slot;
      longint start;
      int open_at_trap = -1;
      string kind = (round == 0) ? "band out of range" : "descriptor read error";
      $display("tb_top: round %0d, %s behind a long job", round, kind);
      sw.poll_pause[0] = 1'b1;
      long_job = related_job(0, "long", `RDS_MODE_GLOBAL, 1, 1200, 1400);
      bad = related_job(0, "squasher", `RDS_MODE_GLOBAL, 1, 60, 100);
      if (round == 0) bad.band = 3;
      else memory.add_read_error(sw.desc_slot(0, sw.next_index[0] + 1) + 16, 16);
      sw.enqueue(long_job);
      sw.enqueue(bad);
      for (int k = 0; k < 2; k++) sw.enqueue(related_job(0, $sformatf("after_%0d", k),
                                                         `RDS_MODE_LOCAL, 1, 60, 100));

      // Hold both sequences past their first eighth, so that reads of the long job stay open
      // across the trap
      memory.hold_reads(residue_address(long_job, 1'b1, long_job.m / 8),
                        longint'(long_job.m - long_job.m / 8 + 16));
      memory.hold_reads(residue_address(long_job, 1'b0, long_job.n / 8),
                        longint'(long_job.n - long_job.n / 8 + 16));
      sw.doorbell(0);
      slot = sw.cpl_slot(0, bad.seq);
      start = axil.cycle;
      while (!memory.write_issued.exists(slot) && axil.cycle - start < 8000) @(posedge clk);
      if (memory.write_issued.exists(slot)) begin
        open_at_trap =
            memory_model.open_reads(long_job.query_base, longint'(long_job.query_window)) +
            memory_model.open_reads(long_job.target_base, longint'(long_job.target_window));
        $display("tb_top: trap record issued at %0d, %0d reads of the long job open, %0d held",
                 memory.write_issued[slot], open_at_trap, memory.held_reads);
        if (open_at_trap > 0) rounds_reached++;
      end else begin
        record_error($sformatf("round %0d: no trap record in 8000 cycles while the long job waits",
                               round));
      end
      memory.release_held_reads();
      expect_trap_halt(bad, 20000);
      if (sw.finished[0].size() < 2 || sw.finished[0][sw.finished[0].size()-2] != long_job)
        record_error($sformatf("round %0d: long job record not checked before the trap record",
                               round));
      memory.clear_errors();
      skip_trapped(0);
      sw.poll_pause[0] = 1'b0;
      sw.drain($sformatf("round %0d", round));
    end
    if (rounds_reached == 0)
      record_error("the long job never had a read open when a trap record was issued");

    sw.stop_pollers();
    check_statistics_extra("squash behind a long job", 0);
  endtask

  // Publish followed within a few cycles by a dispatch on the same set
  task automatic test_publish_busy();
    int steps = jobs_wanted > 0 ? jobs_wanted : 32;
    int set = 5;
    bit set_high = 1'b0;
    int seen_accepted = 0;
    int seen_rejected = 0;
    int seen_waiting = 0;
    param_set contents = new();
    sw.bring_up();
    sw.queue_setup(0, 4, 4, 0);
    contents.random_fill(rng);
    sw.stage(contents);
    sw.publish(set);
    sw.start_pollers();

    for (int step = 0; step < steps; step++) begin
      int delay = (3 * step) % 64;
      bit want_high = !set_high;
      job_item job;
      longint unsigned slot;
      longint when;
      longint busy_last = -1;
      longint count_first = -1;
      bit accepted;
      logic [31:0] rejects;
      logic [31:0] status;
      string outcome;

      // Change one word in every matrix row and the gaps, so that any mix of old and new rows shows
      for (int a = 0; a < ALPHA; a++) begin
        logic [31:0] word;
        int b = a & ~3;
        sw.staging.sub[a][a] = contents.sub[a][a] + (want_high ? 5 : 0);
        for (int k = 0; k < 4; k++) word[8*k+:8] = 8'(sw.staging.sub[a][b+k]);
        sw.bus.write(`RDS_REG_MATRIX + 16'(32 * a + b), word);
      end
      sw.staging.q1 = want_high ? 9 : 3;
      sw.bus.write(`RDS_REG_GAPS, (sw.staging.e2 << 24) | (sw.staging.q2 << 16) |
                   (sw.staging.e1 << 8) | sw.staging.q1);

      // Ring, then publish a few cycles later
      job = related_job(0, $sformatf("busy_%0d", step), `RDS_MODE_GLOBAL, 1, 50, 90);
      job.set = set;
      sw.enqueue(job, 1'b1);
      slot = sw.desc_slot(0, job.index);
      memory.read_done.delete(slot);
      sw.bus.read(`RDS_REG_STAT_PUBLISH_REJECTS, rejects);
      sw.doorbell(0);
      repeat (delay) @(posedge clk);
      sw.publish_at(set, accepted, when);
      sw.expect_job(job);

      // Watch the set: no dispatch may take it while it is busy
      for (int k = 0; k < 30; k++) begin
        sw.bus.read(`RDS_REG_SET_STATUS + 16'(4 * set), status);
        if (status[`RDS_SET_STATUS_BUSY]) busy_last = axil.cycle;
        if (status[`RDS_SET_STATUS_COUNT] != 0 && count_first < 0) count_first = axil.cycle;
        if (status[`RDS_SET_STATUS_BUSY] && status[`RDS_SET_STATUS_COUNT] != 0)
          record_error($sformatf("step %0d: set %0d reads busy with count %0d", step, set,
                                 status[`RDS_SET_STATUS_COUNT]));
      end
      if (accepted) begin
        set_high = want_high;
        seen_accepted++;
        if (memory.read_done.exists(slot) && memory.read_done[slot] > when &&
            memory.read_done[slot] < busy_last)
          seen_waiting++;
      end else begin
        seen_rejected++;
        sw.bus.check(`RDS_REG_STAT_PUBLISH_REJECTS, 32'hFFFF_FFFF, rejects + 1, "reject counted");
      end
      outcome = accepted ? "accepted" : "rejected";
      $display("tb_top: step %0d: publish %s at %0d, descriptor at %0d, busy to %0d, held from %0d",
               step, outcome, when, memory.read_done.exists(slot) ? memory.read_done[slot] : -1,
               busy_last, count_first);
      sw.drain($sformatf("step %0d", step));
    end
    $display("tb_top: %0d publishes accepted, %0d with the descriptor in the copy, %0d rejected",
             seen_accepted, seen_waiting, seen_rejected);
    if (seen_waiting == 0)
      record_error("no descriptor arrived while its set was being copied");
    if (seen_rejected == 0) record_error("no publish came after the dispatch");

    sw.stop_pollers();
    check_statistics_extra("publish while busy", 0);
  endtask

  // 64-wide jobs parked across a change to 2x128 and back
  task automatic test_width_park();
    job_item long_job;
    job_item waiting;
    logic [31:0] value;
    bit met;
    longint returned;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.queue_setup(2, 4, 4, 2);
    sw.start_pollers();

    // A long 64-wide job on queue 0 and two behind it
    $display("tb_top: 64-wide jobs on queue 0 in 4x64");
    long_job = related_job(0, "long_64", `RDS_MODE_GLOBAL, 0, 1400, 1600);
    sw.enqueue(long_job);
    waiting = related_job(0, "waiting_64", `RDS_MODE_EXTEND, 0, 100, 200);
    sw.enqueue(waiting);
    sw.enqueue(related_job(0, "last_64", `RDS_MODE_LOCAL, 1, 100, 200));
    sw.doorbell(0);

    // 128-wide jobs park on queues 1 and 2 while groups are 64 wide
    for (int q = 1; q <= 2; q++) begin
      for (int k = 0; k < 2; k++) begin
        job_item wide = related_job(q, $sformatf("wide_%0d", k), k ? `RDS_MODE_LOCAL :
                                    `RDS_MODE_GLOBAL, q - 1, 150, 300);
        wide.band = `RDS_BAND_128;
        sw.enqueue(wide);
      end
      sw.doorbell(q);
    end
    for (int q = 1; q <= 2; q++) begin
      sw.bus.poll(queue_reg(q, `RDS_QREG_STATUS), PARKED_FIELDS, QUEUE_PARKED | (32'd1 << 5),
                  3000, met, value);
      if (!met)
        record_error($sformatf("queue %0d with 128-wide jobs not parked in 4x64: STATUS 0x%03h", q,
                               value));
    end

    // Request 2x128 while the long job runs and the next one waits
    while (!memory.read_done.exists(sw.desc_slot(0, waiting.index)) && sw.pending[0].size() == 3)
      @(posedge clk);
    sw.bus.read(queue_reg(0, `RDS_QREG_CPL_PROD), value);
    if (value[15:0] != 0) record_error("the long job ended before the partition request");
    sw.bus.check(`RDS_REG_STATUS, 32'h10, 32'h10, "array 0 active at the request");
    $display("tb_top: request 2x128, cycle %0d", axil.cycle);
    sw.bus.write(`RDS_REG_PARTITION, `RDS_PART_2X128);
    sw.bus.check(`RDS_REG_PART_STATUS, 32'h307, 32'h100, "change pending in 4x64");

    // Queue 0 parks on its next job, and the change takes effect after the long job
    sw.bus.poll(queue_reg(0, `RDS_QREG_STATUS), PARKED_FIELDS, QUEUE_PARKED, 10000, met, value);
    if (!met)
      record_error($sformatf("queue 0 not parked with band 64 under 2x128: STATUS 0x%03h", value));
    check_fetch(waiting, waiting.index, waiting.seq, "parked");
    sw.bus.poll(`RDS_REG_PART_STATUS, 32'h307, `RDS_PART_2X128, 20000, met, value);
    if (!met) record_error($sformatf("2x128 not in force: PART_STATUS 0x%03h", value));
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h10000, 32'h10000, "RECONF after the change");
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h10000);
    $display("tb_top: 2x128 in force, cycle %0d", axil.cycle);

    // The 128-wide jobs run on both groups while queue 0 stays parked
    while (sw.pending[1].size() > 0 || sw.pending[2].size() > 0) @(posedge clk);
    $display("tb_top: 128-wide jobs checked, cycle %0d", axil.cycle);
    sw.bus.check(queue_reg(0, `RDS_QREG_STATUS), 32'h77, QUEUE_PARKED | `RDS_QSTATE_RUNNING,
                 "queue 0 parked and running");
    check_cpl_prod(waiting, 1, "parked");
    if (sw.pending[0].size() != 2 || sw.pending[0][0] != waiting)
      record_error($sformatf("queue 0 has %0d jobs pending, expected the two 64-wide ones",
                             sw.pending[0].size()));

    // Back to 4x64, where queue 0 runs on
    returned = memory.cycle;
    sw.bus.write(`RDS_REG_PARTITION, `RDS_PART_4X64);
    sw.bus.poll(`RDS_REG_PART_STATUS, 32'h307, `RDS_PART_4X64, 5000, met, value);
    if (!met) record_error($sformatf("4x64 not back in force: PART_STATUS 0x%03h", value));
    sw.drain("width parking");
    if (waiting.done_cycle <= returned)
      record_error($sformatf("the parked job completed at cycle %0d, before the return at %0d",
                             waiting.done_cycle, returned));
    for (int q = 0; q <= 2; q++)
    sw.bus.check(queue_reg(q, `RDS_QREG_STATUS), 32'h77, `RDS_QSTATE_RUNNING,
                 "running, not parked");

    sw.stop_pollers();
    check_statistics_extra("width parking", 0);
  endtask
