// Record order and reads of filtered jobs

  // Completion record writes at the memory port, in address order of the write channel
  typedef struct {
    int queue;
    int seq;
    bit trapped;
    longint issued;
  } record_write_t;

  bit port_watch = 1'b0;
  record_write_t port_writes[$];
  int port_writes_filled = 0;
  int port_beat = 0;
  longint record_okay[longint];
  int order_breaks = 0;

  // Read beats served at the memory port, by beat address
  longint unsigned read_burst_addr[16];
  int read_burst_sent[16];
  int served_beats[longint unsigned];

  function automatic longint record_key(int queue_id, int seq);
    return longint'(queue_id) * 65536 + longint'(seq);
  endfunction

  // Queue whose completion ring holds the address, or -1
  function automatic int ring_queue(longint unsigned addr);
    if (addr < CPL_RING_BASE || addr >= CPL_RING_BASE + RING_STRIDE * QUEUES) return -1;
    return int'((addr - CPL_RING_BASE) / RING_STRIDE);
  endfunction

  // A non-trap record may leave only after the record before it has returned OKAY
  function automatic void check_record_order(record_write_t note);
    int previous = (note.seq + 65535) % 65536;
    longint key = record_key(note.queue, previous);
    string late = "has not returned OKAY";
    if (note.trapped || note.seq == 0) return;
    if (record_okay.exists(key) && record_okay[key] < note.issued) return;
    order_breaks++;
    if (record_okay.exists(key))
      late = $sformatf("returned OKAY only at cycle %0d", record_okay[key]);
    record_error($sformatf({"queue %0d record seq %0d issued on AW at cycle %0d while record seq ",
                            "%0d %s (Interface guide, Ordering rules)"}, note.queue, note.seq,
                           note.issued, previous, late));
  endfunction

  // Block variables here take no initializer, because a static one is set only once
  always @(posedge clk) begin
    record_write_t note;
    if (!rst_n) begin
      port_writes.delete();
      port_writes_filled = 0;
      port_beat = 0;
    end else if (port_watch) begin
      if (m_axi_awvalid && m_axi_awready) begin
        note.queue = ring_queue(m_axi_awaddr);
        note.seq = -1;
        note.trapped = 1'b0;
        note.issued = axil.cycle;
        port_writes.push_back(note);
      end

      // Take the record's identity from its first beat
      if (m_axi_wvalid && m_axi_wready && port_writes_filled < port_writes.size()) begin
        if (port_beat == 0 && port_writes[port_writes_filled].queue >= 0) begin
          port_writes[port_writes_filled].seq = int'(m_axi_wdata[`RDS_CPL_SEQ]);
          port_writes[port_writes_filled].trapped = m_axi_wdata[`RDS_CPL_TRAPPED];
          check_record_order(port_writes[port_writes_filled]);
        end
        port_beat++;
        if (m_axi_wlast) begin
          port_beat = 0;
          port_writes_filled++;
        end
      end

      // Responses come back in the order of the bursts
      if (m_axi_bvalid && m_axi_bready && port_writes.size() > 0) begin
        note = port_writes.pop_front();
        if (port_writes_filled > 0) port_writes_filled--;
        if (note.queue >= 0 && note.seq >= 0 && m_axi_bresp == OKAY)
          record_okay[record_key(note.queue, note.seq)] = axil.cycle;
      end
    end
  end

  always @(posedge clk) begin
    longint unsigned key;
    if (rst_n && port_watch) begin
      if (m_axi_rvalid && m_axi_rready) begin
        key = (read_burst_addr[m_axi_rid] >> 4) + longint'(read_burst_sent[m_axi_rid]);
        served_beats[key] = served_beats.exists(key) ? served_beats[key] + 1 : 1;
        read_burst_sent[m_axi_rid]++;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_addr[m_axi_arid] = m_axi_araddr;
        read_burst_sent[m_axi_arid] = 0;
      end
    end
  end

  function automatic int beats_served(longint unsigned addr, longint unsigned length);
    int count = 0;
    if (length == 0) return 0;
    for (longint unsigned key = addr >> 4; key <= (addr + length - 1) >> 4; key++)
    if (served_beats.exists(key)) count += served_beats[key];
    return count;
  endfunction

  // Poll a register until it reaches a value, and return the cycle after the read
  task automatic wait_register_at_least(logic [15:0] addr, logic [31:0] want, int limit,
                                        string what);
    logic [31:0] value;
    longint start = axil.cycle;
    forever begin
      sw.bus.read(addr, value);
      if (value >= want) return;
      if (axil.cycle - start > limit) begin
        record_error($sformatf("%s: register 0x%04h reads %0d after %0d cycles, %0d wanted", what,
                               addr, value, limit, want));
        return;
      end
    end
  endtask

  // Wait for one queue's jobs, and fail with its counters when a record never becomes visible
  task automatic drain_queue(int queue_id, int limit, string label);
    logic [31:0] producer;
    logic [31:0] fetch;
    logic [31:0] status;
    longint start = axil.cycle;
    while (sw.pending[queue_id].size() > 0 && axil.cycle - start < limit) @(posedge clk);
    if (sw.pending[queue_id].size() == 0) return;
    sw.bus.read(queue_reg(queue_id, `RDS_QREG_CPL_PROD), producer);
    sw.bus.read(queue_reg(queue_id, `RDS_QREG_FETCH), fetch);
    sw.bus.read(queue_reg(queue_id, `RDS_QREG_STATUS), status);
    sw.show_queues();
    report.fail($sformatf({"%s: record of queue %0d seq %0d not visible after %0d cycles, ",
                           "CPL_PROD %0d, FETCH.SEQ %0d, STATUS 0x%02h"}, label, queue_id,
                          sw.pending[queue_id][0].seq, limit, producer[15:0],
                          fetch[`RDS_FETCH_SEQ], status[7:0]));
  endtask

  // Filtered at once: D = 109 over LIMIT 78
  function automatic job_item order_at_once_job(int queue_id, string name, int width);
    job_item job = sw.screened_pair(queue_id, name, 0, 69, 178, 1'b0, 78);
    job.band = band_code(width);
    return job;
  endfunction

  // Enqueue a job with its record expected on the group of the new partition
  task automatic expect_on_new_group(job_item job, logic [2:0] code);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = partition_width(code, a);
    sw.enqueue(job);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = PES;
  endtask

  // One round: an older job of the queue runs on its 64-wide array, the change is written
  // offset cycles after its start (or after its forward pass for a traceback job), and a job
  // filtered at once follows it on the new group. Returns whether the filtered job was picked
  // while the older record had not returned.
  task automatic order_drain_round(string label, logic [2:0] code, int queue_id, bit walks,
                                   bit ring_before, int offset, output bit covered);
    int home_array = sw.home[queue_id];
    int new_width = partition_width(code, home_array);
    job_item older;
    job_item filtered;
    logic [31:0] busy_base;
    logic [31:0] value;
    longint accepted;
    longint in_force;
    longint picked;
    longint older_issued;
    longint older_done;
    longint filtered_issued;
    longint unsigned older_slot;
    longint unsigned filtered_slot;
    longint unsigned filtered_desc;
    bit met;
    string ringing = "rung after";
    string event_name = "start";
    string step;
    if (ring_before) ringing = "rung before";
    if (walks) event_name = "forward pass";
    step = $sformatf("%s, %s, write %0d cycles after the %s", label, ringing, offset, event_name);

    // Older 64-wide job, then the filtered job expected on the new group
    if (walks) begin
      older = paired_job(queue_id, "older_walk", `RDS_MODE_GLOBAL, 0, 240, 240, 8);
      sw.add_traceback(older);
    end else begin
      older = paired_job(queue_id, "older", `RDS_MODE_GLOBAL, 0, 320, 320, 8);
    end
    sw.enqueue(older);
    filtered = order_at_once_job(queue_id, "at_once_behind", new_width);
    if (ring_before) expect_on_new_group(filtered, code);
    older_slot = sw.cpl_slot(queue_id, older.seq);

    // Time the write from the older job's start or the end of its forward pass
    sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * home_array), busy_base);
    sw.doorbell(queue_id);
    wait_register_at_least(`RDS_REG_STAT_BUSY + 16'(4 * home_array),
                           busy_base + (walks ? older.m + older.n - 1 : 1), 8000, step);
    repeat (offset) @(posedge clk);
    sw.bus.write_at(`RDS_REG_PARTITION, {29'd0, code}, accepted);
    if (!ring_before) begin
      expect_on_new_group(filtered, code);
      sw.doorbell(queue_id);
    end
    filtered_slot = sw.cpl_slot(queue_id, filtered.seq);
    filtered_desc = sw.desc_slot(queue_id, filtered.index);
    if (!cpl_field(filtered.expect_record, CPL_FILTERED) ||
        cpl_field(filtered.expect_record, CPL_BOUND) != 109)
      record_error($sformatf("%s: the model gives %s, not filtered at once with B = 109", step,
                             screen_outcome(filtered.expect_record)));

    // The change takes effect once the older job has left its array
    sw.bus.poll(`RDS_REG_PART_STATUS, 32'h107, {29'd0, code}, 20000, met, value);
    in_force = axil.cycle;
    if (!met)
      record_error($sformatf("%s: %s not in force, PART_STATUS 0x%03h", step,
                             partition_name(code), value));
    sw.bus.write(`RDS_REG_IRQ_STATUS, RECONF_BIT);
    for (int a = 0; a < ARRAYS; a++) sw.group_width[a] = partition_width(code, a);
    drain_queue(queue_id, 10000, step);

    picked = memory.read_done.exists(filtered_desc) ? memory.read_done[filtered_desc] : -1;
    older_issued = memory.write_issued.exists(older_slot) ? memory.write_issued[older_slot] : -1;
    older_done = memory.write_done.exists(older_slot) ? memory.write_done[older_slot] : -1;
    filtered_issued = memory.write_issued.exists(filtered_slot) ?
        memory.write_issued[filtered_slot] : -1;
    covered = picked >= 0 && older_done >= 0 && picked < older_done;
    if (!covered) ringing = {ringing, ", picked after the older record"};
    $display("%s", $sformatf({"tb_top: %s: accepted at %0d, in force by %0d, filtered job picked ",
                              "at %0d, older record issued %0d and returned %0d, filtered record ",
                              "issued %0d (%s)"}, step, accepted, in_force, picked, older_issued,
                             older_done, filtered_issued, ringing));
    set_partition(`RDS_PART_4X64);
  endtask

  // Rounds at offsets a spacing apart, the filtered job rung before and after the write in turn.
  // In time means picked before the older record returned, which at least one round must reach.
  task automatic order_drain_sweep(string label, logic [2:0] code, int queue_id, bit walks,
                                   int steps, int first_offset, int spacing);
    int covered_count = 0;
    bit covered;
    for (int step = 0; step < steps; step++) begin
      order_drain_round(label, code, queue_id, walks, step % 2 == 1, first_offset + spacing * step,
                        covered);
      covered_count += covered;
    end
    $display("tb_top: %s: %0d of %0d rounds picked the filtered job in time", label,
             covered_count, steps);
    if (covered_count == 0)
      record_error($sformatf({"%s: no round picked the filtered job before the older record ",
                              "returned"}, label));
  endtask

  // Jobs filtered at once during a drain, behind an older job of the queue on an old group
  task automatic test_screen_order_drain();
    int steps = jobs_wanted > 0 ? jobs_wanted : 13;
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 1);
    sw.queue_setup(2, 4, 4, 2);
    sw.queue_setup(3, 4, 4, 3);
    port_watch = 1'b1;
    sw.start_pollers();

    // Sweep the write over the older job's run, 128+64+64 led by array 0
    order_drain_sweep("128+64+64, older job on array 1", `RDS_PART_128_64_64, 0, 1'b0, steps, 0,
                      40);

    // 2x128 led by array 2, and 1x256 led by array 0
    order_drain_sweep("2x128, older job on array 3", `RDS_PART_2X128, 3, 1'b0, 4, 20, 130);
    order_drain_sweep("1x256, older job on array 2", `RDS_PART_1X256, 2, 1'b0, 4, 20, 130);

    // Older traceback job still walking
    order_drain_sweep("128+64+64, older traceback job walking on array 1", `RDS_PART_128_64_64, 0,
                      1'b1, 4, 0, 30);

    sw.stop_pollers();
    $display("tb_top: %0d records issued out of order at the write port", order_breaks);
    sw.check_statistics("filtered jobs during drains");
    judge_model_doubts("filtered jobs during drains");
  endtask

  // Six jobs filtered at once on one queue, with or without running jobs between them.
  // Each sequence lies in a range of its own, so every beat served from it is counted.
  task automatic at_once_reads_round(string label, int queue_id, int width, bit read_errors,
                                     bit mixed);
    job_item filtered[$];
    int band = band_code(width);
    $display("tb_top: %s", label);
    for (int k = 0; k < 6; k++) begin
      job_item job;

      // Put a job that runs ahead of each filtered one, and one after the last
      if (mixed) begin
        if (k % 2 == 0)
          job = sw.screened_pair(queue_id, $sformatf("pass_%0d", k), k / 2 % 2, 200, 205, 1'b1,
                                 100);
        else job = related_job(queue_id, $sformatf("plain_%0d", k), rng.below(3), 0, 150, 250);
        job.band = band;
        sw.enqueue(job);
      end
      job = sw.screened_pair(queue_id, $sformatf("at_once_%0d", k), k % 2, 300, 60, 1'b0, 10);
      job.band = band;
      if (read_errors) begin
        memory.add_read_error(job.query_base, window_bytes(job.alphabet, job.query_window));
        memory.add_read_error(job.target_base, window_bytes(job.alphabet, job.target_window));
      end
      sw.enqueue(job);
      filtered.push_back(job);
    end
    if (mixed) begin
      job_item last = sw.screened_pair(queue_id, "pass_last", 0, 180, 176, 1'b1, 100);
      last.band = band;
      sw.enqueue(last);
    end
    sw.doorbell(queue_id);
    sw.drain(label);

    // Let any late burst return before the count
    repeat (300) @(posedge clk);
    foreach (filtered[k]) begin
      job_item job = filtered[k];
      int query_beats = beats_served(job.query_base, window_bytes(job.alphabet, job.query_window));
      int target_beats = beats_served(job.target_base,
                                      window_bytes(job.alphabet, job.target_window));
      int open_bursts = memory_model.open_reads(job.query_base,
                                                window_bytes(job.alphabet, job.query_window)) +
          memory_model.open_reads(job.target_base, window_bytes(job.alphabet, job.target_window));
      $display("tb_top: %s: job %0d seq %0d (%s) %s, %0d query and %0d target beats read", label,
               job.index, job.seq, job.describe(), screen_outcome(job.expect_record), query_beats,
               target_beats);
      if (!cpl_field(job.expect_record, CPL_FILTERED) ||
          cpl_field(job.expect_record, CPL_BOUND) != 240)
        record_error($sformatf("%s: the model gives job %0d %s, not filtered with B = 240", label,
                               job.index, screen_outcome(job.expect_record)));
      if (query_beats + target_beats + open_bursts > 0)
        report.mismatch(job, {"sequence beats read by a job filtered at once (Interface guide, ",
                              "Screening)"}, 0, query_beats + target_beats + open_bursts);
    end
    memory.clear_errors();
  endtask

  task automatic test_screen_at_once_reads();
    sw.bring_up();
    publish_standard_sets();
    sw.queue_setup(0, 5, 5, 0);
    port_watch = 1'b1;
    sw.start_pollers();

    at_once_reads_round("six filtered at once on 4x64", 0, 64, 1'b0, 1'b0);
    at_once_reads_round("six filtered at once with error responses on their windows", 0, 64,
                        1'b1, 1'b0);
    at_once_reads_round("six filtered at once between jobs that run", 0, 64, 1'b0, 1'b1);
    set_partition(`RDS_PART_2X128);
    at_once_reads_round("six filtered at once on the 128 group", 0, 128, 1'b0, 1'b0);
    set_partition(`RDS_PART_1X256);
    at_once_reads_round("six filtered at once on the 256 group", 0, 256, 1'b0, 1'b0);
    at_once_reads_round("six filtered at once between jobs that run on the 256 group", 0, 256,
                        1'b1, 1'b1);

    sw.stop_pollers();
    sw.check_statistics("jobs filtered at once");
    judge_model_doubts("jobs filtered at once");
  endtask
