// Partition and steering checker

`include "rds_defs.vh"

module rds_reconf_chk #(
    parameter int ARRAYS = `RDS_NUM_ARRAYS,
    parameter int QUEUES = `RDS_NUM_QUEUES
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          part_write_i,
    input logic [       `RDS_PART_W-1:0] part_code_i,
    input logic [            ARRAYS-1:0] array_idle_i,
    input logic [            ARRAYS-1:0] waiting_i,
    input logic [       `RDS_PART_W-1:0] part_o,
    input logic [       `RDS_PART_W-1:0] part_next_o,
    input logic [       `RDS_PART_W-1:0] part_pick_o,
    input logic [ARRAYS*`RDS_PART_W-1:0] part_feed_o,
    input logic [       `RDS_PART_W-1:0] requested_o,
    input logic                          pending_o,
    input logic                          rejected_o,
    input logic                          switch_o,
    input logic [            ARRAYS-1:0] affected_o,
    input logic [            ARRAYS-1:0] back_o,
    input logic [            ARRAYS-1:0] pick_enable_o,
    input logic                          steer_write_i,
    input logic [      `RDS_QUEUE_W-1:0] steer_queue_i,
    input logic [                   1:0] steer_home_i,
    input logic [            QUEUES-1:0] queue_busy_i,
    input logic [            QUEUES-1:0] queue_pick_i,
    input logic [          QUEUES*2-1:0] home_o,
    input logic [          QUEUES*2-1:0] steer_o,
    input logic [            QUEUES-1:0] steer_pending_o
);

  import rds_part_pkg::*;

  wire [ARRAYS-1:0] busy = ~array_idle_i | waiting_i;

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Codes in force and requested are in the table
  a_current_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> legal(part_o) && legal(requested_o))
  else $error("rds_reconf: code %b in force, %b requested", part_o, requested_o);

  // A pending change is never replaced
  a_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pending_o |=> requested_o == $past(requested_o))
  else $error("rds_reconf: pending change replaced");

  a_write_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && part_write_i && (pending_o || !legal(part_code_i)) |=> rejected_o)
  else $error("rds_reconf: write of %b not rejected", $past(part_code_i));

  a_change_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && part_write_i && !pending_o && legal(part_code_i) && (part_code_i != part_o) |=>
      pending_o && requested_o == $past(part_code_i))
  else $error("rds_reconf: accepted change not pending");

  // PENDING clears only when the affected arrays are idle
  a_switch_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && switch_o |-> pending_o && (busy & affected_o) == '0)
  else $error("rds_reconf: switch with affected arrays %b busy", busy & affected_o);

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pending_o && !switch_o |=> pending_o)
  else $error("rds_reconf: PENDING cleared without a switch");

  // Drain bound: PENDING clears within three cycles of the drain seen twice
  // PENDING is only required to be seen clear once, because a new change can
  // be accepted in the first cycle after the switch and set it again.
  a_drain_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pending_o && (busy & affected_o) == '0 ##1 (busy & affected_o) == '0 |->
      ##[0:2] !pending_o)
  else $error("rds_reconf: PENDING still set three cycles after the drain");

  // Note a change accepted in the cycle after a switch
  logic switch_before;
  always_ff @(posedge clk) switch_before <= rst_n && switch_o;

  c_change_after_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && switch_before && part_write_i && !pending_o && legal(part_code_i) &&
      part_code_i != part_o);

  // Note the drain end that the controller acts on, every affected array
  // idle with no old job waiting for two cycles in a row. A pass that ends
  // can leave its array idle for one cycle before it is busy again.
  wire drain_now = pending_o && ((busy & affected_o) == '0);
  logic drain_before;
  logic drain_seen;

  always_ff @(posedge clk) begin
    drain_before <= rst_n && drain_now;
    if (!rst_n || !pending_o) drain_seen <= 1'b0;
    else if (drain_now && drain_before) drain_seen <= 1'b1;
  end

  // Drain bound: the drain ends with the last pass and walk on the affected
  // arrays. Once it is seen, no affected array is busy again before the
  // switch, and the switch follows within three cycles (a_drain_switch).
  a_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pending_o && drain_seen |-> (busy & affected_o) == '0)
  else $error("rds_reconf: affected arrays %b busy again after the drain end", busy & affected_o);

  c_drain_end :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pending_o && drain_seen);

  // CURRENT changes only then, to the requested code
  a_current_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !switch_o |=> part_o == $past(part_o))
  else $error("rds_reconf: CURRENT changed outside a switch");

  a_current_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && switch_o |=> part_o == $past(requested_o) && !pending_o)
  else $error("rds_reconf: switch did not take the requested code");

  a_next_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> part_o == $past(part_next_o))
  else $error("rds_reconf: next code does not lead the code in force");

  a_pick_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> part_pick_o == (pending_o ? requested_o : part_o))
  else $error("rds_reconf: picks follow %b", part_pick_o);

  genvar a;
  generate
    for (a = 0; a < ARRAYS; a++) begin : g_array
      wire [3:0] group_now = groups(part_o)[4*a+:4];
      wire [3:0] group_next = groups(requested_o)[4*a+:4];
      wire [3:0] group_feed = groups(part_feed_o[a*`RDS_PART_W+:`RDS_PART_W])[4*a+:4];

      // Affected arrays are those whose group the pending change alters
      a_affected :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n |-> affected_o[a] == (pending_o && (group_now != group_next)))
      else $error("rds_reconf: array %0d affected flag wrong", a);

      // No unaffected group's pick is stalled
      a_pick_not_stalled :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !affected_o[a] |-> pick_enable_o[a])
      else $error("rds_reconf: pick of unaffected array %0d stalled", a);

      // A squash-back touches only affected arrays, once, after the accept
      a_back_affected :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && back_o[a] |-> affected_o[a] && $past(part_write_i) && !$past(pending_o))
      else $error("rds_reconf: squash-back of array %0d", a);

      a_back_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && back_o[a] |=> !back_o[a])
      else $error("rds_reconf: squash-back of array %0d held", a);

      // Each feeder sees the group that its array has in force
      a_feed_group :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> group_feed == group_now)
      else $error("rds_reconf: feeder %0d sees another group", a);

      // The arrays left alone are never held idle by the change
      c_unaffected_busy :
      cover property (@(posedge clk) disable iff (!rst_n)
          rst_n && switch_o && !affected_o[a] && !array_idle_i[a]);
    end
  endgenerate

  c_reject_pending :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && part_write_i && pending_o);

  c_switch :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && switch_o);

  // Steering of each queue
  // The cycle before is kept in registers of this checker. With $past and
  // $stable these properties misfired out of reset in the Verilator build.
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    wire written = steer_write_i && (steer_queue_i == q);
    wire [1:0] home = home_o[q*2+:2];
    wire [1:0] steer = steer_o[q*2+:2];
    wire pending = steer_pending_o[q];
    wire in_flight = queue_busy_i[q];
    wire picked = queue_pick_i[q];

    logic before_valid;
    logic before_written;
    logic [1:0] before_value;
    logic [1:0] before_home;
    logic [1:0] before_steer;
    logic before_pending;
    logic before_busy;

    always_ff @(posedge clk) begin
      before_valid   <= rst_n;
      before_written <= written;
      before_value   <= steer_home_i;
      before_home    <= home;
      before_steer   <= steer;
      before_pending <= pending;
      before_busy    <= in_flight || picked;
    end

    wire after = rst_n && before_valid;

    // STEER reads the last value written
    a_steer_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && before_written |-> steer == before_value)
    else $error("rds_reconf: queue %0d STEER reads %0d after a write of %0d", q, steer,
                before_value);

    a_steer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && !before_written |-> steer == before_steer)
    else $error("rds_reconf: queue %0d STEER changed without a write", q);

    // A write to a queue with nothing in flight moves it at once
    a_steer_at_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && before_written && !before_busy |-> !pending && home == before_value)
    else $error("rds_reconf: queue %0d with nothing in flight did not move at once", q);

    a_steer_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && before_written && before_busy |-> pending && home == before_home)
    else $error("rds_reconf: queue %0d moved with a job in flight", q);

    // A queue that waits to move is never picked
    a_steer_no_pick :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && pending |-> !picked)
    else $error("rds_reconf: queue %0d picked with STEER_PENDING set", q);

    // The move waits for flight to end and no longer
    a_steer_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && before_pending && before_busy |-> pending && home == before_home)
    else $error("rds_reconf: queue %0d moved before its jobs left flight", q);

    a_steer_move :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && before_pending && !before_busy |->
        !pending && home == (before_written ? before_value : before_steer))
    else $error("rds_reconf: queue %0d did not move once its jobs left flight", q);

    // Outside a pending change the queue sits at its STEER value
    a_steer_still :
    assert property (@(posedge clk) disable iff (!rst_n)
        after && !before_pending && !before_written |-> !pending && home == before_home)
    else $error("rds_reconf: queue %0d moved without a write", q);

    a_steer_home :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && !pending |-> home == steer)
    else $error("rds_reconf: queue %0d at home %0d with STEER %0d", q, home, steer);

    c_steer_pending_move :
    cover property (@(posedge clk) disable iff (!rst_n) rst_n && pending && !in_flight);

    c_steer_replaced :
    cover property (@(posedge clk) disable iff (!rst_n) rst_n && pending && written);
  end

endmodule

// Partition change figures in the queue manager
// The drain end is the first cycle from which every affected array stays idle
// with no old job waiting. The return is counted from there to the first
// anti-diagonal of each new group whose first job waits to start just after
// the switch. Unaffected arrays are counted idle in a
// cycle with no anti-diagonal while their leader has a job waiting to start.
module rds_reconf_watch #(
    parameter int ARRAYS = `RDS_NUM_ARRAYS,
    parameter int SETTLE = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [     ARRAYS-1:0] array_idle_i,
    input logic [     ARRAYS-1:0] waiting_i,
    input logic [     ARRAYS-1:0] busy_cycle_i,
    input logic [     ARRAYS-1:0] pick_valid_o,
    input logic [     ARRAYS-1:0] pick_ready_i,
    input logic [     ARRAYS-1:0] disp_valid_i,
    input logic [     ARRAYS-1:0] start_valid_i,
    input logic [`RDS_NUM_QUEUES-1:0] pick,
    input logic [`RDS_NUM_QUEUES-1:0] squash_o,
    input logic [`RDS_PART_W-1:0] part_current,
    input logic [`RDS_PART_W-1:0] part_requested,
    input logic                    part_pending,
    input logic                    part_switch,
    input logic [     ARRAYS-1:0] affected
);

  import rds_part_pkg::*;

  // Count the cycles of PENDING, up to DRAIN_SETTLE
  localparam int DRAIN_SETTLE = 2;
  wire [ARRAYS-1:0] busy = ~array_idle_i | waiting_i;
  logic [1:0] pending_age;
  logic [ARRAYS-1:0] quiet_reg;
  logic [ARRAYS-1:0] drained_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !part_pending) pending_age <= '0;
    else if (pending_age != 2'(DRAIN_SETTLE)) pending_age <= pending_age + 2'd1;
  end

  // Note each affected array found idle with no old job waiting for two
  // cycles in a row, once the squash-back has settled
  wire settled = part_pending && (pending_age == 2'(DRAIN_SETTLE));

  always_ff @(posedge clk) begin
    quiet_reg <= ~busy;
    if (!rst_n || !part_pending) drained_seen <= '0;
    else if (settled) drained_seen <= drained_seen | (affected & ~busy & quiet_reg);
  end

  // The drain is the passes and walks that ran or waited on the affected
  // arrays once the squash-back took effect. No job starts on an affected
  // array found drained until the switch. The start report comes a cycle
  // after the start, so the switch cycle is still checked.
  logic pending_before;
  always_ff @(posedge clk) pending_before <= rst_n && part_pending;

  a_drain_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pending_before |-> (start_valid_i & drained_seen) == '0)
  else $error("rds_reconf: job started during the drain on drained arrays %b",
              start_valid_i & drained_seen);

  c_drain_part_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && settled && ((drained_seen & affected) != '0) && ((busy & affected) != '0));

  longint cycle;
  longint drain_end;
  longint accept_cycle;
  logic drained;
  logic [ARRAYS-1:0] moved;
  logic [ARRAYS-1:0] awaited;
  int after_switch;
  int unaffected_idle[ARRAYS];
  logic counting;

  wire [ARRAYS-1:0] leaders_now = {
    !part_current[`RDS_PART_JOIN23] && !part_current[`RDS_PART_JOINALL],
    !part_current[`RDS_PART_JOINALL],
    !part_current[`RDS_PART_JOIN01] && !part_current[`RDS_PART_JOINALL],
    1'b1
  };

  // Trace the job flow of a change with +reconf_trace
  bit trace;
  longint switch_cycle;
  initial trace = $test$plusargs("reconf_trace");
  always_ff @(posedge clk) begin
    if (!rst_n) switch_cycle <= -1000;
    else if (part_switch) switch_cycle <= cycle;
    if (rst_n && trace && (part_pending || (cycle - switch_cycle < 800))) begin
      if (pick != '0) $display("rds_reconf: %0d pick queues %b", cycle, pick);
      if ((pick_valid_o & pick_ready_i) != '0)
        $display("rds_reconf: %0d offer taken by %b", cycle, pick_valid_o);
      if (disp_valid_i != '0) $display("rds_reconf: %0d dispatch %b", cycle, disp_valid_i);
      if (start_valid_i != '0) $display("rds_reconf: %0d start %b", cycle, start_valid_i);
      if (squash_o != $past(squash_o)) $display("rds_reconf: %0d squash %b", cycle, squash_o);
      if (array_idle_i != $past(array_idle_i) || waiting_i != $past(waiting_i) ||
          (pick_valid_o & ~pick_ready_i) != $past(pick_valid_o & ~pick_ready_i))
        $display("rds_reconf: %0d idle %b waiting %b offer blocked %b", cycle, array_idle_i,
                 waiting_i, pick_valid_o & ~pick_ready_i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      drain_end <= 0;
      accept_cycle <= 0;
      drained <= 1'b0;
      moved <= '0;
      awaited <= '0;
      after_switch <= 0;
      counting <= 1'b0;
      for (int a = 0; a < ARRAYS; a++) unaffected_idle[a] <= 0;
    end else begin
      cycle <= cycle + 1;

      // Mark the start of a change and of its drain end
      if (part_pending && !counting) begin
        counting <= 1'b1;
        accept_cycle <= cycle;
        for (int a = 0; a < ARRAYS; a++) unaffected_idle[a] <= 0;
      end
      if (part_pending && ((~array_idle_i | waiting_i) & affected) == '0) begin
        if (!drained) drain_end <= cycle;
        drained <= 1'b1;
      end else begin
        drained <= 1'b0;
      end

      // Count idle cycles of the unaffected arrays
      if (counting) begin
        for (int a = 0; a < ARRAYS; a++) begin
          if ((part_pending ? !affected[a] : !moved[a]) && !busy_cycle_i[a] &&
              waiting_i[groups(part_current)[4*a+2+:2]]) begin
            unaffected_idle[a] <= unaffected_idle[a] + 1;
          end
        end
      end

      if (part_switch) begin
        moved <= affected;
        awaited <= '0;
        after_switch <= 0;
        $display("rds_reconf: %b in force at cycle %0d, %0d cycles after the write, drained at %0d",
                 part_requested, cycle + 1, cycle + 1 - accept_cycle, drain_end);
      end else if (counting && !part_pending) begin
        after_switch <= after_switch + 1;

        // Wait for a job of each moved leader, then time its first anti-diagonal
        for (int a = 0; a < ARRAYS; a++) begin
          if (moved[a] && leaders_now[a] && (after_switch == 1)) awaited[a] <= waiting_i[a];
          if (awaited[a] && busy_cycle_i[a]) begin
            awaited[a] <= 1'b0;
            $display("rds_reconf: group led by array %0d started %0d cycles after the drain end",
                     a, cycle - drain_end);
          end
        end
        if (after_switch == SETTLE) begin
          counting <= 1'b0;
          for (int a = 0; a < ARRAYS; a++) begin
            if (!moved[a]) begin
              $display("rds_reconf: unaffected array %0d idle %0d cycles with a job waiting",
                       a, unaffected_idle[a]);
            end
          end
        end
      end
    end
  end

endmodule

bind rds_reconf rds_reconf_chk u_rds_reconf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .part_write_i   (part_write_i),
    .part_code_i    (part_code_i),
    .array_idle_i   (array_idle_i),
    .waiting_i      (waiting_i),
    .part_o         (part_o),
    .part_next_o    (part_next_o),
    .part_pick_o    (part_pick_o),
    .part_feed_o    (part_feed_o),
    .requested_o    (requested_o),
    .pending_o      (pending_o),
    .rejected_o     (rejected_o),
    .switch_o       (switch_o),
    .affected_o     (affected_o),
    .back_o         (back_o),
    .pick_enable_o  (pick_enable_o),
    .steer_write_i  (steer_write_i),
    .steer_queue_i  (steer_queue_i),
    .steer_home_i   (steer_home_i),
    .queue_busy_i   (queue_busy_i),
    .queue_pick_i   (queue_pick_i),
    .home_o         (home_o),
    .steer_o        (steer_o),
    .steer_pending_o(steer_pending_o)
);

bind rds_qmgr rds_reconf_watch u_rds_reconf_watch (
    .clk           (clk),
    .rst_n         (rst_n),
    .array_idle_i  (array_idle_i),
    .waiting_i     (waiting_i),
    .busy_cycle_i  (busy_cycle_i),
    .pick_valid_o  (pick_valid_o),
    .pick_ready_i  (pick_ready_i),
    .disp_valid_i  (disp_valid_i),
    .start_valid_i (start_valid_i),
    .pick          (pick),
    .squash_o      (squash_o),
    .part_current  (part_current),
    .part_requested(part_requested),
    .part_pending  (part_pending),
    .part_switch   (part_switch),
    .affected      (affected)
);
