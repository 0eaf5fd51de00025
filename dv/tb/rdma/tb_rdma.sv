// Read DMA testbench

`timescale 1ns / 1ps
`include "rds_defs.vh"

module tb_rdma #(
    parameter int REQUESTERS = 9,
    parameter int SCREEN_FIRST = 9,
    parameter int SCREENERS = 0
);

  localparam int LEN_W = 16;
  localparam int SCREEN_READS = 6;
  localparam int SCREEN_RATE = 6;
  localparam int SCREEN_DEPTH = 256;
  localparam logic [31:0] SCREEN_REGION = 32'h0003_0000;
  localparam int IDS = `RDS_AXI_MAX_READS;
  localparam int ADDR_W = `RDS_AXI_ADDR_W;
  localparam int DATA_W = `RDS_AXI_DATA_W;

  // Run settings, from plusargs
  string seed_name;
  longint unsigned rng_state;
  int requests_each;
  int latency_min;
  int latency_max;
  int ar_ready_pct;
  int r_valid_pct;
  int rsp_ready_pct;
  int error_pct;
  int stream_mode;
  int watchdog_cycles;
  longint unsigned error_salt;
  int screen_bytes;
  int screen_gap;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Requester ports
  logic [REQUESTERS-1:0] req_valid;
  logic [REQUESTERS-1:0] req_ready;
  logic [REQUESTERS*ADDR_W-1:0] req_addr;
  logic [REQUESTERS*LEN_W-1:0] req_len;
  logic [REQUESTERS-1:0] rsp_valid;
  logic [REQUESTERS-1:0] rsp_ready;
  logic [REQUESTERS*DATA_W-1:0] rsp_data;
  logic [REQUESTERS-1:0] rsp_err;
  logic [REQUESTERS-1:0] rsp_last;

  // AXI read ports
  logic [`RDS_AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [`RDS_AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  rds_rdma #(
      .REQUESTERS  (REQUESTERS),
      .LEN_W       (LEN_W),
      .SCREEN_FIRST(SCREEN_FIRST),
      .SCREENERS   (SCREENERS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_addr_i   (req_addr),
      .req_len_i    (req_len),
      .rsp_valid_o  (rsp_valid),
      .rsp_ready_i  (rsp_ready),
      .rsp_data_o   (rsp_data),
      .rsp_err_o    (rsp_err),
      .rsp_last_o   (rsp_last),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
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

  // Memory contents and failed beats are functions of the beat address
  function automatic logic [DATA_W-1:0] memory_beat(logic [ADDR_W-1:0] addr);
    logic [63:0] mixed = (addr ^ 64'h9e3779b97f4a7c15) * 64'hbf58476d1ce4e5b9;
    return {mixed ^ 64'h0123456789abcdef, addr};
  endfunction

  function automatic logic [1:0] memory_resp(logic [ADDR_W-1:0] addr);
    longint unsigned mixed = ((addr >> 4) ^ error_salt) * 64'h94d049bb133111eb;
    mixed = mixed ^ (mixed >> 29);
    if (int'(mixed % 1000) < error_pct * 10) begin
      return mixed[40] ? `RDS_AXI_RESP_DECERR : `RDS_AXI_RESP_SLVERR;
    end
    return mixed[41] ? `RDS_AXI_RESP_EXOKAY : `RDS_AXI_RESP_OKAY;
  endfunction

  // Slave model: bursts in flight with the cycle each may start returning
  typedef struct {
    logic [`RDS_AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    int beats;
    int sent;
    longint ready_cycle;
  } burst_t;

  burst_t bursts[$];
  longint cycle = 0;
  int current_burst;
  longint r_beats = 0;
  longint r_first_cycle = -1;
  longint r_last_cycle = 0;

  // Requester model: expected beats in request order
  typedef struct {
    logic [ADDR_W-1:0] addr;
    bit last;
  } beat_t;

  beat_t expected[REQUESTERS][$];
  int issued[REQUESTERS];
  int gap[REQUESTERS];
  longint checked_beats = 0;
  longint error_beats = 0;
  int failures = 0;

  function automatic bit is_screen(int r);
    return r >= SCREEN_FIRST && r < SCREEN_FIRST + SCREENERS;
  endfunction

  function automatic void new_request(int r);
    logic [ADDR_W-1:0] addr;
    int bytes;
    if (is_screen(r)) begin
      bytes = screen_bytes != 0 ? screen_bytes : 16 * pick(1, 64);
      addr = {SCREEN_REGION + 32'(r), 20'(pick(0, 1048575)), 12'(pick(0, 255) << 4)};
      if (screen_bytes != 0) addr[7:0] = 8'd0;
    end else if (r == 0) begin
      bytes = 64;
      addr = {32'h0000_1000, 16'h0000, 10'(pick(0, 1023)), 6'd0};
    end else if (stream_mode != 0 || chance(50)) begin
      bytes = 256;
      addr = {32'h0001_0000 + 32'(r), 32'(pick(0, 4095)) << 8};
    end else begin
      bytes = 16 * pick(1, chance(20) ? 256 : 32);
      addr = {32'h0002_0000 + 32'(r), 20'(pick(0, 1048575)), 12'(pick(0, 255) << 4)};
      if (chance(30)) begin
        addr[11:0] = 12'(4096 - 16 * pick(1, 8));
      end
    end
    req_addr[r*ADDR_W+:ADDR_W] <= addr;
    req_len[r*LEN_W+:LEN_W] <= LEN_W'(bytes);
    req_valid[r] <= 1'b1;
  endfunction

  // Read the run settings
  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "quiet_harbour";
    if (!$value$plusargs("requests=%d", requests_each)) requests_each = 80;
    if (!$value$plusargs("latency_min=%d", latency_min)) latency_min = 1;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 200;
    if (!$value$plusargs("ar_ready=%d", ar_ready_pct)) ar_ready_pct = 80;
    if (!$value$plusargs("r_valid=%d", r_valid_pct)) r_valid_pct = 80;
    if (!$value$plusargs("rsp_ready=%d", rsp_ready_pct)) rsp_ready_pct = 70;
    if (!$value$plusargs("errors=%d", error_pct)) error_pct = 3;
    if (!$value$plusargs("stream=%d", stream_mode)) stream_mode = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    if (!$value$plusargs("screen_bytes=%d", screen_bytes)) screen_bytes = 0;
    if (!$value$plusargs("screen_gap=%d", screen_gap)) screen_gap = 0;
    rng_state = name_hash(seed_name);
    error_salt = name_hash({seed_name, "/errors"});
    $display("tb_rdma: seed %s, %0d requests a requester, latency %0d to %0d, %0d%% errors",
             seed_name, requests_each, latency_min, latency_max, error_pct);
    if (SCREENERS > 0) begin
      $display("tb_rdma: screening requesters %0d to %0d, %0s bytes a request, gap up to %0d",
               SCREEN_FIRST, SCREEN_FIRST + SCREENERS - 1,
               screen_bytes != 0 ? $sformatf("%0d", screen_bytes) : "16 to 1024", screen_gap);
    end
  end

  // Reset
  initial begin
    req_valid = '0;
    req_addr = '0;
    req_len = '0;
    rsp_ready = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    for (int r = 0; r < REQUESTERS; r++) begin
      issued[r] = 0;
      gap[r] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Slave address and data channels
  int ready_list[$];
  int k;
  logic [ADDR_W-1:0] addr;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (arvalid && arready) begin
        bursts.push_back('{id: arid, addr: araddr, beats: int'(arlen) + 1, sent: 0,
                           ready_cycle: cycle + longint'(pick(latency_min, latency_max))});
      end
      if (rvalid) begin
        r_beats <= r_beats + 1;
        if (r_first_cycle < 0) r_first_cycle <= cycle;
        r_last_cycle <= cycle;
        bursts[current_burst].sent++;
        if (bursts[current_burst].sent == bursts[current_burst].beats) begin
          bursts.delete(current_burst);
        end
      end
      arready <= chance(ar_ready_pct);

      // Return a beat of a random burst whose latency has passed
      rvalid <= 1'b0;
      if (chance(r_valid_pct)) begin
        ready_list.delete();
        for (int k = 0; k < bursts.size(); k++) begin
          if (bursts[k].ready_cycle <= cycle) ready_list.push_back(k);
        end
        if (ready_list.size() > 0) begin
          k = ready_list[pick(0, ready_list.size() - 1)];
          addr = bursts[k].addr + ADDR_W'(16 * bursts[k].sent);
          current_burst <= k;
          rvalid <= 1'b1;
          rid <= bursts[k].id;
          rdata <= memory_beat(addr);
          rresp <= memory_resp(addr);
          rlast <= bursts[k].sent + 1 == bursts[k].beats;
        end
      end
    end
  end

  // Watch the screening meter, its reads in flight, its fairness and the IDs
  // left to the other requesters
  bit screen_id[IDS];
  int screen_flight = 0;
  int other_flight = 0;
  int tokens = SCREEN_DEPTH;
  int screen_flight_max = 0;
  int other_beside_full = 0;
  bit tokens_emptied = 1'b0;
  longint screen_total = 0;
  longint screen_first = -1;
  longint screen_last = 0;
  longint asked_beats[REQUESTERS];
  longint issued_beats[REQUESTERS];
  int fair_bursts[REQUESTERS];
  int ar_req;
  int ar_bytes;
  bit all_waiting;

  function automatic int requester_of(logic [ADDR_W-1:0] addr);
    logic [31:0] high = addr[63:32];
    if (high >= SCREEN_REGION && high < SCREEN_REGION + 32'(REQUESTERS)) return int'(high - SCREEN_REGION);
    if (high >= 32'h0002_0000) return int'(high - 32'h0002_0000);
    if (high >= 32'h0001_0000) return int'(high - 32'h0001_0000);
    return 0;
  endfunction

  initial begin
    for (int r = 0; r < REQUESTERS; r++) begin
      asked_beats[r] = 0;
      issued_beats[r] = 0;
      fair_bursts[r] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && SCREENERS > 0) begin
      // Free the reads whose last beat returns
      if (rvalid && rready && rlast) begin
        if (screen_id[rid]) screen_flight--;
        else other_flight--;
      end

      // Pay for each accepted screening burst, then add this cycle's tokens
      ar_bytes = 0;
      if (arvalid && arready) begin
        ar_req = requester_of(araddr);
        screen_id[arid] = is_screen(ar_req);
        issued_beats[ar_req] += longint'(arlen) + 1;
        if (is_screen(ar_req)) begin
          ar_bytes = 16 * (int'(arlen) + 1);
          screen_flight++;
          screen_total += ar_bytes;
          if (screen_first < 0) screen_first = cycle;
          screen_last = cycle;
          all_waiting = 1'b1;
          for (int s = SCREEN_FIRST; s < SCREEN_FIRST + SCREENERS; s++) begin
            if (s != ar_req && !req_valid[s] && asked_beats[s] <= issued_beats[s]) all_waiting = 1'b0;
          end
          if (all_waiting) fair_bursts[ar_req]++;
        end else begin
          other_flight++;
        end
      end
      if (ar_bytes > tokens) begin
        $error("tb_rdma: screening burst of %0d bytes with %0d bytes in the bucket", ar_bytes, tokens);
        failures++;
      end
      tokens = tokens - ar_bytes;
      if (ar_bytes > 0 && tokens < SCREEN_RATE) tokens_emptied = 1'b1;
      tokens = tokens + SCREEN_RATE > SCREEN_DEPTH ? SCREEN_DEPTH : tokens + SCREEN_RATE;

      // Check the reads in flight
      if (screen_flight > SCREEN_READS) begin
        $error("tb_rdma: %0d screening reads in flight", screen_flight);
        failures++;
      end
      if (screen_flight > screen_flight_max) screen_flight_max = screen_flight;
      if (screen_flight == SCREEN_READS && other_flight > other_beside_full) begin
        other_beside_full = other_flight;
      end
    end
  end

  // Report the screening figures and check the limits, fairness and IDs
  function automatic void check_screening();
    int least = 1 << 30;
    int most = 0;
    longint span = screen_last - screen_first + 1;
    for (int s = SCREEN_FIRST; s < SCREEN_FIRST + SCREENERS; s++) begin
      if (fair_bursts[s] < least) least = fair_bursts[s];
      if (fair_bursts[s] > most) most = fair_bursts[s];
    end
    $display("tb_rdma: screening %0d bytes in %0d cycles (%0.2f a cycle), at most %0d in flight, %0d other reads beside a full set",
             screen_total, span, real'(screen_total) / real'(span), screen_flight_max, other_beside_full);
    $display("tb_rdma: screening bursts while all four wait, least %0d and most %0d", least, most);
    if (screen_total > longint'(SCREEN_DEPTH) + longint'(SCREEN_RATE) * span) begin
      $error("tb_rdma: screening read more than its rate allows");
      failures++;
    end
    if (screen_flight_max != SCREEN_READS) begin
      $error("tb_rdma: screening reads never reached their limit of %0d in flight", SCREEN_READS);
      failures++;
    end
    if (!tokens_emptied) begin
      $error("tb_rdma: the screening bucket never emptied");
      failures++;
    end
    if (most - least > 2 + most / 10) begin
      $error("tb_rdma: screening requesters got %0d to %0d bursts", least, most);
      failures++;
    end
    if (stream_mode != 0 && other_beside_full < IDS - SCREEN_READS) begin
      $error("tb_rdma: with %0d screening reads in flight the others held at most %0d IDs",
             SCREEN_READS, other_beside_full);
      failures++;
    end
  endfunction

  // Requesters: issue, then check every beat in request order
  logic [ADDR_W-1:0] req_base;
  int beats;
  beat_t want;
  logic want_err;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (req_valid[r] && req_ready[r]) begin
          req_base = req_addr[r*ADDR_W+:ADDR_W];
          beats = int'(req_len[r*LEN_W+:LEN_W]) / 16;
          asked_beats[r] += beats;
          for (int b = 0; b < beats; b++) begin
            expected[r].push_back('{addr: req_base + ADDR_W'(16 * b), last: b == beats - 1});
          end
          issued[r]++;
          req_valid[r] <= 1'b0;
          if (is_screen(r)) begin
            gap[r] <= pick(0, screen_gap);
          end else begin
            gap[r] <= stream_mode != 0 ? 0 : pick(0, 40);
          end
        end else if (!req_valid[r] && issued[r] < requests_each && expected[r].size() < 600) begin
          if (gap[r] > 0) begin
            gap[r] <= gap[r] - 1;
          end else begin
            new_request(r);
          end
        end

        if (rsp_valid[r] && rsp_ready[r]) begin
          if (expected[r].size() == 0) begin
            $error("tb_rdma: requester %0d got a beat it did not ask for", r);
            failures++;
          end else begin
            want = expected[r].pop_front();
            want_err = memory_resp(want.addr) >= `RDS_AXI_RESP_SLVERR;
            if (rsp_data[r*DATA_W+:DATA_W] !== memory_beat(want.addr) || rsp_err[r] !== want_err ||
                rsp_last[r] !== want.last) begin
              $error("tb_rdma: requester %0d beat at %h: data %0s, error %b (want %b), last %b (want %b)",
                     r, want.addr, rsp_data[r*DATA_W+:DATA_W] === memory_beat(want.addr) ? "ok" : "wrong",
                     rsp_err[r], want_err, rsp_last[r], want.last);
              failures++;
            end
            checked_beats++;
            if (want_err) error_beats++;
          end
        end
        rsp_ready[r] <= stream_mode != 0 ? 1'b1 : chance(rsp_ready_pct);
      end
    end
  end

  // Report progress and finish
  initial begin
    bit done;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      done = 1'b1;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (issued[r] < requests_each || expected[r].size() != 0 || req_valid[r]) done = 1'b0;
      end
      if (cycle % 20000 == 0) begin
        $display("tb_rdma: cycle %0d, %0d beats checked, %0d with errors", cycle, checked_beats, error_beats);
      end
      if (failures > 20) begin
        $display("tb_rdma: FAIL after %0d mismatches", failures);
        $fatal(1, "tb_rdma: too many mismatches");
      end
      if (done) begin
        repeat (20) @(posedge clk);
        if (rsp_valid != '0 || bursts.size() != 0) begin
          $error("tb_rdma: beats left over at the end");
          failures++;
        end
        $display("tb_rdma: %0d beats checked, %0d with errors, R channel busy %0.1f%% of %0d cycles",
                 checked_beats, error_beats, 100.0 * real'(r_beats) / real'(r_last_cycle - r_first_cycle + 1),
                 r_last_cycle - r_first_cycle + 1);
        if (stream_mode != 0 && real'(r_beats) < 0.6 * real'(r_last_cycle - r_first_cycle + 1)) begin
          $error("tb_rdma: streaming kept the R channel busy under 60%% of the time");
          failures++;
        end
        if (SCREENERS > 0) check_screening();
        if (failures == 0 && error_pct > 0 && error_beats == 0) begin
          $error("tb_rdma: no failed beat was returned, so error marks went unchecked");
          failures++;
        end
        if (failures == 0) begin
          $display("tb_rdma: PASS");
          $finish;
        end else begin
          $display("tb_rdma: FAIL with %0d mismatches", failures);
          $fatal(1, "tb_rdma: mismatches");
        end
      end
      if (cycle > watchdog_cycles) begin
        $display("tb_rdma: FAIL, watchdog after %0d cycles", cycle);
        $fatal(1, "tb_rdma: watchdog");
      end
    end
  end

endmodule
