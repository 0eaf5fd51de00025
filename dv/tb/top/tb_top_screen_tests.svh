// Screening tests

  localparam logic [31:0] STEER_PENDING_BIT = 32'h1 << `RDS_QSTATUS_STEER_PENDING;

  // Job kinds of the mixed loads, named so that a record can be judged by its job's name
  localparam int KIND_PASS = 0;
  localparam int KIND_WALK_FILTER = 1;
  localparam int KIND_AT_ONCE = 2;
  localparam int KIND_PLAIN = 3;
  localparam int KINDS = 4;

  function automatic string kind_name(int kind);
    case (kind)
      KIND_PASS: return "pass";
      KIND_WALK_FILTER: return "walk_filter";
      KIND_AT_ONCE: return "at_once";
      default: return "plain";
    endcase
  endfunction

  function automatic int kind_of(job_item job);
    for (int kind = 0; kind < KINDS; kind++) begin
      string prefix = kind_name(kind);
      if (job.name.len() >= prefix.len() && job.name.substr(0, prefix.len() - 1) == prefix)
        return kind;
    end
    return -1;
  endfunction

  // Related pair that passes, unrelated pair over a small limit, length gap over the limit, or a
  // job that asks for no screening
  function automatic job_item screen_mix_job(int queue_id, int kind, int band, int longest,
                                             string tail = "");
    int alphabet = rng.below(2);
    int m = rng.range(longest / 4 > 100 ? longest / 4 : 100, longest > 100 ? longest : 100);
    int n;
    int limit;
    string name = {kind_name(kind), tail};
    job_item job;
    case (kind)
      KIND_PASS: begin
        n = m + rng.range(-8, 8);
        job = sw.screened_pair(queue_id, name, alphabet, m, n, 1'b1, length_gap(m, n) + m / 3 + 8);
      end
      KIND_WALK_FILTER: begin
        limit = rng.range(0, m / 16);
        n = m + rng.range(-limit, limit);
        job = sw.screened_pair(queue_id, name, alphabet, m, n, 1'b0, limit);
      end
      KIND_AT_ONCE: job = sw.screened_at_once(queue_id, name, alphabet, rng.range(0, 40), m);
      default: begin
        job = related_job(queue_id, name, rng.below(3), alphabet, m / 2, m);
        if (rng.chance(30)) job.limit = rng.below(65536);
      end
    endcase
    job.band = band;
    return job;
  endfunction

  // Whether the model's record is the outcome that the job's kind aims at
  function automatic bit kind_reached(job_item job);
    logic [`RDS_CPL_W-1:0] record = job.expect_record;
    bit screened = cpl_field(record, CPL_SCREENED) != 0;
    bit filtered = cpl_field(record, CPL_FILTERED) != 0;
    case (kind_of(job))
      KIND_PASS: return screened && !filtered && !cpl_field(record, CPL_TRAPPED);
      KIND_WALK_FILTER: return filtered && cpl_field(record, CPL_BOUND) == job.limit + 1;
      KIND_AT_ONCE: return filtered && cpl_field(record, CPL_BOUND) == length_gap(job.m, job.n);
      KIND_PLAIN: return !screened;
      default: return 1'b0;
    endcase
  endfunction

  // Count the kinds reached among the records checked since a point of each queue's list
  function automatic void judge_kinds(string label, int first_finished[QUEUES],
                                      int wanted[KINDS]);
    int reached[KINDS] = '{default: 0};
    int missed[KINDS] = '{default: 0};
    for (int q = 0; q < QUEUES; q++)
    for (int k = first_finished[q]; k < sw.finished[q].size(); k++) begin
      job_item job = sw.finished[q][k];
      int kind = kind_of(job);
      if (kind < 0) continue;
      if (kind_reached(job)) reached[kind]++;
      else begin
        missed[kind]++;
        $display("tb_top: %s: queue %0d job %0d (%s) aimed at %s, model gives %s", label, q,
                 job.index, job.describe(), kind_name(kind), screen_outcome(job.expect_record));
      end
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      $display("tb_top: %s: %s reached by %0d jobs, missed by %0d", label, kind_name(kind),
               reached[kind], missed[kind]);
      if (reached[kind] < wanted[kind])
        record_error($sformatf("%s: only %0d jobs reached %s, %0d wanted", label, reached[kind],
                               kind_name(kind), wanted[kind]));
    end
  endfunction

  function automatic void mark_finished(ref int first_finished[QUEUES]);
    for (int q = 0; q < QUEUES; q++) first_finished[q] = sw.finished[q].size();
  endfunction

  // A model record that breaks the record rules fails the test
  function automatic void judge_model_doubts(string label);
    if (sw.model_doubts > 0)
      record_error($sformatf("%s: %0d model records break the record rules", label,
                             sw.model_doubts));
  endfunction

  // Wait for the descriptor read of a job issued after a cycle
  task automatic wait_descriptor(job_item job, longint since, int limit, string what);
    longint unsigned slot = sw.desc_slot(job.queue, job.index);
    longint start = axil.cycle;
    while (!(memory.read_done.exists(slot) && memory.read_done[slot] > since) &&
           axil.cycle - start < limit)
      @(posedge clk);
    if (!(memory.read_done.exists(slot) && memory.read_done[slot] > since))
      record_error($sformatf("%s: descriptor of queue %0d job %0d not read in %0d cycles", what,
                             job.queue, job.index, limit));
  endtask

  // Record slot of a job written after a cycle
  function automatic bit written_since(job_item job, longint since);
    longint unsigned slot = sw.cpl_slot(job.queue, job.seq);
    return memory.write_issued.exists(slot) && memory.write_issued[slot] > since;
  endfunction

  function automatic void expect_unwritten(job_item jobs[$], longint since, string what);
    foreach (jobs[k])
    if (written_since(jobs[k], since))
      report.mismatch(jobs[k], {"record written ", what}, 0, 1);
  endfunction

  // Hold back every read of a job's two windows
  function automatic void hold_sequences(job_item job);
    memory.hold_reads(job.query_base, window_bytes(job.alphabet, job.query_window));
    memory.hold_reads(job.target_base, window_bytes(job.alphabet, job.target_window));
  endfunction

  // Give a window back its length and its beats back to the readable map
  function automatic void mend_window(job_item job, bit on_query, int window);
    int start = on_query ? job.query_start : job.target_start;
    int length = on_query ? job.m : job.n;
    longint unsigned base = on_query ? job.query_base : job.target_base;
    if (on_query) job.query_window = window;
    else job.target_window = window;
    if (job.alphabet) memory.mark_readable(base + start, length);
    else memory.mark_readable(base + start / 4, (start + length - 1) / 4 - start / 4 + 1);
    sw.write_descriptor(job);
  endfunction

  task automatic check_sets_free(int sets[$], string what);
    logic [31:0] value;
    foreach (sets[k]) begin
      sw.bus.read(`RDS_REG_SET_STATUS + 16'(4 * sets[k]), value);
      if (value[`RDS_SET_STATUS_COUNT] != 0)
        record_error($sformatf("%s: set %0d held by %0d jobs", what, sets[k],
                               value[`RDS_SET_STATUS_COUNT]));
    end
  endtask

  // Screened jobs of every kind on all 16 queues, in every partition
  task automatic test_screen_mixed();
    int per_queue = jobs_wanted > 0 ? jobs_wanted : 3;
    int longest = max_len > 0 ? max_len : 300;
    logic [2:0] codes[5] = '{`RDS_PART_4X64, `RDS_PART_128_64_64, `RDS_PART_64_64_128,
                             `RDS_PART_2X128, `RDS_PART_1X256};
    int first_finished[QUEUES];
    int wanted[KINDS] = '{1, 1, 1, 1};
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < QUEUES; q++) sw.queue_setup(q, 4, 4, q % ARRAYS);
    sw.start_pollers();

    foreach (codes[c]) begin
      string label = {"screened jobs on ", partition_name(codes[c])};
      if (c > 0) set_partition(codes[c]);
      mark_finished(first_finished);
      $display("tb_top: %s", label);

      // Each queue takes every kind in turn, offset by queue and partition
      for (int q = 0; q < QUEUES; q++) begin
        int band = band_code(partition_width(codes[c], q % ARRAYS));
        for (int k = 0; k < per_queue; k++)
        sw.enqueue(screen_mix_job(q, (q + k + c) % KINDS, band, longest,
                                  $sformatf("_%0d", k)));
      end
      for (int q = 0; q < QUEUES; q++) sw.doorbell(q);
      sw.drain(label);
      judge_kinds(label, first_finished, wanted);
    end

    sw.stop_pollers();
    sw.check_statistics("screened jobs");
    judge_model_doubts("screened jobs");
  endtask

  // Copy the fields that the descriptor cases break back from a clean job
  function automatic void mend_descriptor(job_item job, job_item clean);
    job.mode = clean.mode;
    job.band = clean.band;
    job.zdrop_en = clean.zdrop_en;
    job.m = clean.m;
    job.n = clean.n;
    job.traceback = clean.traceback;
    job.result_base = clean.result_base;
    job.result_size = clean.result_size;
    job.set = clean.set;
    sw.write_descriptor(job);
  endfunction

  // Break a screened job's descriptor in one of the ways that trap at dispatch
  function automatic string break_descriptor(job_item job, int which);
    case (which)
      0: begin
        job.mode = 3;
        return "mode 3";
      end
      1: begin
        job.band = 3;
        return "band code 3";
      end
      2: begin
        job.zdrop_en = 1;
        job.zdrop = 20;
        return "Z-drop in global mode";
      end
      3: begin
        job.m = 0;
        return "query length 0";
      end
      4: begin
        job.n = job.alphabet ? 8193 : 32769;
        return "target length over the limit";
      end
      5: begin
        sw.add_traceback(job);
        job.result_size = 0;
        return "traceback with result size 0";
      end
      6: begin
        sw.add_traceback(job);
        job.result_base += 2;
        memory.fill(job.result_base, job.result_size, GUARD_BYTE);
        memory.mark_writable(job.result_base, job.result_size);
        return "traceback with result base not a multiple of 4";
      end
      7: begin
        job.mode = `RDS_MODE_EXTEND;
        return "screening in extension mode";
      end
      8: begin
        job.mode = `RDS_MODE_LOCAL;
        return "screening in local mode";
      end
      9: begin
        sw.add_traceback(job);
        return "screening with traceback";
      end
      10: begin
        job.mode = `RDS_MODE_LOCAL;
        job.set = 5;
        return "screening in local mode on an unpublished set";
      end
      11: begin
        job.mode = `RDS_MODE_EXTEND;
        job.band = `RDS_BAND_128;
        return "screening in extension mode with a width that parks";
      end
      12: begin
        job.set = 5;
        return "unpublished set";
      end
      default: begin
        memory.add_read_error(sw.desc_slot(job.queue, sw.next_index[job.queue]) + 16, 16);
        return "descriptor read error";
      end
    endcase
  endfunction

  localparam int DESCRIPTOR_CASES = 14;

  // Every descriptor trap of a screened job, with filtered jobs ahead of it and behind it
  task automatic test_screen_desc();
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(5, 4, 4, 1);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    sw.start_pollers();

    for (int which = 0; which < DESCRIPTOR_CASES; which++) begin
      job_item ahead;
      job_item bad;
      job_item clean;
      job_item behind[$];
      int sets[$] = '{0, 1, 2, 3};
      int recovery = which % 3;
      longint since = axil.cycle;
      string what;

      // A filtered job ahead, the broken job, and filtered and passing jobs behind
      sw.poll_pause[0] = 1'b1;
      ahead = screen_mix_job(0, KIND_AT_ONCE, `RDS_BAND_64, 200, "_ahead");
      sw.enqueue(ahead);
      bad = screen_mix_job(0, KIND_PASS, `RDS_BAND_64, 200, "_broken");
      clean = new bad;
      what = break_descriptor(bad, which);
      bad.name = {bad.name, " (", what, ")"};
      sw.enqueue(bad);
      behind.delete();
      behind.push_back(screen_mix_job(0, KIND_AT_ONCE, `RDS_BAND_64, 200, "_behind"));
      behind.push_back(screen_mix_job(0, KIND_WALK_FILTER, `RDS_BAND_64, 200, "_behind"));
      behind.push_back(screen_mix_job(0, KIND_PASS, `RDS_BAND_64, 200, "_behind"));
      foreach (behind[k]) sw.enqueue(behind[k]);
      $display("tb_top: case %0d, %s: model gives cause %0d, %s", which, what,
               cpl_field(bad.expect_record, CPL_CAUSE), screen_outcome(bad.expect_record));
      sw.doorbell(0);

      // A queue on another array runs screened jobs meanwhile
      sw.submit(screen_mix_job(5, which % 2 ? KIND_WALK_FILTER : KIND_PASS, `RDS_BAND_64, 300));

      // Halted on the broken job, with the filtered job ahead written and none behind
      expect_trap_halt(bad);
      if (sw.finished[0].size() < 2 || sw.finished[0][sw.finished[0].size()-2] != ahead)
        record_error($sformatf("case %0d: the filtered job ahead was not checked before the trap",
                               which));
      expect_unwritten(behind, since, "behind a halted job");
      drain_others(0, $sformatf("case %0d", which));
      check_sets_free(sets, $sformatf("case %0d halted", which));
      memory.clear_errors();
      clear_queue_irq(0);

      // Skip it, mend it and resume, or reset the queue
      case (recovery)
        0: begin
          $display("tb_top: case %0d skipped", which);
          skip_trapped(0);
        end
        1: begin
          $display("tb_top: case %0d mended and resumed", which);
          mend_descriptor(bad, clean);
          resume_trapped(bad);
        end
        default: begin
          $display("tb_top: case %0d, queue reset", which);
          queue_command(0, QUEUE_RESET);
          forget_queue(0);
          sw.bus.write(queue_reg(0, `RDS_QREG_CTRL), QUEUE_ENABLE);
          sw.submit(screen_mix_job(0, KIND_AT_ONCE, `RDS_BAND_64, 200, "_after_reset"));
        end
      endcase
      sw.poll_pause[0] = 1'b0;
      sw.drain($sformatf("case %0d", which));
    end

    sw.stop_pollers();
    check_statistics_extra("screened descriptor traps", 0);
    judge_model_doubts("screened descriptor traps");
  endtask

  // A screened job with one bad residue, compared with the model, and the outcome it aims at
  task automatic screen_fault_case(string label, job_item job, bit expect_filtered);
    job_item follower = screen_mix_job(job.queue, rng.chance(50) ? KIND_AT_ONCE : KIND_PASS,
                                       `RDS_BAND_64, 160, "_follower");
    bit filtered;
    bit trapped_incomplete;
    $display("tb_top: %s", label);
    run_trap_case(job, follower);
    filtered = cpl_field(job.expect_record, CPL_FILTERED) != 0;
    trapped_incomplete = cpl_field(job.expect_record, CPL_TRAPPED) &&
        cpl_field(job.expect_record, CPL_SCREENED) && cpl_field(job.expect_record, CPL_INCOMPLETE);
    $display("tb_top: %s: model gives %s%s", label, screen_outcome(job.expect_record),
             cpl_field(job.expect_record, CPL_TRAPPED) ?
             $sformatf(", trap cause %0d", cpl_field(job.expect_record, CPL_CAUSE)) : "");
    if (expect_filtered ? !filtered : !trapped_incomplete)
      record_error($sformatf("%s: the model gives %s, so the case misses its aim (%s)", label,
                             screen_outcome(job.expect_record),
                             expect_filtered ? "filtered" : "incomplete pass and trap"));
    memory.clear_errors();
  endtask

  // Read errors and residues outside the window on the first and last beats of each stream
  task automatic test_screen_read_error();
    job_item job;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();

    for (int stream = 0; stream < 2; stream++)
    for (int fault = 0; fault < 2; fault++)
    for (int place = 0; place < 2; place++)
    for (int aim = 0; aim < 2; aim++) begin
      bit on_query = stream == 0;
      bit last = place == 1;
      int alphabet = (stream + fault + place + aim) % 2;
      int m = rng.range(300, 400);
      int length;
      int position;
      string label;

      // Aim 0 runs into the fault before the count passes E, aim 1 passes E first when the
      // fault is on the last beat, and sees it at stop 1 when it is on the first
      if (aim == 0)
        job = sw.screened_pair(0, "fault_related", alphabet, m, m + rng.range(-20, 20), 1'b1, 200);
      else job = sw.screened_pair(0, "fault_unrelated", alphabet, m, m + rng.range(-4, 4), 1'b0, 4);
      length = on_query ? job.m : job.n;
      position = last ? length : 1;
      label = $sformatf("%s on the %s beat of the %s, %s pair", fault ? "window" : "read error",
                        last ? "last" : "first", on_query ? "query" : "target",
                        aim ? "unrelated" : "related");
      if (fault) cut_window(job, on_query, position);
      else memory.add_read_error(residue_address(job, on_query, position), 1);
      screen_fault_case(label, job, aim == 1 && last);
    end

    // Filtered at once, so no bad residue is ever read
    for (int fault = 0; fault < 2; fault++) begin
      string label = fault ? "windows empty, filtered at once" :
          "read errors on every beat, filtered at once";
      job = sw.screened_at_once(0, "fault_at_once", fault, rng.range(0, 30), rng.range(100, 200));
      if (fault) begin
        cut_window(job, 1'b1, 1);
        cut_window(job, 1'b0, 1);
      end else begin
        memory.add_read_error(job.query_base, window_bytes(job.alphabet, job.query_window));
        memory.add_read_error(job.target_base, window_bytes(job.alphabet, job.target_window));
      end
      screen_fault_case(label, job, 1'b1);
    end

    sw.stop_pollers();
    check_statistics_extra("screened faults", 0);
    judge_model_doubts("screened faults");
  endtask

  // A long job of queue 0 traps while filtered verdicts of the queue wait behind it and a
  // screened job waits in the slot with its reads held. A filtered job of queue 4 on the same
  // group waits behind it too, and is written.
  task automatic squash_round(int round);
    job_item long_job;
    job_item other;
    job_item squashed[$];
    job_item screening;
    int sets[$] = '{2, 3};
    int window;
    longint since = axil.cycle;
    longint unsigned trap_slot;
    string label = $sformatf("squash round %0d", round);

    sw.poll_pause[0] = 1'b1;
    if (round == 0) begin
      long_job = sw.screened_pair(0, "long_window", 0, 2500, 2500, 1'b1, 2000);
      window = long_job.target_window;
      cut_window(long_job, 1'b0, 2400);
    end else begin
      long_job = sw.screened_pair(0, "long_read_error", 0, 2500, 2500, 1'b1, 2000);
      long_job.screen = 0;
      memory.add_read_error(residue_address(long_job, 1'b1, 2400), 1);
    end
    sw.enqueue(long_job);
    squashed.push_back(screen_mix_job(0, KIND_AT_ONCE, `RDS_BAND_64, 200, "_waiting"));
    squashed.push_back(screen_mix_job(0, KIND_WALK_FILTER, `RDS_BAND_64, 200, "_waiting"));
    foreach (squashed[k]) begin
      squashed[k].set = 3;
      sw.enqueue(squashed[k]);
    end
    sw.doorbell(0);
    wait_descriptor(squashed[1], since, 6000, label);

    // The other queue's filtered job is picked while the long job runs
    other = screen_mix_job(4, KIND_AT_ONCE, `RDS_BAND_64, 200, "_other_queue");
    sw.submit(other);
    wait_descriptor(other, since, 6000, label);

    // A screened job whose reads are held, then one more filtered job
    screening = screen_mix_job(0, KIND_PASS, `RDS_BAND_64, 300, "_screening");
    screening.set = 2;
    hold_sequences(screening);
    sw.enqueue(screening);
    squashed.push_back(screening);
    squashed.push_back(screen_mix_job(0, KIND_AT_ONCE, `RDS_BAND_64, 200, "_last"));
    sw.enqueue(squashed[$]);
    sw.doorbell(0);
    wait_descriptor(screening, since, 6000, label);

    // The long job traps and squashes everything behind it. The last job never left the ring,
    // because the held screened job keeps the slot.
    expect_trap_halt(long_job, 30000);
    trap_slot = sw.cpl_slot(0, long_job.seq);
    foreach (squashed[k])
    if (k < squashed.size() - 1 && !(memory.read_done.exists(sw.desc_slot(0, squashed[k].index)) &&
          memory.read_done[sw.desc_slot(0, squashed[k].index)] < memory.write_issued[trap_slot]))
      record_error($sformatf("%s: job %0d (%s) was not picked before the trap", label,
                             squashed[k].index, squashed[k].describe()));
    expect_unwritten(squashed, since, "after a squash");
    drain_others(0, label);
    if (sw.finished[4].size() == 0 || sw.finished[4][$] != other)
      record_error($sformatf("%s: the filtered job of queue 4 was not written", label));
    check_sets_free(sets, label);
    memory.release_held_reads();
    memory.clear_errors();
    clear_queue_irq(0);

    // Resume runs the long job again, and every squashed job is picked and screened again
    if (round == 0) begin
      mend_window(long_job, 1'b0, window);
      resume_trapped(long_job);
    end else begin
      skip_trapped(0);
    end
    sw.poll_pause[0] = 1'b0;
    sw.drain(label);
  endtask

  task automatic test_screen_squash();
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(4, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    sw.start_pollers();
    for (int round = 0; round < 2; round++) squash_round(round);
    sw.stop_pollers();
    check_statistics_extra("screened jobs squashed", 0);
    judge_model_doubts("screened jobs squashed");
  endtask

  // Nine filtered jobs behind one long job on one group: the list of 8 fills and the ninth
  // keeps the slot, so the job behind them is not picked until the long job completes
  task automatic test_screen_list_full();
    localparam int FILTERED_JOBS = 9;
    job_item long_job;
    job_item filtered[$];
    job_item next_job;
    logic [31:0] value;
    longint unsigned long_slot;
    longint unsigned next_desc;
    longint start;
    longint last_judged = -1;
    longint busy_end;
    int fetch_polls = 0;
    bit met;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();

    long_job = sw.screened_pair(0, "long", 0, 6000, 6000, 1'b1, 4000);
    sw.enqueue(long_job);
    for (int k = 0; k < FILTERED_JOBS; k++) begin
      filtered.push_back(screen_mix_job(0, k % 3 == 1 ? KIND_WALK_FILTER : KIND_AT_ONCE,
                                        `RDS_BAND_64, 160, $sformatf("_%0d", k)));
      sw.enqueue(filtered[k]);
    end
    next_job = screen_mix_job(0, KIND_PASS, `RDS_BAND_64, 160, "_next");
    sw.enqueue(next_job);

    // Coalescing counts filtered records, so the tenth record sets the pending bit
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'(FILTERED_JOBS + 1));
    sw.doorbell(0);
    long_slot = sw.cpl_slot(0, long_job.seq);
    next_desc = sw.desc_slot(0, next_job.index);
    busy_end = long_job.m + long_job.n - 1;
    start = axil.cycle;

    // Every filtered job is picked, the job behind them is not
    sw.bus.poll(queue_reg(0, `RDS_QREG_FETCH), 32'hFFFF, 32'(FILTERED_JOBS + 1), 12000, met, value);
    if (!met)
      record_error($sformatf("FETCH.INDEX reads %0d, the nine filtered jobs were not all picked",
                             value[15:0]));
    $display("tb_top: nine filtered jobs picked by cycle %0d", axil.cycle);

    // Until the long job's forward pass ends no place of the list can free. FETCH is judged only
    // where a STAT_BUSY read after it shows the pass still running.
    forever begin
      logic [31:0] busy;
      longint fetch_cycle;
      sw.bus.read_at(queue_reg(0, `RDS_QREG_FETCH), value, fetch_cycle);
      sw.bus.read(`RDS_REG_STAT_BUSY, busy);
      if (busy >= busy_end || axil.cycle - start > 30000) break;
      fetch_polls++;
      last_judged = fetch_cycle;
      if (value[15:0] != FILTERED_JOBS + 1) begin
        record_error($sformatf("FETCH.INDEX reads %0d while the long pass runs, STAT_BUSY %0d",
                               value[15:0], busy));
        break;
      end
      repeat (50) @(posedge clk);
    end
    $display("tb_top: FETCH read %0d times before the long pass ended, last at %0d", fetch_polls,
             last_judged);
    if (fetch_polls == 0) record_error("the long job's pass ended before FETCH could be judged");
    if (memory.read_issued.exists(next_desc) && memory.read_issued[next_desc] <= last_judged)
      record_error($sformatf("the job behind the nine was fetched at %0d while the long job ran",
                             memory.read_issued[next_desc]));
    sw.drain("nine filtered jobs");
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1, 32'h1, "pending bit after ten records, nine filtered");

    // Records in ring order, the long one first
    for (int k = 0; k < FILTERED_JOBS; k++) begin
      longint unsigned slot = sw.cpl_slot(0, filtered[k].seq);
      longint unsigned previous = k == 0 ? long_slot : sw.cpl_slot(0, filtered[k-1].seq);
      if (memory.write_issued[slot] <= memory.write_issued[previous])
        report.mismatch(filtered[k], "record issued out of order", memory.write_issued[previous],
                        memory.write_issued[slot]);
    end

    sw.stop_pollers();
    sw.check_statistics("nine filtered jobs");
    judge_model_doubts("nine filtered jobs");
  endtask

  // A long job, two filtered verdicts waiting and a screened job in the slot with its reads held
  task automatic load_for_change(int queue_id, longint since, output job_item verdicts[$],
                                 output job_item screening);
    verdicts.delete();
    sw.enqueue(sw.screened_pair(queue_id, "long", 0, 2000, 2000, 1'b1, 1500));
    verdicts.push_back(screen_mix_job(queue_id, KIND_AT_ONCE, `RDS_BAND_64, 200, "_waiting"));
    verdicts.push_back(screen_mix_job(queue_id, KIND_WALK_FILTER, `RDS_BAND_64, 200, "_waiting"));
    foreach (verdicts[k]) sw.enqueue(verdicts[k]);
    screening = screen_mix_job(queue_id, KIND_PASS, `RDS_BAND_64, 300, "_screening");
    hold_sequences(screening);
    sw.enqueue(screening);
    sw.doorbell(queue_id);
    wait_descriptor(screening, since, 8000, "screened job in the slot");
  endtask

  // A partition change and a steering change, each with a screened job and waiting verdicts
  task automatic test_screen_reconf();
    job_item verdicts[$];
    job_item screening;
    logic [31:0] value;
    longint since;
    longint switched;
    bit met;
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < 4; q++) sw.queue_setup(q, 4, 4, q);
    sw.start_pollers();

    // Partition change: the screened job is squashed back, the verdicts drain first
    $display("tb_top: change to 128+64+64 with a screened job and verdicts on array 0");
    since = axil.cycle;
    load_for_change(0, since, verdicts, screening);
    sw.submit(screen_mix_job(2, KIND_PASS, `RDS_BAND_64, 400, "_unaffected"));
    sw.bus.write(`RDS_REG_PARTITION, `RDS_PART_128_64_64);
    sw.bus.poll(`RDS_REG_PART_STATUS, 32'h107, `RDS_PART_128_64_64, 20000, met, value);
    switched = axil.cycle;
    if (!met) record_error($sformatf("128+64+64 not in force: PART_STATUS 0x%03h", value));
    foreach (verdicts[k]) begin
      longint unsigned slot = sw.cpl_slot(0, verdicts[k].seq);
      longint issued = written_since(verdicts[k], since) ? memory.write_issued[slot] : -1;
      $display("tb_top: waiting verdict %0d issued at %0d, change seen in force at %0d",
               verdicts[k].index, issued, switched);
      if (issued < 0 || issued > switched)
        report.mismatch(verdicts[k], "record issue cycle, by the change in force", switched,
                        issued);
    end
    if (written_since(screening, since))
      report.mismatch(screening, "record of a squashed-back job before the switch", 0, 1);
    memory.release_held_reads();
    sw.bus.poll(queue_reg(0, `RDS_QREG_STATUS), QUEUE_PARKED, QUEUE_PARKED, 5000, met, value);
    if (!met) record_error("queue 0 not parked on its 64-wide screened job under 128+64+64");
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
    $display("tb_top: back to 4x64, cycle %0d", axil.cycle);
    set_partition(`RDS_PART_4X64);
    sw.drain("partition change");

    // Steering change: the queue moves once its screened job and verdicts have completed
    $display("tb_top: steering queue 1 to array 2 with a screened job and verdicts");
    since = axil.cycle;
    load_for_change(1, since, verdicts, screening);
    sw.bus.write(queue_reg(1, `RDS_QREG_STEER), 2);
    sw.bus.check(queue_reg(1, `RDS_QREG_STATUS), STEER_PENDING_BIT, STEER_PENDING_BIT,
                 "steering pending with jobs in flight");
    while (sw.pending[1].size() > 1) @(posedge clk);
    repeat (200) @(posedge clk);
    sw.bus.check(queue_reg(1, `RDS_QREG_STATUS), STEER_PENDING_BIT, STEER_PENDING_BIT,
                 "steering pending while the screened job waits");
    memory.release_held_reads();
    sw.drain("screened job before the move");
    sw.bus.poll(queue_reg(1, `RDS_QREG_STATUS), STEER_PENDING_BIT, 32'h0, 2000, met, value);
    if (!met) record_error("steering still pending after the queue's last record");
    sw.home[1] = 2;
    for (int k = 0; k < 4; k++)
    sw.enqueue(screen_mix_job(1, k, `RDS_BAND_64, 300, "_moved"));
    sw.doorbell(1);
    sw.drain("steering change");

    sw.stop_pollers();
    sw.check_statistics("screened jobs across changes");
    judge_model_doubts("screened jobs across changes");
  endtask

  // Publish swept across the dispatch of a screened job on the same set
  task automatic test_screen_publish();
    param_set tables[2];
    int sweep = jobs_wanted > 0 ? jobs_wanted : 40;
    int seen_accepted = 0;
    int seen_rejected = 0;
    int dispatch_delay = 0;
    int first_step;
    logic [31:0] value;
    logic [31:0] rejects;
    longint start;
    longint when;
    bit accepted;
    bit met;
    job_item job;
    tables[0] = new();
    tables[1] = new();
    tables[0].simple(2, -4, 4, 2, 24, 1);
    tables[1].simple(3, -2, 6, 1, 20, 1);
    sw.bring_up();
    sw.queue_setup(0, 4, 4, 0);
    sw.stage(tables[0]);
    sw.publish(7);
    sw.start_pollers();

    // Time the dispatch after the descriptor arrives
    job = sw.screened_pair(0, "pass_timing", 0, 60, 60, 1'b1, 40);
    job.set = 7;
    sw.submit(job);
    start = axil.cycle;
    while (!memory.read_done.exists(sw.desc_slot(0, job.index)) && axil.cycle - start < 5000)
      @(posedge clk);
    sw.bus.poll(`RDS_REG_SET_STATUS + 16'd28, 32'hFF, 32'h1, 5000, met, value);
    if (!met) record_error("dispatch of the screened job on set 7 not seen");
    else dispatch_delay = int'(axil.cycle - 1 - memory.read_done[sw.desc_slot(0, job.index)]);
    sw.drain("dispatch timing");
    first_step = dispatch_delay > sweep / 2 ? dispatch_delay - sweep / 2 : 0;
    $display("tb_top: dispatch seen %0d cycles after the descriptor, publish swept from %0d to %0d",
             dispatch_delay, first_step, first_step + sweep - 1);

    for (int step = first_step; step < first_step + sweep; step++) begin
      param_set next_table = tables[(step + 1) % 2];
      longint unsigned slot;
      longint fetched;
      string outcome;
      for (int a = 0; a < 4; a++) begin
        logic [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = 8'(next_table.sub[a][b]);
        sw.bus.write(`RDS_REG_MATRIX + 16'(32 * a), word);
        for (int b = 0; b < 4; b++) sw.staging.sub[a][b] = next_table.sub[a][b];
      end

      // Passed and filtered jobs in turn, both holding the set
      if (step % 2 == 0) job = sw.screened_pair(0, "pass_sweep", 0, 60, 62, 1'b1, 40);
      else job = sw.screened_at_once(0, "at_once_sweep", 0, 10, 60);
      job.set = 7;
      sw.enqueue(job, 1'b1);
      slot = sw.desc_slot(0, job.index);
      fetched = memory.read_done.exists(slot) ? memory.read_done[slot] : -1;
      sw.bus.read(`RDS_REG_STAT_PUBLISH_REJECTS, rejects);
      sw.doorbell(0);
      start = axil.cycle;
      while (!(memory.read_done.exists(slot) && memory.read_done[slot] != fetched) &&
             axil.cycle - start < 5000)
        @(posedge clk);
      repeat (step) @(posedge clk);
      sw.publish_at(7, accepted, when);
      sw.expect_job(job);
      if (accepted) seen_accepted++;
      else begin
        seen_rejected++;
        sw.bus.check(`RDS_REG_STAT_PUBLISH_REJECTS, 32'hFFFF_FFFF, rejects + 1, "race reject");
      end
      outcome = accepted ? "accepted" : "rejected";
      sw.drain($sformatf("publish %0d cycles after the descriptor of %s, %s", step, job.name,
                         outcome));
      sw.bus.poll(`RDS_REG_SET_STATUS + 16'd28, 32'h3FF, 32'h100, 200, met, value);
      if (!met) record_error($sformatf("set 7 reads 0x%08h after its job", value));
    end
    if (seen_accepted == 0 || seen_rejected == 0)
      record_error($sformatf("sweep reached %0d accepted and %0d rejected publishes, not both",
                             seen_accepted, seen_rejected));
    sw.stop_pollers();
    sw.check_statistics("publish across screened dispatches");
    judge_model_doubts("publish across screened dispatches");
  endtask

  // Reset with a doorbell of screened jobs and a read in the first cycle after it
  task automatic screen_reset_access(int length, int bell_queue, int bell_count);
    sw.bus.idle();
    @(posedge clk);
    axil.rst_n <= 1'b0;

    // Write the rung descriptors during the reset; their expectations wait for the publish
    sw.forget_jobs();
    for (int k = 0; k < bell_count; k++)
    sw.enqueue(screen_mix_job(bell_queue, k % 3, `RDS_BAND_64, 160, "_rung"), 1'b1);
    repeat (length) @(posedge clk);

    axil.rst_n <= 1'b1;
    axil.awaddr <= queue_reg(bell_queue, `RDS_QREG_DESC_PROD);
    axil.wdata <= 32'(bell_count);
    axil.awvalid <= 1'b1;
    axil.wvalid <= 1'b1;
    axil.araddr <= `RDS_REG_STAT_SCREENED;
    axil.arvalid <= 1'b1;
    @(posedge clk);
    if (!(axil.awready && axil.wready))
      record_error("doorbell not accepted in the first cycle after reset");
    if (!axil.arready) record_error("read not accepted in the first cycle after reset");
    axil.awvalid <= 1'b0;
    axil.wvalid <= 1'b0;
    axil.arvalid <= 1'b0;
    sw.rung_index[bell_queue] = bell_count;
    @(posedge clk);
    if (!axil.bvalid) record_error("no write response after the first-cycle doorbell");
    if (!axil.rvalid || axil.rdata != 0)
      record_error($sformatf("first-cycle read of STAT_SCREENED returned valid %0d data 0x%08h",
                             axil.rvalid, axil.rdata));
    @(posedge clk);
    $display("tb_top: doorbell of queue %0d to %0d in the first cycle after reset", bell_queue,
             bell_count);
  endtask

  // Block reset while jobs screen and verdicts wait
  task automatic test_screen_reset_mid();
    int lengths[2] = '{1, 3};
    int bell_queue = -1;
    job_item verdicts[$];
    job_item screening;
    sw.bring_up();
    for (int round = 0; round < 3; round++) begin
      int bell_count = rng.range(1, 4);
      publish_standard_sets();
      if (bell_queue >= 0)
        for (int k = 0; k < sw.pending[bell_queue].size(); k++)
        sw.expect_job(sw.pending[bell_queue][k]);
      for (int q = 0; q < 4; q++) sw.queue_setup(q, 4, 4, q);
      sw.start_pollers();
      if (sw.jobs_outstanding > 0) begin
        sw.watchdog_on = 1'b1;
        sw.note_progress();
        sw.drain("screened jobs rung in the first cycle after reset");
      end
      if (round == 2) begin
        for (int q = 0; q < 4; q++) begin
          for (int k = 0; k < 4; k++) sw.enqueue(screen_mix_job(q, k, `RDS_BAND_64, 200));
          sw.doorbell(q);
        end
        sw.drain("after the last reset");
        sw.stop_pollers();
        sw.check_statistics("after the last reset");
        break;
      end

      // Screening in the slots of arrays 0 and 1, verdicts waiting, and traffic on 2 and 3
      load_for_change(0, axil.cycle, verdicts, screening);
      load_for_change(1, axil.cycle, verdicts, screening);
      for (int q = 2; q < 4; q++) begin
        for (int k = 0; k < 3; k++) sw.enqueue(screen_mix_job(q, k, `RDS_BAND_64, 300));
        sw.doorbell(q);
      end
      repeat (rng.range(50, 400)) @(posedge clk);
      sw.stop_pollers();
      $display("tb_top: reset of %0d cycles with %0d jobs outstanding, cycle %0d", lengths[round],
               sw.jobs_outstanding, axil.cycle);
      sw.watchdog_on = 1'b0;
      bell_queue = rng.below(4);
      screen_reset_access(lengths[round], bell_queue, bell_count);
      memory.release_held_reads();
      check_reset_values(bell_queue, bell_count);
      sw.bus.write(`RDS_REG_CTRL, 32'h1);
    end
    judge_model_doubts("reset while screening");
  endtask

  // Random screened and plain jobs over 16 queues
  task automatic screen_submitter(int queue_id, int count, int longest);
    submitters_alive++;
    for (int k = 0; k < count; k++) begin
      sw.enqueue(screen_mix_job(queue_id, rng.below(KINDS), `RDS_BAND_64, longest));
      if (k == count - 1 || rng.chance(60)) sw.doorbell(queue_id);
      repeat (rng.below(300)) @(posedge clk);
    end
    submitters_alive--;
  endtask

  task automatic test_screen_random();
    int count = jobs_wanted > 0 ? jobs_wanted : 5;
    int longest = max_len > 0 ? max_len : 300;
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < QUEUES; q++)
    sw.queue_setup(q, rng.range(2, 5), rng.range(1, 4), q % ARRAYS);
    sw.start_pollers();
    for (int q = 0; q < QUEUES; q++) begin
      automatic int queue_id = q;
      fork
        screen_submitter(queue_id, count, longest);
      join_none
    end
    #0;
    wait_submitters();
    sw.drain("random screened jobs");
    sw.stop_pollers();
    sw.check_statistics("random screened jobs");
    judge_model_doubts("random screened jobs");
  endtask
