// Residue drop and short reset tests

  // Residue FIFO watch
  // The drop tests watch the bound checkers of the feeders' residue FIFOs, because the ports
  // cannot show a pop that meets the drop of a cut job's number. FIFO 2 * f is the query FIFO
  // of feeder f and 2 * f + 1 its target FIFO.
  localparam int RESIDUE_FIFOS = 2 * ARRAYS;

  typedef struct {
    bit pop;
    bit push;
    bit valid;
    int count;
    logic [31:0] drop;
    int head;
  } fifo_view_t;

  function automatic fifo_view_t fifo_view(bit pop, bit push, bit valid, int count,
                                           logic [31:0] drop, int head);
    fifo_view_t view;
    view.pop = pop;
    view.push = push;
    view.valid = valid;
    view.count = count;
    view.drop = drop;
    view.head = head;
    return view;
  endfunction

`define TB_FIFO_VIEW(path) fifo_view(path.pop_i, path.push_i, path.valid_o, int'(path.count_o), \
    32'(path.drop_i), int'(path.head_mark))

  bit fifo_watch_on = 1'b0;
  fifo_view_t fifo_last[RESIDUE_FIFOS];
  bit fifo_meet[RESIDUE_FIFOS];
  int fifo_meets = 0;
  int fifo_hits = 0;
  longint handover_pops[RESIDUE_FIFOS][$];
  longint drop_cycles[RESIDUE_FIFOS][$];

  function automatic string fifo_name(int k);
    if (k % 2) return $sformatf("feeder %0d target FIFO", k / 2);
    return $sformatf("feeder %0d query FIFO", k / 2);
  endfunction

  // A pop meets a drop when another job's number is in the drop and entries wait behind the
  // head. It is a hit when, in the next cycle, the head carries a number of that drop, or more
  // entries have gone than the pop and a push in that cycle account for. A number can stay in
  // the drop for many cycles, so the cycle in which it joins is kept to time the sweeps.
  logic [31:0] fifo_dropped[RESIDUE_FIFOS];

  function automatic void watch_fifo(int k, fifo_view_t now);
    fifo_view_t last = fifo_last[k];
    logic [31:0] others = now.drop & ~(32'h1 << now.head);
    int extra;
    bit left;
    string outcome;
    if (fifo_meet[k]) begin
      extra = last.count - 1 + int'(last.push) - now.count;
      left = now.valid && fifo_dropped[k][now.head];
      if (left || extra > int'(last.push)) begin
        fifo_hits++;
        if (left) outcome = $sformatf("dropped mark %0d left at the head", now.head);
        else outcome = "no dropped mark left";
        $display("tb_top: %s: pop of mark %0d met the drop of 0x%08h at cycle %0d, %0d entries dropped behind the head, %s",
                 fifo_name(k), last.head, fifo_dropped[k], axil.cycle - 1, extra, outcome);
      end
    end
    if (last.pop && last.count >= 2 && now.valid && now.head != last.head)
      handover_pops[k].push_back(axil.cycle - 1);
    if ((now.drop & ~last.drop) != '0) drop_cycles[k].push_back(axil.cycle);
    fifo_meet[k] = now.pop && others != '0 && now.count >= 2;
    fifo_dropped[k] = others;
    if (fifo_meet[k]) fifo_meets++;
    fifo_last[k] = now;
  endfunction

  // The watches read the bound checkers, which a netlist lacks
`ifndef RDS_GATE_LEVEL
  always @(posedge clk) begin
    if (fifo_watch_on && rst_n) begin
      watch_fifo(0, `TB_FIFO_VIEW(dut.g_feeder[0].u_feeder.u_residues.u_query.u_rds_fifo_chk));
      watch_fifo(1, `TB_FIFO_VIEW(dut.g_feeder[0].u_feeder.u_residues.u_target.u_rds_fifo_chk));
      watch_fifo(2, `TB_FIFO_VIEW(dut.g_feeder[1].u_feeder.u_residues.u_query.u_rds_fifo_chk));
      watch_fifo(3, `TB_FIFO_VIEW(dut.g_feeder[1].u_feeder.u_residues.u_target.u_rds_fifo_chk));
      watch_fifo(4, `TB_FIFO_VIEW(dut.g_feeder[2].u_feeder.u_residues.u_query.u_rds_fifo_chk));
      watch_fifo(5, `TB_FIFO_VIEW(dut.g_feeder[2].u_feeder.u_residues.u_target.u_rds_fifo_chk));
      watch_fifo(6, `TB_FIFO_VIEW(dut.g_feeder[3].u_feeder.u_residues.u_query.u_rds_fifo_chk));
      watch_fifo(7, `TB_FIFO_VIEW(dut.g_feeder[3].u_feeder.u_residues.u_target.u_rds_fifo_chk));
    end
  end
`endif

`undef TB_FIFO_VIEW

  function automatic void clear_fifo_notes();
    for (int k = 0; k < RESIDUE_FIFOS; k++) begin
      handover_pops[k].delete();
      drop_cycles[k].delete();
    end
  endfunction

  // First handover pop of feeder 0's target FIFO, or else its query FIFO, from a cycle
  function automatic longint first_handover(longint since);
    for (int k = 1; k >= 0; k--)
    for (int n = 0; n < handover_pops[k].size(); n++)
    if (handover_pops[k][n] >= since) return handover_pops[k][n];
    return -1;
  endfunction

  function automatic void show_fifo_notes(longint reference);
    string text = "";
    for (int k = 0; k < 2; k++) begin
      text = {text, " ", fifo_name(k), " handovers"};
      for (int n = 0; n < handover_pops[k].size(); n++)
      text = {text, $sformatf(" %0d", handover_pops[k][n] - reference)};
      text = {text, ", drops"};
      for (int n = 0; n < drop_cycles[k].size(); n++)
      text = {text, $sformatf(" %0d", drop_cycles[k][n] - reference)};
    end
    $display("tb_top: from cycle %0d:%s", reference, text);
  endfunction

  function automatic longint first_drop(longint since);
    longint first = -1;
    for (int k = 0; k < 2; k++)
    for (int n = 0; n < drop_cycles[k].size(); n++)
    if (drop_cycles[k][n] >= since && (first < 0 || drop_cycles[k][n] < first))
      first = drop_cycles[k][n];
    return first;
  endfunction

  // Read latency of 10 to 60 cycles, one burst in five 150 cycles later
  bit random_latency = 1'b0;
  rng_t latency_rng = new(1);

  always @(negedge clk) begin
    if (random_latency)
      memory_model.read_latency = latency_rng.range(10, 60) + (latency_rng.chance(20) ? 150 : 0);
  end

  // Restart the memory timing, so that every step with one memory seed runs alike
  function automatic void reseed_memory(string name);
    memory_model.rng.state = seed_of({name, "_ready"});
    latency_rng.state = seed_of(name);
  endfunction

  function automatic job_item copy_job(job_item original);
    job_item copy = new original;
    copy.expect_ready = 1'b0;
    copy.doorbell_cycle = 0;
    copy.done_cycle = 0;
    return copy;
  endfunction

  // Judge the sweep
  function automatic void judge_drop_sweep(string label, int steps);
    $display("tb_top: %s: %0d steps, %0d pops met a drop, %0d hits", label, steps, fifo_meets,
             fifo_hits);
    if (fifo_hits == 0)
      record_error($sformatf("%s: no step popped the head in the cycle of a drop behind it",
                             label));
  endfunction

  // Partition change while a screened job waits behind a running job of another queue
  task automatic drop_reconf_step(job_item running, job_item waiting, int offset,
                                  string memory_seed, output longint reference,
                                  output longint written);
    job_item first = copy_job(running);
    job_item second = copy_job(waiting);
    logic [31:0] value;
    bit met;
    reseed_memory(memory_seed);
    clear_fifo_notes();
    sw.submit(first);
    sw.submit(second);
    reference = second.doorbell_cycle;
    written = -1;

    // Write the change at the step's offset, then return to 4x64 once it is in force
    if (offset >= 0) begin
      sw.bus.start_in(reference + offset);
      sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, `RDS_PART_128_64_64}, written);
      sw.bus.poll(`RDS_REG_PART_STATUS, 32'h107, `RDS_PART_128_64_64, 20000, met, value);
      if (!met) record_error($sformatf("128+64+64 not in force: PART_STATUS 0x%03h", value));
      sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
      set_partition(`RDS_PART_4X64);
    end
    sw.drain($sformatf("change %0d cycles after the doorbell, memory %s",
                       written < 0 ? -1 : written - reference, memory_seed));
    show_fifo_notes(reference);
  endtask

  task automatic drop_pop_reconf();
    int seeds = jobs_wanted > 0 ? jobs_wanted : 3;
    int width = 6;
    int steps = 0;
    longint reference;
    longint written;
    longint pop_at;
    longint latency = -1;
    int offset;
    string memory_seed;
    job_item running;
    job_item waiting;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 0);
    sw.start_pollers();
    running = paired_job(0, "running", `RDS_MODE_GLOBAL, 0, 200, 200, 8);
    waiting = sw.screened_pair(1, "screened", 0, 120, 118, 1'b1, 60);
    random_latency = 1'b1;
    fifo_watch_on = 1'b1;

    // Find the handover pop without a change, then sweep the write across it
    for (int s = 0; s < seeds; s++) begin
      memory_seed = $sformatf("seed_drop_reconf_memory_%0d", s);
      drop_reconf_step(running, waiting, -1, memory_seed, reference, written);
      steps++;
      pop_at = first_handover(reference);
      $display("tb_top: memory %s: handover pop %0d cycles after the doorbell", memory_seed,
               pop_at < 0 ? -1 : pop_at - reference);
      if (pop_at < 0) continue;
      pop_at -= reference;

      // Drop latency, from a write well ahead of the pop
      if (latency < 0) begin
        drop_reconf_step(running, waiting, int'(pop_at) - 100, memory_seed, reference,
                         written);
        steps++;
        if (first_drop(written) >= 0) latency = first_drop(written) - written;
        $display("tb_top: first drop %0d cycles after the PARTITION write", latency);
        if (latency < 0) begin
          record_error("the change dropped no job number in feeder 0");
          break;
        end
      end
      for (int delta = -width; delta <= width; delta++) begin
        offset = int'(pop_at - latency) + delta;
        if (offset < 0) continue;
        drop_reconf_step(running, waiting, offset, memory_seed, reference, written);
        steps++;
      end
    end
    random_latency = 1'b0;
    sw.stop_pollers();
    sw.check_statistics("drop during a partition change");
    judge_drop_sweep("partition change", steps);
  endtask

  // RESULT_OVF of a walking job squashes its queue's younger job, which waits behind a job of
  // another queue whose reads are released at the step's offset. The walking job's buffer is
  // short by the step's count of records, or holds them all for none.
  task automatic drop_overflow_step(job_item walker, int records, int shortage,
                                    job_item running, job_item younger, int offset,
                                    output longint reference, output longint released);
    job_item first = copy_job(walker);
    job_item other = copy_job(running);
    job_item behind = copy_job(younger);
    reseed_memory("seed_drop_overflow_memory");
    clear_fifo_notes();
    memory.fill(first.result_base, 4 * records, GUARD_BYTE);
    first.result_size = 4 * (records - shortage);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(first);
    sw.doorbell(0);
    reference = first.doorbell_cycle;
    wait_descriptor(first, reference, 5000, "walking job");
    hold_sequences(other);
    sw.submit(other);
    wait_descriptor(other, reference, 5000, "job of queue 1");
    sw.enqueue(behind);
    sw.doorbell(0);
    sw.bus.start_in(reference + offset);
    memory.release_held_reads();
    released = axil.cycle;
    if (shortage > 0) begin
      if (cpl_field(first.expect_record, CPL_CAUSE) != `RDS_CAUSE_RESULT_OVF)
        record_error($sformatf("model gives cause %0d for %s, not RESULT_OVF",
                               cpl_field(first.expect_record, CPL_CAUSE), first.describe()));
      expect_trap_halt(first, 20000);
      sw.add_traceback(first, 4 * records);
      sw.write_descriptor(first);
      resume_trapped(first);
    end
    sw.poll_pause[0] = 1'b0;
    sw.drain($sformatf("reads released %0d cycles after the doorbell, buffer %0d records short",
                       released - reference, shortage));
    show_fifo_notes(reference);
  endtask

  task automatic drop_pop_overflow();
    int width = jobs_wanted > 0 ? jobs_wanted : 5;
    int steps = 0;
    int depth;
    int records;
    longint reference;
    longint released;
    longint trap_at;
    longint pop_after;
    job_item walker;
    job_item running;
    job_item younger;
    sw.bring_up();
    read_depth(depth);
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 0);
    for (int q = 0; q < 2; q++) sw.bus.write(queue_reg(q, `RDS_QREG_COALESCE), 32'h0);
    sw.start_pollers();
    walker = stored_job(depth, 0, "overflow", `RDS_MODE_GLOBAL, 0, 300, 320, 8);
    records = full_record_count(walker);
    sw.add_traceback(walker, 4 * records);
    running = paired_job(1, "running", `RDS_MODE_GLOBAL, 0, 200, 200, 8);
    younger = sw.screened_pair(0, "younger", 0, 120, 118, 1'b1, 60);
    fifo_watch_on = 1'b1;

    // Trap and its drop, with the other job released early
    drop_overflow_step(walker, records, 1, running, younger, 100, reference, released);
    steps++;
    trap_at = first_drop(reference);
    if (trap_at >= 0) trap_at -= reference;
    $display("tb_top: trap drop %0d cycles after the doorbell", trap_at);
    if (trap_at < 0) record_error("the trap dropped no job number in feeder 0");

    // Handover pop without the trap, from a release late enough that the running job starts
    // on its reads, which a release before the older job's forward pass has ended does not
    // give. The first handover 200 cycles or more after the release is the one from the running
    // job to the younger job, because the running job takes longer than that.
    if (trap_at >= 0) begin
      drop_overflow_step(walker, records, 0, running, younger, int'(trap_at) - 300, reference,
                         released);
      steps++;
      pop_after = first_handover(released + 200);
      if (pop_after >= 0) pop_after -= released;
      $display("tb_top: handover pop %0d cycles after the release", pop_after);
      if (pop_after < 0) record_error("no handover pop in feeder 0 without the trap");
    end

    // Sweep the release across the trap, with the trap moved a little by the buffer size,
    // because the running job's pops do not move by exactly a cycle with each release cycle
    if (trap_at >= 0 && pop_after >= 0)
      for (int shortage = 1; shortage <= 4; shortage++) begin
        if (shortage > 1) begin
          drop_overflow_step(walker, records, shortage, running, younger, 100, reference,
                             released);
          steps++;
          trap_at = first_drop(reference);
          if (trap_at < 0) continue;
          trap_at -= reference;
          $display("tb_top: trap drop %0d cycles after the doorbell, buffer %0d records short",
                   trap_at, shortage);
        end
        for (int delta = -width; delta <= width; delta++) begin
          drop_overflow_step(walker, records, shortage, running, younger,
                             int'(trap_at - pop_after) + delta, reference, released);
          steps++;
        end
      end
    sw.stop_pollers();
    check_statistics_extra("drop after RESULT_OVF", 0);
    judge_drop_sweep("RESULT_OVF", steps);
  endtask

  // A failed completion record squashes its queue's younger job, which waits behind a job of
  // another queue. The held response is released at the step's offset.
  task automatic drop_write_error_step(job_item failing, bit fails, job_item running,
                                       job_item younger, int offset, inout longint extra_cells,
                                       output longint reference, output longint released);
    job_item first = copy_job(failing);
    job_item other = copy_job(running);
    job_item behind = copy_job(younger);
    longint unsigned slot;
    reseed_memory("seed_drop_write_error_memory");
    clear_fifo_notes();
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(first);
    slot = sw.cpl_slot(0, first.seq);
    memory.hold_write_responses(slot, 64);
    if (fails) memory.add_write_error(slot, 64);
    sw.doorbell(0);
    wait_descriptor(first, first.doorbell_cycle, 5000, "failing job");
    sw.submit(other);
    reference = other.doorbell_cycle;
    wait_descriptor(other, reference, 5000, "job of queue 1");
    sw.enqueue(behind);
    sw.doorbell(0);

    // Without the failure, hold until the handover pop has been seen
    if (offset >= 0) sw.bus.start_in(reference + offset);
    else
      while (first_handover(reference) < 0 && axil.cycle - reference < 5000) @(posedge clk);
    memory.release_write_responses();
    released = axil.cycle;
    if (fails) begin
      extra_cells += cpl_field(first.expect_record, CPL_CELLS);
      expect_record_failure(first);
      memory.clear_errors();
      clear_queue_irq(0);
      resume_failed(first);
    end
    sw.poll_pause[0] = 1'b0;
    sw.drain($sformatf("response released %0d cycles after the doorbell", released - reference));
    show_fifo_notes(reference);
  endtask

  task automatic drop_pop_write_error();
    int width = jobs_wanted > 0 ? jobs_wanted : 8;
    int steps = 0;
    longint extra_cells = 0;
    longint reference;
    longint released;
    longint pop_at;
    longint latency = -1;
    int offset;
    job_item failing;
    job_item running;
    job_item younger;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.start_pollers();
    failing = paired_job(0, "failing", `RDS_MODE_GLOBAL, 0, 60, 64, 8);

    // The running job holds a set of its own, so that the failed job's set is free at the halt
    running = paired_job(1, "running", `RDS_MODE_GLOBAL, 0, 200, 200, 8);
    running.set = 2;
    younger = sw.screened_pair(0, "younger", 0, 120, 118, 1'b1, 60);
    fifo_watch_on = 1'b1;

    // Handover pop with the response held and no failure
    drop_write_error_step(failing, 1'b0, running, younger, -1, extra_cells, reference, released);
    steps++;
    pop_at = first_handover(reference);
    if (pop_at >= 0) pop_at -= reference;
    $display("tb_top: handover pop %0d cycles after the doorbell", pop_at);
    if (pop_at < 0) record_error("no handover pop in feeder 0 with the response held");

    // Drop latency from a release ahead of the pop, with the younger job in its slot
    if (pop_at >= 0) begin
      drop_write_error_step(failing, 1'b1, running, younger, int'(pop_at) - 100, extra_cells,
                            reference, released);
      steps++;
      if (first_drop(released) >= 0) latency = first_drop(released) - released;
      $display("tb_top: first drop %0d cycles after the release", latency);
      if (latency < 0) record_error("the failed record dropped no job number in feeder 0");
    end
    if (latency >= 0)
      for (int delta = -width; delta <= width; delta++) begin
        offset = int'(pop_at - latency) + delta;
        if (offset < 0) continue;
        drop_write_error_step(failing, 1'b1, running, younger, offset, extra_cells, reference,
                              released);
        steps++;
      end
    sw.stop_pollers();
    check_statistics_extra("drop after AXI_WRITE", extra_cells);
    judge_drop_sweep("AXI_WRITE", steps);
  endtask

  task automatic test_drop_pop();
    string which = "reconf";
`ifdef RDS_GATE_LEVEL
    report.fail("the residue FIFO watch needs the feeders' names, which a netlist lacks");
`endif
    void'($value$plusargs("drop_case=%s", which));
    case (which)
      "reconf": drop_pop_reconf();
      "overflow": drop_pop_overflow();
      "write_error": drop_pop_write_error();
      default: report.fail({"unknown drop case ", which});
    endcase
  endtask

  // Prefilter watch
  // The short reset test watches the handshakes of the four prefilters at their bound checkers,
  // because the ports cannot show a transfer inside a feeder.
  bit prefilter_watch_on = 1'b0;
  int prefilter_reset_transfers = 0;

  function automatic void watch_prefilter(int array, bit start, bit long_take, bit short_take,
                                          bit verdict);
    if (!prefilter_watch_on || rst_n) return;
    if (start || long_take || short_take || verdict) begin
      prefilter_reset_transfers++;
      record_error($sformatf("prefilter of array %0d moved in reset at cycle %0d: start %0d, long %0d, short %0d, verdict %0d",
                             array, axil.cycle, start, long_take, short_take, verdict));
    end
  endfunction

`define TB_PREFILTER(array) dut.g_feeder[array].u_feeder.u_screen.u_prefilter.u_rds_prefilter_chk
`define TB_PREFILTER_WATCH(array) watch_prefilter(array, \
    `TB_PREFILTER(array).start_valid_i && `TB_PREFILTER(array).start_ready_o, \
    `TB_PREFILTER(array).long_valid_i && `TB_PREFILTER(array).long_ready_o, \
    `TB_PREFILTER(array).short_valid_i && `TB_PREFILTER(array).short_ready_o, \
    `TB_PREFILTER(array).verdict_valid_o && `TB_PREFILTER(array).verdict_ready_i)
`define TB_PREFILTER_MOVES(array) (`TB_PREFILTER(array).long_valid_i && \
    `TB_PREFILTER(array).long_ready_o || \
    `TB_PREFILTER(array).short_valid_i && `TB_PREFILTER(array).short_ready_o)

`ifndef RDS_GATE_LEVEL
  always @(posedge clk) begin
    `TB_PREFILTER_WATCH(0);
    `TB_PREFILTER_WATCH(1);
    `TB_PREFILTER_WATCH(2);
    `TB_PREFILTER_WATCH(3);
  end

  // Groups that want their streams, and groups whose streams move, in the cycle that ends
  function automatic logic [3:0] prefilters_wanting();
    return {`TB_PREFILTER(3).want_o, `TB_PREFILTER(2).want_o, `TB_PREFILTER(1).want_o,
            `TB_PREFILTER(0).want_o};
  endfunction

  function automatic logic [3:0] prefilters_moving();
    return {`TB_PREFILTER_MOVES(3), `TB_PREFILTER_MOVES(2), `TB_PREFILTER_MOVES(1),
            `TB_PREFILTER_MOVES(0)};
  endfunction

`else
  function automatic logic [3:0] prefilters_wanting();
    return 4'd0;
  endfunction

  function automatic logic [3:0] prefilters_moving();
    return 4'd0;
  endfunction
`endif

`undef TB_PREFILTER_MOVES
`undef TB_PREFILTER_WATCH
`undef TB_PREFILTER

  // Reset in a run of stream transfers, with a doorbell and a read in the first cycle after it
  task automatic reset_on_transfer(int length, int bell_queue, int bell_count);
    longint start = axil.cycle;
    int run = 0;
    logic [3:0] wanting;
    logic [3:0] moving;
    sw.bus.idle();

    // Enter reset right after two cycles of transfers with every group walking
    do begin
      @(posedge clk);
      wanting = prefilters_wanting();
      moving = prefilters_moving();
      run = (wanting == 4'hF && moving != 4'h0) ? run + 1 : 0;
    end while (run < 2 && axil.cycle - start < 20000);
    if (run < 2)
      record_error($sformatf("no run of transfers with every group walking, groups 0x%h want",
                             wanting));
    axil.rst_n <= 1'b0;
    $display("tb_top: reset of %0d cycles with %0d jobs outstanding, groups 0x%h moving, cycle %0d",
             length, sw.jobs_outstanding, moving, axil.cycle);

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

  // Short resets while every group walks long screened jobs
  task automatic test_screen_reset_short();
    int lengths[3] = '{1, 2, 3};
    int bell_queue = -1;
`ifdef RDS_GATE_LEVEL
    report.fail("the prefilter watch needs the feeders' names, which a netlist lacks");
`endif
    sw.bring_up();
    prefilter_watch_on = 1'b1;
    for (int round = 0; round <= 3; round++) begin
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
      if (round == 3) begin
        for (int q = 0; q < 4; q++) begin
          for (int k = 0; k < 4; k++) sw.enqueue(screen_mix_job(q, k, `RDS_BAND_64, 300));
          sw.doorbell(q);
        end
        sw.drain("after the last reset");
        sw.stop_pollers();
        sw.check_statistics("after the last reset");
        break;
      end

      // Two long related pairs a queue, each passing only at the end of its walk
      for (int q = 0; q < 4; q++) begin
        for (int k = 0; k < 2; k++) begin
          int m = rng.range(3000, 4000);
          int n = m + rng.range(-8, 8);
          sw.enqueue(sw.screened_pair(q, "long_walk", 0, m, n, 1'b1, length_gap(m, n) + m / 3));
        end
        sw.doorbell(q);
      end
      repeat (rng.range(200, 600)) @(posedge clk);
      sw.stop_pollers();
      sw.watchdog_on = 1'b0;
      bell_queue = rng.below(4);
      reset_on_transfer(lengths[round], bell_queue, bell_count);
      check_reset_values(bell_queue, bell_count);
      sw.bus.write(`RDS_REG_CTRL, 32'h1);
    end
    prefilter_watch_on = 1'b0;
    $display("tb_top: %0d prefilter transfers in reset", prefilter_reset_transfers);
    judge_model_doubts("short resets while screening");
  endtask
