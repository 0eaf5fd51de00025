// Traceback store and allocation testbench

`timescale 1ns / 1ps
`include "rds_defs.vh"

module tb_tbstore;

  localparam int AW = `RDS_TB_ADDR_W;
  localparam int DEPTH = `RDS_TB_DEPTH;
  localparam int DW = `RDS_DIAG_W;
  localparam int WIN = `RDS_TB_WIN;
  localparam int WIN_W = WIN * 8;
  localparam int CREDITS = `RDS_TB_RD_CREDITS;
  localparam int STORES = 4;
  localparam int ROW_W = 512;
  localparam int WRITE_LAG = 3;

  // Run settings, from plusargs
  string test_name;
  string seed_name;
  longint unsigned rng_state;
  int watchdog_cycles;
  int failures = 0;
  int checked = 0;
  longint cycle = 0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Store ports, one request and one write command for every store
  logic [STORES*2-1:0] band;
  logic [STORES*2-1:0] pos;
  logic wr_en;
  logic [AW-1:0] wr_addr;
  logic [STORES*ROW_W-1:0] wr_bytes;
  logic rd_valid;
  logic [AW-1:0] rd_addr0;
  logic [AW-1:0] rd_addr1;
  logic rd_two;
  logic [15:0] rd_base;
  logic [STORES-1:0] rt_valid;
  logic [STORES*WIN_W-1:0] rt_bytes0;
  logic [STORES*WIN_W-1:0] rt_bytes1;
  logic [STORES-1:0] store_idle;

  for (genvar s = 0; s < STORES; s++) begin : g_stores
    rds_tbstore u_store (
        .clk        (clk),
        .rst_n      (rst_n),
        .band_i     (band[s*2+:2]),
        .pos_i      (pos[s*2+:2]),
        .wr_en_i    (wr_en),
        .wr_addr_i  (wr_addr),
        .wr_bytes_i (wr_bytes[s*ROW_W+:ROW_W]),
        .rd_valid_i (rd_valid),
        .rd_addr0_i (rd_addr0),
        .rd_addr1_i (rd_addr1),
        .rd_two_i   (rd_two),
        .rd_base_i  (rd_base),
        .rt_valid_o (rt_valid[s]),
        .rt_bytes0_o(rt_bytes0[s*WIN_W+:WIN_W]),
        .rt_bytes1_o(rt_bytes1[s*WIN_W+:WIN_W]),
        .idle_o     (store_idle[s])
    );
  end

  // Allocation unit ports
  logic tbj_start;
  logic tbj_dir;
  logic tbj_block;
  logic tbw_req;
  logic [DW-1:0] tbw_d;
  logic tbw_hold;
  logic walk_dir;
  logic [DW-1:0] walk_front;
  logic walk_active;
  logic retire;
  logic alloc_idle;

  rds_tballoc u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbj_start_i  (tbj_start),
      .tbj_dir_o    (tbj_dir),
      .tbj_block_o  (tbj_block),
      .tbw_req_i    (tbw_req),
      .tbw_d_i      (tbw_d),
      .tbw_hold_o   (tbw_hold),
      .walk_dir_o   (walk_dir),
      .walk_front_i (walk_front),
      .walk_active_i(walk_active),
      .retire_i     (retire),
      .rd_issue_i   (rd_valid),
      .rd_return_i  (rt_valid[0]),
      .idle_o       (alloc_idle)
  );

  // Random numbers from one seeded generator, the same in every simulator
  function automatic longint unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % longint'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  function automatic longint unsigned name_hash(string text);
    longint unsigned hash = 64'hcbf29ce484222325;
    for (int k = 0; k < text.len(); k++) begin
      hash = (hash ^ longint'(text[k])) * 64'h100000001b3;
    end
    return hash == 0 ? 64'h1 : hash;
  endfunction

  function automatic logic [ROW_W-1:0] random_row();
    logic [ROW_W-1:0] row;
    for (int k = 0; k < ROW_W / 64; k++) row[k*64+:64] = next_random();
    return row;
  endfunction

  // Report a mismatch and stop after too many
  function automatic void fail(string text);
    $error("tb_tbstore: %s", text);
    failures++;
    if (failures > 20) $fatal(1, "tb_tbstore: too many mismatches");
  endfunction

  // Model of the stores and of the group layout
  logic [ROW_W-1:0] model[STORES][DEPTH];
  int width;
  int widths[3] = '{64, 128, 256};

  // Window of one row for the group that starts at store first
  function automatic logic [WIN_W-1:0] want_window(int first, logic [AW-1:0] addr,
                                                   logic [15:0] base);
    logic [WIN_W-1:0] window;
    logic [15:0] row;
    int member;
    for (int k = 0; k < WIN; k++) begin
      row = base + 16'(k);
      member = (int'(row) % width) / 64;
      window[k*8+:8] = model[first+member][addr][(int'(row)%64)*8+:8];
    end
    return window;
  endfunction

  // Reads waiting for their return
  typedef struct {
    logic [AW-1:0] addr0;
    logic [AW-1:0] addr1;
    logic two;
    logic [15:0] base;
    longint sent;
    int job;
    int d;
  } read_t;

  read_t reads[$];
  longint last_latency;

  // Row contents of the interlock test, a function of job and anti-diagonal
  function automatic logic [ROW_W-1:0] pattern_row(int job, int d);
    logic [ROW_W-1:0] row;
    longint unsigned mixed;
    for (int k = 0; k < ROW_W / 64; k++) begin
      mixed = (longint'(job) << 40) ^ (longint'(d) << 8) ^ longint'(k) ^ 64'h9e3779b97f4a7c15;
      mixed = mixed * 64'hbf58476d1ce4e5b9;
      row[k*64+:64] = mixed ^ (mixed >> 31);
    end
    return row;
  endfunction

  // Window of a row of a group of one array
  function automatic logic [WIN_W-1:0] row_window(logic [ROW_W-1:0] row, logic [15:0] base);
    logic [WIN_W-1:0] window;
    for (int k = 0; k < WIN; k++) begin
      window[k*8+:8] = row[((int'(base)+k)%64)*8+:8];
    end
    return window;
  endfunction

  // Check every return against the model, or against the row pattern of the
  // job the read belongs to, in request order
  always @(posedge clk) begin
    read_t want;
    logic [WIN_W-1:0] got0;
    logic [WIN_W-1:0] got1;
    logic [WIN_W-1:0] exp0;
    logic [WIN_W-1:0] exp1;
    if (rst_n && rt_valid != '0) begin
      if (rt_valid != '1) fail($sformatf("stores return out of step: %b", rt_valid));
      if (reads.size() == 0) begin
        fail("return with no read outstanding");
      end else begin
        want = reads.pop_front();
        last_latency = cycle - want.sent;
        for (int first = 0; first < STORES; first += width / 64) begin
          got0 = '0;
          got1 = '0;
          for (int s = first; s < first + width / 64; s++) begin
            got0 = got0 | rt_bytes0[s*WIN_W+:WIN_W];
            got1 = got1 | rt_bytes1[s*WIN_W+:WIN_W];
          end
          if (want.job >= 0) begin
            exp0 = row_window(pattern_row(want.job, want.d), want.base);
            exp1 = want.two ? row_window(pattern_row(want.job, want.d - 1), want.base) : '0;
          end else begin
            exp0 = want_window(first, want.addr0, want.base);
            exp1 = want.two ? want_window(first, want.addr1, want.base) : '0;
          end
          if (got0 !== exp0 || got1 !== exp1) begin
            fail($sformatf(
                 "width %0d group %0d rows %0d/%0d base %0d: window %0s/%0s",
                 width,
                 first,
                 want.addr0,
                 want.addr1,
                 want.base,
                 got0 === exp0 ? "ok" : "wrong",
                 got1 === exp1 ? "ok" : "wrong"
                 ));
          end
        end
        checked++;
      end
    end
  end

  // Drive one cycle of store commands
  task automatic idle_cycle();
    @(posedge clk);
    wr_en <= 1'b0;
    rd_valid <= 1'b0;
  endtask

  task automatic drive_write(logic [AW-1:0] addr);
    logic [ROW_W-1:0] row;
    for (int s = 0; s < STORES; s++) begin
      row = random_row();
      model[s][addr] = row;
      wr_bytes[s*ROW_W+:ROW_W] <= row;
    end
    wr_en   <= 1'b1;
    wr_addr <= addr;
  endtask

  task automatic drive_read(logic [AW-1:0] addr0, logic [AW-1:0] addr1, logic two,
                            logic [15:0] base);
    read_t entry;
    entry.addr0 = addr0;
    entry.addr1 = addr1;
    entry.two = two;
    entry.base = base;
    entry.sent = cycle;
    entry.job = -1;
    entry.d = 0;
    reads.push_back(entry);
    rd_valid <= 1'b1;
    rd_addr0 <= addr0;
    rd_addr1 <= two ? addr1 : AW'(next_random());
    rd_two   <= two;
    rd_base  <= base;
  endtask

  task automatic set_width(int new_width);
    width = new_width;
    for (int s = 0; s < STORES; s++) begin
      band[s*2+:2] <= new_width == 256 ? `RDS_BAND_256 : new_width == 128 ? `RDS_BAND_128 :
          `RDS_BAND_64;
      pos[s*2+:2] <= 2'(s % (new_width / 64));
    end
  endtask

  task automatic drain();
    while (reads.size() != 0) idle_cycle();
    repeat (3) idle_cycle();
  endtask

  // A neighbouring row for the second row of a pair
  function automatic logic [AW-1:0] neighbour(logic [AW-1:0] addr);
    if (addr == '0) return addr + 1'b1;
    if (addr == '1) return addr - 1'b1;
    return chance(50) ? addr + 1'b1 : addr - 1'b1;
  endfunction

  function automatic bit read_pending(logic [AW-1:0] addr);
    foreach (reads[k]) begin
      if (reads[k].addr0 == addr || (reads[k].two && reads[k].addr1 == addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Windows at every base, position and width, then mixed traffic
  task automatic test_windows();
    logic [AW-1:0] addr0;
    logic [AW-1:0] addr1;
    logic [AW-1:0] waddr;
    logic [15:0] base;
    logic two;
    bit write_now;
    int hot;
    int sweep;
    $display("tb_tbstore: filling %0d rows", DEPTH);
    for (int r = 0; r < DEPTH; r++) begin
      @(posedge clk);
      drive_write(AW'(r));
    end
    idle_cycle();

    foreach (widths[w]) begin
      set_width(widths[w]);
      repeat (2) idle_cycle();
      $display("tb_tbstore: width %0d, every window base", width);
      sweep = 0;
      while (sweep < 512) begin
        @(posedge clk);
        wr_en <= 1'b0;
        rd_valid <= 1'b0;
        if (reads.size() < CREDITS) begin
          addr0 = AW'(next_random());
          base  = 16'(sweep % 256) | (sweep >= 256 ? 16'(next_random()) & 16'hff00 : 16'h0000);
          drive_read(addr0, neighbour(addr0), sweep % 7 != 3, base);
          sweep++;
        end
      end
      drain();

      $display("tb_tbstore: width %0d, reads among writes", width);
      for (int n = 0; n < 3000; n++) begin
        @(posedge clk);
        wr_en <= 1'b0;
        rd_valid <= 1'b0;

        // Aim reads and writes at one macro group now and then
        hot = chance(60) ? pick(0, DEPTH / 512 - 1) : -1;
        two = chance(85);
        addr0 = hot < 0 ? AW'(next_random()) : AW'(hot * 512 + pick(0, 511));
        addr1 = neighbour(addr0);
        base = 16'(next_random());
        write_now = 1'b0;
        if (chance(70)) begin
          waddr = hot < 0 ? AW'(next_random()) : AW'(hot * 512 + pick(0, 511));
          if (!read_pending(waddr)) begin
            drive_write(waddr);
            write_now = 1'b1;
          end
        end
        if (reads.size() < CREDITS && chance(
                60
            ) && !(write_now && (waddr == addr0 || (two && waddr == addr1)))) begin
          drive_read(addr0, addr1, two, base);
        end
      end
      drain();
    end
  endtask

  // A write and a read on one macro
  task automatic meet_case(string name, logic [AW-1:0] waddr, logic [AW-1:0] addr0,
                           logic [AW-1:0] addr1, logic two, int extra);
    longint base_latency;
    @(posedge clk);
    wr_en <= 1'b0;
    drive_read(addr0, addr1, two, 16'(next_random()));
    drain();
    base_latency = last_latency;

    @(posedge clk);
    rd_valid <= 1'b0;
    drive_write(waddr);
    @(posedge clk);
    wr_en <= 1'b0;
    drive_read(addr0, addr1, two, 16'(next_random()));
    drain();
    if (last_latency != base_latency + extra) begin
      fail($sformatf("%s: latency %0d, want %0d", name, last_latency, base_latency + extra));
    end
    $display("tb_tbstore: %s, latency %0d then %0d", name, base_latency, last_latency);

    // Read the written row back
    @(posedge clk);
    drive_read(waddr, neighbour(waddr), 1'b1, 16'(next_random()));
    drain();
  endtask

  task automatic test_meet();
    int held;
    int group;
    int returned;
    set_width(64);
    $display("tb_tbstore: filling %0d rows", DEPTH);
    for (int r = 0; r < DEPTH; r++) begin
      @(posedge clk);
      drive_write(AW'(r));
    end
    idle_cycle();

    group = DEPTH / 512 > 2 ? 2 : 0;
    meet_case("even bank, one group", AW'(group * 512 + 20), AW'(group * 512 + 40),
              AW'(group * 512 + 41), 1'b1, 1);
    meet_case("odd bank, one group", AW'(group * 512 + 21), AW'(group * 512 + 100),
              AW'(group * 512 + 99), 1'b1, 1);
    meet_case("odd bank, row absent", AW'(group * 512 + 21), AW'(group * 512 + 100),
              AW'(group * 512 + 101), 1'b0, 0);
    meet_case("pair across groups", AW'(group * 512 + 512 + 6), AW'(group * 512 + 511),
              AW'(group * 512 + 512), 1'b1, 1);
    if (DEPTH / 512 > 1) begin
      meet_case("other group", AW'(20), AW'(512 + 40), AW'(512 + 41), 1'b1, 0);
    end
    set_width(256);
    meet_case("wide group", AW'(group * 512 + 33), AW'(group * 512 + 301), AW'(group * 512 + 300),
              1'b1, 1);

    // Writes into one group hold a queue of reads until they stop
    $display("tb_tbstore: reads queued behind a run of writes");
    returned = checked;
    for (int n = 0; n < 40; n++) begin
      @(posedge clk);
      rd_valid <= 1'b0;
      drive_write(AW'(group * 512 + 200 + n));
      if (n >= 2 && n < 2 + CREDITS) begin
        drive_read(AW'(group * 512 + 2 * n), AW'(group * 512 + 2 * n + 1), 1'b1,
                   16'(next_random()));
      end
    end
    @(posedge clk);
    wr_en <= 1'b0;
    rd_valid <= 1'b0;
    if (checked != returned) fail($sformatf("%0d reads passed the writes", checked - returned));
    held = 0;
    while (reads.size() != 0) begin
      idle_cycle();
      held++;
    end
    $display("tb_tbstore: %0d queued reads returned %0d cycles after the writes", CREDITS, held);
    if (held > CREDITS + 4) fail($sformatf("queued reads took %0d cycles after the writes", held));
    repeat (3) idle_cycle();
  endtask

  // Interlock: a sequencer and an engine around the allocation unit
  localparam int JOB_COUNT = 16;
  int job_rows[JOB_COUNT];
  int job_ahead[JOB_COUNT];
  bit job_walks[JOB_COUNT];
  bit job_dir[JOB_COUNT];
  int jobs_started;
  int jobs_retired;
  int hold_cycles;
  int block_cycles;
  int rows_walked;

  // Sequencer: start, then ask for one row per command
  int seq_job;
  int seq_d;
  int seq_last;
  int seq_gap;
  bit seq_run;
  bit interlock_on;
  int lag_job[WRITE_LAG];
  int lag_d[WRITE_LAG];
  bit lag_valid[WRITE_LAG];
  int done_jobs[$];
  longint done_cycle[$];

  always @(posedge clk) begin
    logic [AW-1:0] addr;
    if (interlock_on) begin
      tbj_start <= 1'b0;

      // Pass issued commands down a short pipeline to the store
      wr_en <= 1'b0;
      if (lag_valid[WRITE_LAG-1]) begin
        addr = job_dir[lag_job[WRITE_LAG-1]] ? AW'(DEPTH - 1 - lag_d[WRITE_LAG-1]) :
            AW'(lag_d[WRITE_LAG-1]);
        wr_en <= 1'b1;
        wr_addr <= addr;
        wr_bytes <= {STORES{pattern_row(lag_job[WRITE_LAG-1], lag_d[WRITE_LAG-1])}};
      end
      for (int k = WRITE_LAG - 1; k > 0; k--) begin
        lag_valid[k] = lag_valid[k-1];
        lag_job[k] = lag_job[k-1];
        lag_d[k] = lag_d[k-1];
      end
      lag_valid[0] = 1'b0;

      if (tbw_req && tbw_hold) hold_cycles++;
      if (tbj_block) block_cycles++;

      if (!seq_run) begin
        if (seq_job < JOB_COUNT && !tbj_block && chance(30)) begin
          tbj_start <= 1'b1;
          job_dir[seq_job] = tbj_dir;
          jobs_started++;
          seq_run = 1'b1;
          seq_d = 0;
          seq_gap = pick(1, 3);
          seq_last = job_rows[seq_job] + job_ahead[seq_job];
          if (seq_last > DEPTH) seq_last = DEPTH;
        end
      end else if (seq_gap > 0) begin
        seq_gap--;
        if (seq_gap == 0 && seq_last > 0) begin
          tbw_req <= 1'b1;
          tbw_d   <= '0;
        end
      end else if (seq_d >= seq_last) begin
        tbw_req <= 1'b0;
        done_jobs.push_back(seq_job);
        done_cycle.push_back(cycle + longint'(pick(20, 200)));
        seq_run = 1'b0;
        seq_job++;
      end else if (tbw_req && !tbw_hold && chance(90)) begin
        lag_valid[0] = 1'b1;
        lag_job[0] = seq_job;
        lag_d[0] = seq_d;
        seq_d++;
        if (seq_d < seq_last) begin
          tbw_d <= DW'(seq_d);
        end else begin
          tbw_req <= 1'b0;
        end
      end
    end
  end

  // Engine: walk each finished job from its end, then retire it
  // Like the block's engine, it shows as its front the next anti-diagonal it
  // will ask for, asks ahead within its credits, and some walks stop early
  // and retire with reads still out.
  int walk_job;
  bit walking;
  int next_d;
  int stop_d;
  int walk_pace;
  int late_cycles;
  int early_stops;

  always @(posedge clk) begin
    if (interlock_on) begin
      retire   <= 1'b0;
      rd_valid <= 1'b0;

      if (!walking && done_jobs.size() != 0 && done_cycle[0] <= cycle && !retire &&
          late_cycles == 0) begin
        walk_job = done_jobs.pop_front();
        void'(done_cycle.pop_front());
        if (!job_walks[walk_job]) begin
          retire <= 1'b1;
          jobs_retired++;
        end else begin
          if (walk_dir !== job_dir[walk_job]) begin
            fail($sformatf(
                 "job %0d walks direction %0d, filled %0d", walk_job, walk_dir, job_dir[walk_job]));
          end
          walking = 1'b1;
          next_d = job_rows[walk_job] - 1;
          stop_d = walk_job % 3 == 1 ? pick(-1, next_d) : -1;
          walk_pace = walk_job < 3 ? 10 : pick(5, 60);
        end
      end else if (walking) begin
        if (next_d >= 0 && reads.size() < CREDITS && chance(walk_pace)) begin
          drive_read(job_dir[walk_job] ? AW'(DEPTH - 1 - next_d) : AW'(next_d),
                     job_dir[walk_job] ? AW'(DEPTH - next_d) : AW'(next_d - 1), next_d > 0,
                     16'(next_random()));
          reads[$].job = walk_job;
          reads[$].d   = next_d;
          next_d -= 2;
        end
        if ((next_d < stop_d && reads.size() != 0) || (next_d < 0 && reads.size() == 0)) begin
          if (reads.size() != 0) early_stops++;
          walking = 1'b0;
          retire <= 1'b1;
          jobs_retired++;
          late_cycles = walk_job % 2 == 0 ? 2 : 0;
        end
      end

      // The walk of every other job stays shown for a cycle after its
      // retire, which the contract allows
      walk_active <= walking || late_cycles > 0;
      walk_front  <= walking && next_d >= 0 ? DW'(next_d) : '0;
      if (late_cycles > 0) late_cycles--;
    end
  end

  task automatic test_interlock();
    int rows_total;
    set_width(64);
    // The first jobs are fixed: two that share the store, one that needs all
    // of it, a depth trap, one with no row and a short one
    job_rows = '{4000, 4000, 8192, 9000, 0, 5, 7000, 1, 2, 6500, 8191, 300, 4000, 8100, 64, 3};
    for (int j = 0; j < JOB_COUNT; j++) begin
      if (j >= 6 && j != 10 && j != 13) job_rows[j] = chance(50) ? pick(1, DEPTH) : job_rows[j];
      job_ahead[j] = pick(0, 4);
      job_walks[j] = job_rows[j] > 0 && job_rows[j] <= DEPTH && !(j > 5 && chance(15));
      if (job_rows[j] > DEPTH || job_rows[j] == 0) job_ahead[j] = 0;
    end
    seq_job = 0;
    seq_run = 1'b0;
    walking = 1'b0;
    late_cycles = 0;
    early_stops = 0;
    jobs_started = 0;
    jobs_retired = 0;
    hold_cycles = 0;
    block_cycles = 0;
    for (int k = 0; k < WRITE_LAG; k++) lag_valid[k] = 1'b0;
    @(posedge clk);
    interlock_on = 1'b1;
    while (jobs_retired < JOB_COUNT) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("tb_tbstore: cycle %0d, %0d jobs started, %0d retired, %0d windows checked",
                 cycle, jobs_started, jobs_retired, checked);
      end
    end
    repeat (5) @(posedge clk);
    interlock_on = 1'b0;
    $display(
        "tb_tbstore: writer held %0d cycles, starts blocked %0d cycles, %0d walks stopped early",
        hold_cycles, block_cycles, early_stops);
    if (hold_cycles == 0) fail("the writer was never held");
    if (block_cycles == 0) fail("no start was ever blocked");
    if (early_stops == 0) fail("no walk stopped with reads out");
    if (!alloc_idle) fail("allocation unit not idle after the last retire");
  endtask

  // Watchdog
  initial begin
    @(posedge rst_n);
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "tb_tbstore: watchdog after %0d cycles", watchdog_cycles);
  end

  // Run the test
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "windows";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "seed_tbstore";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2000000;
    rng_state = name_hash(seed_name);
    $display("tb_tbstore: test %s, seed %s, depth %0d", test_name, seed_name, DEPTH);

    wr_en = 1'b0;
    wr_addr = '0;
    wr_bytes = '0;
    rd_valid = 1'b0;
    rd_addr0 = '0;
    rd_addr1 = '0;
    rd_two = 1'b0;
    rd_base = '0;
    band = '0;
    pos = '0;
    tbj_start = 1'b0;
    tbw_req = 1'b0;
    tbw_d = '0;
    walk_front = '0;
    walk_active = 1'b0;
    retire = 1'b0;
    interlock_on = 1'b0;
    width = 64;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "windows": test_windows();
      "meet": test_meet();
      "interlock": test_interlock();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (store_idle != '1) fail("stores not idle at the end");
    $display("tb_tbstore: %0d windows checked, %0d mismatches", checked, failures);
    if (failures != 0) $fatal(1, "tb_tbstore: FAIL");
    $display("tb_tbstore: PASS");
    $finish;
  end

endmodule
