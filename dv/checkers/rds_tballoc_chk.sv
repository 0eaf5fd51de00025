// Traceback allocation checker

`include "rds_defs.vh"

module rds_tballoc_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tbj_start_i,
    input logic                   tbj_dir_o,
    input logic                   tbj_block_o,
    input logic                   tbw_req_i,
    input logic [`RDS_DIAG_W-1:0] tbw_d_i,
    input logic                   tbw_hold_o,
    input logic                   walk_dir_o,
    input logic [`RDS_DIAG_W-1:0] walk_front_i,
    input logic                   walk_active_i,
    input logic                   retire_i,
    input logic                   rd_issue_i,
    input logic                   rd_return_i,
    input logic                   idle_o,
    input logic                   release_front
);

  localparam int DEPTH = `RDS_TB_DEPTH;
  localparam int CREDITS = `RDS_TB_RD_CREDITS;
  localparam int MARGIN = 2 * CREDITS;
  localparam int JOBS = 4;
  localparam int NO_FRONT = 1 << 30;

  // Jobs whose rows are held, oldest first: direction, whether and how high
  // they asked to write, and the lowest walk front seen. The first
  // retired_jobs of them are retired by the engine and wait for their reads.
  logic job_dir[JOBS];
  logic job_wrote[JOBS];
  int job_top[JOBS];
  int job_front[JOBS];
  int job_count;
  int retired_jobs;

  logic job_dir_next[JOBS];
  logic job_wrote_next[JOBS];
  int job_top_next[JOBS];
  int job_front_next[JOBS];
  int job_count_next;
  int retired_next;

  // Reads of the engine, and those the last retire waits for
  int reads;
  int drain;

  always_comb begin
    int newest;
    for (int k = 0; k < JOBS; k++) begin
      job_dir_next[k]   = job_dir[k];
      job_wrote_next[k] = job_wrote[k];
      job_top_next[k]   = job_top[k];
      job_front_next[k] = job_front[k];
    end
    job_count_next = job_count;
    retired_next = retired_jobs;

    // Charge a request to the newest job and the walk to the oldest walked one
    newest = job_count - 1;
    if (tbw_req_i && job_count > 0 && newest < JOBS) begin
      job_wrote_next[newest] = 1'b1;
      if (int'(tbw_d_i) > job_top[newest]) job_top_next[newest] = int'(tbw_d_i);
    end
    if (walk_active_i && retired_jobs < job_count && retired_jobs < JOBS &&
        int'(walk_front_i) < job_front[retired_jobs]) begin
      job_front_next[retired_jobs] = int'(walk_front_i);
    end
    if (retire_i) retired_next = retired_next + 1;

    // Release the oldest, then add the started job
    if (release_front && job_count > 0) begin
      for (int k = 0; k + 1 < JOBS; k++) begin
        job_dir_next[k]   = job_dir_next[k+1];
        job_wrote_next[k] = job_wrote_next[k+1];
        job_top_next[k]   = job_top_next[k+1];
        job_front_next[k] = job_front_next[k+1];
      end
      job_count_next = job_count_next - 1;
      retired_next   = retired_next - 1;
    end
    if (tbj_start_i && job_count_next < JOBS) begin
      job_dir_next[job_count_next] = tbj_dir_o;
      job_wrote_next[job_count_next] = 1'b0;
      job_top_next[job_count_next] = 0;
      job_front_next[job_count_next] = NO_FRONT;
      job_count_next = job_count_next + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_count    <= 0;
      retired_jobs <= 0;
      reads        <= 0;
      drain        <= 0;
    end else begin
      job_count    <= job_count_next;
      retired_jobs <= retired_next;
      reads        <= reads + int'(rd_issue_i) - int'(rd_return_i);
      if (retire_i) drain <= reads + int'(rd_issue_i) - int'(rd_return_i);
      else if (rd_return_i && drain > 0) drain <= drain - 1;
    end
    for (int k = 0; k < JOBS; k++) begin
      job_dir[k]   <= job_dir_next[k];
      job_wrote[k] <= job_wrote_next[k];
      job_top[k]   <= job_top_next[k];
      job_front[k] <= job_front_next[k];
    end
  end

  // Highest anti-diagonal of the older job that may still be read: reads can
  // be in flight up to the margin above the lowest front shown
  int unread;
  always_comb begin
    unread = job_front[0] >= NO_FRONT ? job_top[0] :
        (job_top[0] < job_front[0] + MARGIN ? job_top[0] : job_front[0] + MARGIN);
  end

  // Starts, retires and releases
  a_start_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tbj_start_i |-> !tbj_block_o)
  else $error("rds_tballoc: job started while blocked");

  a_two_regions :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> job_count <= 2)
  else $error("rds_tballoc: %0d traceback jobs hold rows", job_count);

  a_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && retire_i |-> retired_jobs < job_count)
  else $error("rds_tballoc: retire with no job left to retire");

  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && release_front |-> retired_jobs > 0 && drain == 0)
  else $error("rds_tballoc: rows released with %0d reads still to return", drain);

  a_release_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && retired_jobs > 0 && drain == 0 |-> release_front)
  else $error("rds_tballoc: drained rows not released");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> reads <= CREDITS)
  else $error("rds_tballoc: engine has %0d reads without a return", reads);

  a_block_state :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> tbj_block_o == (job_count == 2))
  else $error("rds_tballoc: block %0d with %0d jobs holding rows", tbj_block_o, job_count);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> idle_o == (job_count == 0))
  else $error("rds_tballoc: idle %0d with %0d jobs holding rows", idle_o, job_count);

  // Directions
  a_dir_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tbj_start_i |=> tbj_dir_o != $past(
      tbj_dir_o
  ))
  else $error("rds_tballoc: direction kept across a start");

  a_dir_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !tbj_start_i |=> $stable(tbj_dir_o))
  else $error("rds_tballoc: direction changed without a start");

  a_walk_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && retired_jobs < job_count |-> walk_dir_o == job_dir[retired_jobs])
  else $error("rds_tballoc: walk direction is not that of the oldest job not retired");

  // Writes stay inside the store and step one anti-diagonal at a time
  a_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tbw_req_i |-> int'(tbw_d_i) < DEPTH)
  else $error("rds_tballoc: write asked for anti-diagonal %0d", tbw_d_i);

  a_writer_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && tbw_req_i && !tbj_start_i |=> !tbw_req_i ||
      tbw_d_i == $past(
      tbw_d_i
  ) || tbw_d_i == $past(
      tbw_d_i
  ) + 1'b1)
  else $error("rds_tballoc: write went from anti-diagonal %0d to %0d", $past(tbw_d_i), tbw_d_i);

  // Interlock: a request not held never lands on a row of the older job that
  // may still be read
  a_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && tbw_req_i && !tbw_hold_o && job_count == 2 && job_wrote[0] |->
      int'(tbw_d_i) + unread < DEPTH - 1)
  else
    $error("rds_tballoc: write of anti-diagonal %0d not held against unread %0d", tbw_d_i, unread);

  // Coverage of holds, drains and two jobs in the store
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tbw_req_i && tbw_hold_o);
  c_hold_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && tbw_req_i && tbw_hold_o && walk_active_i);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && retired_jobs > 0 && drain > 0);
  c_start_release :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tbj_start_i && release_front);

endmodule

bind rds_tballoc rds_tballoc_chk u_rds_tballoc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tbj_start_i  (tbj_start_i),
    .tbj_dir_o    (tbj_dir_o),
    .tbj_block_o  (tbj_block_o),
    .tbw_req_i    (tbw_req_i),
    .tbw_d_i      (tbw_d_i),
    .tbw_hold_o   (tbw_hold_o),
    .walk_dir_o   (walk_dir_o),
    .walk_front_i (walk_front_i),
    .walk_active_i(walk_active_i),
    .retire_i     (retire_i),
    .rd_issue_i   (rd_issue_i),
    .rd_return_i  (rd_return_i),
    .idle_o       (idle_o),
    .release_front(release_front)
);
