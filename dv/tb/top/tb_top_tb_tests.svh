// Traceback and utilization tests

  // Spare places for model runs that must not touch the rings or result buffers
  localparam longint unsigned PROBE_DESC = DESC_RING_BASE + RING_STRIDE * (QUEUES - 1) +
      64'h8_0000;
  localparam longint unsigned PROBE_RESULT = 64'h0000_0005_0000_0000;
  localparam logic [31:0] RECONF_BIT = 32'h1 << 16;

  // Write bursts at the memory port and their responses, matched in order
  typedef struct {
    longint unsigned addr;
    int beats;
    longint issued;
    longint last_beat;
    longint answered;
    bit failed;
  } burst_note_t;

  bit watch_writes = 1'b0;
  burst_note_t burst_notes[$];
  int bursts_filled = 0;
  int bursts_answered = 0;
  int start_checked[QUEUES];

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_notes.delete();
      bursts_filled = 0;
      bursts_answered = 0;
    end else if (watch_writes) begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_note_t note;
        note.addr = m_axi_awaddr;
        note.beats = int'(m_axi_awlen) + 1;
        note.issued = axil.cycle;
        note.last_beat = -1;
        note.answered = -1;
        note.failed = 1'b0;
        burst_notes.push_back(note);
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast && bursts_filled < burst_notes.size()) begin
        burst_notes[bursts_filled].last_beat = axil.cycle;
        bursts_filled++;
      end
      if (m_axi_bvalid && m_axi_bready && bursts_answered < burst_notes.size()) begin
        burst_notes[bursts_answered].answered = axil.cycle;
        burst_notes[bursts_answered].failed = (m_axi_bresp != OKAY);
        bursts_answered++;
      end
    end
  end

  // Band width code and width of each array in a partition
  function automatic int partition_width(logic [2:0] code, int array);
    case (code)
      `RDS_PART_128_64_64: return array < 2 ? 128 : 64;
      `RDS_PART_64_64_128: return array < 2 ? 64 : 128;
      `RDS_PART_2X128: return 128;
      `RDS_PART_1X256: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int band_code(int width);
    case (width)
      128: return int'(`RDS_BAND_128);
      256: return int'(`RDS_BAND_256);
      default: return int'(`RDS_BAND_64);
    endcase
  endfunction

  function automatic int group_leader(logic [2:0] code, int array);
    case (code)
      `RDS_PART_128_64_64: return array < 2 ? 0 : array;
      `RDS_PART_64_64_128: return array < 2 ? array : 2;
      `RDS_PART_2X128: return array < 2 ? 0 : 2;
      `RDS_PART_1X256: return 0;
      default: return array;
    endcase
  endfunction

  function automatic string partition_name(logic [2:0] code);
    case (code)
      `RDS_PART_128_64_64: return "128+64+64";
      `RDS_PART_64_64_128: return "64+64+128";
      `RDS_PART_2X128: return "2x128";
      `RDS_PART_1X256: return "1x256";
      default: return "4x64";
    endcase
  endfunction

  // Change the partition with nothing in flight and wait until it is in force
  task automatic set_partition(logic [2:0] code);
    logic [31:0] value;
    bit met;
    sw.bus.write(`RDS_REG_PARTITION, {29'd0, code});
    sw.bus.poll(`RDS_REG_PART_STATUS, 32'h307, {29'd0, code}, 20000, met, value);
    if (!met)
      record_error($sformatf("partition %s not in force: PART_STATUS 0x%03h", partition_name(code),
                             value));
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = partition_width(code, a);
    $display("tb_top: partition %s in force, cycle %0d", partition_name(code), axil.cycle);
  endtask

  // Traceback depth that the block reports
  task automatic read_depth(output int depth);
    logic [31:0] config_word;
    sw.bus.read(`RDS_REG_CONFIG, config_word);
    depth = 1 << config_word[`RDS_CONFIG_TB_DEPTH_LOG2];
  endtask

  // Query and a mutated copy cut or padded to an exact length
  function automatic job_item paired_job(int queue_id, string name, int mode, int alphabet,
                                         int m, int n, int percent);
    int query[];
    int target[];
    int grown;
    random_sequence(rng, alphabet, m, query);
    mutate(rng, alphabet, percent, query, target);
    grown = target.size();
    target = new[n] (target);
    for (int j = grown; j < n; j++) target[j] = alphabet ? rng.below(ALPHA) : rng.below(4);
    return sw.make_job(queue_id, name, mode, alphabet, alphabet, query, target);
  endfunction

  // Paired job, shortened in proportion where the store cannot hold its last anti-diagonal
  function automatic job_item stored_job(int depth, int queue_id, string name, int mode,
                                         int alphabet, int m, int n, int percent);
    if (m + n - 1 > depth) begin
      int total = m + n;
      m = m * depth / total;
      n = n * depth / total;
    end
    return paired_job(queue_id, name, mode, alphabet, m, n, percent);
  endfunction

  // Run a job's descriptor in the model from a spare address
  function automatic void probe(job_item job, output logic [`RDS_CPL_W-1:0] record,
                                output int records);
    logic [`RDS_DESC_W-1:0] bits = job.pack();
    for (int k = 0; k < 64; k++) memory.write_byte(PROBE_DESC + k, bits[8*k+:8]);
    if (rds_dpi_run_desc_at(longint'(PROBE_DESC), 0, 0, 0, 0) != 0)
      record_error($sformatf("model refused the probe of %s", job.describe()));
    for (int w = 0; w < 16; w++) record[32*w+:32] = rds_dpi_cpl_word(w);
    records = rds_dpi_rec_count();
  endfunction

  // Records of the whole alignment, from a run into a spare buffer
  function automatic int full_record_count(job_item job);
    logic [`RDS_CPL_W-1:0] record;
    int records;
    int traceback = job.traceback;
    longint unsigned result_base = job.result_base;
    int result_size = job.result_size;
    job.traceback = 1;
    job.result_base = PROBE_RESULT;
    job.result_size = 4 * (job.m + job.n + 2);
    probe(job, record, records);
    job.traceback = traceback;
    job.result_base = result_base;
    job.result_size = result_size;
    return records;
  endfunction

  // Start cell from the end cell and the records, zero for score-only and trapped jobs
  function automatic void start_cell(job_item job, output longint start_i,
                                     output longint start_j);
    start_i = 0;
    start_j = 0;
    if (!job.traceback || cpl_field(job.expect_record, CPL_TRAPPED)) return;
    start_i = cpl_field(job.expect_record, CPL_END_I);
    start_j = cpl_field(job.expect_record, CPL_END_J);
    foreach (job.expect_ops[k]) begin
      logic [31:0] word = job.expect_ops[k];
      longint length = longint'(word[31:4]);
      if (word[3:0] == `RDS_OP_M || word[3:0] == `RDS_OP_I) start_i -= length;
      if (word[3:0] == `RDS_OP_M || word[3:0] == `RDS_OP_D) start_j -= length;
    end
  endfunction

  // START_I and START_J of the records checked since the last call, in slots not yet reused
  function automatic void check_start_cells();
    int reused_slots = 0;
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = start_checked[q]; k < sw.finished[q].size(); k++) begin
        job_item job = sw.finished[q][k];
        longint unsigned slot = sw.cpl_slot(job.queue, job.seq);
        logic [`RDS_CPL_W-1:0] seen;
        logic [`RDS_CPL_W-1:0] expected = job.expect_record;
        longint start_i;
        longint start_j;
        for (int b = 0; b < 64; b++) seen[8*b+:8] = memory.read_byte(slot + b);
        if (seen[`RDS_CPL_SEQ] != job.seq[15:0]) begin
          reused_slots++;
          continue;
        end
        start_cell(job, start_i, start_j);
        if (longint'(seen[`RDS_CPL_START_I]) != start_i)
          report.mismatch(job, "START_I", start_i, longint'(seen[`RDS_CPL_START_I]));
        if (longint'(seen[`RDS_CPL_START_J]) != start_j)
          report.mismatch(job, "START_J", start_j, longint'(seen[`RDS_CPL_START_J]));

        // Cross-check the model's start cell, which is 0 where it gives none
        if (expected[`RDS_CPL_START_I] != 0 || expected[`RDS_CPL_START_J] != 0)
          if (longint'(expected[`RDS_CPL_START_I]) != start_i ||
              longint'(expected[`RDS_CPL_START_J]) != start_j)
            record_error($sformatf("model start cell (%0d, %0d) of %s, the records give (%0d, %0d)",
                                   expected[`RDS_CPL_START_I], expected[`RDS_CPL_START_J],
                                   job.describe(), start_i, start_j));
      end
      start_checked[q] = sw.finished[q].size();
    end
    if (reused_slots > 0)
      $display("tb_top: START not checked for %0d records whose ring slots were reused",
               reused_slots);
  endfunction

  // Start cells and the count of records compared so far
  function automatic void traceback_summary(string phase);
    int jobs = 0;
    int with_records = 0;
    int records = 0;
    check_start_cells();
    for (int q = 0; q < QUEUES; q++)
    for (int k = 0; k < sw.finished[q].size(); k++)
    if (sw.finished[q][k].traceback) begin
      jobs++;
      if (!sw.finished[q][k].ops_undefined) records += sw.finished[q][k].expect_ops.size();
      if (sw.finished[q][k].expect_ops.size() > 0) with_records++;
    end
    $display("tb_top: %s: %0d traceback jobs checked, %0d with records, %0d records compared",
             phase, jobs, with_records, records);
  endfunction

  // Traceback jobs on every group of one partition
  task automatic test_tb_partition(logic [2:0] code);
    int count = jobs_wanted > 0 ? jobs_wanted : 4;
    int longest = max_len > 0 ? max_len : 500;
    int depth;
    sw.bring_up();
    read_depth(depth);

    // Keep every job within the store, so that each one walks
    if (longest > depth / 2) longest = depth / 2;
    publish_standard_sets();
    set_partition(code);
    for (int q = 0; q < 2 * ARRAYS; q++) sw.queue_setup(q, 5, 5, q % ARRAYS);
    sw.start_pollers();

    // Random traceback jobs of the group's width, with one longer job per queue
    for (int k = 0; k < count; k++) begin
      for (int q = 0; q < 2 * ARRAYS; q++) begin
        int width = sw.group_width[q % ARRAYS];
        job_item job;
        if (k == 1)
          job = stored_job(depth, q, "longer", q % 3, q % 2, rng.range(1200, 2000),
                           rng.range(1100, 2100), 6);
        else job = random_job(q, longest, 100);
        if (!job.traceback) sw.add_traceback(job);
        job.band = band_code(width);
        sw.enqueue(job);
      end
      for (int q = 0; q < 2 * ARRAYS; q++) sw.doorbell(q);
    end
    $display("tb_top: %0d traceback jobs submitted in %s", count * 2 * ARRAYS,
             partition_name(code));

    sw.drain(partition_name(code));
    sw.stop_pollers();
    check_statistics_extra(partition_name(code), 0);
    traceback_summary(partition_name(code));
  endtask

  // Last cycle in which a burst into a job's result buffer was issued
  function automatic longint last_record_write(job_item job);
    longint last = -1;
    foreach (memory.write_issued[addr])
    if (addr >= job.result_base && addr < job.result_base + job.result_size &&
        memory.write_issued[addr] > last)
      last = memory.write_issued[addr];
    return last;
  endfunction

  // A long traceback job, then jobs that need its store rows while its walk still reads
  task automatic test_tb_store_interlock();
    int rounds = jobs_wanted > 0 ? jobs_wanted : 2;
    int depth;
    sw.bring_up();
    read_depth(depth);
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    sw.queue_setup(0, 6, 6, 0);
    sw.start_pollers();

    // An odd number of traceback jobs per round, so that the long job of each round fills the
    // store from the other end. The first job behind it needs more rows than the long job leaves.
    for (int round = 0; round < rounds; round++) begin
      job_item long_job;
      job_item followers[$];
      longint walk_end;
      int reused = 0;
      int started = 0;
      int half = depth * 3 / 8;
      long_job = paired_job(0, $sformatf("long_%0d", round), `RDS_MODE_GLOBAL, 0, half, half, 5);
      followers.push_back(paired_job(0, "after_long", `RDS_MODE_EXTEND, 0, depth / 7, depth / 7,
                                     6));
      followers.push_back(paired_job(0, "short_local", `RDS_MODE_LOCAL, 1, 60, 90, 8));
      followers.push_back(paired_job(0, "third", `RDS_MODE_GLOBAL, 0, depth / 8, depth / 8 + 40,
                                     6));
      followers.push_back(paired_job(0, "protein", `RDS_MODE_EXTEND, 1, depth / 10, depth / 10,
                                     6));
      followers.push_back(paired_job(0, "short_global", `RDS_MODE_GLOBAL, 0, 150, 120, 8));
      followers.push_back(paired_job(0, "fifth", `RDS_MODE_LOCAL, 0, depth / 7, depth / 7 - 30,
                                     6));
      sw.add_traceback(long_job);
      sw.enqueue(long_job);
      foreach (followers[k]) begin
        sw.add_traceback(followers[k]);
        sw.enqueue(followers[k]);
      end
      $display("tb_top: round %0d: long job of %0d anti-diagonals and %0d behind it", round,
               long_job.m + long_job.n - 1, followers.size());
      sw.doorbell(0);
      sw.drain($sformatf("round %0d", round));

      // A group picks the next job only once its slot is free, so a job has started when
      // the descriptor of the job behind it has been read
      walk_end = last_record_write(long_job);
      reused = long_job.m + long_job.n - 1;
      for (int k = 0; k + 1 < followers.size(); k++) begin
        longint unsigned slot = sw.desc_slot(0, followers[k+1].index);
        if (memory.read_done.exists(slot) && memory.read_done[slot] < walk_end) begin
          reused += int'(cpl_field(followers[k].expect_record, CPL_LAST_D)) + 1;
          started++;
        end
      end
      $display("tb_top: round %0d: %0d anti-diagonals started before cycle %0d, %0d jobs behind",
               round, reused, walk_end, started);
      if (reused <= depth)
        record_error($sformatf("round %0d: %0d anti-diagonals started in the long walk, need %0d",
                               round, reused, depth + 1));
    end

    sw.stop_pollers();
    check_statistics_extra("store interlock", 0);
    traceback_summary("store interlock");
  endtask

  // Extension job that Z-drops on a chosen anti-diagonal near the end of the store: a related
  // stretch, then a tail in which every cell is a mismatch. The drop grows by whole mismatches,
  // so the threshold reaches every other anti-diagonal, and the target stretch is lengthened by
  // one to reach the others.
  function automatic job_item zdrop_edge_job(int queue_id, int wanted);
    int stretch = (wanted - 7) / 2;
    int tail = 80;
    job_item job;
    for (int shift = 0; shift < 4; shift++) begin
      int query[];
      int target[];
      int grown;
      logic [`RDS_CPL_W-1:0] record;
      int records;
      random_sequence(rng, 0, stretch, query);
      mutate(rng, 0, 3, query, target);
      grown = target.size();
      target = new[wanted - 7 - stretch + shift] (target);
      for (int j = grown; j < target.size(); j++) target[j] = rng.below(4);
      grown = query.size();
      query = new[grown + tail] (query);
      for (int i = grown; i < query.size(); i++) query[i] = 0;
      grown = target.size();
      target = new[grown + tail] (target);
      for (int j = grown; j < target.size(); j++) target[j] = 1;
      job = sw.make_job(queue_id, $sformatf("zdrop_at_%0d", wanted), `RDS_MODE_EXTEND, 0, 0,
                        query, target);
      job.zdrop_en = 1;
      job.bonus = 0;
      for (int threshold = 0; threshold < 48; threshold++) begin
        job.zdrop = threshold;
        probe(job, record, records);
        if (record[`RDS_CPL_ZDROP] && int'(record[`RDS_CPL_LAST_D]) == wanted) return job;
      end
    end
    record_error($sformatf("no Z-drop threshold ends %s on anti-diagonal %0d", job.describe(),
                           wanted));
    return job;
  endfunction

  // Queue 0 halts on a TB_DEPTH trap; skip it and let the job behind it run
  task automatic run_depth_trap(job_item job, job_item follower);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(follower);
    sw.doorbell(0);
    if (cpl_field(job.expect_record, CPL_CAUSE) != `RDS_CAUSE_TB_DEPTH)
      record_error($sformatf("model gives cause %0d for %s, not TB_DEPTH",
                             cpl_field(job.expect_record, CPL_CAUSE), job.describe()));
    expect_trap_halt(job, 30000);
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    sw.drain(job.name);
  endtask

  // Jobs that end on, and one past, the last anti-diagonal that the store holds
  task automatic test_tb_depth_edge();
    int depth;
    job_item job;
    sw.bring_up();
    read_depth(depth);
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 6, 6, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.start_pollers();

    // Last anti-diagonal depth - 1, twice in a row, because the fill direction alternates with
    // every traceback job of the group
    $display("tb_top: global jobs whose last anti-diagonal is %0d", depth - 1);
    for (int k = 0; k < 2; k++) begin
      job = paired_job(0, $sformatf("last_stored_%0d", k), `RDS_MODE_GLOBAL, 0, depth / 2,
                       depth / 2 + 1, 5);
      sw.add_traceback(job);
      sw.enqueue(job);
      if (cpl_field(job.expect_record, CPL_TRAPPED) ||
          cpl_field(job.expect_record, CPL_LAST_D) != depth - 1)
        record_error($sformatf("model does not complete %s on anti-diagonal %0d", job.describe(),
                               depth - 1));
    end
    sw.doorbell(0);
    sw.drain("last stored anti-diagonal");

    // One anti-diagonal more traps; the score-only job behind each leaves the direction alone
    $display("tb_top: global jobs whose last anti-diagonal is %0d", depth);
    for (int k = 0; k < 2; k++) begin
      job = paired_job(0, $sformatf("one_past_%0d", k), `RDS_MODE_GLOBAL, 0, depth / 2,
                       depth / 2 + 2, 5);
      sw.add_traceback(job);
      run_depth_trap(job, paired_job(0, $sformatf("after_one_past_%0d", k), `RDS_MODE_GLOBAL, 0, 80,
                                     90, 8));
    end

    // Z-drop on each of the last six stored anti-diagonals, in alternating directions, so that
    // run-ahead writes pass the end of the store
    $display("tb_top: extension jobs that Z-drop on anti-diagonals %0d to %0d", depth - 6,
             depth - 1);
    for (int wanted = depth - 6; wanted < depth; wanted++) begin
      job = zdrop_edge_job(0, wanted);
      sw.add_traceback(job);
      sw.enqueue(job);
      if (!cpl_field(job.expect_record, CPL_ZDROP) || cpl_field(job.expect_record, CPL_TRAPPED))
        record_error($sformatf("model does not Z-drop %s without a trap", job.describe()));
    end
    sw.doorbell(0);
    sw.drain("Z-drop at the end of the store");

    sw.stop_pollers();
    check_statistics_extra("store depth", 0);
    traceback_summary("store depth");
  endtask

  // Buffers one record short of the alignment, and one that fits exactly
  task automatic test_tb_result_overflow();
    job_item job;
    int records;
    int depth;
    sw.bring_up();
    read_depth(depth);
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(2, 4, 4, 2);
    for (int q = 0; q <= 2; q += 2) sw.bus.write(queue_reg(q, `RDS_QREG_COALESCE), 32'h0);
    sw.start_pollers();

    // DNA global job one record short, then SKIP
    $display("tb_top: result buffer one record short, skipped");
    job = stored_job(depth, 0, "one_short", `RDS_MODE_GLOBAL, 0, 300, 320, 8);
    records = full_record_count(job);
    if (records < 2) record_error($sformatf("%s has %0d records", job.describe(), records));
    sw.add_traceback(job, 4 * (records - 1));
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(paired_job(0, "after_one_short", `RDS_MODE_LOCAL, 0, 100, 110, 8));
    sw.doorbell(0);
    if (cpl_field(job.expect_record, CPL_CAUSE) != `RDS_CAUSE_RESULT_OVF)
      record_error($sformatf("model gives cause %0d for %s, not RESULT_OVF",
                             cpl_field(job.expect_record, CPL_CAUSE), job.describe()));
    expect_trap_halt(job, 20000);
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    sw.drain("one record short");

    // The same shape with a buffer that holds every record
    $display("tb_top: result buffer of exactly the records");
    job = stored_job(depth, 0, "exact_fit", `RDS_MODE_EXTEND, 0, 300, 300, 8);
    records = full_record_count(job);
    sw.add_traceback(job, 4 * records);
    sw.submit(job);
    if (cpl_field(job.expect_record, CPL_TRAPPED) ||
        cpl_field(job.expect_record, CPL_OP_COUNT) != records ||
        cpl_field(job.expect_record, CPL_FIRST) != 0)
      record_error($sformatf("model does not fill the exact buffer of %s", job.describe()));
    sw.drain("exact fit");

    // Protein local job on array 2 one record short, given a larger buffer and resumed
    $display("tb_top: result buffer one record short, enlarged and resumed");
    job = stored_job(depth, 2, "short_resumed", `RDS_MODE_LOCAL, 1, 250, 260, 10);
    records = full_record_count(job);
    if (records < 2) record_error($sformatf("%s has %0d records", job.describe(), records));
    sw.add_traceback(job, 4 * (records - 1));
    sw.poll_pause[2] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(paired_job(2, "after_resumed", `RDS_MODE_EXTEND, 1, 90, 100, 8));
    sw.doorbell(2);
    expect_trap_halt(job, 20000);
    sw.add_traceback(job, 4 * records);
    sw.write_descriptor(job);
    resume_trapped(job);
    sw.poll_pause[2] = 1'b0;
    sw.drain("enlarged and resumed");

    sw.stop_pollers();
    check_statistics_extra("result overflow", 0);
    traceback_summary("result overflow");
  endtask

  // Every word of the buffer is untouched or the model's record at that place
  function automatic void check_partial_records(job_item job);
    int unsigned guard = {4{GUARD_BYTE}};
    int written = 0;
    for (longint unsigned addr = job.result_base; addr < job.result_base + job.result_size;
         addr += 4) begin
      int unsigned word = memory.read_word(addr);
      longint index = (longint'(addr) - longint'(job.expect_ops_addr)) / 4;
      if (word == guard) continue;
      if (addr >= job.expect_ops_addr && index < job.expect_ops.size() &&
          word == job.expect_ops[index]) begin
        written++;
      end else begin
        report.mismatch(job, $sformatf("RESULT_WORD at offset %0d after a write error",
                                       addr - job.result_base), guard, word);
        return;
      end
    end
    $display("tb_top: %0d of %0d records of job %0d reached memory before the error", written,
             job.expect_ops.size(), job.index);
  endfunction

  // The trap record's last beat is accepted within 300 cycles of the error response
  function automatic void check_trap_record_latency(job_item job, longint error_at);
    longint unsigned slot = sw.cpl_slot(job.queue, job.seq);
    foreach (burst_notes[k])
    if (burst_notes[k].addr == slot && burst_notes[k].issued >= error_at) begin
      longint latency = burst_notes[k].last_beat - error_at;
      $display("tb_top: trap record of job %0d done %0d cycles after the error response",
               job.index, latency);
      if (burst_notes[k].last_beat < 0 || latency > 300)
        report.mismatch(job, "trap record cycles after the error response", 300, latency);
      return;
    end
    report.mismatch(job, "trap record written after the error response", 1, 0);
  endfunction

  // Queue halts on a record write error; check memory and that no record write followed
  task automatic expect_write_error_halt(job_item job);
    int queue_id = job.queue;
    longint error_at = -1;
    int late = 0;
    bit met;
    wait_queue_state(queue_id, `RDS_QSTATE_HALTED, 20000, "record write error", met);
    traps_caused++;
    if (met)
      $display("tb_top: queue %0d halted on the record write error of job %0d, cycle %0d",
               queue_id, job.index, axil.cycle);
    check_cpl_prod(job, job.seq + 1, "halted");
    sw.consume(queue_id);
    if (sw.finished[queue_id].size() == 0 || sw.finished[queue_id][$] != job)
      record_error($sformatf("trap record of queue %0d job %0d not visible at the halt", queue_id,
                             job.index));
    check_partial_records(job);

    // The fault point is the first error response; nothing of the job may issue after it
    foreach (burst_notes[k])
    if (burst_notes[k].addr + 16 * burst_notes[k].beats > job.result_base &&
        burst_notes[k].addr < job.result_base + job.result_size) begin
      if (burst_notes[k].failed && (error_at < 0 || burst_notes[k].answered < error_at))
        error_at = burst_notes[k].answered;
    end
    if (error_at < 0) begin
      record_error($sformatf("no error response on a record write of job %0d", job.index));
    end else begin
      foreach (burst_notes[k])
      if (burst_notes[k].addr + 16 * burst_notes[k].beats > job.result_base &&
          burst_notes[k].addr < job.result_base + job.result_size &&
          burst_notes[k].issued > error_at)
        late++;
      if (late > 0) report.mismatch(job, "record bursts issued after the error response", 0, late);
      check_trap_record_latency(job, error_at);
    end
    check_fetch(job, job.index, job.seq + 1, "halted");
    check_trap_registers(job, 1'b0);
    check_queue_irq(job, 1'b1, "halted");
  endtask

  // Error on the beat of one record, given by its place in the alignment
  function automatic void break_record(job_item job, int records, int index);
    longint unsigned first = job.result_base + job.result_size - 4 * records;
    memory.add_write_error(first + 4 * index, 4);
    $display("tb_top: write error on record %0d of %0d of %s", index, records, job.describe());
  endfunction

  // Error responses on operation record writes
  task automatic test_tb_write_error();
    job_item job;
    int records;
    int depth;
    sw.bring_up();
    read_depth(depth);
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    watch_writes = 1'b1;
    sw.start_pollers();

    // A record in the middle, then RESUME once memory answers
    $display("tb_top: record write error in the middle, resumed");
    job = stored_job(depth, 0, "middle_error", `RDS_MODE_EXTEND, 0, 400, 420, 8);
    sw.add_traceback(job);
    records = full_record_count(job);
    break_record(job, records, records / 2);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(stored_job(depth, 0, "after_middle", `RDS_MODE_GLOBAL, 0, 120, 130, 8));
    sw.doorbell(0);
    sw.submit(stored_job(depth, 1, "other_array", `RDS_MODE_LOCAL, 1, 200, 220, 8));
    if (cpl_field(job.expect_record, CPL_CAUSE) != `RDS_CAUSE_AXI_WRITE)
      record_error($sformatf("model gives cause %0d for %s, not AXI_WRITE",
                             cpl_field(job.expect_record, CPL_CAUSE), job.describe()));
    expect_write_error_halt(job);
    memory.clear_errors();
    clear_queue_irq(0);
    resume_trapped(job);
    sw.poll_pause[0] = 1'b0;
    sw.drain("middle error resumed");

    // The last record, nearest the end cell, with two younger jobs in flight, then SKIP
    $display("tb_top: record write error at the end cell, skipped");
    job = stored_job(depth, 0, "end_error", `RDS_MODE_LOCAL, 1, 300, 280, 10);
    sw.add_traceback(job);
    records = full_record_count(job);
    break_record(job, records, records - 1);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(stored_job(depth, 0, "young_long", `RDS_MODE_GLOBAL, 0, 600, 620, 8));
    sw.enqueue(stored_job(depth, 0, "young_short", `RDS_MODE_EXTEND, 1, 80, 90, 8));
    sw.doorbell(0);
    expect_write_error_halt(job);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    sw.drain("end error skipped");

    // The first record, at FIRST, then SKIP
    $display("tb_top: record write error at the start cell, skipped");
    job = stored_job(depth, 0, "start_error", `RDS_MODE_GLOBAL, 0, 250, 240, 8);
    sw.add_traceback(job);
    records = full_record_count(job);
    break_record(job, records, 0);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    sw.enqueue(stored_job(depth, 0, "after_start", `RDS_MODE_LOCAL, 0, 100, 90, 8));
    sw.doorbell(0);
    expect_write_error_halt(job);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    sw.drain("start error skipped");

    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("record write errors", 0);
    traceback_summary("record write errors");
  endtask

  // Directed case read from a case file
  class tb_case;
    string name;
    string file;
    int mode;
    int alphabet;
    int width;
    int match;
    int mismatch;
    int q1;
    int e1;
    int q2;
    int e2;
    int zdrop_en;
    int zdrop;
    int bonus;
    int traceback;
    int query[];
    int target[];
    string expect_keys[$];
    string expect_values[$];
  endclass

  function automatic string trimmed(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                             text[last] == "\r"))
      last--;
    return (last < first) ? "" : text.substr(first, last);
  endfunction

  function automatic int number_of(string text);
    int value = 0;
    int sign = 1;
    for (int k = 0; k < text.len(); k++) begin
      if (k == 0 && text[k] == "-") sign = -1;
      else value = 10 * value + (text[k] - "0");
    end
    return sign * value;
  endfunction

  function automatic bit symbols_of(int alphabet, string text, ref int symbols[]);
    string letters = alphabet ? "ABCDEFGHIJKLMNOPQRSTUVWXYZ012345" : "ACGT";
    symbols = new[text.len()];
    foreach (symbols[k]) begin
      symbols[k] = -1;
      for (int s = 0; s < letters.len(); s++) if (letters[s] == text[k]) symbols[k] = s;
      if (symbols[k] < 0) return 1'b0;
    end
    return text.len() > 0;
  endfunction

  // Folder of the case files, from the run folder of either simulator
  function automatic string case_folder();
    string folder;
    string candidates[5] = '{"dv/tests/cases", "../dv/tests/cases", "../../dv/tests/cases",
                             "../../../dv/tests/cases", "../../../../dv/tests/cases"};
    if ($value$plusargs("cases=%s", folder)) return folder;
    foreach (candidates[k]) begin
      int handle = $fopen({candidates[k], "/top_tb_corner_square_64.txt"}, "r");
      if (handle != 0) begin
        $fclose(handle);
        return candidates[k];
      end
    end
    report.fail("case folder dv/tests/cases not found; give +cases=DIR");
    return "";
  endfunction

  // Read one case file; null when it cannot be read
  function automatic tb_case read_case(string path);
    tb_case item = new();
    string line;
    string query_text = "";
    string target_text = "";
    int handle = $fopen(path, "r");
    if (handle == 0) begin
      record_error({"cannot open case file ", path});
      return null;
    end
    item.file = path;
    item.zdrop_en = 0;
    while ($fgets(line, handle) > 0) begin
      string text = trimmed(line);
      string key;
      string value;
      int equals = -1;
      if (text.len() == 0 || text[0] == "#") continue;
      for (int k = 0; k < text.len() && equals < 0; k++) if (text[k] == "=") equals = k;
      if (equals <= 0) begin
        record_error({"expected key=value in ", path, ": ", text});
        $fclose(handle);
        return null;
      end
      key = trimmed(text.substr(0, equals - 1));
      value = (equals + 1 < text.len()) ? trimmed(text.substr(equals + 1, text.len() - 1)) : "";
      case (key)
        "name": item.name = value;
        "mode":
        item.mode = (value == "global") ? 0 : (value == "extension") ? 1 :
            (value == "local") ? 2 : -1;
        "alphabet": item.alphabet = (value == "protein");
        "width": item.width = number_of(value);
        "match": item.match = number_of(value);
        "mismatch": item.mismatch = number_of(value);
        "q1": item.q1 = number_of(value);
        "e1": item.e1 = number_of(value);
        "q2": item.q2 = number_of(value);
        "e2": item.e2 = number_of(value);
        "zdrop": begin
          item.zdrop_en = (value != "off");
          item.zdrop = item.zdrop_en ? number_of(value) : 0;
        end
        "bonus": item.bonus = number_of(value);
        "traceback": item.traceback = number_of(value);
        "query": query_text = value;
        "target": target_text = value;
        "compare", "expect_ops": ;
        default: begin
          if (key.len() > 7 && key.substr(0, 6) == "expect_") begin
            item.expect_keys.push_back(key);
            item.expect_values.push_back(value);
          end else begin
            record_error({"unknown key ", key, " in ", path});
          end
        end
      endcase
    end
    $fclose(handle);
    if (item.mode < 0 || !symbols_of(item.alphabet, query_text, item.query) ||
        !symbols_of(item.alphabet, target_text, item.target)) begin
      record_error({"bad mode or sequence in ", path});
      return null;
    end
    return item;
  endfunction

  // The model must reach what the case file says, or the case misses its corner
  function automatic void check_case_expectations(tb_case item, job_item job);
    foreach (item.expect_keys[k]) begin
      string key = item.expect_keys[k];
      string value = item.expect_values[k];
      longint expected;
      longint seen;
      case (key)
        "expect_score": begin
          expected = number_of(value);
          seen = cpl_field(job.expect_record, CPL_SCORE);
        end
        "expect_gmax": begin
          expected = number_of(value);
          seen = cpl_field(job.expect_record, CPL_GMAX);
        end
        "expect_last_d": begin
          expected = number_of(value);
          seen = cpl_field(job.expect_record, CPL_LAST_D);
        end
        "expect_cells": begin
          expected = number_of(value);
          seen = cpl_field(job.expect_record, CPL_CELLS);
        end
        "expect_term": begin
          expected = (value == "zdrop") ? 1 : (value == "trap") ? 2 : 0;
          seen = cpl_field(job.expect_record, CPL_TRAPPED) ? 2 :
              cpl_field(job.expect_record, CPL_ZDROP);
        end
        "expect_end": begin
          int comma = 0;
          while (comma < value.len() && value[comma] != ",") comma++;
          expected = 65536 * number_of(value.substr(0, comma - 1)) +
              number_of(value.substr(comma + 1, value.len() - 1));
          seen = 65536 * cpl_field(job.expect_record, CPL_END_I) +
              cpl_field(job.expect_record, CPL_END_J);
        end
        default: begin
          record_error({"unknown expectation ", key, " in ", item.file});
          continue;
        end
      endcase
      if (expected != seen)
        record_error($sformatf("case %s: model gives %0d for %s, the case file %0d", item.name,
                               seen, key, expected));
    end
  endfunction

  // Corner cases from case files, each in a partition with a group of its width
  task automatic test_tb_directed();
    string names[9] = '{
        "top_tb_zdrop_first_64",
        "top_tb_corner_square_64",
        "top_tb_local_inside_64",
        "top_tb_short_query_64",
        "top_tb_corner_tall_128",
        "top_tb_short_target_128",
        "top_tb_zdrop_first_256",
        "top_tb_corner_wide_256",
        "top_tb_short_both_256"
    };
    int widths[3] = '{64, 128, 256};
    logic [2:0] codes[3] = '{`RDS_PART_4X64, `RDS_PART_2X128, `RDS_PART_1X256};
    string folder = case_folder();
    tb_case cases[$];
    int set = 0;
    foreach (names[k]) begin
      tb_case item = read_case({folder, "/", names[k], ".txt"});
      if (item != null) cases.push_back(item);
    end
    sw.bring_up();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 2);
    sw.start_pollers();

    foreach (widths[w]) begin
      set_partition(codes[w]);
      foreach (cases[k]) begin
        tb_case item = cases[k];
        param_set contents = new();
        job_item job;
        if (item.width != widths[w]) continue;

        // Publish the case's scoring to the next set
        contents.simple(item.match, item.mismatch, item.q1, item.e1, item.q2, item.e2);
        sw.stage(contents);
        sw.publish(set);
        job = sw.make_job(k % 2, item.name, item.mode, item.alphabet, set, item.query,
                          item.target);
        job.band = band_code(item.width);
        job.zdrop_en = item.zdrop_en;
        job.zdrop = item.zdrop;
        job.bonus = item.bonus;
        if (item.traceback) sw.add_traceback(job);
        sw.poll_pause[job.queue] = 1'b1;
        sw.submit(job);
        check_case_expectations(item, job);
        $display("tb_top: case %s on queue %0d: LAST_D %0d, %0d records", item.name, job.queue,
                 cpl_field(job.expect_record, CPL_LAST_D), job.expect_ops.size());

        // A case longer than a reduced store traps with TB_DEPTH and halts its queue
        if (cpl_field(job.expect_record, CPL_TRAPPED)) begin
          expect_trap_halt(job, 30000);
          skip_trapped(job.queue);
        end
        sw.poll_pause[job.queue] = 1'b0;
        sw.drain(item.name);
        set = (set + 1) % SETS;
      end
    end

    sw.stop_pollers();
    check_statistics_extra("directed cases", 0);
    traceback_summary("directed cases");
  endtask

  // Utilization load of DNA extension jobs: shape of the load and what is reported
  task automatic test_util_load(string label, logic [2:0] code, int count, int shortest,
                                int longest, int fewest_diags, bit store_sized, bit traceback,
                                int target_percent);
    int per_queue = (count + ARRAYS - 1) / ARRAYS;
    int ring_log2 = $clog2(per_queue < 2 ? 2 : per_queue);
    int depth;
    int traceback_jobs = 0;
    job_item jobs[$];
    job_item by_group[ARRAYS][$];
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
    read_depth(depth);
    sw.stage(sw.dna_set());
    sw.publish(0);
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, ring_log2, ring_log2, q);
    set_partition(code);

    // Build every job before the first doorbell, in the order of the score-only load
    $display("tb_top: building %0d DNA extension jobs for %s", count, label);
    for (int k = 0; k < count; k++) begin
      int query[];
      int target[];
      int m = rng.range(shortest, longest);
      int low;
      int high;
      job_item job;
      random_sequence(rng, 0, m, query);
      mutate(rng, 0, 10, query, target);
      low = m - m / 10;
      high = m + m / 10;
      if (m + low - 1 < fewest_diags) low = fewest_diags + 1 - m;
      if (store_sized && m + high - 1 > depth) high = depth + 1 - m;
      if (target.size() > high) target = new[high] (target);
      if (target.size() < low) begin
        int grown = target.size();
        target = new[low] (target);
        for (int j = grown; j < low; j++) target[j] = rng.below(4);
      end
      job = sw.make_job(k % ARRAYS, $sformatf("util_%0d", k), `RDS_MODE_EXTEND, 0, 0, query,
                        target);
      job.bonus = 10;
      job.band = band_code(sw.group_width[k % ARRAYS]);
      jobs.push_back(job);
    end

    // Traceback on every job that the store holds
    foreach (jobs[k]) begin
      if (traceback && jobs[k].m + jobs[k].n - 2 <= depth - 1) begin
        sw.add_traceback(jobs[k]);
        traceback_jobs++;
      end
      sw.enqueue(jobs[k]);
    end
    $display("tb_top: %0d jobs with traceback, %0d score only", traceback_jobs,
             count - traceback_jobs);
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    sw.poll_gap = 64;
    sw.start_pollers();
    sw.drain(label);
    sw.stop_pollers();
    check_statistics_extra(label, 0);
    if (traceback) traceback_summary(label);

    // Completions of each group in time order
    for (int q = 0; q < ARRAYS; q++) begin
      int group = group_leader(code, q);
      for (int k = 0; k < sw.finished[q].size(); k++) begin
        job_item job = sw.finished[q][k];
        int place = by_group[group].size();
        while (place > 0 && by_group[group][place-1].done_cycle > job.done_cycle) place--;
        by_group[group].insert(place, job);
      end
      if (sw.first_doorbell[q] > window_start) window_start = sw.first_doorbell[q];
      if (run_start < 0 || sw.first_doorbell[q] < run_start) run_start = sw.first_doorbell[q];
    end

    // Window in which every group has a job waiting or running
    for (int g = 0; g < ARRAYS; g++) begin
      longint last;
      if (by_group[g].size() == 0) continue;
      last = by_group[g][by_group[g].size()-1].done_cycle;
      if (window_end < 0 || last < window_end) window_end = last;
      if (last > run_end) run_end = last;
    end

    // Spread each job's cells over the time since the previous completion of its group
    for (int g = 0; g < ARRAYS; g++) begin
      longint begin_cycle = run_start;
      for (int k = 0; k < by_group[g].size(); k++) begin
        longint end_cycle = by_group[g][k].done_cycle;
        real cells = real'(cpl_field(by_group[g][k].expect_record, CPL_CELLS));
        longint low = begin_cycle > window_start ? begin_cycle : window_start;
        longint high = end_cycle < window_end ? end_cycle : window_end;
        useful_total += cells;
        if (end_cycle > begin_cycle && high > low)
          useful_window += cells * real'(high - low) / real'(end_cycle - begin_cycle);
        begin_cycle = end_cycle;
      end
      if (by_group[g].size() > 0)
        $display("tb_top: group led by array %0d (%0d wide): %0d jobs", g, sw.group_width[g],
                 by_group[g].size());
    end
    window_share = 100.0 * useful_window / (real'(ARRAYS * PES) * real'(window_end - window_start));
    run_share = 100.0 * useful_total / (real'(ARRAYS * PES) * real'(run_end - run_start));

    for (int a = 0; a < ARRAYS; a++) begin
      sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy);
      $display("tb_top: array %0d: STAT_BUSY %0d cycles", a, busy);
    end
    verdict = window_share >= target_percent ? "PASS" : "FAIL";
    $display("tb_top: %s utilization, window cycles %0d to %0d: %.1f%% (target %0d%%) %s", label,
             window_start, window_end, window_share, target_percent, verdict);
    $display("tb_top: %s utilization, whole run, cycles %0d to %0d: %.1f%%", label, run_start,
             run_end, run_share);
    if (window_share < target_percent)
      record_error($sformatf("%s utilization %.1f%% below the target of %0d%%", label, window_share,
                             target_percent));
  endtask
