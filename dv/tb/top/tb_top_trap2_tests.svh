// Trap latency, isolation, chained-group and flush tests

  import "DPI-C" function int rds_dpi_core_row_need(input int i);
  import "DPI-C" function int rds_dpi_core_col_need(input int j);

  localparam int TRAP_RECORD_LIMIT = 300;
  localparam int FLUSH_LIMIT = 21;
  localparam int FLUSH_PORT_LIMIT = 40;
  localparam int SQUASH_PORT_LIMIT = 64;

  // Read beats in watched ranges, STAT_BUSY reads and the rise of irq, by cycle
  typedef struct {
    longint unsigned addr;
    longint cycle;
    bit failed;
    bit last;
  } beat_note_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    longint issued;
    longint done;
  } read_burst_t;

  typedef struct {
    longint cycle;
    longint value;
  } busy_sample_t;

  beat_note_t beat_notes[$];
  read_burst_t read_bursts[$];
  int read_burst_of_id[16];
  longint unsigned watch_base[$];
  longint unsigned watch_end[$];
  longint unsigned burst_base_of_id[16];
  int beats_of_id[16];
  busy_sample_t busy_samples[$];
  int busy_array = 0;
  bit busy_sampling = 1'b0;
  int busy_samplers_alive = 0;
  logic [15:0] register_read_addr = '0;
  longint register_read_cycle = 0;
  longint irq_rise = -1;
  bit irq_armed = 1'b0;

  function automatic bit beat_watched(longint unsigned addr);
    foreach (watch_base[k]) if (addr + 16 > watch_base[k] && addr < watch_end[k]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit burst_watched(longint unsigned addr, int beats);
    foreach (watch_base[k]) if (addr + 16 * beats > watch_base[k] && addr < watch_end[k]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    beat_note_t note;
    read_burst_t burst;
    busy_sample_t sample;
    if (rst_n) begin
      if (m_axi_rvalid && m_axi_rready) begin
        note.addr = burst_base_of_id[m_axi_rid] + 16 * beats_of_id[m_axi_rid];
        note.cycle = axil.cycle;
        note.failed = (m_axi_rresp != OKAY);
        note.last = m_axi_rlast;
        beats_of_id[m_axi_rid]++;
        if (beat_watched(note.addr)) beat_notes.push_back(note);
        if (m_axi_rlast && read_burst_of_id[m_axi_rid] >= 0 &&
            read_burst_of_id[m_axi_rid] < read_bursts.size())
          read_bursts[read_burst_of_id[m_axi_rid]].done = axil.cycle;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        burst_base_of_id[m_axi_arid] = m_axi_araddr;
        beats_of_id[m_axi_arid] = 0;
        read_burst_of_id[m_axi_arid] = -1;
        if (burst_watched(m_axi_araddr, int'(m_axi_arlen) + 1)) begin
          burst.addr = m_axi_araddr;
          burst.beats = int'(m_axi_arlen) + 1;
          burst.issued = axil.cycle;
          burst.done = -1;
          read_burst_of_id[m_axi_arid] = read_bursts.size();
          read_bursts.push_back(burst);
        end
      end
      if (busy_sampling && axil.rvalid && axil.rready &&
          register_read_addr == `RDS_REG_STAT_BUSY + 16'(4 * busy_array)) begin
        sample.cycle = register_read_cycle;
        sample.value = longint'(axil.rdata);
        busy_samples.push_back(sample);
      end
      if (axil.arvalid && axil.arready) begin
        register_read_addr = axil.araddr;
        register_read_cycle = axil.cycle;
      end
      if (irq_armed && irq && irq_rise < 0) irq_rise = axil.cycle;
    end
  end

  // Watch the descriptor and sequence beats of a job
  function automatic void watch_job(job_item job);
    longint unsigned slot = sw.desc_slot(job.queue, job.index);
    watch_base.push_back(slot);
    watch_end.push_back(slot + 64);
    watch_base.push_back(job.query_base);
    watch_end.push_back(job.query_base + window_bytes(job.alphabet, job.query_window));
    watch_base.push_back(job.target_base);
    watch_end.push_back(job.target_base + window_bytes(job.alphabet, job.target_window));
  endfunction

  function automatic void unwatch_all();
    watch_base.delete();
    watch_end.delete();
    beat_notes.delete();
    read_bursts.delete();
    foreach (read_burst_of_id[k]) read_burst_of_id[k] = -1;
  endfunction

  // Read bursts of a job's sequences against one cycle: open across it, and issued after it
  function automatic void sequence_bursts(job_item job, longint cycle, output int open,
                                          output int later, output longint last_done);
    open = 0;
    later = 0;
    last_done = -1;
    foreach (read_bursts[k]) begin
      longint unsigned first = read_bursts[k].addr;
      longint unsigned last = first + 16 * read_bursts[k].beats;
      bit query = last > job.query_base &&
          first < job.query_base + window_bytes(job.alphabet, job.query_window);
      bit target = last > job.target_base &&
          first < job.target_base + window_bytes(job.alphabet, job.target_window);
      if (!query && !target) continue;
      if (read_bursts[k].issued < cycle && (read_bursts[k].done < 0 || read_bursts[k].done >= cycle))
        open++;
      if (read_bursts[k].issued >= cycle) later++;
      if (read_bursts[k].done > last_done) last_done = read_bursts[k].done;
    end
  endfunction

  // Cycle of the last descriptor beat of a job, or of the first beat holding an address
  function automatic longint descriptor_done(job_item job, longint since);
    longint unsigned slot = sw.desc_slot(job.queue, job.index);
    foreach (beat_notes[k])
    if (beat_notes[k].cycle >= since && beat_notes[k].last && beat_notes[k].addr >= slot &&
        beat_notes[k].addr < slot + 64)
      return beat_notes[k].cycle;
    return -1;
  endfunction

  function automatic longint beat_arrival(longint unsigned addr, longint since);
    foreach (beat_notes[k])
    if (beat_notes[k].cycle >= since && beat_notes[k].addr >> 4 == addr >> 4)
      return beat_notes[k].cycle;
    return -1;
  endfunction

  // Descriptor and first residues of a job all arrived, or -1
  function automatic longint first_residues_at(job_item job, longint since);
    longint descriptor = descriptor_done(job, since);
    longint query = beat_arrival(residue_address(job, 1'b1, 1), since);
    longint target = beat_arrival(residue_address(job, 1'b0, 1), since);
    if (descriptor < 0 || query < 0 || target < 0) return -1;
    if (query > descriptor) descriptor = query;
    return target > descriptor ? target : descriptor;
  endfunction

  // Last W beat of the job's completion record, from bursts noted from index first on
  function automatic longint record_done(job_item job, int first);
    longint unsigned slot = sw.cpl_slot(job.queue, job.seq);
    for (int k = first; k < burst_notes.size(); k++)
    if (burst_notes[k].addr == slot) return burst_notes[k].last_beat;
    return -1;
  endfunction

  task automatic wait_record(job_item job, int first, int limit, string what,
                             output longint done);
    longint start = axil.cycle;
    done = record_done(job, first);
    while (done < 0 && axil.cycle - start < limit) begin
      repeat (4) @(posedge clk);
      done = record_done(job, first);
    end
    if (done < 0)
      record_error($sformatf("%s: no completion record of queue %0d seq %0d in %0d cycles", what,
                             job.queue, job.seq, limit));
  endtask

  function automatic bit burst_in_buffer(int k, job_item job);
    return burst_notes[k].addr + 16 * burst_notes[k].beats > job.result_base &&
        burst_notes[k].addr < job.result_base + job.result_size;
  endfunction

  // Error response of a burst at an address, from bursts noted from index first on
  function automatic longint failed_response(longint unsigned addr, int first);
    for (int k = first; k < burst_notes.size(); k++)
    if (burst_notes[k].addr == addr && burst_notes[k].failed && burst_notes[k].answered >= 0)
      return burst_notes[k].answered;
    return -1;
  endfunction

  // STAT_BUSY of one array, read back to back in the background
  task automatic busy_sampler(int array);
    logic [31:0] value;
    busy_samplers_alive++;
    while (busy_sampling) sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * array), value);
    busy_samplers_alive--;
  endtask

  task automatic start_busy_samples(int array);
    busy_samples.delete();
    busy_array = array;
    busy_sampling = 1'b1;
    fork
      busy_sampler(array);
    join_none
    #0;
  endtask

  task automatic stop_busy_samples();
    busy_sampling = 1'b0;
    while (busy_samplers_alive > 0) @(posedge clk);
  endtask

  task automatic read_busy(int array, output longint value);
    logic [31:0] word;
    sw.bus.read(`RDS_REG_STAT_BUSY + 16'(4 * array), word);
    value = longint'(word);
  endtask

  // A sample taken in cycle T counts the advances of the cycles before T, and an array advances
  // at most one anti-diagonal a cycle. Advance k (from 0) after base therefore lies between
  // these two cycles, or -1 where no sample bounds it.
  function automatic longint advance_earliest(longint base, longint k);
    longint bound = -1;
    foreach (busy_samples[s]) begin
      longint counted = busy_samples[s].value - base;
      if (counted <= k && busy_samples[s].cycle + k - counted > bound)
        bound = busy_samples[s].cycle + k - counted;
    end
    return bound;
  endfunction

  function automatic longint advance_latest(longint base, longint k);
    longint bound = -1;
    foreach (busy_samples[s]) begin
      longint counted = busy_samples[s].value - base;
      if (counted >= k + 1 && (bound < 0 || busy_samples[s].cycle - counted + k < bound))
        bound = busy_samples[s].cycle - counted + k;
    end
    return bound;
  endfunction

  // Sample spacing, for the report
  function automatic string sample_spacing();
    longint widest = 0;
    for (int s = 1; s < busy_samples.size(); s++)
    if (busy_samples[s].cycle - busy_samples[s-1].cycle > widest)
      widest = busy_samples[s].cycle - busy_samples[s-1].cycle;
    return $sformatf("%0d STAT_BUSY samples at most %0d cycles apart", busy_samples.size(), widest);
  endfunction

  // Earliest start of anti-diagonal d from the sequence beats: a beat arriving in cycle T whose
  // residues are first needed on anti-diagonal n holds d back to T + d - n
  function automatic longint sequence_bound(job_item job, int trap_d, longint since);
    int need[longint unsigned];
    logic [`RDS_CPL_W-1:0] record;
    int records;
    longint bound = -1;
    probe(job, record, records);
    for (int i = 1; i <= job.m && job.query_start + i - 1 < job.query_window; i++) begin
      longint unsigned key = residue_address(job, 1'b1, i) >> 4;
      int first = rds_dpi_core_row_need(i);
      if (!need.exists(key) || first < need[key]) need[key] = first;
    end
    for (int j = 1; j <= job.n && job.target_start + j - 1 < job.target_window; j++) begin
      longint unsigned key = residue_address(job, 1'b0, j) >> 4;
      int first = rds_dpi_core_col_need(j);
      if (!need.exists(key) || first < need[key]) need[key] = first;
    end
    foreach (beat_notes[k]) begin
      longint unsigned key = beat_notes[k].addr >> 4;
      if (beat_notes[k].cycle >= since && need.exists(key) && need[key] <= trap_d &&
          beat_notes[k].cycle + trap_d - need[key] > bound)
        bound = beat_notes[k].cycle + trap_d - need[key];
    end
    return bound;
  endfunction

  // Worst figure of each cause
  string latency_causes[$];
  longint latency_worst[string];
  int latency_traps[string];
  string latency_basis[string];
  string latency_job[string];

  function automatic void note_latency(string cause, string job_name, longint latency,
                                       string basis);
    if (!latency_worst.exists(cause)) begin
      latency_causes.push_back(cause);
      latency_worst[cause] = latency;
      latency_job[cause] = job_name;
      latency_traps[cause] = 0;
      latency_basis[cause] = basis;
    end
    if (latency > latency_worst[cause]) begin
      latency_worst[cause] = latency;
      latency_job[cause] = job_name;
    end
    latency_traps[cause] = latency_traps[cause] + 1;
  endfunction

  function automatic void check_cause(job_item job, int cause);
    if (cpl_field(job.expect_record, CPL_CAUSE) != cause)
      record_error($sformatf("model gives cause %0d for %s, the case needs %0d",
                             cpl_field(job.expect_record, CPL_CAUSE), job.describe(), cause));
  endfunction

  // Random jobs on every queue but one, one at most outstanding on each
  bit load_run = 1'b0;
  int loaders_alive = 0;

  task automatic load_queue(int queue_id, int longest, int traceback_percent);
    loaders_alive++;
    while (load_run) begin
      if (sw.pending[queue_id].size() == 0) begin
        sw.enqueue(random_job(queue_id, longest, traceback_percent));
        sw.doorbell(queue_id);
      end
      repeat (rng.range(50, 400)) @(posedge clk);
    end
    loaders_alive--;
  endtask

  task automatic start_load(int spared_queue, int longest, int traceback_percent);
    load_run = 1'b1;
    for (int q = 0; q < QUEUES; q++) begin
      automatic int queue_id = q;
      if (q == spared_queue) continue;
      fork
        load_queue(queue_id, longest, traceback_percent);
      join_none
    end
    #0;
  endtask

  task automatic stop_load();
    load_run = 1'b0;
    while (loaders_alive > 0) @(posedge clk);
  endtask

  task automatic wait_queue_empty(int queue_id);
    while (sw.pending[queue_id].size() > 0) @(posedge clk);
  endtask

  function automatic job_item with_band(job_item job, int band);
    job.band = band;
    return job;
  endfunction

  // Return a held descriptor read once STAT_BUSY of array 0 has reached a count, which the
  // samples show within a few cycles
  task automatic release_descriptor(string cause, longint count, int limit);
    longint start = axil.cycle;
    while ((busy_samples.size() == 0 || busy_samples[$].value < count) &&
           axil.cycle - start < limit)
      @(posedge clk);
    memory.release_held_reads();
    if (busy_samples.size() == 0 || busy_samples[$].value != count)
      record_error($sformatf("%s: STAT_BUSY of array 0 at %0d when the descriptor was due at %0d",
                             cause, busy_samples.size() ? busy_samples[$].value : -1, count));
    $display("tb_top: %s: descriptor read returned from cycle %0d, STAT_BUSY %0d", cause,
             axil.cycle, count);
  endtask

  // Queue 0 traps on a job in its forward pass or before it. The fault point is bounded from
  // below by three port observations, and the latest bound is used: the last descriptor beat
  // (the interface gives no validation time, so the dispatch is taken as that beat) plus the
  // trap's anti-diagonal, the sequence beats, and STAT_BUSY of array 0, which runs nothing else.
  task automatic measure_trap(string cause, int expected_cause, job_item job, job_item follower,
                              longint base, int limit, output longint done, output longint fault,
                              input longint release_count = -1);
    longint since;
    longint descriptor_at;
    longint sequence_at;
    longint busy_at = -1;
    int first;
    int trap_d;
    string basis;
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    if (follower != null) sw.enqueue(follower);
    check_cause(job, expected_cause);
    watch_job(job);
    first = burst_notes.size();
    start_busy_samples(0);
    if (release_count >= 0) begin
      memory.hold_reads(sw.desc_slot(0, job.index), 64);
      fork
        release_descriptor(cause, release_count, limit);
      join_none
    end
    since = axil.cycle;
    sw.doorbell(0);
    wait_record(job, first, limit, cause, done);
    stop_busy_samples();
    expect_trap_halt(job, limit);

    // Fault point
    trap_d = cpl_field(job.expect_record, CPL_LAST_OK) ? cpl_field(job.expect_record, CPL_LAST_D) + 1
        : 0;
    descriptor_at = descriptor_done(job, since);
    sequence_at = sequence_bound(job, trap_d, since);
    if (trap_d > 0 && advance_latest(base, trap_d - 1) >= 0)
      busy_at = advance_earliest(base, trap_d - 1) + 1;
    else if (trap_d > 0)
      $display("tb_top: %s: STAT_BUSY never counted anti-diagonal %0d, so it bounds nothing", cause,
               trap_d - 1);
    if (descriptor_at < 0) begin
      record_error($sformatf("%s: no descriptor read of job %0d seen", cause, job.index));
      descriptor_at = since;
    end
    fault = descriptor_at + trap_d;
    if (sequence_at > fault) fault = sequence_at;
    if (busy_at > fault) fault = busy_at;
    basis = cpl_field(job.expect_record, CPL_LAST_OK) ?
        "anti-diagonal from the model, placed by sequence beats and STAT_BUSY" :
        "dispatch taken as the last descriptor beat, sequence beats for anti-diagonal 0";
    $display("tb_top: %s: trap at anti-diagonal %0d, fault point bounded at cycle %0d", cause,
             trap_d, fault);
    $display("tb_top: %s: bounds from the descriptor %0d, sequence beats %0d, STAT_BUSY %0d (%s)",
             cause, descriptor_at, sequence_at, busy_at, sample_spacing());
    $display("tb_top: %s: last trap record beat at %0d, %0d cycles after the fault point", cause,
             done, done - fault);
    if (done >= 0) note_latency(cause, job.name, done - fault, basis);

    clear_queue_irq(0);
    memory.clear_errors();
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    wait_queue_empty(0);
    unwatch_all();
  endtask

  task automatic latency_case(string cause, int expected_cause, job_item job, job_item follower,
                              int limit = 20000);
    longint base;
    longint done;
    longint fault;
    $display("tb_top: trap record latency, %s: %s", cause, job.describe());
    read_busy(0, base);
    measure_trap(cause, expected_cause, job, follower, base, limit, done, fault);
  endtask

  // An older traceback job of the queue walks while the younger one traps. Where the store holds
  // the older job at full length, the younger job is rung once the older forward pass has ended,
  // so that STAT_BUSY counts only its own.
  //
  // A shorter store shortens the older job and its walk, which would end before a younger job rung
  // that late reaches its fault point. Both jobs are then rung together. A trap at dispatch gets
  // its descriptor read back once the older forward pass has ended, and a trap in the forward
  // pass runs right behind the older job, its residues already fetched.
  task automatic latency_behind_walk(string cause, int expected_cause, job_item job, int depth,
                                     bit at_dispatch);
    job_item older;
    longint start;
    longint base;
    longint value;
    longint done;
    longint fault;
    longint older_last_burst = -1;
    longint older_record = -1;
    int diagonals;
    bit shortened;
    $display("tb_top: trap record latency, %s behind a walking job: %s", cause, job.describe());
    older = stored_job(depth, 0, "older_walk", `RDS_MODE_GLOBAL, 0, 1000, 1100, 6);
    sw.add_traceback(older);
    diagonals = older.m + older.n - 1;
    shortened = older.m < 1000;
    read_busy(0, base);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(older);
    sw.doorbell(0);
    start = axil.cycle;

    // Ring the younger job with the older one on a shorter store
    if (shortened) begin
      $display("tb_top: %s: older job of %0d anti-diagonals for a store of %0d, younger rung %s",
               cause, diagonals, depth, at_dispatch ? "with its descriptor held" : "behind it");
      measure_trap(cause, expected_cause, job, null, base + diagonals, 30000, done, fault,
                   at_dispatch ? base + diagonals : -1);
    end else begin
      do begin
        repeat (16) @(posedge clk);
        read_busy(0, value);
      end while (value - base < diagonals && axil.cycle - start < 30000);
      repeat (32) @(posedge clk);
      read_busy(0, value);
      if (value - base != diagonals)
        record_error($sformatf("%s: STAT_BUSY counted %0d anti-diagonals for a job of %0d", cause,
                               value - base, diagonals));
      $display("tb_top: older job's forward pass over at cycle %0d, its walk runs", axil.cycle);
      measure_trap(cause, expected_cause, job, null, value, 30000, done, fault);
    end

    // Check that the older job still walked at the fault point
    foreach (burst_notes[k]) begin
      if (burst_in_buffer(k, older) && burst_notes[k].issued > older_last_burst)
        older_last_burst = burst_notes[k].issued;
      if (burst_notes[k].addr == sw.cpl_slot(0, older.seq) && burst_notes[k].issued >= start)
        older_record = burst_notes[k].issued;
    end
    $display("tb_top: %s: older job's last record burst at %0d, its completion record at %0d",
             cause, older_last_burst, older_record);
    if (older_last_burst <= fault)
      record_error($sformatf("%s: the older job had finished its walk by the fault point at %0d",
                             cause, fault));
  endtask

  // Traps in the walk of queue 0. Their fault point is inside the walk, which the ports do not
  // show, so the nearest observable point is taken: the error response for AXI_WRITE, and for
  // RESULT_OVF the last OKAY of the records that fit, at which the trap commits.
  task automatic latency_walk_trap(string cause, int expected_cause, job_item job);
    longint done;
    longint fault = -1;
    longint last_issue = -1;
    int first;
    $display("tb_top: trap record latency, %s: %s", cause, job.describe());
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    check_cause(job, expected_cause);
    first = burst_notes.size();
    sw.doorbell(0);
    wait_record(job, first, 30000, cause, done);
    if (expected_cause == `RDS_CAUSE_AXI_WRITE) expect_write_error_halt(job);
    else expect_trap_halt(job, 20000);
    for (int k = first; k < burst_notes.size(); k++)
    if (burst_in_buffer(k, job)) begin
      if (burst_notes[k].issued > last_issue) last_issue = burst_notes[k].issued;
      if (expected_cause == `RDS_CAUSE_AXI_WRITE) begin
        if (burst_notes[k].failed && (fault < 0 || burst_notes[k].answered < fault))
          fault = burst_notes[k].answered;
      end else if (burst_notes[k].answered > fault) begin
        fault = burst_notes[k].answered;
      end
    end
    if (fault < 0) begin
      record_error($sformatf("%s: no record burst response of job %0d seen", cause, job.index));
    end else if (expected_cause == `RDS_CAUSE_AXI_WRITE) begin
      $display("tb_top: %s: error response at %0d, last trap record beat at %0d: %0d cycles",
               cause, fault, done, done - fault);
      note_latency(cause, job.name, done - fault, "from the error response");
    end else begin
      $display("tb_top: %s: the fault point is inside the walk and not visible at the ports", cause);
      $display("tb_top: %s: last record burst issued at %0d, its OKAY at %0d", cause, last_issue,
               fault);
      $display("tb_top: %s: last trap record beat at %0d, %0d cycles after that OKAY", cause, done,
               done - fault);
      note_latency(cause, job.name, done - fault, "from the last record OKAY, where the trap commits");
    end
    clear_queue_irq(0);
    memory.clear_errors();
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    wait_queue_empty(0);
  endtask

  // A completion record that fails is followed by no trap record; the nearest observable point
  // is irq, which rises from the pending bit set at the error response
  task automatic latency_failed_record(job_item job, inout longint extra_cells);
    longint start;
    longint error_at;
    int first;
    $display("tb_top: failed completion record: %s", job.describe());
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    memory.add_write_error(sw.cpl_slot(0, job.seq), 64);
    extra_cells += cpl_field(job.expect_record, CPL_CELLS);
    irq_rise = -1;
    irq_armed = 1'b1;
    first = burst_notes.size();
    sw.doorbell(0);
    start = axil.cycle;
    error_at = failed_response(sw.cpl_slot(0, job.seq), first);
    while ((error_at < 0 || irq_rise < 0) && axil.cycle - start < 20000) begin
      @(posedge clk);
      if (error_at < 0) error_at = failed_response(sw.cpl_slot(0, job.seq), first);
    end
    irq_armed = 1'b0;
    expect_record_failure(job, 20000);
    if (error_at < 0 || irq_rise < error_at) begin
      record_error($sformatf("failed completion record: error response at %0d, irq high at %0d",
                             error_at, irq_rise));
    end else begin
      $display("tb_top: failed completion record: no trap record follows it, so irq is timed");
      $display("tb_top: failed completion record: error response at %0d, irq high at %0d, %0d cycles",
               error_at, irq_rise, irq_rise - error_at);
      note_latency("failed completion record", job.name, irq_rise - error_at,
                   "from the error response to irq, no trap record exists");
    end
    memory.clear_errors();
    clear_queue_irq(0);
    skip_failed(job);
    sw.poll_pause[0] = 1'b0;
    wait_queue_empty(0);
  endtask

  // Trap record latency of every cause, with queues 1 to 15 loaded on arrays 1 to 3
  task automatic test_trap_latency();
    int depth;
    int records;
    longint extra_cells = 0;
    job_item job;
    sw.bring_up();
    read_depth(depth);
    publish_standard_sets();
    sw.stage(sw.dna_set());
    sw.publish(4);
    sw.queue_setup(0, 4, 4, 0);
    for (int q = 1; q < QUEUES; q++) sw.queue_setup(q, 3, 3, 1 + q % (ARRAYS - 1));
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    watch_writes = 1'b1;
    sw.poll_gap = 64;
    sw.start_pollers();
    start_load(0, depth / 2 < 200 ? depth / 2 : 200, 40);
    repeat (1000) @(posedge clk);

    // Causes before anti-diagonal 0
    job = related_job(0, "bad_band", `RDS_MODE_GLOBAL, 0, 100, 200);
    job.band = 3;
    latency_case("DESC", `RDS_CAUSE_DESC, job, related_job(0, "after_bad_band",
                                                          `RDS_MODE_GLOBAL, 0, 40, 80));
    job = related_job(0, "unpublished_set", `RDS_MODE_EXTEND, 1, 100, 200);
    job.set = 5;
    latency_case("SET", `RDS_CAUSE_SET, job, related_job(0, "after_unpublished_set",
                                                        `RDS_MODE_GLOBAL, 0, 40, 80));
    memory.add_read_error(sw.desc_slot(0, sw.next_index[0]) + 16, 16);
    job = related_job(0, "descriptor_error", `RDS_MODE_LOCAL, 0, 100, 200);
    latency_case("AXI_READ descriptor", `RDS_CAUSE_AXI_READ, job,
                 related_job(0, "after_descriptor_error", `RDS_MODE_GLOBAL, 0, 40, 80));

    // Causes on an anti-diagonal of the forward pass
    job = related_job(0, "query_window", `RDS_MODE_GLOBAL, 0, 300, 360);
    cut_window(job, 1'b1, 200);
    latency_case("WINDOW", `RDS_CAUSE_WINDOW, job, related_job(0, "after_query_window",
                                                              `RDS_MODE_GLOBAL, 0, 40, 80));
    job = related_job(0, "target_error", `RDS_MODE_GLOBAL, 1, 250, 300);
    memory.add_read_error(residue_address(job, 1'b0, job.n / 2), 1);
    latency_case("AXI_READ sequence", `RDS_CAUSE_AXI_READ, job,
                 related_job(0, "after_target_error", `RDS_MODE_GLOBAL, 1, 40, 80));
    job = paired_job(0, "past_the_store", `RDS_MODE_GLOBAL, 0, depth / 2, depth / 2 + 2, 5);
    sw.add_traceback(job);
    latency_case("TB_DEPTH", `RDS_CAUSE_TB_DEPTH, job,
                 related_job(0, "after_past_the_store", `RDS_MODE_GLOBAL, 0, 40, 80), 40000);

    // Causes in the walk and at the completion record
    job = stored_job(depth, 0, "one_record_short", `RDS_MODE_GLOBAL, 0, 300, 320, 8);
    records = full_record_count(job);
    sw.add_traceback(job, 4 * (records - 1));
    latency_walk_trap("RESULT_OVF", `RDS_CAUSE_RESULT_OVF, job);
    job = stored_job(depth, 0, "record_error", `RDS_MODE_EXTEND, 0, 400, 420, 8);
    sw.add_traceback(job);
    records = full_record_count(job);
    break_record(job, records, records / 2);
    latency_walk_trap("AXI_WRITE", `RDS_CAUSE_AXI_WRITE, job);
    latency_failed_record(short_dna_job(0, 4, 200, 300), extra_cells);

    // Younger jobs that trap while an older one walks a long traceback
    job = related_job(0, "bad_band_behind", `RDS_MODE_GLOBAL, 0, 100, 200);
    job.band = 3;
    latency_behind_walk("DESC", `RDS_CAUSE_DESC, job, depth, 1'b1);
    job = related_job(0, "target_window_behind", `RDS_MODE_LOCAL, 1, 200, 260);
    cut_window(job, 1'b0, depth / 8 < 120 ? depth / 8 : 120);
    latency_behind_walk("WINDOW", `RDS_CAUSE_WINDOW, job, depth, 1'b0);

    stop_load();
    sw.drain("trap latency");
    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("trap latency", extra_cells);

    $display("tb_top: worst trap record latency by cause, limit %0d cycles:", TRAP_RECORD_LIMIT);
    foreach (latency_causes[k]) begin
      string cause = latency_causes[k];
      string verdict = latency_worst[cause] <= TRAP_RECORD_LIMIT ? "PASS" : "FAIL";
      $display("tb_top:   %s: worst %0d cycles (%s) over %0d traps, %s, %s", cause,
               latency_worst[cause], latency_job[cause], latency_traps[cause],
               latency_basis[cause], verdict);
      if (latency_worst[cause] > TRAP_RECORD_LIMIT)
        record_error($sformatf("%s trap record written %0d cycles after its fault point, limit %0d",
                               cause, latency_worst[cause], TRAP_RECORD_LIMIT));
    end
  endtask

  // Completions of every queue but one
  function automatic int completions_besides(int queue_id);
    int count = 0;
    for (int q = 0; q < QUEUES; q++) if (q != queue_id) count += sw.finished[q].size();
    return count;
  endfunction

  // While one queue stays halted the others complete, and none of them halts
  task automatic check_isolation(int queue_id, job_item bad, job_item behind[$]);
    logic [31:0] fetch_at_halt;
    logic [31:0] value;
    longint halted_at = memory.cycle;
    longint start = axil.cycle;
    int others_at_halt = completions_besides(queue_id);
    read_queue(queue_id, `RDS_QREG_FETCH, fetch_at_halt);
    while (completions_besides(queue_id) < others_at_halt + 12 && axil.cycle - start < 30000)
      @(posedge clk);
    $display("tb_top: %0d records of other queues checked in %0d cycles while queue %0d was halted",
             completions_besides(queue_id) - others_at_halt, axil.cycle - start, queue_id);
    if (completions_besides(queue_id) < others_at_halt + 12)
      record_error($sformatf("other queues completed %0d jobs while queue %0d was halted",
                             completions_besides(queue_id) - others_at_halt, queue_id));
    sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h7, `RDS_QSTATE_HALTED,
                 "still halted while others run");
    read_queue(queue_id, `RDS_QREG_FETCH, value);
    compare_field(bad, "FETCH while halted", fetch_at_halt, value);
    check_cpl_prod(bad, bad.seq + 1, "halted while others ran");
    foreach (behind[k]) begin
      longint unsigned slot = sw.cpl_slot(queue_id, behind[k].seq);
      if (memory.write_issued.exists(slot) && memory.write_issued[slot] >= halted_at)
        report.mismatch(behind[k], "record written while its queue is halted", 0, 1);
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (q == queue_id) continue;
      read_queue(q, `RDS_QREG_STATUS, value);
      if (value[`RDS_QSTATUS_STATE] != `RDS_QSTATE_RUNNING)
        record_error($sformatf("queue %0d is %s while queue %0d is halted", q,
                               state_name(value[`RDS_QSTATUS_STATE]), queue_id));
    end
    sw.bus.check(`RDS_REG_IRQ_STATUS, 32'hFFFF, 32'h1 << queue_id, "only the halted queue pending");
  endtask

  // A trap on one queue while the other 15 run, recovered by RESUME, SKIP and RESET in turn
  task automatic test_trap_isolation();
    int trap_queues[3] = '{0, 5, 10};
    sw.bring_up();
    publish_standard_sets();
    for (int q = 0; q < QUEUES; q++) begin
      sw.queue_setup(q, 4, 4, q % ARRAYS);
      sw.bus.write(queue_reg(q, `RDS_QREG_COALESCE), 32'h0);
    end
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'hFFFF);
    sw.start_pollers();

    for (int round = 0; round < 3; round++) begin
      int queue_id = trap_queues[round];
      int saved_window = 0;
      job_item bad;
      job_item behind[$];
      $display("tb_top: round %0d: trap on queue %0d (array %0d) while 15 queues run", round,
               queue_id, queue_id % ARRAYS);
      start_load(queue_id, 300, 40);
      repeat (1000) @(posedge clk);

      // One job before the trap and two behind it
      sw.poll_pause[queue_id] = 1'b1;
      sw.enqueue(related_job(queue_id, "before_trap", `RDS_MODE_LOCAL, 1, 150, 250));
      case (round)
        0: begin
          bad = related_job(queue_id, "query_window", `RDS_MODE_GLOBAL, 0, 250, 300);
          saved_window = bad.query_window;
          cut_window(bad, 1'b1, 180);
        end
        1: begin
          bad = related_job(queue_id, "target_error", `RDS_MODE_EXTEND, 1, 200, 260);
          sw.add_traceback(bad);
          memory.add_read_error(residue_address(bad, 1'b0, bad.n / 2), 1);
        end
        default: begin
          bad = related_job(queue_id, "global_zdrop", `RDS_MODE_GLOBAL, 0, 100, 200);
          bad.zdrop_en = 1;
          bad.zdrop = 20;
        end
      endcase
      sw.enqueue(bad);
      for (int k = 0; k < 2; k++) begin
        behind.push_back(related_job(queue_id, $sformatf("behind_%0d", k), `RDS_MODE_GLOBAL, k,
                                     80, 160));
        sw.enqueue(behind[k]);
      end
      sw.doorbell(queue_id);
      expect_trap_halt(bad, 20000);
      check_isolation(queue_id, bad, behind);

      // Recover the queue
      case (round)
        0: begin
          $display("tb_top: window restored, RESUME");
          bad.query_window = saved_window;
          memory.mark_readable(residue_address(bad, 1'b1, 1), longint'(
                               residue_address(bad, 1'b1, bad.m) - residue_address(bad, 1'b1, 1) + 1));
          sw.write_descriptor(bad);
          clear_queue_irq(queue_id);
          resume_trapped(bad);
        end
        1: begin
          $display("tb_top: SKIP");
          memory.clear_errors();
          clear_queue_irq(queue_id);
          skip_trapped(queue_id);
        end
        default: begin
          $display("tb_top: queue RESET, then new jobs");
          queue_command(queue_id, QUEUE_RESET);
          forget_queue(queue_id);
          sw.bus.check(queue_reg(queue_id, `RDS_QREG_STATUS), 32'h1F7, `RDS_QSTATE_IDLE,
                       "idle after RESET");
          sw.bus.check(queue_reg(queue_id, `RDS_QREG_FETCH), 32'hFFFF_FFFF, 32'h0,
                       "FETCH after RESET");
          sw.bus.check(queue_reg(queue_id, `RDS_QREG_CPL_PROD), 32'hFFFF, 32'h0,
                       "CPL_PROD after RESET");
          sw.bus.check(queue_reg(queue_id, `RDS_QREG_TRAP_INFO), 32'hFFFF_FFFF, 32'h0,
                       "TRAP_INFO after RESET");
          sw.bus.check(`RDS_REG_IRQ_STATUS, 32'h1 << queue_id, 32'h0, "interrupt after RESET");
          sw.bus.write(queue_reg(queue_id, `RDS_QREG_CTRL), QUEUE_ENABLE);
          for (int k = 0; k < 3; k++)
          sw.enqueue(related_job(queue_id, $sformatf("after_reset_%0d", k), k % 3, k % 2, 100,
                                 200));
          sw.doorbell(queue_id);
          sw.note_progress();
        end
      endcase
      sw.poll_pause[queue_id] = 1'b0;
      wait_queue_empty(queue_id);
      $display("tb_top: queue %0d recovered, cycle %0d", queue_id, axil.cycle);
      stop_load();
      sw.drain($sformatf("round %0d", round));
    end

    sw.stop_pollers();
    check_statistics_extra("trap isolation", 0);
  endtask

  // Each cause on the chained groups of the partition in force
  task automatic chained_case(int cause, job_item job, job_item follower);
    run_trap_case(job, follower);
    check_cause(job, cause);
    clear_queue_irq(job.queue);
  endtask

  task automatic chained_traps(int depth);
    int band = band_code(sw.group_width[0]);
    int records;
    job_item job;
    string label = $sformatf("%0d wide", sw.group_width[0]);

    // WINDOW on queue 0 and AXI_READ on a sequence beat on queue 1
    $display("tb_top: %s: WINDOW", label);
    job = with_band(related_job(0, "target_window", `RDS_MODE_LOCAL, 1, 200, 260), band);
    sw.add_traceback(job);
    cut_window(job, 1'b0, 120);
    chained_case(`RDS_CAUSE_WINDOW, job, with_band(related_job(0, "after_target_window",
                                                               `RDS_MODE_GLOBAL, 0, 40, 80), band));
    $display("tb_top: %s: AXI_READ on a sequence beat", label);
    job = with_band(related_job(1, "query_error", `RDS_MODE_EXTEND, 0, 400, 500), band);
    memory.add_read_error(residue_address(job, 1'b1, job.m * 2 / 3), 1);
    chained_case(`RDS_CAUSE_AXI_READ, job, with_band(related_job(1, "after_query_error",
                                                                 `RDS_MODE_GLOBAL, 0, 40, 80), band));
    memory.clear_errors();

    // AXI_READ on a descriptor beat, DESC and SET
    $display("tb_top: %s: AXI_READ on a descriptor beat", label);
    memory.add_read_error(sw.desc_slot(0, sw.next_index[0]) + 48, 16);
    job = with_band(related_job(0, "descriptor_error", `RDS_MODE_GLOBAL, 1, 100, 150), band);
    chained_case(`RDS_CAUSE_AXI_READ, job, with_band(related_job(0, "after_descriptor_error",
                                                                 `RDS_MODE_LOCAL, 0, 40, 80), band));
    memory.clear_errors();
    $display("tb_top: %s: DESC", label);
    job = with_band(related_job(1, "bad_band", `RDS_MODE_GLOBAL, 0, 100, 150), 3);
    chained_case(`RDS_CAUSE_DESC, job, with_band(related_job(1, "after_bad_band",
                                                             `RDS_MODE_GLOBAL, 0, 40, 80), band));
    job = with_band(related_job(0, "global_zdrop", `RDS_MODE_GLOBAL, 0, 100, 150), band);
    job.zdrop_en = 1;
    job.zdrop = 30;
    chained_case(`RDS_CAUSE_DESC, job, with_band(related_job(0, "after_global_zdrop",
                                                             `RDS_MODE_EXTEND, 1, 40, 80), band));
    $display("tb_top: %s: SET", label);
    job = with_band(related_job(1, "unpublished_set", `RDS_MODE_LOCAL, 0, 100, 150), band);
    job.set = 6;
    chained_case(`RDS_CAUSE_SET, job, with_band(related_job(1, "after_unpublished_set",
                                                            `RDS_MODE_GLOBAL, 1, 40, 80), band));

    // TB_DEPTH on queue 0
    $display("tb_top: %s: TB_DEPTH", label);
    job = with_band(paired_job(0, "past_the_store", `RDS_MODE_GLOBAL, 0, depth / 2, depth / 2 + 2,
                               5), band);
    sw.add_traceback(job);
    run_depth_trap(job, with_band(paired_job(0, "after_past_the_store", `RDS_MODE_GLOBAL, 0, 80,
                                             90, 8), band));
    clear_queue_irq(0);

    // RESULT_OVF on queue 1, then AXI_WRITE on queue 0
    $display("tb_top: %s: RESULT_OVF", label);
    job = with_band(paired_job(1, "one_record_short", `RDS_MODE_LOCAL, 1, 250, 260, 10), band);
    records = full_record_count(job);
    sw.add_traceback(job, 4 * (records - 1));
    sw.poll_pause[1] = 1'b1;
    sw.enqueue(job);
    check_cause(job, `RDS_CAUSE_RESULT_OVF);
    sw.doorbell(1);
    expect_trap_halt(job, 20000);
    clear_queue_irq(1);
    skip_trapped(1);
    sw.poll_pause[1] = 1'b0;
    sw.submit(with_band(paired_job(1, "after_one_record_short", `RDS_MODE_EXTEND, 0, 90, 100, 8),
                        band));
    sw.drain("RESULT_OVF");

    $display("tb_top: %s: AXI_WRITE", label);
    job = with_band(paired_job(0, "record_error", `RDS_MODE_GLOBAL, 0, 350, 360, 8), band);
    sw.add_traceback(job);
    records = full_record_count(job);
    break_record(job, records, records / 3);
    sw.poll_pause[0] = 1'b1;
    sw.enqueue(job);
    check_cause(job, `RDS_CAUSE_AXI_WRITE);
    sw.doorbell(0);
    expect_write_error_halt(job);
    memory.clear_errors();
    clear_queue_irq(0);
    skip_trapped(0);
    sw.poll_pause[0] = 1'b0;
    sw.submit(with_band(paired_job(0, "after_record_error", `RDS_MODE_LOCAL, 0, 90, 100, 8), band));
    sw.drain("AXI_WRITE");
  endtask

  // Every cause in 2x128 and 1x256, on the groups of arrays 0 and 2
  task automatic test_trap_chained();
    logic [2:0] codes[2] = '{`RDS_PART_2X128, `RDS_PART_1X256};
    int depth;
    sw.bring_up();
    read_depth(depth);
    publish_standard_sets();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 2);
    for (int q = 0; q < 2; q++) sw.bus.write(queue_reg(q, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h3);
    watch_writes = 1'b1;
    sw.start_pollers();
    foreach (codes[c]) begin
      set_partition(codes[c]);
      chained_traps(depth);
    end
    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("chained traps", 0);
    traceback_summary("chained traps");
  endtask

  // Job of a case file, on a set published with its scoring
  task automatic publish_case(tb_case item, int set);
    param_set contents = new();
    contents.simple(item.match, item.mismatch, item.q1, item.e1, item.q2, item.e2);
    sw.stage(contents);
    sw.publish(set);
  endtask

  function automatic job_item case_job(tb_case item, int queue_id, int set);
    job_item job = sw.make_job(queue_id, item.name, item.mode, item.alphabet, set, item.query,
                               item.target);
    job.band = band_code(item.width);
    job.zdrop_en = item.zdrop_en;
    job.zdrop = item.zdrop;
    job.bonus = item.bonus;
    if (item.traceback) sw.add_traceback(job);
    return job;
  endfunction

  // Queue 0 runs a job that ends early and queue 4 the next job on array 0. The ended job's first
  // query beat is held until the next job's descriptor and first residues have arrived, so that
  // the next job waits when the ended one stops.
  task automatic measure_flush(string label, int ended_cause, job_item ended, job_item next,
                               tb_case ended_case, tb_case next_case);
    longint base;
    longint since;
    longint ready_at;
    longint done;
    longint total;
    longint run_ahead;
    longint ended_low;
    longint ended_high;
    longint start_low;
    longint start_high;
    longint last_done;
    int open;
    int later;
    int first;
    int last_d;
    int ended_d;
    int next_diagonals;
    $display("tb_top: flush after %s", label);
    read_busy(0, base);
    sw.poll_pause[0] = 1'b1;
    sw.poll_pause[4] = 1'b1;
    memory.hold_reads(residue_address(ended, 1'b1, 1), 1);
    sw.enqueue(ended);
    if (ended_case != null) check_case_expectations(ended_case, ended);
    if (ended_cause != 0) check_cause(ended, ended_cause);
    watch_job(ended);
    first = burst_notes.size();
    since = axil.cycle;
    sw.doorbell(0);
    while (descriptor_done(ended, since) < 0 && axil.cycle - since < 5000) @(posedge clk);
    sw.enqueue(next);
    if (next_case != null) check_case_expectations(next_case, next);
    watch_job(next);
    sw.doorbell(4);
    ready_at = first_residues_at(next, since);
    while (ready_at < 0 && axil.cycle - since < 5000) begin
      @(posedge clk);
      ready_at = first_residues_at(next, since);
    end
    start_busy_samples(0);
    repeat (20) @(posedge clk);
    memory.release_held_reads();
    wait_record(next, first, 20000, label, done);
    stop_busy_samples();

    // Split the count: the ended job's anti-diagonals, any it ran ahead, then the next job's
    last_d = int'(cpl_field(ended.expect_record, CPL_LAST_D));
    next_diagonals = int'(cpl_field(next.expect_record, CPL_LAST_D)) + 1;
    total = busy_samples.size() > 0 ? busy_samples[busy_samples.size()-1].value - base : 0;
    run_ahead = total - (last_d + 1) - next_diagonals;
    // Count a trap from its own anti-diagonal, one past LAST_D, when the array ran it
    ended_d = last_d;
    if (ended_cause != 0 && run_ahead > 0) ended_d = last_d + 1;
    ended_low = advance_earliest(base, ended_d);
    ended_high = advance_latest(base, ended_d);
    start_low = advance_earliest(base, last_d + 1 + run_ahead);
    start_high = advance_latest(base, last_d + 1 + run_ahead);
    sequence_bursts(ended, ended_low, open, later, last_done);
    $display("tb_top: %s: ended on anti-diagonal %0d (LAST_D %0d) between cycles %0d and %0d",
             label, ended_d, last_d, ended_low, ended_high);
    $display("tb_top: %s: %0d anti-diagonals run ahead, the last by cycle %0d", label, run_ahead,
             advance_latest(base, last_d + run_ahead));
    $display("tb_top: %s: its sequence reads: %0d open at the end, %0d issued after, last in at %0d",
             label, open, later, last_done);
    $display("tb_top: %s: next job's descriptor and first residues in at %0d, its anti-diagonal 0 between %0d and %0d (%s)",
             label, ready_at, start_low, start_high, sample_spacing());
    if (run_ahead < 0 || run_ahead > 64 || ended_low < 0 || ended_high < 0 || start_low < 0 ||
        start_high < 0) begin
      record_error($sformatf("%s: STAT_BUSY counted %0d anti-diagonals, which do not split into %0d, a run-ahead and %0d",
                             label, total, last_d + 1, next_diagonals));
    end else begin
      $display("tb_top: %s: next job starts %0d to %0d cycles after the ended anti-diagonal, limit %0d (%0d at the ports)",
               label, start_low - ended_high, start_high - ended_low, FLUSH_LIMIT,
               FLUSH_PORT_LIMIT);
      if (ready_at < 0 || ready_at >= ended_low)
        record_error($sformatf("%s: the next job's first residues were not in before the end (%0d)",
                               label, ready_at));
      if (start_low - ended_high > FLUSH_LIMIT || start_high - ended_low > FLUSH_PORT_LIMIT)
        record_error($sformatf("%s: next job starts %0d to %0d cycles after the ended anti-diagonal, limit %0d (%0d at the ports)",
                               label, start_low - ended_high, start_high - ended_low, FLUSH_LIMIT,
                               FLUSH_PORT_LIMIT));
    end

    // Records of both jobs
    if (cpl_field(ended.expect_record, CPL_TRAPPED)) begin
      expect_trap_halt(ended, 20000);
      clear_queue_irq(0);
      memory.clear_errors();
      skip_trapped(0);
    end
    sw.poll_pause[0] = 1'b0;
    sw.poll_pause[4] = 1'b0;
    sw.drain(label);
    unwatch_all();
  endtask

  // An older job's completion record fails while a long job of its queue runs, which squashes
  // the long job in its forward pass. A job of queue 4 waits in the group's slot.
  task automatic measure_squash(job_item next, tb_case next_case, inout longint extra_cells);
    job_item failing;
    job_item squashed;
    longint base;
    longint since;
    longint error_at;
    longint done;
    longint total;
    longint squashed_diagonals;
    longint started;
    longint start_low;
    longint start_high;
    longint last_done;
    int open;
    int later;
    int first;
    int failing_diagonals;
    int next_diagonals;
    $display("tb_top: flush after a squash");
    failing = paired_job(0, "failing_record", `RDS_MODE_GLOBAL, 0, 300, 320, 8);
    sw.add_traceback(failing);
    squashed = paired_job(0, "squashed_long", `RDS_MODE_GLOBAL, 0, 2000, 2000, 6);
    read_busy(0, base);
    sw.poll_pause[0] = 1'b1;
    sw.poll_pause[4] = 1'b1;
    sw.enqueue(failing);
    sw.enqueue(squashed);
    memory.add_write_error(sw.cpl_slot(0, failing.seq), 64);
    extra_cells += cpl_field(failing.expect_record, CPL_CELLS);
    watch_job(squashed);
    first = burst_notes.size();
    since = axil.cycle;
    sw.doorbell(0);
    while (descriptor_done(squashed, since) < 0 && axil.cycle - since < 5000) @(posedge clk);
    sw.enqueue(next);
    if (next_case != null) check_case_expectations(next_case, next);
    watch_job(next);
    sw.doorbell(4);
    start_busy_samples(0);
    error_at = failed_response(sw.cpl_slot(0, failing.seq), first);
    while (error_at < 0 && axil.cycle - since < 20000) begin
      @(posedge clk);
      error_at = failed_response(sw.cpl_slot(0, failing.seq), first);
    end
    wait_record(next, first, 20000, "squash", done);
    stop_busy_samples();
    expect_record_failure(failing, 20000);

    // Split the count: the failing job, the part of the long job that ran, the next job
    failing_diagonals = failing.m + failing.n - 1;
    next_diagonals = int'(cpl_field(next.expect_record, CPL_LAST_D)) + 1;
    total = busy_samples.size() > 0 ? busy_samples[busy_samples.size()-1].value - base : 0;
    squashed_diagonals = total - failing_diagonals - next_diagonals;
    started = advance_earliest(base, failing_diagonals);
    start_low = advance_earliest(base, failing_diagonals + squashed_diagonals);
    start_high = advance_latest(base, failing_diagonals + squashed_diagonals);
    sequence_bursts(squashed, error_at, open, later, last_done);
    $display("tb_top: squash: error response at %0d, long job started by %0d and ran %0d of %0d anti-diagonals",
             error_at, started, squashed_diagonals, squashed.m + squashed.n - 1);
    $display("tb_top: squash: its sequence reads: %0d open at the squash, %0d issued after, last in at %0d",
             open, later, last_done);
    $display("tb_top: squash: next job's anti-diagonal 0 between %0d and %0d (%s)", start_low,
             start_high, sample_spacing());
    if (error_at < 0 || squashed_diagonals <= 0 ||
        squashed_diagonals >= squashed.m + squashed.n - 1 || started < 0 || started > error_at ||
        start_high < 0) begin
      record_error("squash: the long job was not in its forward pass at the error response");
    end else begin
      $display("tb_top: squash: next job starts %0d to %0d cycles after the error response, port limit %0d",
               start_low - error_at, start_high - error_at, SQUASH_PORT_LIMIT);
      if (start_high - error_at > SQUASH_PORT_LIMIT)
        record_error($sformatf("squash: next job may start %0d cycles after the error response, limit %0d",
                               start_high - error_at, SQUASH_PORT_LIMIT));
    end

    memory.clear_errors();
    clear_queue_irq(0);
    skip_failed(failing);
    sw.poll_pause[0] = 1'b0;
    sw.poll_pause[4] = 1'b0;
    sw.drain("squash");
    unwatch_all();
  endtask

  // The next job on array 0 after a Z-drop on anti-diagonal 0, early traps and a squash
  task automatic test_flush();
    string folder = case_folder();
    tb_case zdrop_case = read_case({folder, "/top_trap_flush_zdrop_first.txt"});
    tb_case next_case = read_case({folder, "/top_trap_flush_next.txt"});
    longint extra_cells = 0;
    job_item ended;
    if (zdrop_case == null || next_case == null) report.fail("flush case files not readable");
    sw.bring_up();
    publish_standard_sets();
    publish_case(zdrop_case, 6);
    publish_case(next_case, 7);
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(4, 4, 4, 0);
    sw.bus.write(queue_reg(0, `RDS_QREG_COALESCE), 32'h0);
    sw.bus.write(`RDS_REG_IRQ_ENABLE, 32'h1);
    watch_writes = 1'b1;
    sw.start_pollers();

    // Z-drop on anti-diagonal 0 of a long job
    measure_flush("Z-drop on anti-diagonal 0", 0, case_job(zdrop_case, 0, 6),
                  case_job(next_case, 4, 7), zdrop_case, next_case);

    // A residue outside the target window, needed a few anti-diagonals in
    ended = paired_job(0, "early_window", `RDS_MODE_GLOBAL, 0, 2000, 2000, 6);
    cut_window(ended, 1'b0, 8);
    measure_flush("WINDOW trap", `RDS_CAUSE_WINDOW, ended, case_job(next_case, 4, 7), null,
                  next_case);

    // A target beat in error, needed some anti-diagonals in
    ended = paired_job(0, "early_read_error", `RDS_MODE_GLOBAL, 1, 1200, 1200, 6);
    memory.add_read_error(residue_address(ended, 1'b0, 40), 1);
    measure_flush("AXI_READ trap", `RDS_CAUSE_AXI_READ, ended, case_job(next_case, 4, 7), null,
                  next_case);

    // A squash in the forward pass
    measure_squash(case_job(next_case, 4, 7), next_case, extra_cells);

    watch_writes = 1'b0;
    sw.stop_pollers();
    check_statistics_extra("flush", extra_cells);
  endtask
