// Top-level tests

  // Random job of either alphabet and any mode
  function automatic job_item random_job(int queue_id, int longest, int traceback_percent);
    int alphabet = rng.below(2);
    int mode = rng.below(3);
    int set = alphabet ? (rng.chance(50) ? 1 : 3) : (rng.chance(50) ? 0 : 2);
    int query[];
    int target[];
    int length = rng.chance(15) ? rng.range(1, 8) : rng.range(1, longest);
    job_item job;
    random_sequence(rng, alphabet, length, query);
    if (rng.chance(70)) mutate(rng, alphabet, rng.range(2, 20), query, target);
    else random_sequence(rng, alphabet, rng.range(1, longest), target);
    if (target.size() > longest) target = new[longest] (target);
    job = sw.make_job(queue_id, "random", mode, alphabet, set, query, target);
    if (mode != `RDS_MODE_GLOBAL && rng.chance(40)) begin
      job.zdrop_en = 1;
      job.zdrop = rng.range(0, 150);
    end
    if (rng.chance(traceback_percent)) sw.add_traceback(job);
    return job;
  endfunction

  // Short DNA job on one set
  function automatic job_item short_dna_job(int queue_id, int set, int low, int high);
    int query[];
    int target[];
    random_sequence(rng, 0, rng.range(low, high), query);
    mutate(rng, 0, 8, query, target);
    return sw.make_job(queue_id, "short", `RDS_MODE_GLOBAL, 0, set, query, target);
  endfunction

  // Publish the two standard tables to sets 0 and 1, and two random ones to 2 and 3
  task automatic publish_standard_sets();
    param_set contents;
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    for (int s = 2; s < 4; s++) begin
      contents = new();
      contents.random_fill(rng);
      sw.stage(contents);
      sw.publish(s);
    end
  endtask

  // Random jobs on one queue, submitted in small batches
  int submitters_alive = 0;
  bit submit_stop = 1'b0;

  task automatic random_submitter(int queue_id, int count, int longest, int traceback_percent,
                                  int gap);
    bit unrung = 1'b0;
    submitters_alive++;
    for (int k = 0; k < count && !submit_stop; k++) begin
      sw.enqueue(random_job(queue_id, longest, traceback_percent));
      unrung = 1'b1;
      if (k == count - 1 || rng.chance(60)) begin
        sw.doorbell(queue_id);
        unrung = 1'b0;
      end
      repeat (rng.below(gap + 1)) @(posedge clk);
    end
    if (unrung) sw.doorbell(queue_id);
    submitters_alive--;
  endtask

  task automatic start_submitters(int first, int last, int count, int longest, int gap);
    submit_stop = 1'b0;
    for (int q = first; q <= last; q++) begin
      automatic int queue_id = q;
      fork
        random_submitter(queue_id, count, longest, tb_percent, gap);
      join_none
    end
    #0;
  endtask

  task automatic wait_submitters();
    while (submitters_alive > 0) @(posedge clk);
  endtask

  // One queue on array 0, score only, each alphabet and mode
  task automatic test_one_queue();
    int count = jobs_wanted > 0 ? jobs_wanted : 4;
    int longest = max_len > 0 ? max_len : 160;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.stage(sw.protein_set());
    sw.publish(1);
    sw.queue_setup(0, 3, 2, 0);
    sw.start_pollers();

    for (int alphabet = 0; alphabet < 2; alphabet++)
    for (int mode = 0; mode < 3; mode++) begin
      $display("tb_top: %s %s jobs", alphabet_name(alphabet), mode_name(mode));
      for (int k = 0; k < count; k++) begin
        int query[];
        int target[];
        int m;
        int n;
        job_item job;
        case (k % 4)
          0: begin
            m = rng.range(1, 3);
            n = rng.range(1, 3);
          end
          1: begin
            m = rng.range(4, 30);
            n = rng.range(longest / 2, longest);
          end
          2: begin
            m = rng.range(longest / 2, longest);
            n = rng.range(4, 30);
          end
          default: begin
            m = rng.range(40, longest);
            n = m + rng.range(-m / 10, m / 10);
          end
        endcase
        random_sequence(rng, alphabet, m, query);
        if (k % 4 == 3) mutate(rng, alphabet, 10, query, target);
        else random_sequence(rng, alphabet, n, target);
        job = sw.make_job(0, $sformatf("one_queue_%0d", k), mode, alphabet, alphabet, query, target);
        if (mode != `RDS_MODE_GLOBAL && k % 2 == 1) begin
          job.zdrop_en = 1;
          job.zdrop = rng.range(10, 100);
        end
        sw.submit(job);
      end
    end

    sw.drain("one queue");
    sw.stop_pollers();
    sw.check_statistics("one queue");
  endtask

  // Publish against dispatch
  task automatic test_publish();
    param_set table_a = sw.dna_set();
    param_set table_b = new();
    logic [31:0] value;
    logic [31:0] rejects;
    bit accepted;
    bit met;
    longint when;
    job_item job;
    int query[];
    int target[];
    int seen_accepted = 0;
    int seen_rejected = 0;
    int sweep = jobs_wanted > 0 ? jobs_wanted : 40;
    int dispatch_delay;
    int first_step;
    string outcome;
    longint start;

    table_b.simple(3, -2, 6, 1, 20, 1);
    sw.bring_up();
    sw.queue_setup(0, 4, 4, 0);
    sw.start_pollers();

    // Publish, then dispatch on the new contents
    $display("tb_top: publish then dispatch");
    sw.stage(table_a);
    sw.publish(2);
    sw.submit(short_dna_job(0, 2, 40, 80));
    sw.drain("first contents");
    sw.stage(table_b);
    sw.publish_at(2, accepted, when);
    if (!accepted) record_error("publish of an idle set rejected");
    sw.submit(short_dna_job(0, 2, 40, 80));
    sw.drain("dispatch behind a copy");

    // A set in use is refused, and the refusal is counted
    $display("tb_top: publish to a set in use");
    random_sequence(rng, 0, 2500, query);
    mutate(rng, 0, 5, query, target);
    job = sw.make_job(0, "long", `RDS_MODE_GLOBAL, 0, 2, query, target);
    sw.submit(job);
    sw.bus.poll(`RDS_REG_SET_STATUS + 16'd8, 32'hFF, 32'h1, 5000, met, value);
    if (!met) record_error("SET_STATUS[2].COUNT never reached 1 while its job ran");
    sw.bus.read(`RDS_REG_STAT_PUBLISH_REJECTS, rejects);
    sw.stage(table_a);
    sw.publish_at(2, accepted, when);
    if (accepted) record_error("publish of a set in use was accepted");
    sw.bus.check(`RDS_REG_STAT_PUBLISH_REJECTS, 32'hFFFF_FFFF, rejects + 1, "reject counted");
    sw.bus.check(`RDS_REG_SET_STATUS + 16'd8, 32'h1FF, 32'h101, "set 2 held and valid");

    // An idle set is accepted while the other one is held
    sw.publish_at(3, accepted, when);
    if (!accepted) record_error("publish of an idle set rejected while another set is held");
    sw.bus.check(`RDS_REG_PUBLISH, 32'h100, 32'h0, "REJECTED cleared by an accepted publish");

    // A publish during a copy is refused
    sw.bus.poll(`RDS_REG_PUBLISH, 32'h200, 32'h0, 200, met, value);
    sw.bus.write_at(`RDS_REG_PUBLISH, 4, when);
    sw.bus.write(`RDS_REG_PUBLISH, 5);
    sw.bus.read(`RDS_REG_PUBLISH, value);
    if (!value[`RDS_PUBLISH_REJECTED] || value[`RDS_PUBLISH_SET] != 3'd5)
      record_error($sformatf("publish during a copy: PUBLISH reads 0x%08h", value));
    sw.bus.check(`RDS_REG_SET_STATUS + 16'd20, 32'h100, 32'h0, "set 5 stays invalid");
    sw.bus.check(`RDS_REG_STAT_PUBLISH_REJECTS, 32'hFFFF_FFFF, rejects + 2, "copy reject counted");
    sw.published[4] = sw.staging_copy();
    sw.published[4].mirror_to_model(4);
    sw.set_valid[4] = 1'b1;

    // A staging write waits for the copy, so it never reaches the set being copied
    sw.bus.poll(`RDS_REG_PUBLISH, 32'h200, 32'h0, 200, met, value);
    if (!met) record_error("copy of set 4 still running after 200 cycles");
    sw.publish_at(6, accepted, when);
    if (!accepted) record_error("publish of set 6 rejected");
    sw.bus.write(`RDS_REG_MATRIX, 32'h0505_0505);
    sw.staging.sub[0][0] = 5;
    sw.staging.sub[0][1] = 5;
    sw.staging.sub[0][2] = 5;
    sw.staging.sub[0][3] = 5;
    sw.bus.check(`RDS_REG_SET_STATUS + 16'd24, 32'h300, 32'h100, "set 6 copied before the write");
    sw.bus.check(`RDS_REG_MATRIX, 32'hFFFF_FFFF, 32'h0505_0505, "staging write after the copy");
    sw.drain("long job");
    sw.submit(short_dna_job(0, 6, 40, 80));
    sw.submit(short_dna_job(0, 4, 40, 80));
    sw.drain("sets 4 and 6");

    // Matrix bit 7 is ignored and reads back as bit 6
    sw.bus.write(`RDS_REG_MATRIX + 16'd4, 32'h7FC0_80BF);
    sw.bus.check(`RDS_REG_MATRIX + 16'd4, 32'hFFFF_FFFF, 32'hFFC0_003F, "matrix sign copy");

    // Find how long after its descriptor arrives a job on set 7 dispatches
    sw.stage(table_a);
    sw.publish(7);
    job = short_dna_job(0, 7, 30, 60);
    sw.submit(job);
    start = axil.cycle;
    while (!memory.read_done.exists(sw.desc_slot(0, job.index)) && axil.cycle - start < 5000)
      @(posedge clk);
    sw.bus.poll(`RDS_REG_SET_STATUS + 16'd28, 32'hFF, 32'h1, 5000, met, value);
    if (!met || !memory.read_done.exists(sw.desc_slot(0, job.index))) begin
      record_error("dispatch on set 7 not seen");
      dispatch_delay = 0;
    end else dispatch_delay = int'(axil.cycle - 1 - memory.read_done[sw.desc_slot(0, job.index)]);
    sw.drain("dispatch timing");
    first_step = dispatch_delay > sweep / 2 ? dispatch_delay - sweep / 2 : 0;
    $display("tb_top: dispatch seen %0d cycles after the descriptor, publish swept from %0d to %0d",
             dispatch_delay, first_step, first_step + sweep - 1);

    // Publish swept across the dispatch of a job on the same set
    for (int step = first_step; step < first_step + sweep; step++) begin
      param_set next_table = (step % 2 == 0) ? table_b : table_a;
      longint unsigned slot;
      longint fetched;
      for (int a = 0; a < 4; a++) begin
        logic [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = 8'(next_table.sub[a][b]);
        sw.bus.write(`RDS_REG_MATRIX + 16'(32 * a), word);
        for (int b = 0; b < 4; b++) sw.staging.sub[a][b] = next_table.sub[a][b];
      end
      job = short_dna_job(0, 7, 30, 60);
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
      sw.drain($sformatf("publish %0d cycles after the descriptor, %s", step, outcome));
      sw.bus.poll(`RDS_REG_SET_STATUS + 16'd28, 32'h3FF, 32'h100, 200, met, value);
      if (!met) record_error($sformatf("set 7 reads 0x%08h after its job", value));
    end
    if (seen_accepted == 0 || seen_rejected == 0)
      record_error($sformatf("sweep reached %0d accepted and %0d rejected publishes, not both",
                             seen_accepted, seen_rejected));
    sw.stop_pollers();
  endtask

  // A full completion ring on one queue while others run
  task automatic test_full_ring();
    int count = jobs_wanted > 0 ? jobs_wanted : 10;
    logic [31:0] value;
    bit met;
    bit others_done;
    bit stalled_seen = 1'b0;
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < 8; q++) sw.queue_setup(q, 4, q == 0 ? 1 : 3, q % ARRAYS);
    sw.poll_pause[0] = 1'b1;
    sw.start_pollers();

    // Fill queue 0 beyond its two completion slots
    for (int k = 0; k < count; k++) sw.enqueue(short_dna_job(0, 0, 20, 120));
    sw.doorbell(0);
    start_submitters(1, 7, count, 120, 100);

    // Queue 0 stops at a full ring while the others finish
    sw.bus.poll(queue_reg(0, `RDS_QREG_CPL_PROD), 32'hFFFF, 32'd2, 30000, met, value);
    if (!met) record_error($sformatf("queue 0 CPL_PROD reads %0d, expected a full ring of 2",
                                     value[15:0]));
    do begin
      repeat (50) @(posedge clk);
      sw.bus.read(queue_reg(0, `RDS_QREG_CPL_PROD), value);
      if (value[15:0] != 16'd2)
        record_error($sformatf("queue 0 CPL_PROD moved to %0d with CPL_CONS 0", value[15:0]));
      sw.bus.read(queue_reg(0, `RDS_QREG_FETCH), value);
      if (value[`RDS_FETCH_SEQ] > 16'd2)
        record_error($sformatf("queue 0 picked sequence number %0d with a ring of 2 and CPL_CONS 0",
                               value[`RDS_FETCH_SEQ] - 1));
      if (value[`RDS_FETCH_SEQ] == 16'd2) stalled_seen = 1'b1;
      others_done = (sw.jobs_outstanding == sw.pending[0].size());
      for (int q = 1; q < 8; q++) if (sw.next_index[q] < count) others_done = 1'b0;
      if (others_done) sw.note_progress();
    end while (!others_done);
    $display("tb_top: other queues finished while queue 0 waited on its ring, cycle %0d",
             axil.cycle);
    if (!stalled_seen) record_error("queue 0 never showed FETCH.SEQ at the ring limit");

    // Free one slot at a time
    while (sw.pending[0].size() > 0) begin
      sw.consume(0, 1);
      repeat (rng.range(50, 400)) @(posedge clk);
    end
    sw.drain("full ring");
    sw.stop_pollers();
    sw.check_statistics("full ring");
  endtask

  // Doorbells racing descriptor fetches
  task automatic test_doorbell_race();
    int steps = jobs_wanted > 0 ? jobs_wanted : 24;
    job_item job;
    logic [31:0] value;
    longint start;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 1);
    sw.start_pollers();

    // Ring while the fetch of the first descriptor is held back
    $display("tb_top: doorbell while a descriptor fetch is held");
    job = short_dna_job(0, 0, 20, 60);
    sw.enqueue(job);
    memory.hold_reads(sw.desc_slot(0, job.index), 64);
    sw.doorbell(0);
    start = axil.cycle;
    while (memory.held_reads == 0 && axil.cycle - start < 5000) @(posedge clk);
    if (memory.held_reads == 0) record_error("descriptor fetch of job 0 never issued");
    sw.enqueue(short_dna_job(0, 0, 20, 60));
    sw.doorbell(0);
    sw.enqueue(short_dna_job(0, 0, 20, 60));
    sw.doorbell(0);
    sw.doorbell(0);
    sw.submit(short_dna_job(1, 0, 20, 60));
    repeat (600) @(posedge clk);
    sw.bus.read(queue_reg(0, `RDS_QREG_CPL_PROD), value);
    if (value[15:0] != 16'd0)
      record_error($sformatf("queue 0 CPL_PROD %0d while its first job's descriptor is held",
                             value[15:0]));
    sw.note_progress();
    memory.release_held_reads();
    sw.drain("held fetch");

    // Second doorbell at every offset from the first
    $display("tb_top: doorbell pairs at offsets 0 to %0d", steps - 1);
    for (int gap = 0; gap < steps; gap++) begin
      sw.enqueue(short_dna_job(0, 0, 10, 40));
      sw.doorbell(0);
      repeat (gap) @(posedge clk);
      sw.enqueue(short_dna_job(0, 0, 10, 40));
      sw.doorbell(0);
      if (gap % 4 == 3) sw.drain($sformatf("offset %0d", gap));
    end
    sw.drain("doorbell pairs");
    sw.stop_pollers();
    sw.check_statistics("doorbell race");
  endtask

  // Reset in mid-traffic, with a doorbell and a read in the first cycle after it
  task automatic reset_with_access(int length, int bell_queue, int bell_count);
    sw.bus.idle();
    @(posedge clk);
    axil.rst_n <= 1'b0;

    // Write the rung descriptors while rst_n is low, so that they are in their
    // slots before DESC_PROD moves. Their expectations wait for the publish.
    sw.forget_jobs();
    for (int k = 0; k < bell_count; k++) sw.enqueue(short_dna_job(bell_queue, 0, 10, 60), 1'b1);
    repeat (length) @(posedge clk);

    // Ring and read in the first cycle with rst_n high
    axil.rst_n <= 1'b1;
    axil.awaddr <= queue_reg(bell_queue, `RDS_QREG_DESC_PROD);
    axil.wdata <= 32'(bell_count);
    axil.awvalid <= 1'b1;
    axil.wvalid <= 1'b1;
    axil.araddr <= `RDS_REG_ID;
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
    if (!axil.rvalid || axil.rdata != `RDS_ID_VALUE)
      record_error($sformatf("first-cycle read of ID returned valid %0d data 0x%08h",
                             axil.rvalid, axil.rdata));
    @(posedge clk);
    $display("tb_top: doorbell of queue %0d to %0d in the first cycle after reset", bell_queue,
             bell_count);
  endtask

  // Reset values, with DESC_PROD of the queue rung after the reset
  task automatic check_reset_values(int bell_queue, int bell_count);
    sw.bus.check(`RDS_REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL");
    sw.bus.check(`RDS_REG_STATUS, 32'hF1, 32'h1, "STATUS");
    sw.bus.check(`RDS_REG_PARTITION, 32'h7, 32'h0, "PARTITION");
    sw.bus.check(`RDS_REG_PART_STATUS, 32'h307, 32'h0, "PART_STATUS");
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1FFFF, 32'h0, "IRQ_STATUS");
    for (int a = 0; a < ARRAYS; a++) begin
      sw.bus.check(`RDS_REG_STAT_BUSY + 16'(4 * a), 32'hFFFF_FFFF, 32'h0, "STAT_BUSY");
      sw.bus.check(`RDS_REG_STAT_CELLS + 16'(4 * a), 32'hFFFF_FFFF, 32'h0, "STAT_CELLS");
    end
    sw.bus.check(`RDS_REG_STAT_JOBS, 32'hFFFF_FFFF, 32'h0, "STAT_JOBS");
    sw.bus.check(`RDS_REG_STAT_PUBLISH_REJECTS, 32'hFFFF_FFFF, 32'h0, "STAT_PUBLISH_REJECTS");
    sw.bus.check(`RDS_REG_STAT_IGNORED, 32'hFFFF_FFFF, 32'h0, "STAT_IGNORED");
    sw.bus.check(`RDS_REG_STAT_TRAPS, 32'hFFFF_FFFF, 32'h0, "STAT_TRAPS");
    sw.bus.check(`RDS_REG_STAT_SCREENED, 32'hFFFF_FFFF, 32'h0, "STAT_SCREENED");
    sw.bus.check(`RDS_REG_STAT_FILTERED, 32'hFFFF_FFFF, 32'h0, "STAT_FILTERED");
    for (int s = 0; s < SETS; s++)
    sw.bus.check(`RDS_REG_SET_STATUS + 16'(4 * s), 32'h3FF, 32'h0, "SET_STATUS");
    for (int q = 0; q < QUEUES; q++) begin
      sw.bus.check(queue_reg(q, `RDS_QREG_DESC_BASE_LO), 32'hFFFF_FFFF, 32'h0, "DESC_BASE_LO");
      sw.bus.check(queue_reg(q, `RDS_QREG_RING_SIZE), 32'hF0F, 32'h0, "RING_SIZE");
      sw.bus.check(queue_reg(q, `RDS_QREG_DESC_PROD), 32'hFFFF, q == bell_queue ? bell_count : 0,
                   "DESC_PROD");
      sw.bus.check(queue_reg(q, `RDS_QREG_FETCH), 32'hFFFF_FFFF, 32'h0, "FETCH");
      sw.bus.check(queue_reg(q, `RDS_QREG_CPL_PROD), 32'hFFFF, 32'h0, "CPL_PROD");
      sw.bus.check(queue_reg(q, `RDS_QREG_CPL_CONS), 32'hFFFF, 32'h0, "CPL_CONS");
      sw.bus.check(queue_reg(q, `RDS_QREG_CTRL), 32'hF, 32'h0, "queue CTRL");
      sw.bus.check(queue_reg(q, `RDS_QREG_STATUS), 32'h1F7, 32'h0, "queue STATUS");
      sw.bus.check(queue_reg(q, `RDS_QREG_STEER), 32'h3, q % ARRAYS, "STEER");
      sw.bus.check(queue_reg(q, `RDS_QREG_COALESCE), 32'hFFFF_FFFF, 32'h1, "COALESCE");
    end
  endtask

  task automatic test_reset_mid();
    int count = jobs_wanted > 0 ? jobs_wanted : 4;
    int lengths[2] = '{1, 3};
    int bell_queue = -1;
    sw.bring_up();
    for (int round = 0; round < 3; round++) begin
      int wait_cycles = rng.range(200, 1200);
      int bell_count = rng.range(1, 4);
      publish_standard_sets();

      // The jobs rung after the last reset run once their queue is enabled
      if (bell_queue >= 0)
        for (int k = 0; k < sw.pending[bell_queue].size(); k++)
        sw.expect_job(sw.pending[bell_queue][k]);
      for (int q = 0; q < 8; q++) sw.queue_setup(q, 3, 2, q % ARRAYS);
      sw.start_pollers();

      // Finish the rung jobs before the next doorbell, which would fetch them too
      if (sw.jobs_outstanding > 0) begin
        sw.watchdog_on = 1'b1;
        sw.note_progress();
        sw.drain("jobs rung in the first cycle after reset");
      end
      start_submitters(0, 7, count, 150, 50);
      if (round == 2) begin
        wait_submitters();
        sw.drain("after the last reset");
        sw.stop_pollers();
        sw.check_statistics("after the last reset");
        break;
      end

      // Stop the software, leaving the block busy
      while (sw.jobs_outstanding < 8 && submitters_alive > 0) @(posedge clk);
      repeat (wait_cycles) @(posedge clk);
      submit_stop = 1'b1;
      wait_submitters();
      sw.stop_pollers();
      $display("tb_top: reset of %0d cycles with %0d jobs outstanding, cycle %0d", lengths[round],
               sw.jobs_outstanding, axil.cycle);
      if (sw.jobs_outstanding == 0) record_error("no job in flight at the reset");
      sw.watchdog_on = 1'b0;
      bell_queue = rng.below(8);
      reset_with_access(lengths[round], bell_queue, bell_count);
      check_reset_values(bell_queue, bell_count);
      sw.bus.write(`RDS_REG_CTRL, 32'h1);
    end
  endtask

  // Traceback depth from the CONFIG read of bring-up, taken at the register port. A read of
  // its own would shift the memory model's random ready pattern and change the random run.
  int config_depth = 0;
  logic [15:0] config_read_addr = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axil.rvalid && axil.rready && config_read_addr == `RDS_REG_CONFIG)
        config_depth = 1 << axil.rdata[`RDS_CONFIG_TB_DEPTH_LOG2];
      if (axil.arvalid && axil.arready) config_read_addr = axil.araddr;
    end
  end

  // Random jobs over 16 queues and 4 arrays
  task automatic test_random_16q();
    int count = jobs_wanted > 0 ? jobs_wanted : 6;
    int longest = max_len > 0 ? max_len : 300;
    sw.bring_up();

    // Keep traceback jobs within the store, so that none traps with TB_DEPTH
    if (tb_percent > 0) begin
      if (config_depth == 0) record_error("no CONFIG read seen at bring-up");
      else if (longest > config_depth / 2) begin
        longest = config_depth / 2;
        $display("tb_top: sequences of at most %0d residues, so that every job fits the store",
                 longest);
      end
    end
    publish_standard_sets();
    for (int q = 0; q < QUEUES; q++) sw.queue_setup(q, rng.range(2, 5), rng.range(1, 4), q % ARRAYS);
    sw.start_pollers();
    start_submitters(0, QUEUES - 1, count, longest, 400);
    wait_submitters();
    sw.drain("16 queues");
    sw.stop_pollers();
    sw.check_statistics("16 queues");
  endtask

  // Utilization load: DNA extension jobs on four queues, one per array
  task automatic test_util(int count);
    localparam int TARGET_PERCENT = 85;
    int per_queue = (count + ARRAYS - 1) / ARRAYS;
    int ring_log2 = $clog2(per_queue < 2 ? 2 : per_queue);
    longint window_start = 0;
    longint window_end = -1;
    longint run_start = -1;
    longint run_end = 0;
    real useful_window = 0.0;
    real useful_total = 0.0;
    real window_share;
    real run_share;
    string window_verdict;
    logic [31:0] busy;
    sw.bring_up();
    sw.stage(sw.dna_set());
    sw.publish(0);
    for (int q = 0; q < ARRAYS; q++) sw.queue_setup(q, ring_log2, ring_log2, q);

    // Build every job before the first doorbell
    $display("tb_top: building %0d DNA extension jobs", count);
    for (int k = 0; k < count; k++) begin
      int query[];
      int target[];
      int m = rng.range(1000, 6000);
      int low;
      int high;
      job_item job;
      random_sequence(rng, 0, m, query);
      mutate(rng, 0, 10, query, target);
      low = m - m / 10;
      high = m + m / 10;
      if (target.size() > high) target = new[high] (target);
      if (target.size() < low) begin
        int grown = target.size();
        target = new[low] (target);
        for (int j = grown; j < low; j++) target[j] = rng.below(4);
      end
      job = sw.make_job(k % ARRAYS, $sformatf("util_%0d", k), `RDS_MODE_EXTEND, 0, 0, query,
                     target);
      job.bonus = 10;
      sw.enqueue(job);
    end
    for (int q = 0; q < ARRAYS; q++) sw.doorbell(q);
    sw.poll_gap = 64;
    sw.start_pollers();
    sw.drain("utilization load");
    sw.stop_pollers();
    sw.check_statistics("utilization load");

    // Window in which every array has a job waiting or running
    for (int q = 0; q < ARRAYS; q++) begin
      longint last = sw.finished[q][sw.finished[q].size()-1].done_cycle;
      if (sw.first_doorbell[q] > window_start) window_start = sw.first_doorbell[q];
      if (run_start < 0 || sw.first_doorbell[q] < run_start) run_start = sw.first_doorbell[q];
      if (window_end < 0 || last < window_end) window_end = last;
      if (last > run_end) run_end = last;
    end

    // Spread each job's cells over the time since the previous completion on its array
    for (int q = 0; q < ARRAYS; q++) begin
      longint begin_cycle = sw.first_doorbell[q];
      for (int k = 0; k < sw.finished[q].size(); k++) begin
        longint end_cycle = sw.finished[q][k].done_cycle;
        real cells = real'(cpl_field(sw.finished[q][k].expect_record, CPL_CELLS));
        longint low = begin_cycle > window_start ? begin_cycle : window_start;
        longint high = end_cycle < window_end ? end_cycle : window_end;
        useful_total += cells;
        if (end_cycle > begin_cycle && high > low)
          useful_window += cells * real'(high - low) / real'(end_cycle - begin_cycle);
        begin_cycle = end_cycle;
      end
    end
    window_share = 100.0 * useful_window / (real'(ARRAYS * PES) * real'(window_end - window_start));
    run_share = 100.0 * useful_total / (real'(ARRAYS * PES) * real'(run_end - run_start));

    for (int a = 0; a < ARRAYS; a++) begin
      sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * a), busy);
      $display("tb_top: array %0d: %0d jobs, STAT_BUSY %0d cycles", a, sw.finished[a].size(),
               busy);
    end
    window_verdict = window_share >= TARGET_PERCENT ? "PASS" : "FAIL";
    $display("tb_top: utilization window cycles %0d to %0d: %.1f%% (target %0d%%) %s",
             window_start, window_end, window_share, TARGET_PERCENT, window_verdict);
    // Report the whole run without a verdict, because the target judges the window
    $display("tb_top: utilization whole run cycles %0d to %0d: %.1f%% (not judged)", run_start,
             run_end, run_share);
    if (window_share < TARGET_PERCENT)
      record_error($sformatf("utilization %.1f%% below the target of %0d%%", window_share,
                             TARGET_PERCENT));
  endtask
