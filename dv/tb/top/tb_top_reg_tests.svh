// Register reset and interrupt coalescing tests

  // Write responses and irq rising edges, by cycle
  longint monitor_cycle = 0;
  longint response_cycles[$];
  longint irq_rise_cycles[$];
  logic irq_seen = 1'b0;

  always @(posedge clk) begin
    monitor_cycle++;
    if (!rst_n) begin
      irq_seen = 1'b0;
    end else begin
      if (m_axi_bvalid && m_axi_bready) response_cycles.push_back(monitor_cycle);
      if (irq && !irq_seen) irq_rise_cycles.push_back(monitor_cycle);
      irq_seen = irq;
    end
  end

  task automatic clear_monitor();
    response_cycles.delete();
    irq_rise_cycles.delete();
  endtask

  task automatic wait_responses(int count, int limit, string what);
    longint start = monitor_cycle;
    while (response_cycles.size() < count && monitor_cycle - start < limit) @(posedge clk);
    if (response_cycles.size() < count)
      record_error($sformatf("%s: %0d of %0d completion records written after %0d cycles", what,
                             response_cycles.size(), count, limit));
  endtask

  // Check one irq rise against a window of cycles after a write response
  function automatic void check_rise(int rise, longint reference, int low, int high, string what);
    longint offset;
    if (irq_rise_cycles.size() <= rise) begin
      record_error($sformatf("%s: irq never rose, expected %0d to %0d cycles after cycle %0d",
                             what, low, high, reference));
      return;
    end
    offset = irq_rise_cycles[rise] - reference;
    $display("tb_top: %s: irq rose %0d cycles after the reference response", what, offset);
    if (offset < low || offset > high)
      record_error($sformatf("%s: irq rose %0d cycles after the reference response, expected %0d to %0d",
                             what, offset, low, high));
  endfunction

  function automatic void check_rise_count(int expected, string what);
    if (irq_rise_cycles.size() != expected)
      record_error($sformatf("%s: irq rose %0d times, expected %0d", what, irq_rise_cycles.size(),
                             expected));
  endfunction

  // Every register after a reset of the block, whole words at the specification's addresses.
  // The matrix words are checked by top_reg_staging_reset.
  task automatic check_block_reset(string phase);
    reg_spec_list map = spec_registers();
    reg_spec_list registers;
    foreach (map[k]) if (!map[k].matrix) registers.push_back(map[k]);
    check_map_reset(registers, phase);
    if (irq !== 1'b0) record_error({phase, " irq high after reset"});

    // Unlisted addresses in the global area
    sw.bus.check(16'h000C, 32'hFFFF_FFFF, 32'h0, {phase, " unlisted 0x000C"});
    sw.bus.check(16'h004C, 32'hFFFF_FFFF, 32'h0, {phase, " unlisted 0x004C"});
    sw.bus.check(16'h00B0, 32'hFFFF_FFFF, 32'h0, {phase, " unlisted 0x00B0"});
  endtask

  // Queue registers that a queue reset clears
  task automatic check_queue_reset(int queue_id, string phase);
    string prefix = $sformatf("%s queue %0d", phase, queue_id);
    logic [31:0] status;
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_DESC_PROD), 32'hFFFF_FFFF, 32'h0,
                 {prefix, " DESC_PROD"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_FETCH), 32'hFFFF_FFFF, 32'h0, {prefix, " FETCH"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_CPL_PROD), 32'hFFFF_FFFF, 32'h0,
                 {prefix, " CPL_PROD"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_CPL_CONS), 32'hFFFF_FFFF, 32'h0,
                 {prefix, " CPL_CONS"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_CTRL), 32'hFFFF_FFFF, 32'h0, {prefix, " CTRL"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'hFFFF_FFFF, 32'h0, {prefix, " STATUS"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_TRAP_INFO), 32'hFFFF_FFFF, 32'h0,
                 {prefix, " TRAP_INFO"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_TRAP_POS), 32'hFFFF_FFFF, 32'h0,
                 {prefix, " TRAP_POS"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_TRAP_SCORE), 32'hFFFF_FFFF, 32'h0,
                 {prefix, " TRAP_SCORE"});
    sw.bus.read(`RDS_REG_IRQ_STATUS, status);
    if (status[queue_id])
      record_error($sformatf("%s IRQ_STATUS bit %0d set, expected clear", prefix, queue_id));
  endtask

  // Registers that a queue reset keeps
  task automatic check_queue_kept(int queue_id, int home_array, logic [31:0] coalesce,
                                  string phase);
    string prefix = $sformatf("%s queue %0d", phase, queue_id);
    longint unsigned desc_base = DESC_RING_BASE + RING_STRIDE * queue_id;
    longint unsigned cpl_base = CPL_RING_BASE + RING_STRIDE * queue_id;
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_DESC_BASE_LO), 32'hFFFF_FFFF, desc_base[31:0],
                 {prefix, " DESC_BASE_LO kept"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_DESC_BASE_HI), 32'hFFFF_FFFF, desc_base[63:32],
                 {prefix, " DESC_BASE_HI kept"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_CPL_BASE_LO), 32'hFFFF_FFFF, cpl_base[31:0],
                 {prefix, " CPL_BASE_LO kept"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_CPL_BASE_HI), 32'hFFFF_FFFF, cpl_base[63:32],
                 {prefix, " CPL_BASE_HI kept"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_RING_SIZE), 32'hFFFF_FFFF,
                 (sw.cpl_log2[queue_id] << 8) | sw.desc_log2[queue_id], {prefix, " RING_SIZE kept"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STEER), 32'hFFFF_FFFF, home_array,
                 {prefix, " STEER kept"});
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_COALESCE), 32'hFFFF_FFFF, coalesce,
                 {prefix, " COALESCE kept"});
  endtask

  // Move every register away from its reset value where software can
  task automatic dirty_registers();
    logic [31:0] value;
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1FFFF);
    sw.bus.write(`RDS_REG_PARTITION, 32'h4);
    sw.bus.check(`RDS_REG_PART_STATUS, 32'h200, 32'h200, "PARTITION code 4 rejected");
    sw.bus.write(`RDS_REG_GAPS, 32'h2A15_0C03);
    for (int q = 0; q < QUEUES; q++)
    sw.bus.write(queue_reg(q, `RDS_QREG_COALESCE), (rng.range(1, 4000) << 8) | rng.range(2, 9));
    sw.bus.write(`RDS_REG_PUBLISH, 32'h5);
    sw.bus.read(`RDS_REG_PUBLISH, value);
    $display("tb_top: before the reset PUBLISH reads 0x%08h", value);
  endtask

  task automatic test_reset_values();
    logic [31:0] value;
    int coalesce;
    job_item bad;
    bit met;

    // Power-up reset, read before any write
    if (map_differences() > 0) record_error("register defines differ from the specification");
    memory.clear();
    sw.forget_jobs();
    sw.apply_reset(4);
    check_block_reset("after power-up");

    // Traffic on all 16 queues, with some queues steered off their default array
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < QUEUES; q++) sw.queue_setup(q, 3, 2, (q + q / ARRAYS) % ARRAYS);
    dirty_registers();
    queue_command(3, QUEUE_ENABLE | QUEUE_RESUME);
    sw.bus.check(queue_reg(3, `RDS_QREG_STATUS), QUEUE_IGNORED, QUEUE_IGNORED,
                 "IGNORED before the reset");
    sw.start_pollers();
    start_submitters(0, QUEUES - 1, 4, 150, 50);
    while (report.jobs_checked < 8) @(posedge clk);
    repeat (rng.range(100, 400)) @(posedge clk);
    submit_stop = 1'b1;
    wait_submitters();
    sw.stop_pollers();
    sw.bus.read(`RDS_REG_STAT_JOBS, value);
    $display("tb_top: reset with %0d jobs outstanding and STAT_JOBS %0d, cycle %0d",
             sw.jobs_outstanding, value, axil.cycle);
    if (sw.jobs_outstanding == 0) record_error("no job in flight at the reset");
    sw.watchdog_on = 1'b0;
    sw.apply_reset(2);
    check_block_reset("after a reset in traffic");

    // Queue reset from idle: queue 5 on array 3 with a partial coalescing count
    $display("tb_top: queue reset from idle");
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(5, 4, 4, 3);
    sw.bus.write(queue_reg(5, `RDS_QREG_COALESCE), 32'h2);
    sw.start_pollers();
    for (int k = 0; k < 3; k++) sw.submit(short_dna_job(5, 0, 20, 60));
    sw.drain("queue 5 before its reset");
    sw.stop_pollers();
    queue_command(5, QUEUE_ENABLE | QUEUE_RESUME);
    queue_command(5, 32'h0);
    wait_queue_state(5, `RDS_QSTATE_IDLE, 2000, "queue 5 disabled", met);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h20, 32'h20, "queue 5 pending before its reset");
    sw.bus.check(queue_reg(5, `RDS_QREG_STATUS), QUEUE_IGNORED, QUEUE_IGNORED,
                 "queue 5 IGNORED before its reset");
    sw.bus.check(queue_reg(5, `RDS_QREG_CPL_PROD), 32'hFFFF, 32'h3, "queue 5 CPL_PROD before");
    queue_command(5, QUEUE_RESET);
    forget_queue(5);
    check_queue_reset(5, "after RESET from idle");
    check_queue_kept(5, 3, 32'h2, "after RESET from idle");

    // The partial count went with the reset, so one completion must not fire
    queue_command(5, QUEUE_ENABLE);
    sw.start_pollers();
    sw.submit(short_dna_job(5, 0, 20, 60));
    sw.drain("first job after the queue reset");
    repeat (20) @(posedge clk);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h20, 32'h0, "queue 5 after one completion past RESET");
    sw.submit(short_dna_job(5, 0, 20, 60));
    sw.drain("second job after the queue reset");
    repeat (20) @(posedge clk);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h20, 32'h20, "queue 5 after two completions past RESET");
    sw.stop_pollers();

    // Queue reset from halted: queue 6 on array 2 trapped on a band code of 3
    $display("tb_top: queue reset from halted");
    coalesce = (700 << 8) | 5;
    sw.queue_setup(6, 4, 4, 2);
    sw.bus.write(queue_reg(6, `RDS_QREG_COALESCE), coalesce);
    bad = related_job(6, "bad_band", `RDS_MODE_LOCAL, 0, 80, 160);
    bad.band = 3;
    sw.enqueue(bad);
    sw.enqueue(related_job(6, "behind_bad_band", `RDS_MODE_GLOBAL, 0, 60, 120));
    sw.doorbell(6);
    expect_trap_halt(bad);
    queue_command(6, QUEUE_ENABLE | QUEUE_RESUME | QUEUE_SKIP);
    sw.bus.check(queue_reg(6, `RDS_QREG_STATUS), QUEUE_IGNORED | 32'h7,
                 QUEUE_IGNORED | `RDS_QSTATE_HALTED, "queue 6 halted and IGNORED before RESET");
    queue_command(6, QUEUE_RESET);
    forget_queue(6);
    check_queue_reset(6, "after RESET from halted");
    check_queue_kept(6, 2, coalesce, "after RESET from halted");

    // The queue runs again from index 0
    queue_command(6, QUEUE_ENABLE);
    sw.start_pollers();
    sw.submit(related_job(6, "after_reset", `RDS_MODE_GLOBAL, 0, 60, 120));
    sw.drain("queue 6 after its reset");
    sw.stop_pollers();
  endtask

  // Coalescing by count, by timer, a lowered threshold and the level line
  task automatic test_irq_coalesce();
    localparam int TIMER = 400;
    localparam int LONG_TIMER = 3000;
    logic [31:0] value;
    bit late_seen;

    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.queue_setup(2, 4, 4, 2);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);

    // Count of 3: irq on the third record and no earlier
    $display("tb_top: coalescing count 3, timer off");
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h3);
    clear_monitor();
    for (int k = 0; k < 5; k++) sw.enqueue(short_dna_job(0, 0, 20, 60));
    sw.doorbell(0);
    wait_responses(3, 20000, "count 3");
    repeat (10) @(posedge clk);
    check_rise_count(1, "count 3 after three records");
    if (response_cycles.size() >= 3) check_rise(0, response_cycles[2], 2, 3, "count 3");
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1FFFF, 32'h1, "count 3 pending");

    // Write 0 leaves the bit, write 1 clears it and the line falls
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h0);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1, 32'h1, "pending after a write of 0");
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);
    repeat (3) @(posedge clk);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1, 32'h0, "cleared by a write of 1");
    if (irq !== 1'b0) record_error("irq still high after its pending bit was cleared");

    // Records 4 and 5 leave the count at 2, the sixth fires
    wait_responses(5, 20000, "count 3, records 4 and 5");
    repeat (50) @(posedge clk);
    check_rise_count(1, "count 3 after five records");
    sw.consume(0);
    sw.submit(short_dna_job(0, 0, 20, 60));
    wait_responses(6, 20000, "count 3, record 6");
    repeat (10) @(posedge clk);
    check_rise_count(2, "count 3 after six records");
    if (response_cycles.size() >= 6) check_rise(1, response_cycles[5], 2, 3, "count 3 again");
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);

    // Timer alone: one record below a count of 8
    $display("tb_top: coalescing timer %0d, count 8", TIMER);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), (TIMER << 8) | 8);
    clear_monitor();
    sw.submit(short_dna_job(0, 0, 20, 60));
    wait_responses(1, 20000, "timer");
    repeat (TIMER / 2) @(posedge clk);
    check_rise_count(0, "timer, half way");
    repeat (TIMER / 2 + 50) @(posedge clk);
    check_rise_count(1, "timer");
    if (response_cycles.size() >= 1)
      check_rise(0, response_cycles[0], TIMER + 1, TIMER + 3, "timer");
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);

    // Timer runs from the first record, not the latest
    $display("tb_top: coalescing timer %0d from the first of two records", LONG_TIMER);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), (LONG_TIMER << 8) | 8);
    clear_monitor();
    sw.enqueue(short_dna_job(0, 0, 10, 30));
    sw.enqueue(short_dna_job(0, 0, 10, 30));
    sw.doorbell(0);
    wait_responses(2, 20000, "timer with two records");
    repeat (LONG_TIMER + 100) @(posedge clk);
    check_rise_count(1, "timer with two records");
    if (response_cycles.size() >= 2) begin
      if (irq_rise_cycles.size() > 0 && irq_rise_cycles[0] < response_cycles[1])
        $display("tb_top: note: second record came after the timer fired");
      check_rise(0, response_cycles[0], LONG_TIMER + 1, LONG_TIMER + 3, "timer with two records");
    end
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);

    // Count first: the timer stops with the count, so no second interrupt follows
    $display("tb_top: count 2 ahead of timer %0d", LONG_TIMER);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), (LONG_TIMER << 8) | 2);
    clear_monitor();
    sw.enqueue(short_dna_job(0, 0, 10, 30));
    sw.enqueue(short_dna_job(0, 0, 10, 30));
    sw.doorbell(0);
    wait_responses(2, 20000, "count ahead of the timer");
    repeat (10) @(posedge clk);
    check_rise_count(1, "count ahead of the timer");
    if (response_cycles.size() >= 2) check_rise(0, response_cycles[1], 2, 3, "count 2");
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);
    repeat (LONG_TIMER + 100) @(posedge clk);
    check_rise_count(1, "after the timer would have run");
    sw.consume(0);

    // Threshold written below a count already reached
    $display("tb_top: count 6 with three records, then threshold 2");
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h6);
    clear_monitor();
    for (int k = 0; k < 3; k++) sw.enqueue(short_dna_job(0, 0, 10, 30));
    sw.doorbell(0);
    wait_responses(3, 20000, "three records below 6");
    repeat (50) @(posedge clk);
    check_rise_count(0, "three records below 6");
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h2);
    repeat (50) @(posedge clk);
    late_seen = irq_rise_cycles.size() > 0;
    $display("tb_top: threshold lowered to 2 with a count of 3: irq %s before another record",
             late_seen ? "rose" : "stayed low");
    if (late_seen) record_error("threshold lowered below the count: irq rose without a record");
    sw.consume(0);
    sw.submit(short_dna_job(0, 0, 10, 30));
    wait_responses(4, 20000, "record after the lower threshold");
    repeat (10) @(posedge clk);
    sw.bus.read(`RDS_REG_IRQ_STATUS, value);
    if (!value[0])
      record_error("threshold lowered below the count: no interrupt by the next record");
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);

    // Level line over queues 1 and 2, count 1
    $display("tb_top: irq as the OR of enabled pending bits");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h1);
    clear_monitor();
    sw.submit(short_dna_job(1, 0, 20, 60));
    sw.submit(short_dna_job(2, 0, 20, 60));
    wait_responses(2, 20000, "queues 1 and 2");
    repeat (10) @(posedge clk);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1FFFF, 32'h6, "queues 1 and 2 pending");
    check_line(1'b0, "nothing enabled");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    check_line(1'b0, "queue 0 enabled, not pending");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h2);
    check_line(1'b1, "queue 1 enabled");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h6);
    check_line(1'b1, "queues 1 and 2 enabled");
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h2);
    check_line(1'b1, "queue 1 cleared, queue 2 enabled and pending");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h2);
    check_line(1'b0, "queue 2 pending, not enabled");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h4);
    check_line(1'b1, "queue 2 enabled again");
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h4);
    check_line(1'b0, "both cleared");
    sw.consume(1);
    sw.consume(2);
    sw.check_statistics("coalescing");
  endtask

  // Line against IRQ_STATUS and IRQ_ENABLE, read after it has settled
  task automatic check_line(bit expected, string what);
    logic [31:0] status;
    logic [31:0] enable;
    repeat (3) @(posedge clk);
    sw.bus.read(`RDS_REG_IRQ_STATUS, status);
    sw.bus.read(`RDS_REG_IRQ_ENABLE, enable);
    $display("tb_top: %s: IRQ_STATUS 0x%05h IRQ_ENABLE 0x%05h irq %0b", what, status[16:0],
             enable[16:0], irq);
    if (irq !== expected) record_error($sformatf("%s: irq %0b, expected %0b", what, irq, expected));
    if (irq !== |(status[16:0] & enable[16:0]))
      record_error($sformatf("%s: irq %0b is not the OR of IRQ_STATUS & IRQ_ENABLE", what, irq));
  endtask

  // Read every register of the map against its reset value, whole words
  task automatic check_map_reset(reg_spec_list map, string phase);
    logic [31:0] value;
    int wrong = 0;
    $display("tb_top: %s: reading %0d registers of the map", phase, map.size());
    foreach (map[k]) begin
      sw.bus.read(map[k].addr, value);
      if ((value & map[k].fixed) != (map[k].reset_value & map[k].fixed)) begin
        wrong++;
        record_error($sformatf("%s: %s at 0x%04h reads 0x%08h, expected 0x%08h", phase,
                               map[k].name, map[k].addr, value & map[k].fixed,
                               map[k].reset_value & map[k].fixed));
      end
      if (map[k].fixed != 32'hFFFF_FFFF && (value[31:24] == 0 || value[31:24] > 13))
        record_error($sformatf("%s: %s.TB_DEPTH_LOG2 reads %0d, expected 1 to 13", phase,
                               map[k].name, value[31:24]));
    end
    $display("tb_top: %s: %0d of %0d registers at their reset value", phase, map.size() - wrong,
             map.size());
  endtask
