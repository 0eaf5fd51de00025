// Partition and steering controller

`include "rds_defs.vh"

module rds_reconf (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Register writes
    input  wire                                   part_write_i,
    input  wire [                `RDS_PART_W-1:0] part_code_i,
    input  wire                                   rejected_clear_i,
    // Arrays and the jobs waiting to start on them
    input  wire [            `RDS_NUM_ARRAYS-1:0] array_idle_i,
    input  wire [            `RDS_NUM_ARRAYS-1:0] waiting_i,
    // Partition in force, next, for picks and as each feeder sees it
    output wire [                `RDS_PART_W-1:0] part_o,
    output wire [                `RDS_PART_W-1:0] part_next_o,
    output wire [                `RDS_PART_W-1:0] part_pick_o,
    output wire [`RDS_NUM_ARRAYS*`RDS_PART_W-1:0] part_feed_o,
    // Register state
    output wire [                `RDS_PART_W-1:0] requested_o,
    output wire                                   pending_o,
    output wire                                   rejected_o,
    output wire                                   switch_o,
    // Drain control
    output wire [            `RDS_NUM_ARRAYS-1:0] affected_o,
    output wire [            `RDS_NUM_ARRAYS-1:0] back_o,
    output wire [            `RDS_NUM_ARRAYS-1:0] pick_enable_o,
    // Steering writes, and the flight and picks of each queue
    input  wire                                   steer_write_i,
    input  wire [               `RDS_QUEUE_W-1:0] steer_queue_i,
    input  wire [                            1:0] steer_home_i,
    input  wire [            `RDS_NUM_QUEUES-1:0] queue_busy_i,
    input  wire [            `RDS_NUM_QUEUES-1:0] queue_pick_i,
    // Steering state of each queue
    output wire [          `RDS_NUM_QUEUES*2-1:0] home_o,
    output wire [          `RDS_NUM_QUEUES*2-1:0] steer_o,
    output wire [            `RDS_NUM_QUEUES-1:0] steer_pending_o
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer PART_W = `RDS_PART_W;
  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer HOME_W = 2;

  // Partition state
  reg [PART_W-1:0] current_reg;
  reg [PART_W-1:0] requested_reg;
  reg pending_reg;
  reg rejected_reg;
  reg accept_reg;
  reg quiet_reg;
  reg switch_reg;
  reg [ARRAYS*PART_W-1:0] feed_reg;

  // Give the leader and band width of the group of each array
  function [4*ARRAYS-1:0] groups;
    input [PART_W-1:0] part;
    begin
      groups = {2'd3, `RDS_BAND_64, 2'd2, `RDS_BAND_64, 2'd1, `RDS_BAND_64, 2'd0, `RDS_BAND_64};
      if (part[`RDS_PART_JOINALL]) begin
        groups = {4{2'd0, `RDS_BAND_256}};
      end else begin
        if (part[`RDS_PART_JOIN01]) groups[7:0] = {2{2'd0, `RDS_BAND_128}};
        if (part[`RDS_PART_JOIN23]) groups[15:8] = {2{2'd2, `RDS_BAND_128}};
      end
    end
  endfunction

  // Check a written code against the table
  wire code_legal = (part_code_i == `RDS_PART_4X64) || (part_code_i == `RDS_PART_128_64_64) ||
      (part_code_i == `RDS_PART_64_64_128) || (part_code_i == `RDS_PART_2X128) ||
      (part_code_i == `RDS_PART_1X256);
  wire accept = part_write_i && code_legal && !pending_reg;
  wire reject = part_write_i && !accept;
  wire change = accept && (part_code_i != current_reg);

  // Find the arrays whose group the pending change alters
  wire [4*ARRAYS-1:0] groups_now = groups(current_reg);
  wire [4*ARRAYS-1:0] groups_next = groups(requested_reg);
  reg [ARRAYS-1:0] affected;
  integer a;
  integer m;
  always @* begin
    for (a = 0; a < ARRAYS; a = a + 1) begin
      affected[a] = pending_reg && (groups_now[4*a+:4] != groups_next[4*a+:4]);
    end
  end

  // Wait for the affected arrays to end their forward passes and walks
  // A job validated for the old width that still waits in a feeder slot would
  // start on the old partition, so it holds the change as well.
  wire drain_done = ((~array_idle_i | waiting_i) & affected) == {ARRAYS{1'b0}};

  // Switch two cycles after the drain is seen, from registers only
  // Two cycles in a row are needed because an array can read idle for one
  // cycle between passes. The switch itself is registered so that the chain and the
  // traceback units can take the new code on the same edge as the feeders.
  always @(posedge clk) begin
    if (!rst_n) begin
      current_reg   <= `RDS_PART_4X64;
      requested_reg <= `RDS_PART_4X64;
      pending_reg   <= 1'b0;
      rejected_reg  <= 1'b0;
      accept_reg    <= 1'b0;
      quiet_reg     <= 1'b0;
      switch_reg    <= 1'b0;
      feed_reg      <= {ARRAYS{`RDS_PART_4X64}};
    end else begin
      // Take an accepted write
      if (accept) begin
        requested_reg <= part_code_i;
      end
      if (change) begin
        pending_reg <= 1'b1;
      end
      accept_reg <= change;

      // Hold a rejection until software clears it
      if (reject) begin
        rejected_reg <= 1'b1;
      end else if (rejected_clear_i) begin
        rejected_reg <= 1'b0;
      end

      // Drain, then switch
      quiet_reg  <= pending_reg && drain_done && !switch_reg;
      switch_reg <= pending_reg && quiet_reg && drain_done && !switch_reg;
      if (switch_reg) begin
        current_reg <= requested_reg;
        pending_reg <= 1'b0;
        quiet_reg   <= 1'b0;
        for (m = 0; m < ARRAYS; m = m + 1) begin
          if (affected[m]) begin
            feed_reg[m*PART_W+:PART_W] <= requested_reg;
          end
        end
      end
    end
  end

  // Drive the outputs
  // A feeder of an array that the change leaves alone keeps its old code,
  // which gives it the same group, so it sees no change and does not wait.
  assign part_o = current_reg;
  assign part_next_o = switch_reg ? requested_reg : current_reg;
  assign part_pick_o = pending_reg ? requested_reg : current_reg;
  assign part_feed_o = feed_reg;
  assign requested_o = requested_reg;
  assign pending_o = pending_reg;
  assign rejected_o = rejected_reg;
  assign switch_o = switch_reg;
  assign affected_o = affected;
  assign back_o = affected & {ARRAYS{accept_reg}};
  assign pick_enable_o = ~back_o;

  // Decode a STEER write to its queue
  wire [QUEUES-1:0] steer_select = {{(QUEUES - 1) {1'b0}}, steer_write_i} << steer_queue_i;

  // Steer each queue to its home array
  // A pick in the cycle of the write counts as flight, because the queue's
  // busy flag shows it only a cycle later. A busy queue keeps its old home and
  // stays off the pick until its jobs have left flight, so that its jobs never
  // run on two groups at once.
  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_steer
      localparam integer HOME_FIRST = q % ARRAYS;
      localparam [HOME_W-1:0] HOME_RESET = HOME_FIRST[HOME_W-1:0];

      reg [HOME_W-1:0] home_reg;
      reg [HOME_W-1:0] home_next;
      reg [HOME_W-1:0] steer_reg;
      reg [HOME_W-1:0] steer_next;
      reg steer_pending_reg;
      reg steer_pending_next;

      wire move_now = !queue_busy_i[q] && !queue_pick_i[q];

      always @* begin
        home_next          = home_reg;
        steer_next         = steer_reg;
        steer_pending_next = steer_pending_reg;

        // Move a pending change once nothing is in flight
        if (steer_pending_reg && !queue_busy_i[q]) begin
          home_next          = steer_reg;
          steer_pending_next = 1'b0;
        end

        // Take a write, and move at once with nothing in flight
        if (steer_select[q]) begin
          steer_next = steer_home_i;
          if (move_now) begin
            home_next          = steer_home_i;
            steer_pending_next = 1'b0;
          end else begin
            steer_pending_next = 1'b1;
          end
        end
      end

      // Keep STEER over a queue reset, which does not reach this unit
      always @(posedge clk) begin
        if (!rst_n) begin
          home_reg          <= HOME_RESET;
          steer_reg         <= HOME_RESET;
          steer_pending_reg <= 1'b0;
        end else begin
          home_reg          <= home_next;
          steer_reg         <= steer_next;
          steer_pending_reg <= steer_pending_next;
        end
      end

      assign home_o[q*HOME_W+:HOME_W] = home_reg;
      assign steer_o[q*HOME_W+:HOME_W] = steer_reg;
      assign steer_pending_o[q] = steer_pending_reg;
    end
  endgenerate

endmodule
