// Statistics tests

  import "DPI-C" function int rds_dpi_stat_cells(input int record[16], input int fate);

  localparam int FATE_WRITTEN = 0;
  localparam int FATE_WRITE_FAILED = 1;
  localparam int FATE_SQUASHED = 2;

  // Read one counter of every array
  task automatic read_array_counts(logic [15:0] base, output longint counts[ARRAYS]);
    logic [31:0] value;
    for (int a = 0; a < ARRAYS; a++) begin
      sw.bus.read(base + 16'(4 * a), value);
      counts[a] = longint'(value);
    end
  endtask

  // Compare the STAT_BUSY advance of every array with the anti-diagonals its groups ran
  function automatic void judge_busy(string label, longint earlier[ARRAYS], longint later[ARRAYS],
                                     longint expected[ARRAYS]);
    for (int a = 0; a < ARRAYS; a++) begin
      longint counted = later[a] - earlier[a];
      $display("tb_top: %s: STAT_BUSY[%0d] advanced %0d, %0d anti-diagonals run %s", label, a,
               counted, expected[a], counted == expected[a] ? "PASS" : "FAIL");
      if (counted != expected[a])
        record_error($sformatf("%s: STAT_BUSY[%0d] advanced %0d, expected %0d", label, a,
                               counted, expected[a]));
    end
  endfunction

  // Credit a job that runs to its last anti-diagonal to every array of its group
  function automatic void credit_group(ref longint expected[ARRAYS], input logic [2:0] code,
                                       input int leader, input job_item job);
    for (int a = 0; a < ARRAYS; a++)
    if (group_leader(code, a) == leader) expected[a] += job.m + job.n - 1;
  endfunction

  // Two full jobs on each group of a partition, the second with traceback
  task automatic busy_static_round(logic [2:0] code);
    longint earlier[ARRAYS];
    longint later[ARRAYS];
    longint expected[ARRAYS] = '{default: 0};
    string label = {"full jobs on ", partition_name(code)};
    set_partition(code);
    read_array_counts(`RDS_REG_STAT_BUSY, earlier);

    for (int a = 0; a < ARRAYS; a++) begin
      int band;
      if (group_leader(code, a) != a) continue;
      band = band_code(partition_width(code, a));
      for (int k = 0; k < 2; k++) begin
        job_item job = full_job(a, $sformatf("busy_%0d", k), rng.range(150, 400), band);
        if (k == 1) sw.add_traceback(job);
        enqueue_full(job);
        credit_group(expected, code, a, job);
      end
      sw.doorbell(a);
    end

    sw.drain(label);
    read_array_counts(`RDS_REG_STAT_BUSY, later);
    judge_busy(label, earlier, later, expected);
  endtask

  // Z-drop jobs on chained groups, where every array must count what its leader counts
  task automatic busy_zdrop_round(logic [2:0] code);
    longint earlier[ARRAYS];
    longint later[ARRAYS];
    longint least[ARRAYS] = '{default: 0};
    string label = {"Z-drop jobs on ", partition_name(code)};
    set_partition(code);
    read_array_counts(`RDS_REG_STAT_BUSY, earlier);

    for (int a = 0; a < ARRAYS; a++) begin
      int query[];
      int target[];
      job_item job;
      if (group_leader(code, a) != a) continue;
      random_sequence(rng, 0, rng.range(300, 500), query);
      random_sequence(rng, 0, rng.range(300, 500), target);
      job = sw.make_job(a, "zdrop", `RDS_MODE_EXTEND, 0, 0, query, target);
      job.zdrop_en = 1;
      job.zdrop = rng.range(30, 60);
      job.band = band_code(partition_width(code, a));
      sw.submit(job);
      if (!cpl_field(job.expect_record, CPL_ZDROP))
        record_error($sformatf("%s: the model runs %s without a Z-drop", label, job.describe()));
      least[a] = cpl_field(job.expect_record, CPL_LAST_D) + 1;
    end

    sw.drain(label);
    read_array_counts(`RDS_REG_STAT_BUSY, later);
    for (int a = 0; a < ARRAYS; a++) begin
      int leader = group_leader(code, a);
      longint counted = later[a] - earlier[a];
      longint led = later[leader] - earlier[leader];
      $display("tb_top: %s: STAT_BUSY[%0d] advanced %0d, leader %0d advanced %0d, LAST_D + 1 is %0d",
               label, a, counted, leader, led, least[leader]);
      if (counted != led)
        record_error($sformatf("%s: STAT_BUSY[%0d] advanced %0d, its leader %0d advanced %0d",
                               label, a, counted, leader, led));
      if (led < least[leader])
        record_error($sformatf("%s: STAT_BUSY[%0d] advanced %0d, under LAST_D + 1 = %0d", label,
                               leader, led, least[leader]));
    end
  endtask

  // 64-wide jobs, then a wider partition written while they run, then 4x64 written while the
  // wide jobs run
  task automatic busy_live_round(logic [2:0] code);
    longint earlier[ARRAYS];
    longint later[ARRAYS];
    longint expected[ARRAYS] = '{default: 0};
    logic [31:0] value;
    bit met;
    string label = {"4x64 to ", partition_name(code), " and back, live"};
    set_partition(`RDS_PART_4X64);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = 0;
    read_array_counts(`RDS_REG_STAT_BUSY, earlier);

    // Queue the jobs of all three phases
    for (int a = 0; a < ARRAYS; a++) begin
      job_item job = full_job(a, "narrow", rng.range(250, 450), `RDS_BAND_64);
      enqueue_full(job);
      credit_group(expected, `RDS_PART_4X64, a, job);
    end
    for (int a = 0; a < ARRAYS; a++) begin
      job_item job;
      if (group_leader(code, a) != a) continue;
      job = full_job(4 + a, "wide", rng.range(300, 500), band_code(partition_width(code, a)));
      enqueue_full(job);
      credit_group(expected, code, a, job);
      sw.doorbell(4 + a);
    end
    for (int a = 0; a < ARRAYS; a++) begin
      job_item job = full_job(a, "after", rng.range(40, 120), `RDS_BAND_64);
      enqueue_full(job);
      credit_group(expected, `RDS_PART_4X64, a, job);
    end
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);

    // Change twice while the arrays run
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
    if (!met) record_error($sformatf("%s: ACTIVE reads 0x%h, not every array started", label,
                                     value[7:4]));
    set_partition(code);
    sw.bus.poll(`RDS_REG_STATUS, 32'hF0, 32'hF0, 8000, met, value);
    if (!met) record_error($sformatf("%s: ACTIVE reads 0x%h, the wide jobs did not start", label,
                                     value[7:4]));
    set_partition(`RDS_PART_4X64);

    sw.drain(label);
    read_array_counts(`RDS_REG_STAT_BUSY, later);
    judge_busy(label, earlier, later, expected);
  endtask

  task automatic test_stats_busy();
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, 4, 4, q);
    for (int q = 4; q < 2 * ARRAYS; q++) sw.queue_setup(q, 4, 4, q - 4);
    sw.start_pollers();

    busy_static_round(`RDS_PART_4X64);
    busy_static_round(`RDS_PART_2X128);
    busy_static_round(`RDS_PART_1X256);
    busy_static_round(`RDS_PART_128_64_64);
    busy_static_round(`RDS_PART_64_64_128);
    busy_zdrop_round(`RDS_PART_2X128);
    busy_zdrop_round(`RDS_PART_1X256);
    busy_live_round(`RDS_PART_2X128);
    busy_live_round(`RDS_PART_1X256);
    busy_live_round(`RDS_PART_128_64_64);

    sw.stop_pollers();
    check_statistics_extra("busy", 0);
  endtask

  // Completions seen by the result writer, by queue and sequence number
  longint offered_at[int];
  longint taken_at[int];
  longint dropped_at_take[int];
  longint dropped_after_take[int];
  int release_on_take = -1;

  function automatic int job_key(int queue_id, int seq);
    return queue_id * 65536 + seq % 65536;
  endfunction

  // Watch the result writer on the RTL only
  // A netlist keeps none of these names, and the gate-level runs leave out the tests that read them.
`ifndef RDS_GATE_LEVEL
  always @(posedge clk) begin
    logic [`RDS_CTX_W-1:0] ctx;
    int key;
    if (rst_n) begin
      for (int a = 0; a < ARRAYS; a++)
      if (dut.u_wrback.cpl_valid_i[a]) begin
        ctx = dut.u_wrback.cpl_ctx_i[a*`RDS_CTX_W+:`RDS_CTX_W];
        key = job_key(int'(ctx[`RDS_CTX_QUEUE]), int'(ctx[`RDS_CTX_SEQ]));
        if (!offered_at.exists(key)) offered_at[key] = axil.cycle;
      end
      if (dut.u_wrback.u_cpl.take) begin
        key = job_key(int'(dut.u_wrback.u_cpl.take_queue),
                      int'(dut.u_wrback.u_cpl.take_ctx[`RDS_CTX_SEQ]));
        if (dut.u_wrback.u_cpl.take_drop) begin
          dropped_at_take[key] = axil.cycle;
        end else begin
          taken_at[key] = axil.cycle;

          // Let the held response through at once, so that it lands before this record's address
          if (key == release_on_take) begin
            memory.release_write_responses();
            release_on_take = -1;
          end
        end
      end
      if (dut.u_wrback.u_cpl.path_drop) begin
        key = job_key(int'(dut.u_wrback.u_cpl.rec_queue), int'(dut.u_wrback.u_cpl.rec_seq));
        dropped_after_take[key] = axil.cycle;
      end
    end
  end
`endif

  function automatic longint job_cells(job_item job, int fate);
    int record[16];
    for (int w = 0; w < 16; w++) record[w] = int'(job.expect_record[32*w+:32]);
    return longint'(rds_dpi_stat_cells(record, fate));
  endfunction

  task automatic expect_cells_of(string label, int array, longint earlier, longint expected);
    logic [31:0] value;
    sw.bus.read(`RDS_REG_STAT_CELLS + 16'(4 * array), value);
    $display("tb_top: %s: STAT_CELLS[%0d] advanced %0d, expected %0d %s", label, array,
             longint'(value) - earlier, expected,
             longint'(value) - earlier == expected ? "PASS" : "FAIL");
    if (longint'(value) - earlier != expected)
      record_error($sformatf("%s: STAT_CELLS[%0d] advanced %0d, expected %0d", label, array,
                             longint'(value) - earlier, expected));
  endtask

  // A failed record squashes a younger job whose completion waits for the writer or is taken
  task automatic cells_squash_round(bit after_take, ref longint extra_cells);
    job_item failing;
    job_item squashed;
    job_item behind;
    longint unsigned slot;
    longint start;
    longint earlier;
    logic [31:0] value;
    int key;
    string label = after_take ? "dropped after the take" : "dropped at the take";
    $display("tb_top: completion %s", label);
    sw.poll_pause[0] = 1'b1;

    // Make the failing job, the job its failure squashes, and one behind
    failing = short_dna_job(0, 0, 150, 200);
    failing.name = "failing";
    if (after_take) begin
      squashed = short_dna_job(0, 0, 300, 400);
      squashed.name = "trapped_squashed";
      cut_window(squashed, 1'b0, squashed.n * 3 / 4);
    end else begin
      squashed = short_dna_job(0, 0, 60, 100);
      squashed.name = "waiting_squashed";
    end
    behind = short_dna_job(0, 0, 60, 100);
    behind.name = "behind";
    sw.enqueue(failing);
    sw.enqueue(squashed);
    sw.enqueue(behind);
    if (after_take && !cpl_field(squashed.expect_record, CPL_TRAPPED))
      record_error($sformatf("%s: the model does not trap %s", label, squashed.describe()));
    if (cpl_field(squashed.expect_record, CPL_CELLS) == 0)
      record_error($sformatf("%s: %s has no cells, so its count shows nothing", label,
                             squashed.describe()));
    slot = sw.cpl_slot(0, failing.seq);
    memory.add_write_error(slot, 64);
    memory.hold_write_responses(slot, 64);
    key = job_key(0, squashed.seq);
    offered_at.delete(key);
    taken_at.delete(key);
    dropped_at_take.delete(key);
    dropped_after_take.delete(key);
    if (after_take) release_on_take = key;
    sw.bus.read(`RDS_REG_STAT_CELLS, value);
    earlier = longint'(value);
    sw.doorbell(0);

    // Hold the failure until the squashed job's completion waits behind it
    if (!after_take) begin
      start = axil.cycle;
      while (!offered_at.exists(key) && axil.cycle - start < 8000) @(posedge clk);
      repeat (8) @(posedge clk);
      memory.release_write_responses();
    end

    expect_record_failure(failing, 12000);
    if (after_take) traps_caused++;
    memory.clear_errors();
    memory.release_write_responses();
    release_on_take = -1;

    // Check that the case was reached
    if (after_take) begin
      if (!dropped_after_take.exists(key))
        record_error($sformatf("%s: %s was %s", label, squashed.describe(),
                               taken_at.exists(key) ? "taken and written" : "never taken"));
      else
        $display("tb_top: %s: taken at %0d, dropped at %0d", squashed.describe(), taken_at[key],
                 dropped_after_take[key]);
    end else begin
      if (!dropped_at_take.exists(key))
        record_error($sformatf("%s: %s was not dropped at its take", label,
                               squashed.describe()));
      else
        $display("tb_top: %s: offered at %0d, dropped at its take at %0d", squashed.describe(),
                 offered_at[key], dropped_at_take[key]);
    end
    if (memory.write_issued.exists(sw.cpl_slot(0, squashed.seq)))
      report.mismatch(squashed, "record written after its squash", 0, 1);

    // Expect only the failed record to count
    expect_cells_of(label, 0, earlier,
                    job_cells(failing, FATE_WRITE_FAILED) + job_cells(squashed, FATE_SQUASHED) +
                    job_cells(behind, FATE_SQUASHED));
    extra_cells += job_cells(failing, FATE_WRITE_FAILED);

    // Run all three again, the trapped one to its own halt
    sw.bus.read(`RDS_REG_STAT_CELLS, value);
    earlier = longint'(value);
    clear_queue_irq(0);
    resume_failed(failing);
    if (after_take) begin
      expect_trap_halt(squashed, 12000);
      clear_queue_irq(0);
      skip_trapped(0);
    end
    sw.poll_pause[0] = 1'b0;
    sw.drain({label, ", run again"});
    expect_cells_of({label, ", run again"}, 0, earlier,
                    job_cells(failing, FATE_WRITTEN) + job_cells(squashed, FATE_WRITTEN) +
                    job_cells(behind, FATE_WRITTEN));
  endtask

  task automatic test_stats_cells();
    longint extra_cells = 0;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    sw.start_pollers();

    cells_squash_round(1'b0, extra_cells);
    cells_squash_round(1'b1, extra_cells);
    sw.submit(short_dna_job(1, 0, 100, 200));
    sw.drain("cells");

    sw.stop_pollers();
    check_statistics_extra("cells", extra_cells);
  endtask
