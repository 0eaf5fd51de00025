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
    sw.bus.check(16'h00B8, 32'hFFFF_FFFF, 32'h0, {phase, " unlisted 0x00B8"});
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

  // Addresses that the map does not list, near and far from the listed ones
  function automatic void unlisted_addresses(ref logic [15:0] addresses[$]);
    addresses = '{16'h000C, 16'h0018, 16'h001C, 16'h0028, 16'h003C, 16'h0048, 16'h007C, 16'h00B8,
                  16'h00FC, 16'h0100, 16'h0110, 16'h0144, 16'h0FFC, 16'h1400, 16'h1414, 16'h1424,
                  16'h1800, 16'h2000, 16'h2044, 16'h3000, 16'h3FFC, 16'h4408, 16'h440C, 16'h441C,
                  16'h4440, 16'h4444, 16'h4460, 16'h4800, 16'h4C00, 16'h5000, 16'h5404, 16'h8000,
                  16'h8010, 16'h8044, 16'h9024, 16'hC400, 16'hFFFC};
  endfunction

  // Reserved bits, unlisted addresses, read-only writes, and the strobes, protection and low
  // address bits that a register access ignores
  task automatic test_reg_access();
    reg_spec_list map = spec_registers();
    logic [15:0] unlisted[$];
    logic [31:0] value;
    logic [31:0] ignored_before;
    logic [31:0] expected;
    longint accepted;
    longint unsigned slot;
    job_item job;
    bit met;

    // Power-up values, whole words
    if (map_differences() > 0) record_error("register defines differ from the specification");
    memory.clear();
    sw.forget_jobs();
    sw.apply_reset(4);
    check_map_reset(map, "after power-up");
    sw.bus.read(`RDS_REG_STAT_IGNORED, ignored_before);

    // Read-write registers keep their listed bits only
    $display("tb_top: all ones and back into every read-write register");
    foreach (map[k]) begin
      if (map[k].writable == 0 || map[k].starts_work) continue;
      sw.bus.write(map[k].addr, 32'hFFFF_FFFF);
      expected = map[k].after_write(32'hFFFF_FFFF);
      sw.bus.check(map[k].addr, 32'hFFFF_FFFF, expected, {map[k].name, " after all ones"});
      if (map[k].matrix) begin
        sw.bus.write(map[k].addr, 32'h80BF_40C0);
        sw.bus.check(map[k].addr, 32'hFFFF_FFFF, map[k].after_write(32'h80BF_40C0),
                     {map[k].name, " bit 7 from bit 6"});
      end
      sw.bus.write(map[k].addr, map[k].reset_value);
    end
    check_map_reset(map, "after the read-write registers were restored");

    // Read-only and write-one-to-clear registers ignore a write of all ones at reset
    $display("tb_top: all ones into every read-only and write-one-to-clear register");
    foreach (map[k]) if (map[k].writable == 0) sw.bus.write(map[k].addr, 32'hFFFF_FFFF);
    check_map_reset(map, "after writes to read-only registers");

    // Unlisted addresses read as 0, take no write and alias no register
    unlisted_addresses(unlisted);
    $display("tb_top: %0d unlisted addresses", unlisted.size());
    foreach (unlisted[k]) begin
      sw.bus.check(unlisted[k], 32'hFFFF_FFFF, 32'h0, $sformatf("unlisted 0x%04h", unlisted[k]));
      sw.bus.write(unlisted[k], 32'hFFFF_FFFF);
      sw.bus.check(unlisted[k], 32'hFFFF_FFFF, 32'h0,
                   $sformatf("unlisted 0x%04h after all ones", unlisted[k]));
    end
    check_map_reset(map, "after writes to unlisted addresses");
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, ignored_before,
                 "STAT_IGNORED after reserved, read-only and unlisted writes");
    if (irq !== 1'b0) record_error("irq high after writes that must change nothing");

    // Address bits 1:0
    $display("tb_top: low address bits, strobes and protection");
    for (int low = 1; low < 4; low++)
    sw.bus.check(16'h0000 | 16'(low), 32'hFFFF_FFFF, 32'h5244_5357, $sformatf("ID at 0x%04h", low));
    sw.bus.write(16'h0047, 32'h0001_2345);
    sw.bus.check(16'h0044, 32'hFFFF_FFFF, 32'h0001_2345, "IRQ_ENABLE written at 0x0047");
    sw.bus.write(16'h0045, 32'h0);
    sw.bus.check(16'h0044, 32'hFFFF_FFFF, 32'h0, "IRQ_ENABLE cleared at 0x0045");

    // Strobes and protection
    sw.bus.write_raw(16'h4400, 32'h2A15_0C03, 4'h1, 3'd0, accepted);
    sw.bus.check(16'h4400, 32'hFFFF_FFFF, 32'h2A15_0C03, "GAPS written with strobe 4'h1");
    sw.bus.write_raw(16'h4400, 32'h0102_0304, 4'h0, 3'd0, accepted);
    sw.bus.check(16'h4400, 32'hFFFF_FFFF, 32'h0102_0304, "GAPS written with no strobe");
    sw.bus.write_raw(16'h4400, 32'h0, 4'hF, 3'b111, accepted);
    sw.bus.read_raw(16'h4400, 3'b111, value, accepted);
    if (value != 32'h0)
      record_error($sformatf("GAPS through protection 3'b111 reads 0x%08h", value));
    sw.bus.read_raw(16'h0000, 3'b111, value, accepted);
    if (value != 32'h5244_5357)
      record_error($sformatf("ID through protection 3'b111 reads 0x%08h", value));

    // PARTITION takes its code from bits 2:0; REJECTED outlives an accepted change
    $display("tb_top: PARTITION and PUBLISH with their unlisted bits set");
    sw.bus.write(16'h0020, 32'h0000_0004);
    sw.bus.check(16'h0024, 32'hFFFF_FFFF, 32'h0000_0200, "PARTITION code 4 rejected");
    sw.bus.write(16'h0020, 32'hFFFF_FFFB);
    sw.bus.check(16'h0020, 32'hFFFF_FFFF, 32'h0000_0003, "PARTITION after 0xFFFFFFFB");
    sw.bus.poll(16'h0024, 32'hFFFF_FFFF, 32'h0000_0203, 2000, met, value);
    if (!met)
      record_error($sformatf("2x128 from 0xFFFFFFFB: PART_STATUS 0x%08h, expected 0x00000203",
                             value));
    sw.bus.check(16'h0040, 32'hFFFF_FFFF, 32'h0001_0000, "RECONF after the change");
    sw.bus.write(16'h0024, 32'h0);
    sw.bus.check(16'h0024, 32'hFFFF_FFFF, 32'h0000_0203, "REJECTED after a write of 0");
    sw.bus.write(16'h0024, 32'hFFFF_FDFF);
    sw.bus.check(16'h0024, 32'hFFFF_FFFF, 32'h0000_0203, "REJECTED after ones on other bits");
    sw.bus.write(16'h0024, 32'h0000_0200);
    sw.bus.check(16'h0024, 32'hFFFF_FFFF, 32'h0000_0003, "REJECTED cleared by a write of 1");
    sw.bus.write(16'h0040, 32'hFFFE_FFFF);
    sw.bus.check(16'h0040, 32'hFFFF_FFFF, 32'h0001_0000, "RECONF after ones on other bits");
    sw.bus.write(16'h0040, 32'h0001_0000);
    sw.bus.check(16'h0040, 32'hFFFF_FFFF, 32'h0, "RECONF cleared by a write of 1");
    sw.bus.write(16'h0020, 32'hFFFF_FFF8);
    sw.bus.poll(16'h0024, 32'hFFFF_FFFF, 32'h0, 2000, met, value);
    if (!met)
      record_error($sformatf("4x64 from 0xFFFFFFF8: PART_STATUS 0x%08h, expected 0", value));
    sw.bus.write(16'h0040, 32'h0001_0000);

    // PUBLISH takes its set from bits 2:0
    sw.stage(sw.dna_set());
    sw.bus.write(16'h4404, 32'hFFFF_FFF9);
    sw.bus.check(16'h4404, 32'hFFFF_FDFF, 32'h0000_0001, "PUBLISH after 0xFFFFFFF9");
    sw.bus.poll(16'h4424, 32'hFFFF_FFFF, 32'h0000_0100, 200, met, value);
    if (!met)
      record_error($sformatf("set 1 from 0xFFFFFFF9: SET_STATUS[1] 0x%08h, expected 0x00000100",
                             value));
    sw.published[1] = sw.staging_copy();
    sw.published[1].mirror_to_model(1);
    sw.set_valid[1] = 1'b1;
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, ignored_before, "STAT_IGNORED at the end");

    // Jobs on the set published through the unlisted bits, one with every reserved
    // descriptor bit set and a limit of all ones, which a job without SCREEN ignores
    sw.bus.write(`RDS_REG_CTRL, 32'h1);
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();
    sw.submit(short_dna_job(0, 1, 30, 90));
    job = short_dna_job(0, 1, 30, 90);
    job.name = "reserved_bits";
    sw.enqueue(job, 1'b1);
    slot = sw.desc_slot(0, job.index);
    memory.write_byte(slot + 1, memory.read_byte(slot + 1) | 8'hF8);
    for (int k = 44; k < 48; k++) memory.write_byte(slot + k, 8'hFF);
    for (int k = 60; k < 64; k++) memory.write_byte(slot + k, 8'hFF);
    sw.expect_job(job);
    sw.doorbell(0);
    sw.drain("jobs on set 1");
    sw.stop_pollers();
  endtask

  // ENABLE of a CTRL write whose command is ignored, accepted as RESET, or absent
  task automatic test_reg_enable();
    localparam int QUEUE = 2;
    logic [15:0] ctrl = queue_reg(QUEUE, `RDS_QREG_CTRL);
    logic [15:0] status = queue_reg(QUEUE, `RDS_QREG_STATUS);
    logic [31:0] count_before;

    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(QUEUE, 4, 4, 2);

    // An ignored command still carries ENABLE, and command bits read as 0
    $display("tb_top: ENABLE beside ignored commands");
    expect_ignored(QUEUE, QUEUE_RESUME, `RDS_QSTATE_IDLE, "RESUME with ENABLE clear while running");
    sw.bus.check(ctrl, 32'hFFFF_FFFF, 32'h0, "CTRL after RESUME with ENABLE clear");
    expect_ignored(QUEUE, QUEUE_ENABLE | QUEUE_SKIP, `RDS_QSTATE_RUNNING,
                   "SKIP with ENABLE set while idle");
    sw.bus.check(ctrl, 32'hFFFF_FFFF, 32'h1, "CTRL after SKIP with ENABLE set");
    expect_ignored(QUEUE, QUEUE_ENABLE | QUEUE_RESET, `RDS_QSTATE_RUNNING,
                   "RESET with ENABLE set while running");
    sw.bus.check(ctrl, 32'hFFFF_FFFF, 32'h1, "CTRL after RESET while running");
    expect_ignored(QUEUE, QUEUE_SKIP | QUEUE_RESET, `RDS_QSTATE_IDLE,
                   "SKIP and RESET with ENABLE clear while running");
    sw.bus.check(ctrl, 32'hFFFF_FFFF, 32'h0, "CTRL after two commands with ENABLE clear");

    // An accepted RESET leaves ENABLE clear, whatever the write holds
    $display("tb_top: RESET with ENABLE set while idle");
    sw.bus.read(`RDS_REG_STAT_IGNORED, count_before);
    queue_command(QUEUE, QUEUE_ENABLE | QUEUE_RESET);
    forget_queue(QUEUE);
    sw.bus.check(status, 32'hFFFF_FFFF, `RDS_QSTATE_IDLE, "STATUS after RESET with ENABLE set");
    sw.bus.check(ctrl, 32'hFFFF_FFFF, 32'h0, "CTRL after RESET with ENABLE set");
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, count_before, "accepted RESET counted");

    // Bits above the commands are no command
    $display("tb_top: CTRL with its unlisted bits set");
    queue_command(QUEUE, 32'hFFFF_FFF1);
    sw.bus.check(status, 32'hFFFF_FFFF, `RDS_QSTATE_RUNNING, "STATUS after 0xFFFFFFF1");
    sw.bus.check(ctrl, 32'hFFFF_FFFF, 32'h1, "CTRL after 0xFFFFFFF1");
    queue_command(QUEUE, 32'hFFFF_FFF0);
    sw.bus.check(status, 32'hFFFF_FFFF, `RDS_QSTATE_IDLE, "STATUS after 0xFFFFFFF0");
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, count_before, "unlisted CTRL bits counted");

    // IGNORED stays set through accepted writes until a write of 1
    $display("tb_top: IGNORED kept until cleared");
    queue_command(QUEUE, QUEUE_SKIP);
    queue_command(QUEUE, QUEUE_ENABLE);
    sw.bus.check(status, 32'hFFFF_FFFF, QUEUE_IGNORED | `RDS_QSTATE_RUNNING,
                 "IGNORED after an accepted ENABLE");
    sw.bus.write(status, 32'h0);
    sw.bus.check(status, 32'hFFFF_FFFF, QUEUE_IGNORED | `RDS_QSTATE_RUNNING,
                 "IGNORED after a write of 0");
    sw.bus.write(status, 32'hFFFF_FEFF);
    sw.bus.check(status, 32'hFFFF_FFFF, QUEUE_IGNORED | `RDS_QSTATE_RUNNING,
                 "IGNORED after ones on other bits");
    sw.bus.write(status, QUEUE_IGNORED);
    sw.bus.check(status, 32'hFFFF_FFFF, `RDS_QSTATE_RUNNING, "IGNORED cleared by a write of 1");

    // The queue still runs jobs
    sw.start_pollers();
    for (int k = 0; k < 3; k++) sw.submit(short_dna_job(QUEUE, 0, 20, 80));
    sw.drain("queue 2 after the CTRL writes");
    sw.stop_pollers();
    sw.check_statistics("ENABLE writes");
  endtask

  // Write responses and irq by register port cycle, for the same-cycle tests
  longint last_response_cycle = -1;
  longint irq_first_high = -1;

  always @(posedge clk) begin
    if (rst_n && m_axi_bvalid && m_axi_bready) last_response_cycle = axil.cycle;
    if (rst_n && irq && irq_first_high < 0) irq_first_high = axil.cycle;
  end

  // Write and read one register, both accepted in one cycle
  task automatic write_and_read(logic [15:0] addr, logic [31:0] data, output logic [31:0] seen,
                                output bit together);
    longint write_cycle;
    longint read_cycle;
    longint start = axil.cycle + 3;
    fork
      begin
        sw.bus.start_in(start);
        sw.bus.write_at(addr, data, write_cycle);
      end
      begin
        sw.bus.start_in(start);
        sw.bus.read_at(addr, seen, read_cycle);
      end
    join
    together = write_cycle == read_cycle;
    if (!together)
      record_error($sformatf("write at cycle %0d and read at cycle %0d of 0x%04h, not one cycle",
                             write_cycle, read_cycle, addr));
  endtask

  // One change of partition with IRQ_STATUS.RECONF read or cleared at a set offset
  task automatic reconf_trial(int code, int offset, bit clear, output bit pending,
                              output longint write_cycle, output longint irq_offset);
    logic [31:0] value;
    logic [31:0] part_status;
    longint action_cycle;
    bit met;
    irq_first_high = -1;
    sw.bus.write_at(`RDS_REG_PARTITION, code, write_cycle);
    sw.bus.start_in(write_cycle + offset);
    if (clear) sw.bus.write_at(`RDS_REG_IRQ_STATUS, 32'h1_0000, action_cycle);
    else sw.bus.read_at(`RDS_REG_IRQ_STATUS, value, action_cycle);
    if (action_cycle != write_cycle + offset)
      record_error($sformatf("RECONF trial: access at offset %0d, wanted %0d",
                             action_cycle - write_cycle, offset));
    sw.bus.poll(`RDS_REG_PART_STATUS, 32'h107, code, 2000, met, part_status);
    if (!met)
      record_error($sformatf("partition %0d not in force: PART_STATUS 0x%03h", code, part_status));
    repeat (4) @(posedge clk);
    if (clear) sw.bus.read(`RDS_REG_IRQ_STATUS, value);
    pending = value[16];
    irq_offset = irq_first_high < 0 ? -1 : irq_first_high - write_cycle;
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1_0000);
    repeat (4) @(posedge clk);
  endtask

  // One completion of queue 0 with its pending bit read or cleared at a set offset
  task automatic timer_trial(int offset, bit clear, output bit pending, output longint response,
                             output longint irq_offset);
    logic [31:0] value;
    longint action_cycle;
    longint start;
    irq_first_high = -1;
    last_response_cycle = -1;
    sw.submit(short_dna_job(0, 0, 20, 40));
    start = axil.cycle;
    while (last_response_cycle < 0 && axil.cycle - start < 20000) @(posedge clk);
    response = last_response_cycle;
    if (response < 0) begin
      record_error("timer trial: no completion record written");
      pending = 1'b0;
      irq_offset = -1;
      return;
    end
    sw.bus.start_in(response + offset);
    if (clear) sw.bus.write_at(`RDS_REG_IRQ_STATUS, 32'h1, action_cycle);
    else sw.bus.read_at(`RDS_REG_IRQ_STATUS, value, action_cycle);
    if (action_cycle != response + offset)
      record_error($sformatf("timer trial: access at offset %0d, wanted %0d",
                             action_cycle - response, offset));
    repeat (8) @(posedge clk);
    if (clear) sw.bus.read(`RDS_REG_IRQ_STATUS, value);
    pending = value[0];
    irq_offset = irq_first_high < 0 ? -1 : irq_first_high - response;
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);
    repeat (4) @(posedge clk);
  endtask

  // First offset at which a read sees the bit, from reads swept over offsets
  function automatic int first_set(bit seen[int], string what);
    int first = -1;
    foreach (seen[offset]) if (seen[offset] && first < 0) first = offset;
    foreach (seen[offset])
    if (seen[offset] != (first >= 0 && offset >= first))
      record_error($sformatf("%s: reads over the offsets do not step once from clear to set",
                             what));
    return first;
  endfunction

  // Requests that meet on one register in one cycle
  task automatic test_reg_same_cycle();
    localparam int TIMER = 40;
    logic [31:0] value;
    logic [31:0] ignored_before;
    bit together;
    bit pending;
    bit seen[int];
    bit same_cycle_met;
    longint write_cycle;
    longint irq_offset;
    int set_offset;
    int first_offset;
    int code;

    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 4, 4, 0);

    // A read beside a write of the same register returns the old value
    $display("tb_top: read and write of one register in one cycle");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h0_5555);
    write_and_read(`RDS_REG_IRQ_ENABLE, 32'h1_AAAA, value, together);
    if (together && value != 32'h0_5555)
      record_error($sformatf("IRQ_ENABLE read beside its write: 0x%08h, expected 0x00005555",
                             value));
    sw.bus.check(`RDS_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h1_AAAA, "IRQ_ENABLE after the write");
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0000_0301);
    write_and_read(queue_reg(0, `RDS_QREG_COALESCE), 32'h0000_0502, value, together);
    if (together && value != 32'h0000_0301)
      record_error($sformatf("COALESCE read beside its write: 0x%08h, expected 0x00000301", value));
    sw.bus.check(queue_reg(0, `RDS_QREG_COALESCE), 32'hFFFF_FFFF, 32'h0000_0502,
                 "COALESCE after the write");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h0);

    // STAT_IGNORED read in the cycle of the ignored command that increments it
    $display("tb_top: STAT_IGNORED read beside an ignored command");
    sw.bus.read(`RDS_REG_STAT_IGNORED, ignored_before);
    begin
      longint command_cycle;
      longint read_cycle;
      longint start = axil.cycle + 3;
      fork
        begin
          sw.bus.start_in(start);
          sw.bus.write_at(queue_reg(1, `RDS_QREG_CTRL), QUEUE_RESUME | QUEUE_SKIP, command_cycle);
        end
        begin
          sw.bus.start_in(start);
          sw.bus.read_at(`RDS_REG_STAT_IGNORED, value, read_cycle);
        end
      join
      if (command_cycle != read_cycle)
        record_error($sformatf("ignored command at cycle %0d and STAT_IGNORED read at %0d",
                               command_cycle, read_cycle));
      else if (value != ignored_before)
        record_error($sformatf("STAT_IGNORED read beside its increment: %0d, expected %0d", value,
                               ignored_before));
    end
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, ignored_before + 1, "increment kept");
    sw.bus.write(queue_reg(1, `RDS_QREG_STATUS), QUEUE_IGNORED);

    // IRQ_STATUS.RECONF: find the cycle it is set, then clear it around that cycle
    $display("tb_top: IRQ_STATUS.RECONF against a write of 1");
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1_0000);
    code = `RDS_PART_2X128;
    for (int offset = 2; offset < 14; offset++) begin
      reconf_trial(code, offset, 1'b0, pending, write_cycle, irq_offset);
      seen[offset] = pending;
      code = (code == `RDS_PART_2X128) ? `RDS_PART_4X64 : `RDS_PART_2X128;
    end
    set_offset = first_set(seen, "RECONF");
    $display("tb_top: RECONF reads set from %0d cycles after the PARTITION write", set_offset);
    if (set_offset < 3) begin
      record_error($sformatf("RECONF set %0d cycles after the write, too early to clear beside",
                             set_offset));
    end else begin
      same_cycle_met = 1'b0;
      first_offset = set_offset > 3 ? set_offset - 2 : 2;
      for (int offset = first_offset; offset <= set_offset + 1; offset++) begin
        reconf_trial(code, offset, 1'b1, pending, write_cycle, irq_offset);
        code = (code == `RDS_PART_2X128) ? `RDS_PART_4X64 : `RDS_PART_2X128;
        $display("tb_top: RECONF cleared %0d cycles after the write: %s, irq first high at %0d",
                 offset, pending ? "set" : "clear", irq_offset);
        if (pending != (offset < set_offset))
          record_error($sformatf("RECONF cleared %0d cycles after the write, set at %0d: bit %s",
                                 offset, set_offset, pending ? "set" : "clear"));
        if (offset == set_offset - 1) same_cycle_met = 1'b1;
        if (offset < set_offset && irq_offset != set_offset + 1)
          record_error($sformatf("irq first high %0d cycles after the write, expected %0d",
                                 irq_offset, set_offset + 1));
      end
      if (!same_cycle_met) record_error("RECONF: no clear in the cycle the bit is set");
    end
    if (code == `RDS_PART_4X64) reconf_trial(code, 4, 1'b0, pending, write_cycle, irq_offset);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h0);

    // Queue 0 pending bit from the coalescing timer, the same way
    $display("tb_top: queue pending bit from a %0d-cycle timer against a write of 1", TIMER);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), TIMER << 8);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    seen.delete();
    for (int offset = TIMER - 2; offset < TIMER + 8; offset++) begin
      longint response;
      timer_trial(offset, 1'b0, pending, response, irq_offset);
      seen[offset] = pending;
    end
    set_offset = first_set(seen, "timer");
    $display("tb_top: queue 0 pending reads set from %0d cycles after the record's response",
             set_offset);
    if (set_offset < 0) begin
      record_error("timer: the pending bit never read set");
    end else begin
      for (int offset = set_offset - 2; offset <= set_offset + 1; offset++) begin
        longint response;
        timer_trial(offset, 1'b1, pending, response, irq_offset);
        $display("tb_top: queue 0 pending cleared %0d cycles after the response: %s, irq at %0d",
                 offset, pending ? "set" : "clear", irq_offset);
        if (pending != (offset < set_offset))
          record_error($sformatf("queue 0 pending cleared at %0d, set at %0d: bit %s", offset,
                                 set_offset, pending ? "set" : "clear"));
        if (offset < set_offset && irq_offset != set_offset + 1)
          record_error($sformatf("irq first high %0d cycles after the response, expected %0d",
                                 irq_offset, set_offset + 1));
      end
    end
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h0);
    sw.check_statistics("same-cycle requests");
  endtask

  // Wait for the completion record response of one job on queue 0
  task automatic one_response(output longint response);
    longint start;
    irq_first_high = -1;
    last_response_cycle = -1;
    sw.submit(short_dna_job(0, 0, 20, 40));
    start = axil.cycle;
    while (last_response_cycle < 0 && axil.cycle - start < 20000) @(posedge clk);
    response = last_response_cycle;
    if (response < 0) record_error("no completion record written");
  endtask

  // COALESCE.TIMER written below and above the cycles the timer has already run
  task automatic test_irq_timer_lowered();
    localparam int LONG_TIMER = 3000;
    localparam int WRITE_AFTER = 400;
    logic [31:0] value;
    longint response;
    longint write_cycle;
    longint read_cycle;
    bit met;

    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 4, 4, 0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);

    // Lowered below the cycles run: pending in the cycle after the write
    $display("tb_top: timer %0d lowered to 100 after %0d cycles", LONG_TIMER, WRITE_AFTER);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), LONG_TIMER << 8);
    one_response(response);
    sw.bus.start_in(response + WRITE_AFTER);
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1, 32'h0, "pending before the lower timer");
    sw.bus.write_at(queue_reg(0, `RDS_QREG_COALESCE), 100 << 8, write_cycle);
    sw.bus.start_in(write_cycle + 2);
    sw.bus.read_at(`RDS_REG_IRQ_STATUS, value, read_cycle);
    $display("tb_top: IRQ_STATUS 0x%05h %0d cycles after the write of the lower timer", value,
             read_cycle - write_cycle);
    if (!value[0]) begin
      record_error($sformatf("timer below the cycles run: no pending bit %0d cycles after writing",
                             read_cycle - write_cycle));
      sw.bus.poll(`RDS_REG_IRQ_STATUS, 32'h1, 32'h1, LONG_TIMER + 200, met, value);
      $display("tb_top: pending bit %s %0d cycles after the record's response",
               met ? "seen" : "still clear", axil.cycle - response);
    end
    repeat (4) @(posedge clk);
    if (irq_first_high < 0 || irq_first_high > write_cycle + 3)
      record_error($sformatf("irq first high at %0d, write of the lower timer at %0d",
                             irq_first_high, write_cycle));
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);

    // Raised above the cycles run: pending when the new value is reached, timed from the record
    $display("tb_top: timer %0d changed to 1000 after %0d cycles", LONG_TIMER, WRITE_AFTER);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), LONG_TIMER << 8);
    one_response(response);
    sw.bus.start_in(response + WRITE_AFTER);
    sw.bus.write_at(queue_reg(0, `RDS_QREG_COALESCE), 1000 << 8, write_cycle);
    while (irq_first_high < 0 && axil.cycle - response < LONG_TIMER + 200) @(posedge clk);
    $display("tb_top: irq first high %0d cycles after the record's response",
             irq_first_high < 0 ? -1 : irq_first_high - response);
    if (irq_first_high < 0 || irq_first_high - response < 1001 || irq_first_high - response > 1003)
      record_error($sformatf("timer changed to 1000: irq first high %0d after the response, %s",
                             irq_first_high < 0 ? -1 : irq_first_high - response,
                             "expected 1001 to 1003"));
    sw.consume(0);
    sw.bus.write(`RDS_REG_IRQ_STATUS, 32'h1);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h0);
    sw.check_statistics("timer writes");
  endtask

  // Count the staging words away from their reset value of 0, and report them as one error
  task automatic check_staging_kept(param_set contents, string phase);
    logic [31:0] value;
    logic [31:0] expected;
    logic [15:0] first_addr = 16'h0;
    logic [31:0] first_value = 32'h0;
    logic [31:0] first_expected = 32'h0;
    int wrong = 0;
    for (int a = 0; a < ALPHA; a++)
    for (int b = 0; b < ALPHA; b += 4) begin
      logic [15:0] addr = `RDS_REG_MATRIX + 16'(32 * a + b);
      for (int k = 0; k < 4; k++) expected[8*k+:8] = 8'(contents.sub[a][b+k]);
      sw.bus.read(addr, value);
      if (value != expected) begin
        if (wrong == 0) begin
          first_addr = addr;
          first_value = value;
          first_expected = expected;
        end
        wrong++;
      end
    end
    $display("tb_top: %s: %0d of 256 matrix words differ from the staged words", phase, wrong);
    if (wrong > 0)
      record_error($sformatf("%s: %0d of 256 matrix words differ, first 0x%04h reads 0x%08h, expected 0x%08h",
                             phase, wrong, first_addr, first_value, first_expected));
    sw.bus.check(`RDS_REG_GAPS, 32'hFFFF_FFFF, 32'h0, {phase, " GAPS"});
  endtask

  // The staging area after a reset that follows writes to it
  // The matrix is RAM, which a reset leaves as it is, and GAPS is a register that a reset clears.
  task automatic test_reg_staging_reset();
    param_set contents = new();

    // Random contents staged, then a reset
    memory.clear();
    sw.forget_jobs();
    sw.apply_reset(4);
    contents.random_fill(rng);
    sw.stage(contents);
    sw.apply_reset(2);
    check_staging_kept(contents, "after staging and a reset");

    // The same after a publish of the staged contents
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.apply_reset(2);
    check_staging_kept(sw.dna_set(), "after a publish and a reset");

    // A job, so that the block is seen working after the resets
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();
    sw.submit(short_dna_job(0, 0, 30, 90));
    sw.drain("job after the staging resets");
    sw.stop_pollers();
  endtask
