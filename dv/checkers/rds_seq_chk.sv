// Group sequencer checker

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_seq_chk #(
    parameter int COPIES = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        lead_i,
    input logic [                 1:0] band_i,
    input logic                        job_valid_i,
    input logic                        job_ready_o,
    input logic [      `RDS_JOB_W-1:0] job_i,
    input logic                        q_valid_i,
    input logic                        q_ready_o,
    input logic [ `RDS_PROF_ROW_W-1:0] q_prow_i,
    input logic                        q_bad_i,
    input logic                        t_valid_i,
    input logic                        t_ready_o,
    input logic [      `RDS_SYM_W-1:0] t_sym_i,
    input logic                        t_bad_i,
    input logic                        abort_i,
    input logic                        tbj_dir_i,
    input logic                        tbj_block_i,
    input logic                        tbw_hold_i,
    input logic                        tbj_start_o,
    input logic                        tbw_req_o,
    input logic [     `RDS_DIAG_W-1:0] tbw_d_o,
    input logic [COPIES*`RDS_CMD_W-1:0] cmd_o,
    input logic                        job_start_o,
    input logic                        res_wait_i,
    input logic                        state_reg,
    input logic [                 1:0] inflight_reg,
    input logic                        go,
    input logic                        accept,
    input logic                        is_flush,
    input logic                        need_move,
    input logic                        need_q,
    input logic                        need_t,
    input logic                        move_down,
    input logic                        move_right,
    input logic                        rule_right,
    input logic                        rule_down,
    input logic                        steer_wait,
    input logic                        mark,
    input logic                        stop,
    input logic                        left_over,
    input logic                        flush_o,
    input logic                        mark_first,
    input logic                        trap_next_reg,
    input logic [      `RDS_RED_W-1:0] last_red_reg,
    input logic signed [         17:0] l_reg,
    input logic signed [         17:0] lo_reg,
    input logic signed [         17:0] bottom_reg,
    input logic signed [         17:0] q_next_reg,
    input logic signed [         17:0] t_next_reg,
    input logic signed [         17:0] m_reg,
    input logic signed [         17:0] n_reg
);

  import rds_lane_pkg::*;

  localparam logic STATE_RUN = 1'b1;
  localparam int AW = `RDS_TB_ADDR_W;
  localparam int DEPTH = `RDS_TB_DEPTH;

  // The band lies inside the matrix on the current anti-diagonal
  wire filled = (lo_reg >= 1) && (l_reg > bottom_reg);

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Handshakes hold until taken. A flush withdraws the residues of its job,
  // and a squash may withdraw an offered job.
  p_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lead_i && job_valid_i && !job_ready_o |=> !job_valid_i || $stable(job_i));
  p_q_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lead_i && q_valid_i && !q_ready_o && !flush_o |=>
      q_valid_i && $stable(q_prow_i) && $stable(q_bad_i));
  p_t_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lead_i && t_valid_i && !t_ready_o && !flush_o |=>
      t_valid_i && $stable(t_sym_i) && $stable(t_bad_i));

  // Check the offered lengths against the specification's limits
  // The lane proofs assume this of the job input, with the DNA limit, the
  // larger, on both lengths. Only a leader's offer outside reset is checked,
  // as with p_job_hold, because the sequencer ignores the rest and the core
  // testbench drives noise there.
  p_job_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lead_i && job_valid_i |->
      job_i[`RDS_JOB_M_LEN] <= `RDS_DNA_MAX_LEN && job_i[`RDS_JOB_N_LEN] <= `RDS_DNA_MAX_LEN)
  else $error("rds_seq: job offered with lengths %0d and %0d, the limit is %0d",
              $sampled(job_i[`RDS_JOB_M_LEN]), $sampled(job_i[`RDS_JOB_N_LEN]), `RDS_DNA_MAX_LEN);

  // Accept only the job whose start values were formed in the cycle before
  p_accept_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept |-> $past(lead_i && job_valid_i) && $stable(job_i));

  // Jobs fit the group
  p_band_matches_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept |-> job_i[`RDS_JOB_BAND] == band_i);
  p_start_without_result :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && job_start_o |-> !res_wait_i);
  p_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> inflight_reg <= 2'd2);
  p_leader_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !lead_i |-> !job_ready_o && !q_ready_o && !t_ready_o && !cmd_o[`RDS_CMD_VALID]);

  // One move per anti-diagonal, within the rules
  p_one_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_o[`RDS_CMD_VALID] |-> !(cmd_o[`RDS_CMD_MASK_UP] && cmd_o[`RDS_CMD_MASK_LEFT]));
  p_move_when_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go |-> (move_down || move_right) == need_move);
  p_lo_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && !accept |=> (lo_reg == $past(lo_reg)) || (lo_reg == $past(lo_reg) + 18'sd1));
  p_forced_right :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && need_move && rule_right |-> move_right);
  p_forced_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && need_move && !rule_right && rule_down |-> move_down);

  // Steering results always arrive in time
  p_steer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_reg == STATE_RUN |-> !steer_wait);

  // One residue per anti-diagonal once the band is inside the matrix
  p_fill_one_residue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && filled |-> !(need_q && need_t));
  p_down_takes_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && filled && need_move && move_down && (q_next_reg <= m_reg) |-> need_q);
  p_right_takes_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && filled && need_move && move_right && (t_next_reg <= n_reg) |-> need_t);
  p_flush_takes_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && is_flush |-> !need_q && !need_t);

  // Mode, gaps and anti-diagonal count of each command, kept apart from the
  // sequencer's own copies. A marker takes the count of the anti-diagonal it
  // stands in for.
  logic [1:0] job_mode;
  logic [4*`RDS_GAP_W-1:0] job_gaps;
  logic [1:0] cmd_mode;
  logic [4*`RDS_GAP_W-1:0] cmd_gaps;
  int cmd_count;
  always_ff @(posedge clk) begin
    if (go || mark) begin
      cmd_mode <= job_mode;
      cmd_gaps <= job_gaps;
      cmd_count <= int'(l_reg);
    end
    if (accept) begin
      job_mode <= job_i[`RDS_JOB_MODE];
      job_gaps <= {job_i[`RDS_JOB_E2], job_i[`RDS_JOB_Q2], job_i[`RDS_JOB_E1], job_i[`RDS_JOB_Q1]};
    end
  end

  // Boundary lane of anti-diagonal l - 2 of the job, exactly
  wire signed [`RDS_LANE_W-1:0] cmd_lane = cmd_o[`RDS_CMD_BND_LANE];
  int cmd_lane_expected;
  assign cmd_lane_expected = lane_of(cmd_count - 2, cmd_mode, cmd_gaps);

  p_cmd_boundary_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_o[`RDS_CMD_VALID] |-> int'(cmd_lane) == cmd_lane_expected)
  else $error("rds_seq: boundary lane %0d of anti-diagonal count %0d, expected %0d",
              $sampled(cmd_lane), $sampled(cmd_count), $sampled(cmd_lane_expected));

  // Trap flag of the summary that a command carries
  wire [`RDS_RED_W-1:0] cmd_red = cmd_o[`RDS_CMD_RED];
  wire [`RDS_TAG_W-1:0] cmd_tag = cmd_red[`RDS_RED_TAG];
  wire cmd_trap = cmd_red[`RDS_RED_REAL] && cmd_tag[`RDS_TAG_TRAP];

  // A bad residue flags the next anti-diagonal
  p_bad_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && !accept && ((need_q && q_bad_i) || (need_t && t_bad_i)) |=> trap_next_reg);

  // A job that ends early takes no more residues and flushes the ones left
  p_end_stops_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (stop || mark) |=> state_reg != STATE_RUN);
  p_residues_only_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (q_ready_o || t_ready_o) |-> state_reg == STATE_RUN && go);
  p_flush_when_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (stop || mark) |=> flush_o == $past(left_over));
  p_flush_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flush_o |-> $past(stop || mark));
  p_last_takes_all :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && go && is_flush |-> !left_over);

  // The marker of an aborted job takes no residue and ends the run
  p_mark_takes_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mark |-> !go && !q_ready_o && !t_ready_o);
  p_mark_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mark |=> state_reg != STATE_RUN && cmd_o[`RDS_CMD_VALID] &&
      !cmd_o[`RDS_CMD_REAL] && cmd_trap);
  p_mark_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mark |-> $past(abort_i));

  // Traceback job and fill direction of each command, kept apart from the
  // sequencer's own copies
  logic tb_job_reg;
  logic down_reg;
  logic cmd_tb_reg;
  logic cmd_down_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tb_job_reg <= 1'b0;
      down_reg <= 1'b0;
      cmd_tb_reg <= 1'b0;
      cmd_down_reg <= 1'b0;
    end else begin
      if (go || mark) begin
        cmd_tb_reg <= tb_job_reg;
        cmd_down_reg <= down_reg;
      end
      if (accept) begin
        tb_job_reg <= job_i[`RDS_JOB_TB_EN];
        down_reg <= tbj_dir_i;
      end
    end
  end

  wire [`RDS_DIAG_W-1:0] cmd_d = cmd_o[`RDS_CMD_D];
  wire [AW-1:0] cmd_row = cmd_o[`RDS_CMD_TBA];
  wire [AW-1:0] cmd_d_row = cmd_d[AW-1:0];
  wire cmd_write = cmd_o[`RDS_CMD_VALID] && cmd_o[`RDS_CMD_TBW];
  wire cmd_stored = cmd_o[`RDS_CMD_VALID] && cmd_o[`RDS_CMD_REAL] && cmd_tb_reg &&
      (int'(cmd_d) < DEPTH);

  // Rows below the depth of traceback jobs are written, from the end the job fills from
  p_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> cmd_write == cmd_stored);
  p_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_write |-> cmd_row == (cmd_down_reg ? ~cmd_d_row : cmd_d_row));

  // Allocation handshakes
  p_start_is_traceback :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> tbj_start_o == (accept && job_i[`RDS_JOB_TB_EN]));
  p_block_stops_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && job_i[`RDS_JOB_TB_EN] |-> !tbj_block_i);
  p_hold_stops_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tbw_req_o && tbw_hold_i |-> !go);
  p_request_names_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && tbw_req_o |=> cmd_write && cmd_d == $past(tbw_d_o));
  p_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && go && !tbw_req_o |=> !cmd_write);

  // The first anti-diagonal past the store traps a traceback job
  wire [`RDS_TAG_W-1:0] last_tag = last_red_reg[`RDS_RED_TAG];
  p_depth_trap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && tb_job_reg && (l_reg == 18'(DEPTH + 2)) |=> last_tag[`RDS_TAG_TRAP]);

  // Sequencer's share of the next job's start after a termination
  // From the end of the running job (stop or marker), a job offered in every
  // cycle since, with the result waiting at most one cycle, no traceback
  // block and its first residues waiting, is accepted and issues its
  // anti-diagonal 0 within NEXT_ISSUE cycles. The rest of the 21 cycles of
  // the interface are the array's and the maximum unit's pipelines.
  localparam int NEXT_ISSUE = 5;
  logic next_due;
  logic next_accepted;
  logic [2:0] next_age;
  logic [1:0] result_wait;

  // Stop following when the offer or the conditions drop, or when the new
  // job waits for a residue or a store row
  wire next_issue = go && (l_reg == 18'sd2);
  wire [1:0] result_wait_now = result_wait + 2'(res_wait_i && (result_wait != 2'd3));
  wire next_off = (!next_accepted && !accept && (!job_valid_i || tbj_block_i || !lead_i)) ||
      (next_accepted && !go) || (result_wait_now > 2'd1) || abort_i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_due <= 1'b0;
      next_accepted <= 1'b0;
      next_age <= '0;
      result_wait <= '0;
    end else if ((stop || mark) && lead_i && job_valid_i) begin
      next_due <= 1'b1;
      next_accepted <= 1'b0;
      next_age <= 3'd1;
      result_wait <= 2'(res_wait_i);
    end else if (next_due) begin
      if (next_age != 3'd7) next_age <= next_age + 3'd1;
      result_wait <= result_wait_now;
      if (accept) next_accepted <= 1'b1;
      if (next_off || next_issue) next_due <= 1'b0;
    end
  end

  p_next_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && next_due && !next_off && !next_issue |-> next_age < 3'(NEXT_ISSUE))
  else $error("rds_seq: anti-diagonal 0 of the next job not issued %0d cycles after the end",
              NEXT_ISSUE);

  c_next_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && next_due && next_accepted && next_issue && (next_age == 3'(NEXT_ISSUE)));

  // Coverage of the phases
  c_fill_two_residues :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && go && need_q && need_t);
  c_steady :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && go && filled && need_move);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && accept && is_flush);
  c_bad_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && go && ((need_q && q_bad_i) || (need_t && t_bad_i)));
  c_mark_first :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && mark && mark_first);
  c_mark_later :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && mark && !mark_first);
  c_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tbw_req_o && tbw_hold_i);
  c_start_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && job_valid_i && job_i[`RDS_JOB_TB_EN] && tbj_block_i);
  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && flush_o);
  c_flush_and_start :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && flush_o && accept);
  c_fill_down :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && cmd_write && cmd_down_reg);

  // Every copy of the command matches the first, hold included
  // The data registers have no reset, so they are compared only with a command.
  for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
    wire [`RDS_CMD_W-1:0] copy_cmd = cmd_o[copy*`RDS_CMD_W+:`RDS_CMD_W];
    p_copy_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> copy_cmd[`RDS_CMD_VALID] == cmd_o[`RDS_CMD_VALID])
    else $error("rds_seq: hold of command copy %0d differs from the first", copy);
    p_copy_command :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && cmd_o[`RDS_CMD_VALID] |-> copy_cmd === cmd_o[0+:`RDS_CMD_W])
    else $error("rds_seq: command copy %0d differs from the first", copy);
  end

endmodule

bind rds_seq rds_seq_chk #(
    .COPIES(COPIES)
) u_rds_seq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lead_i      (lead_i),
    .band_i      (band_i),
    .job_valid_i (job_valid_i),
    .job_ready_o (job_ready_o),
    .job_i       (job_i),
    .q_valid_i   (q_valid_i),
    .q_ready_o   (q_ready_o),
    .q_prow_i    (q_prow_i),
    .q_bad_i     (q_bad_i),
    .t_valid_i   (t_valid_i),
    .t_ready_o   (t_ready_o),
    .t_sym_i     (t_sym_i),
    .t_bad_i     (t_bad_i),
    .abort_i     (abort_i),
    .tbj_dir_i   (tbj_dir_i),
    .tbj_block_i (tbj_block_i),
    .tbw_hold_i  (tbw_hold_i),
    .tbj_start_o (tbj_start_o),
    .tbw_req_o   (tbw_req_o),
    .tbw_d_o     (tbw_d_o),
    .cmd_o       (cmd_o),
    .job_start_o (job_start_o),
    .res_wait_i  (res_wait_i),
    .state_reg   (state_reg),
    .inflight_reg(inflight_reg),
    .go          (go),
    .accept      (accept),
    .is_flush    (is_flush),
    .need_move   (need_move),
    .need_q      (need_q),
    .need_t      (need_t),
    .move_down   (move_down),
    .move_right  (move_right),
    .rule_right  (rule_right),
    .rule_down   (rule_down),
    .steer_wait  (steer_wait),
    .mark        (mark),
    .stop        (stop),
    .left_over   (left_over),
    .flush_o     (flush_o),
    .mark_first  (mark_first),
    .trap_next_reg(trap_next_reg),
    .last_red_reg(last_red_reg),
    .l_reg       (l_reg),
    .lo_reg      (lo_reg),
    .bottom_reg  (bottom_reg),
    .q_next_reg  (q_next_reg),
    .t_next_reg  (t_next_reg),
    .m_reg       (m_reg),
    .n_reg       (n_reg)
);
