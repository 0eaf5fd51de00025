// Read DMA testbench

`timescale 1ns / 1ps
`include "rds_defs.vh"

module tb_rdma;

  localparam int REQUESTERS = 9;
  localparam int LEN_W = 16;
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
      .REQUESTERS(REQUESTERS),
      .LEN_W     (LEN_W)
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

  function automatic void new_request(int r);
    logic [ADDR_W-1:0] addr;
    int bytes;
    if (r == 0) begin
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
    rng_state = name_hash(seed_name);
    error_salt = name_hash({seed_name, "/errors"});
    $display("tb_rdma: seed %s, %0d requests a requester, latency %0d to %0d, %0d%% errors",
             seed_name, requests_each, latency_min, latency_max, error_pct);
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
          for (int b = 0; b < beats; b++) begin
            expected[r].push_back('{addr: req_base + ADDR_W'(16 * b), last: b == beats - 1});
          end
          issued[r]++;
          req_valid[r] <= 1'b0;
          gap[r] <= stream_mode != 0 ? 0 : pick(0, 40);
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
