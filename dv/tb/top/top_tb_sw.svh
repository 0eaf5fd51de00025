// Software layer and scoreboard

  class top_software;
    virtual tb_axil_if vif;
    axil_master bus;
    rng_t rng;

    // Progress seen by the watchdog
    int jobs_outstanding = 0;
    longint last_progress = 0;
    bit watchdog_on = 1'b0;
    int poll_gap = 16;

    // Queue state as software keeps it
    int desc_log2[QUEUES];
    int cpl_log2[QUEUES];
    int home[QUEUES];
    int next_index[QUEUES];
    int rung_index[QUEUES];
    int next_seq[QUEUES];
    int consumed_index[QUEUES];
    int cpl_cons[QUEUES];
    bit poll_pause[QUEUES];
    longint first_doorbell[QUEUES];
    job_item pending[QUEUES][$];
    job_item finished[QUEUES][$];
    int group_width[ARRAYS];

    // Parameter sets as published
    param_set staging = new();
    param_set published[SETS];
    bit set_valid[SETS];

    // Allocation
    longint unsigned sequence_next = SEQUENCE_BASE;
    longint unsigned result_next = RESULT_BASE;

    // Screened records the model gave against the record rules
    int model_doubts = 0;

    // Pollers
    bit pollers_run = 1'b0;
    int pollers_alive = 0;

    function new(virtual tb_axil_if bus_if, rng_t generator);
      vif = bus_if;
      rng = generator;
      bus = new(bus_if);
    endfunction

    // Software view of every queue with work, for a hang
    function void show_queues();
      for (int q = 0; q < QUEUES; q++)
      if (pending[q].size() > 0)
        $display("tb_top: queue %0d: %0d pending from index %0d seq %0d, %0d rung, CPL_CONS %0d",
                 q, pending[q].size(), pending[q][0].index, pending[q][0].seq, next_index[q],
                 cpl_cons[q]);
    endfunction

    function void note_progress();
      last_progress = vif.cycle;
    endfunction

    function longint unsigned desc_slot(int queue_id, int index);
      return DESC_RING_BASE + RING_STRIDE * queue_id + 64 * (index % (1 << desc_log2[queue_id]));
    endfunction

    function longint unsigned cpl_slot(int queue_id, int seq);
      return CPL_RING_BASE + RING_STRIDE * queue_id + 64 * (seq % (1 << cpl_log2[queue_id]));
    endfunction

    function void forget_jobs();
      for (int q = 0; q < QUEUES; q++) begin
        pending[q].delete();
        finished[q].delete();
        next_index[q] = 0;
        rung_index[q] = 0;
        next_seq[q] = 0;
        consumed_index[q] = 0;
        cpl_cons[q] = 0;
        poll_pause[q] = 1'b0;
        first_doorbell[q] = -1;
        home[q] = q % ARRAYS;
      end
      for (int a = 0; a < ARRAYS; a++) group_width[a] = PES;
      for (int s = 0; s < SETS; s++) begin
        set_valid[s] = 1'b0;
        rds_dpi_set_published(s, 0);
      end
      jobs_outstanding = 0;
    endfunction

    // Reset the block and the memory together
    task apply_reset(int length);
      bus.idle();
      vif.rst_n <= 1'b0;
      repeat (length) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      @(posedge vif.clk);
      forget_jobs();
    endtask

    // Reset, identify the block and enable it
    task bring_up();
      logic [31:0] config_word;
      memory.clear();
      forget_jobs();
      apply_reset(4);
      bus.check(`RDS_REG_ID, 32'hFFFF_FFFF, `RDS_ID_VALUE, "ID");
      bus.check(`RDS_REG_VERSION, 32'hFFFF_FFFF, `RDS_VERSION_VALUE, "VERSION");
      bus.read(`RDS_REG_CONFIG, config_word);
      if (config_word[`RDS_CONFIG_ARRAYS] != ARRAYS || config_word[`RDS_CONFIG_QUEUES] != QUEUES ||
          config_word[`RDS_CONFIG_SETS] != SETS)
        report.error($sformatf("CONFIG reads 0x%08h", config_word));
      rds_dpi_set_tb_depth(1 << config_word[`RDS_CONFIG_TB_DEPTH_LOG2]);
      $display("tb_top: block identified, traceback depth %0d anti-diagonals",
               1 << config_word[`RDS_CONFIG_TB_DEPTH_LOG2]);
      bus.write(`RDS_REG_CTRL, 32'h1);
    endtask

    // Set up one queue's rings and home, then enable it
    task queue_setup(int queue_id, int desc_size_log2, int cpl_size_log2, int home_array);
      longint unsigned desc_base = DESC_RING_BASE + RING_STRIDE * queue_id;
      longint unsigned cpl_base = CPL_RING_BASE + RING_STRIDE * queue_id;
      desc_log2[queue_id] = desc_size_log2;
      cpl_log2[queue_id] = cpl_size_log2;
      home[queue_id] = home_array;
      memory.fill(cpl_base, 64 << cpl_size_log2, 8'hEE);
      memory.mark_writable(cpl_base, 64 << cpl_size_log2);
      bus.write(queue_reg(queue_id, `RDS_QREG_DESC_BASE_LO), desc_base[31:0]);
      bus.write(queue_reg(queue_id, `RDS_QREG_DESC_BASE_HI), desc_base[63:32]);
      bus.write(queue_reg(queue_id, `RDS_QREG_CPL_BASE_LO), cpl_base[31:0]);
      bus.write(queue_reg(queue_id, `RDS_QREG_CPL_BASE_HI), cpl_base[63:32]);
      bus.write(queue_reg(queue_id, `RDS_QREG_RING_SIZE), (cpl_size_log2 << 8) | desc_size_log2);
      bus.write(queue_reg(queue_id, `RDS_QREG_STEER), home_array);
      bus.write(queue_reg(queue_id, `RDS_QREG_CTRL), 32'h1);
      bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_RUNNING, "queue running");
    endtask

    // Stage a parameter set
    task stage(param_set contents, bit junk_bit7 = 1'b0);
      logic [31:0] word;
      for (int a = 0; a < ALPHA; a++)
      for (int b = 0; b < ALPHA; b += 4) begin
        for (int k = 0; k < 4; k++) begin
          word[8*k+:8] = 8'(contents.sub[a][b+k]);
          if (junk_bit7) word[8*k+7] = rng.below(2);
        end
        bus.write(`RDS_REG_MATRIX + 16'(32 * a + b), word);
      end
      bus.write(`RDS_REG_GAPS, (contents.e2 << 24) | (contents.q2 << 16) | (contents.e1 << 8) |
                contents.q1);
      staging.copy_from(contents);
    endtask

    // Copy the staging area into a new set object
    function param_set staging_copy();
      param_set copy = new();
      copy.copy_from(staging);
      return copy;
    endfunction

    // Publish the staging area; accepted tells the outcome
    task publish_at(int set, output bit accepted, output longint when);
      logic [31:0] status;
      bus.write_at(`RDS_REG_PUBLISH, set, when);
      bus.read(`RDS_REG_PUBLISH, status);
      accepted = !status[`RDS_PUBLISH_REJECTED];
      if (status[`RDS_PUBLISH_SET] != set[2:0])
        report.error($sformatf("PUBLISH.SET reads %0d after a publish of set %0d",
                               status[`RDS_PUBLISH_SET], set));
      if (accepted) begin
        published[set] = staging_copy();
        published[set].mirror_to_model(set);
        set_valid[set] = 1'b1;
      end
    endtask

    // Publish and wait for the copy, which must end within 40 cycles
    task publish(int set);
      bit accepted;
      longint when;
      bit met;
      logic [31:0] status;
      publish_at(set, accepted, when);
      if (!accepted) begin
        report.error($sformatf("publish of set %0d rejected", set));
        return;
      end
      bus.poll(`RDS_REG_SET_STATUS + 16'(4 * set), 32'h300, 32'h100, 200, met, status);
      if (!met) report.error($sformatf("set %0d not valid and idle after its publish", set));
      else if (vif.cycle - when > 40 + 8)
        $display("tb_top: note: copy of set %0d seen done %0d cycles after the publish", set,
                 vif.cycle - when);
    endtask

    // Standard tables
    function param_set dna_set();
      param_set contents = new();
      contents.simple(2, -4, 4, 2, 24, 1);
      return contents;
    endfunction

    function param_set protein_set();
      param_set contents = new();
      contents.random_fill(rng);
      return contents;
    endfunction

    // Place a window of residues at a new address
    function void place_sequence(int alphabet, input int symbols[], int lead,
                                           int tail, output longint unsigned base,
                                           output int window);
      longint unsigned bytes;
      window = lead + symbols.size() + tail;
      bytes = window_bytes(alphabet, window);
      base = sequence_next + rng.below(16);
      sequence_next = ((base + bytes + 64) | 64'h3F) + 1;
      for (longint unsigned k = 0; k < bytes; k++) begin
        byte unsigned value = 0;
        if (alphabet) begin
          int index = int'(k);
          int symbol = (index >= lead && index < lead + symbols.size()) ? symbols[index-lead] :
              rng.below(ALPHA);
          value = 8'(symbol) | 8'(rng.below(8) << 5);
        end else begin
          for (int slot = 0; slot < 4; slot++) begin
            int index = 4 * int'(k) + slot;
            int symbol = (index >= lead && index < lead + symbols.size()) ? symbols[index-lead] :
                rng.below(4);
            value[2*slot+:2] = 2'(symbol);
          end
        end
        memory.write_byte(base + k, value);
      end
      // Only the beats that hold aligned residues may be read
      if (alphabet) memory.mark_readable(base + lead, symbols.size());
      else memory.mark_readable(base + lead / 4, (lead + symbols.size() - 1) / 4 - lead / 4 + 1);
    endfunction

    // Build a job around two sequences
    function job_item make_job(int queue_id, string name, int mode, int alphabet, int set,
                                         const ref int query[], const ref int target[]);
      job_item job = new();
      job.name = name;
      job.queue = queue_id;
      job.mode = mode;
      job.alphabet = alphabet;
      job.set = set;
      job.band = `RDS_BAND_64;
      job.traceback = 0;
      job.zdrop_en = 0;
      job.zdrop = 0;
      job.bonus = rng.below(20);
      job.tag = rng.below(65536);
      job.m = query.size();
      job.n = target.size();
      job.query_start = rng.chance(50) ? 0 : rng.below(40);
      job.target_start = rng.chance(50) ? 0 : rng.below(40);
      place_sequence(alphabet, query, job.query_start, rng.below(24), job.query_base,
                     job.query_window);
      place_sequence(alphabet, target, job.target_start, rng.below(24), job.target_base,
                     job.target_window);
      return job;
    endfunction

    // Ask for screening against a limit E
    function void add_screen(job_item job, int limit);
      job.screen = 1;
      job.limit = limit;
    endfunction

    // Screened global job of exact lengths, on the standard set of its alphabet. A related
    // target is the query with a few edits, cut or padded to n.
    function job_item screened_pair(int queue_id, string name, int alphabet, int m, int n,
                                    bit related, int limit);
      int query[];
      int target[];
      int grown;
      job_item job;
      random_sequence(rng, alphabet, m, query);
      if (related) begin
        mutate(rng, alphabet, 4, query, target);
        grown = target.size();
        target = new[n] (target);
        for (int j = grown; j < n; j++) target[j] = alphabet ? rng.below(ALPHA) : rng.below(4);
      end else begin
        random_sequence(rng, alphabet, n, target);
      end
      job = make_job(queue_id, name, `RDS_MODE_GLOBAL, alphabet, alphabet, query, target);
      add_screen(job, limit);
      return job;
    endfunction

    // Screened job whose length difference exceeds its limit, so it is filtered at once
    function job_item screened_at_once(int queue_id, string name, int alphabet, int limit,
                                       int shorter);
      int longer = shorter + limit + 1 + rng.below(20);
      if (rng.chance(50))
        return screened_pair(queue_id, name, alphabet, shorter, longer, 1'b0, limit);
      return screened_pair(queue_id, name, alphabet, longer, shorter, 1'b0, limit);
    endfunction

    // Check the model's record of a screened job against the record rules, so that a model
    // doubt shows before the RTL is blamed
    function int screen_doubts(job_item job);
      logic [`RDS_CPL_W-1:0] record = job.expect_record;
      int doubts = 0;
      int gap = length_gap(job.m, job.n);
      string where = $sformatf("queue %0d job %0d (%s)", job.queue, job.index, job.describe());
      longint bound = cpl_field(record, CPL_BOUND);
      bit screened = cpl_field(record, CPL_SCREENED) != 0;
      bit filtered = cpl_field(record, CPL_FILTERED) != 0;
      bit dispatch_trap = cpl_field(record, CPL_TRAPPED) && !cpl_field(record, CPL_LAST_OK) &&
          cpl_field(record, CPL_CAUSE) inside {`RDS_CAUSE_DESC, `RDS_CAUSE_SET};

      // A descriptor read error and a sequence read error at anti-diagonal 0 look alike
      bit read_at_start = cpl_field(record, CPL_TRAPPED) && !cpl_field(record, CPL_LAST_OK) &&
          cpl_field(record, CPL_CAUSE) == `RDS_CAUSE_AXI_READ;
      if (job.expect_parked) return 0;
      if (!job.screen || dispatch_trap || (read_at_start && !screened)) begin
        if (screened || filtered || cpl_field(record, CPL_INCOMPLETE) || bound != 0) begin
          $display("tb_top: model doubt: %s is not screened but its record has %s", where,
                   screen_outcome(record));
          doubts++;
        end
        return doubts;
      end
      if (!screened) begin
        $display("tb_top: model doubt: %s asks for screening but SCREENED is clear", where);
        return 1;
      end
      if (filtered) begin
        for (int field = 0; field < CPL_FIELDS; field++)
        if (!(field inside {CPL_FILTERED, CPL_SCREENED, CPL_BOUND, CPL_TAG, CPL_INDEX, CPL_SEQ,
                            CPL_QUEUE}) && cpl_field(record, field) != 0) begin
          $display("tb_top: model doubt: %s filtered with %s = %0d", where, cpl_field_name(field),
                   cpl_field(record, field));
          doubts++;
        end
        if (gap > job.limit ? bound != gap : bound != job.limit + 1) begin
          $display("tb_top: model doubt: %s filtered with B = %0d, D = %0d", where, bound, gap);
          doubts++;
        end
      end else if (bound > job.limit || bound < gap) begin
        $display("tb_top: model doubt: %s passed with B = %0d, D = %0d", where, bound, gap);
        doubts++;
      end
      return doubts;
    endfunction

    // Give a job a result buffer that holds every record
    function void add_traceback(job_item job, int size = 0);
      job.traceback = 1;
      job.result_size = (size > 0) ? size : 4 * (job.m + job.n + 2) + 4 * rng.below(8);
      job.result_base = result_next + 4 * rng.below(4);
      result_next = ((job.result_base + job.result_size + 64) | 64'h3F) + 1;
      memory.fill(job.result_base, job.result_size, GUARD_BYTE);
      memory.mark_writable(job.result_base, job.result_size);
    endfunction

    // Ask the model what the block must write for the job
    function void expect_job(job_item job);
      int status = rds_dpi_run_desc_at(longint'(desc_slot(job.queue, job.index)), job.queue,
                                       job.index % 65536, job.seq % 65536,
                                       group_width[home[job.queue]]);
      if (status < 0) begin
        report.error($sformatf("model refused job %0d of queue %0d (%s): %s", job.index, job.queue,
                               job.describe(), rds_dpi_run_error()));
        return;
      end
      job.expect_parked = (status == 1);
      for (int w = 0; w < 16; w++) job.expect_record[32*w+:32] = rds_dpi_cpl_word(w);
      job.expect_ops = new[rds_dpi_rec_count()];
      foreach (job.expect_ops[k]) job.expect_ops[k] = rds_dpi_rec_word(k);
      job.expect_ops_addr = rds_dpi_rec_addr();
      job.ops_undefined = rds_dpi_rec_undefined() != 0;
      job.expect_ready = 1'b1;
      if (job.screen) model_doubts += screen_doubts(job);
    endfunction

    // Write the descriptor into its ring slot
    function void write_descriptor(job_item job);
      longint unsigned slot = desc_slot(job.queue, job.index);
      job.desc = job.pack();
      for (int k = 0; k < 64; k++) memory.write_byte(slot + k, job.desc[8*k+:8]);
      memory.mark_readable(slot, 64);
    endfunction

    // Take the next ring slot for a job, waiting while the ring is full
    task enqueue(job_item job, bit deferred_expect = 1'b0);
      int queue_id = job.queue;
      // Ring for what is already written, or a full ring would never drain
      while (next_index[queue_id] - consumed_index[queue_id] >= (1 << desc_log2[queue_id])) begin
        if (rung_index[queue_id] != next_index[queue_id]) doorbell(queue_id);
        @(posedge vif.clk);
      end
      job.index = next_index[queue_id];
      job.seq = next_seq[queue_id];
      next_index[queue_id]++;
      next_seq[queue_id]++;
      write_descriptor(job);
      if (!deferred_expect) expect_job(job);
      pending[queue_id].push_back(job);
      jobs_outstanding++;
    endtask

    task doorbell(int queue_id);
      longint accepted;
      rung_index[queue_id] = next_index[queue_id];
      bus.write_at(queue_reg(queue_id, `RDS_QREG_DESC_PROD), next_index[queue_id] % 65536, accepted);
      if (first_doorbell[queue_id] < 0) first_doorbell[queue_id] = accepted;
      for (int k = 0; k < pending[queue_id].size(); k++) if (pending[queue_id][k].doorbell_cycle == 0)
        pending[queue_id][k].doorbell_cycle = accepted;
      if (jobs_outstanding > 0 && !watchdog_on) begin
        watchdog_on = 1'b1;
        note_progress();
      end
    endtask

    task submit(job_item job);
      enqueue(job);
      doorbell(job.queue);
    endtask

    // Compare a visible completion record with the model
    function void check_record(job_item job);
      longint unsigned slot = cpl_slot(job.queue, job.seq);
      logic [`RDS_CPL_W-1:0] seen;
      longint expected_value;
      longint seen_value;
      for (int k = 0; k < 64; k++) seen[8*k+:8] = memory.read_byte(slot + k);
      for (int field = 0; field < CPL_FIELDS; field++) begin
        expected_value = cpl_field(job.expect_record, field);
        seen_value = cpl_field(seen, field);
        if (expected_value != seen_value)
          report.mismatch(job, cpl_field_name(field), expected_value, seen_value);
      end
      if (memory.write_done.exists(slot)) job.done_cycle = memory.write_done[slot];
      else report.error($sformatf("record of queue %0d seq %0d visible but never written",
                                  job.queue, job.seq));

      // Operation records and the untouched part of the buffer
      if (job.traceback && !job.ops_undefined) begin
        foreach (job.expect_ops[k]) begin
          int unsigned word = memory.read_word(job.expect_ops_addr + 4 * k);
          if (word != job.expect_ops[k]) begin
            report.mismatch(job, $sformatf("OP_RECORD[%0d]", k), job.expect_ops[k], word);
            break;
          end
        end
        for (longint unsigned k = 0; k < cpl_field(job.expect_record, CPL_FIRST); k++)
        if (memory.read_byte(job.result_base + k) != GUARD_BYTE) begin
          report.mismatch(job, $sformatf("RESULT_BYTE[%0d] below FIRST", k), GUARD_BYTE,
                   memory.read_byte(job.result_base + k));
          break;
        end
      end
    endfunction

    // Read the visible records of a queue, check them and free their slots
    task consume(int queue_id, int limit = 1 << 16);
      logic [31:0] value;
      int producer;
      int visible;
      int taken = 0;
      bus.read(queue_reg(queue_id, `RDS_QREG_CPL_PROD), value);
      producer = value[15:0];
      visible = (producer - cpl_cons[queue_id]) & 16'hFFFF;
      if (visible > pending[queue_id].size() || visible > (1 << cpl_log2[queue_id])) begin
        report.error($sformatf("queue %0d CPL_PROD %0d is %0d past CPL_CONS with %0d jobs pending",
                               queue_id, producer, visible, pending[queue_id].size()));
        return;
      end
      while (visible > 0 && taken < limit) begin
        job_item job = pending[queue_id].pop_front();
        while (!job.expect_ready) @(posedge vif.clk);
        check_record(job);
        finished[queue_id].push_back(job);
        consumed_index[queue_id] = job.index + 1;
        cpl_cons[queue_id] = (cpl_cons[queue_id] + 1) & 16'hFFFF;
        jobs_outstanding--;
        report.jobs_checked++;
        if (report.jobs_checked % 20 == 0)
          $display("tb_top: %0d jobs checked, %0d outstanding, cycle %0d", report.jobs_checked,
                   jobs_outstanding, vif.cycle);
        visible--;
        taken++;
        note_progress();
      end
      if (taken > 0) bus.write(queue_reg(queue_id, `RDS_QREG_CPL_CONS), cpl_cons[queue_id]);
    endtask

    // Poll one queue until told to stop
    task poller(int queue_id);
      pollers_alive++;
      while (pollers_run) begin
        if (!poll_pause[queue_id] && pending[queue_id].size() > 0) consume(queue_id);
        repeat (poll_gap) @(posedge vif.clk);
      end
      pollers_alive--;
    endtask

    task start_pollers();
      pollers_run = 1'b1;
      for (int q = 0; q < QUEUES; q++) begin
        automatic int queue_id = q;
        fork
          poller(queue_id);
        join_none
      end
      #0;
    endtask

    task stop_pollers();
      pollers_run = 1'b0;
      while (pollers_alive > 0) @(posedge vif.clk);
    endtask

    // Wait until every submitted job has been checked
    task drain(string phase);
      while (jobs_outstanding > 0) @(posedge vif.clk);
      $display("tb_top: %s: all jobs checked, %0d so far, cycle %0d", phase, report.jobs_checked,
               vif.cycle);
    endtask

    // STAT_SCREENED and STAT_FILTERED against the records seen
    task check_screen_counts(string phase);
      logic [31:0] value;
      int screened = 0;
      int filtered = 0;
      for (int q = 0; q < QUEUES; q++)
      for (int k = 0; k < finished[q].size(); k++) begin
        screened += int'(cpl_field(finished[q][k].expect_record, CPL_SCREENED));
        filtered += int'(cpl_field(finished[q][k].expect_record, CPL_FILTERED));
      end
      bus.read(`RDS_REG_STAT_SCREENED, value);
      if (value != screened)
        report.error($sformatf("%s: STAT_SCREENED %0d, %0d screened records seen", phase, value,
                               screened));
      bus.read(`RDS_REG_STAT_FILTERED, value);
      if (value != filtered)
        report.error($sformatf("%s: STAT_FILTERED %0d, %0d filtered records seen", phase, value,
                               filtered));
      if (screened > 0 || filtered > 0)
        $display("tb_top: %s: %0d screened and %0d filtered records", phase, screened, filtered);
    endtask

    // Statistics against the records seen, for runs without squashes
    task check_statistics(string phase);
      logic [31:0] value;
      longint cells_seen = 0;
      longint cells_counted = 0;
      int records = 0;
      int trapped = 0;
      for (int q = 0; q < QUEUES; q++)
      for (int k = 0; k < finished[q].size(); k++) begin
        cells_seen += cpl_field(finished[q][k].expect_record, CPL_CELLS);
        trapped += int'(cpl_field(finished[q][k].expect_record, CPL_TRAPPED));
        records++;
      end
      check_screen_counts(phase);
      for (int a = 0; a < ARRAYS; a++) begin
        bus.read(`RDS_REG_STAT_CELLS + 16'(4 * a), value);
        cells_counted += value;
      end
      if (cells_counted != cells_seen)
        report.error($sformatf("%s: STAT_CELLS sum %0d, records hold %0d cells", phase,
                               cells_counted, cells_seen));
      bus.read(`RDS_REG_STAT_JOBS, value);
      if (value != records)
        report.error($sformatf("%s: STAT_JOBS %0d, %0d records seen", phase, value, records));
      bus.read(`RDS_REG_STAT_TRAPS, value);
      if (value != trapped)
        report.error($sformatf("%s: STAT_TRAPS %0d, %0d trap records seen", phase, value,
                               trapped));
    endtask
  endclass
