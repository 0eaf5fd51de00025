// Boundary lanes of the sequencer

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_seq_lane_prop (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       lead_i,
    input logic [                1:0] band_i,
    input logic                       job_valid_i,
    input logic [     `RDS_JOB_W-1:0] job_i,
    input logic                       q_valid_i,
    input logic [`RDS_PROF_ROW_W-1:0] q_prow_i,
    input logic                       q_bad_i,
    input logic                       t_valid_i,
    input logic [     `RDS_SYM_W-1:0] t_sym_i,
    input logic                       t_bad_i,
    input logic                       steer_valid_i,
    input logic [                1:0] steer_jid_i,
    input logic [                3:0] steer_slot_i,
    input logic                       steer_both_i,
    input logic                       steer_gt_i,
    input logic                       steer_lt_i,
    input logic                       term_i,
    input logic                       res_wait_i,
    input logic                       res_done_i,
    input logic                       abort_i,
    input logic                       tbj_dir_i,
    input logic                       tbj_block_i,
    input logic                       tbw_hold_i
);

  localparam int COUNT_MAX = 2 * `RDS_DNA_MAX_LEN + 1;

  logic job_ready_o;
  logic q_ready_o;
  logic t_ready_o;
  logic job_start_o;
  logic tbj_start_o;
  logic tbw_req_o;
  logic [`RDS_DIAG_W-1:0] tbw_d_o;
  logic flush_o;
  logic [`RDS_CMD_W-1:0] cmd_o;
  logic [4*`RDS_COORD_W-1:0] size_store_o;
  logic idle_o;

  rds_seq dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_i       (lead_i),
      .band_i       (band_i),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .job_i        (job_i),
      .q_valid_i    (q_valid_i),
      .q_ready_o    (q_ready_o),
      .q_prow_i     (q_prow_i),
      .q_bad_i      (q_bad_i),
      .t_valid_i    (t_valid_i),
      .t_ready_o    (t_ready_o),
      .t_sym_i      (t_sym_i),
      .t_bad_i      (t_bad_i),
      .steer_valid_i(steer_valid_i),
      .steer_jid_i  (steer_jid_i),
      .steer_slot_i (steer_slot_i),
      .steer_both_i (steer_both_i),
      .steer_gt_i   (steer_gt_i),
      .steer_lt_i   (steer_lt_i),
      .term_i       (term_i),
      .res_wait_i   (res_wait_i),
      .res_done_i   (res_done_i),
      .abort_i      (abort_i),
      .tbj_dir_i    (tbj_dir_i),
      .tbj_block_i  (tbj_block_i),
      .tbw_hold_i   (tbw_hold_i),
      .job_start_o  (job_start_o),
      .tbj_start_o  (tbj_start_o),
      .tbw_req_o    (tbw_req_o),
      .tbw_d_o      (tbw_d_o),
      .flush_o      (flush_o),
      .cmd_o        (cmd_o),
      .size_store_o (size_store_o),
      .idle_o       (idle_o)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Remember the offer of the cycle before
  logic [`RDS_JOB_W-1:0] job_last;
  logic offer_open;

  always_ff @(posedge clk) begin
    job_last   <= job_i;
    offer_open <= rst_n && lead_i && job_valid_i && !job_ready_o;
  end

  // Hold an offered job until it is taken or withdrawn
  always_comb begin
    if (started && offer_open && job_valid_i) assume (job_i == job_last);
  end

  // Offer only lengths within the specification's limits
  // The sequencer checker asserts the same of a leader's offer outside reset.
  always_comb begin
    if (rst_n && lead_i && job_valid_i) begin
      assume (job_i[`RDS_JOB_M_LEN] <= `RDS_DNA_MAX_LEN);
      assume (job_i[`RDS_JOB_N_LEN] <= `RDS_DNA_MAX_LEN);
    end
  end

  // Take what earlier tasks show as assumptions
`ifdef RDS_SEQ_LANE_EXACT
`define RDS_SEQ_CHECK assume
`define RDS_SEQ_PRODUCT_CHECK assume
`elsif RDS_SEQ_LANE_PRODUCT
`define RDS_SEQ_CHECK assume
`define RDS_SEQ_PRODUCT_CHECK assert
`else
`define RDS_SEQ_CHECK assert
`endif

  // Gap cost and boundary lane
  `include "rds_lane_fn.svh"

  // Widen the sequencer's state
  int q1;
  int e1;
  int q2;
  int e2;
  int l;
  int last_l;
  int gap1;
  int gap2;
  int gap_next;
  int bnd_lane;

  assign q1 = 32'(dut.q1_reg);
  assign e1 = 32'(dut.e1_reg);
  assign q2 = 32'(dut.q2_reg);
  assign e2 = 32'(dut.e2_reg);
  assign l = 32'(dut.l_reg);
  assign last_l = 32'(dut.last_l_reg);
  assign gap1 = 32'(dut.gap1_reg);
  assign gap2 = 32'(dut.gap2_reg);
  assign gap_next = 32'(dut.gap_next_reg);
  assign bnd_lane = 32'(dut.bnd_lane_reg);

  // Widen the command
  wire cmd_valid = cmd_o[`RDS_CMD_VALID];
  wire [1:0] cmd_mode = cmd_o[`RDS_CMD_MODE];
  wire [`RDS_GAP_W-1:0] cmd_e1_field = cmd_o[`RDS_CMD_E1];
  wire [`RDS_GAP_W-1:0] cmd_e2_field = cmd_o[`RDS_CMD_E2];
  wire [`RDS_BOUND_W-1:0] cmd_nlo = cmd_o[`RDS_CMD_NLO];
  wire [`RDS_BOUND_W-1:0] cmd_nhe = cmd_o[`RDS_CMD_NHE];
  int cmd_q1;
  int cmd_e1;
  int cmd_q2;
  int cmd_e2;
  int cmd_lane;

  assign cmd_q1 = 32'(cmd_o[`RDS_CMD_Q1]);
  assign cmd_e1 = 32'(cmd_e1_field);
  assign cmd_q2 = 32'(cmd_o[`RDS_CMD_Q2]);
  assign cmd_e2 = 32'(cmd_e2_field);
  assign cmd_lane = 32'(signed'(cmd_o[`RDS_CMD_BND_LANE]));

  // Form the start values of the job offered in the cycle before
  int last_q1;
  int last_e1;
  int last_q2;
  int last_e2;
  int last_open;

  assign last_q1 = 32'(job_last[`RDS_JOB_Q1]);
  assign last_e1 = 32'(job_last[`RDS_JOB_E1]);
  assign last_q2 = 32'(job_last[`RDS_JOB_Q2]);
  assign last_e2 = 32'(job_last[`RDS_JOB_E2]);
  assign last_open = (last_q1 + last_e1 < last_q2 + last_e2) ? last_q1 + last_e1
      : last_q2 + last_e2;

  wire run = (dut.state_reg == 1'b1);

  // Count anti-diagonals as l_reg does
  int count;

  always_ff @(posedge clk) begin
    if (!rst_n || dut.accept) count <= 0;
    else if (dut.go) count <= count + 1;
  end

  // Sum the extension costs as the gap pipeline does
  // These stand for count*e1 and count*e2, which the product task shows.
  int product1;
  int product2;

  always_ff @(posedge clk) begin
    if (dut.accept) begin
      product1 <= 0;
      product2 <= 0;
    end else if (dut.go) begin
      product1 <= product1 + e1;
      product2 <= product2 + e2;
    end
  end

  // Follow the count and sums of each command
  // A marker is loaded like an anti-diagonal and is valid, so it takes the
  // count l_reg had when it was loaded.
  int cmd_count;
  int cmd_product1;
  int cmd_product2;
  int last_count;
  logic cmd_seen;
  logic accept_since;
  logic cmd_after_accept;

  wire load = dut.go || dut.mark;

  always_ff @(posedge clk) begin
    if (load) begin
      cmd_count <= count;
      cmd_product1 <= product1;
      cmd_product2 <= product2;
      cmd_after_accept <= accept_since;
      accept_since <= dut.accept;
    end else if (dut.accept) begin
      accept_since <= 1'b1;
    end

    if (!rst_n) cmd_seen <= 1'b0;
    else if (cmd_valid) begin
      cmd_seen   <= 1'b1;
      last_count <= cmd_count;
    end
  end

  // Costs of the running job around the count, and the lane of the command
  int cost_before;
  int cost_now;
  int cost_after;
  int cmd_sum_lane;

  assign cost_before = product_cost(count - 1, product1 - e1, product2 - e2, q1, q2);
  assign cost_now = product_cost(count, product1, product2, q1, q2);
  assign cost_after = product_cost(count + 1, product1 + e1, product2 + e2, q1, q2);
  assign cmd_sum_lane = product_lane(cmd_count - 2, cmd_mode, cmd_product1, cmd_product2, cmd_q1,
                                     cmd_e1, cmd_q2, cmd_e2);

  // Start values follow the offer
  always_comb begin
    if (started) begin
      a_offer_seen : `RDS_SEQ_CHECK (dut.job_seen_reg == offer_open);
      a_init_last_l : `RDS_SEQ_CHECK (32'(dut.init_last_l_reg) == 32'(job_last[`RDS_JOB_M_LEN])
          + 32'(job_last[`RDS_JOB_N_LEN]));
      a_init_gap1 : `RDS_SEQ_CHECK (32'(dut.init_gap1_reg) == last_q1 + 2 * last_e1);
      a_init_gap2 : `RDS_SEQ_CHECK (32'(dut.init_gap2_reg) == last_q2 + 2 * last_e2);
      a_init_gap_next : `RDS_SEQ_CHECK (32'(dut.init_gap_next_reg) == last_open);
    end
  end

  // Anti-diagonal count
  // The last command of a job, the flush, leaves the count one past the last
  // anti-diagonal, and the job ends with it.
  always_comb begin
    if (started) begin
      a_count : `RDS_SEQ_CHECK (count == l);
      a_count_range : `RDS_SEQ_CHECK (count >= 0 && count <= COUNT_MAX + 1);
    end
    if (started && run) begin
      a_last_l_bound : `RDS_SEQ_CHECK (last_l >= 0 && last_l <= 2 * `RDS_DNA_MAX_LEN);
      a_count_bound : `RDS_SEQ_CHECK (count <= last_l + 1);
      a_count_flush : `RDS_SEQ_CHECK (dut.flush_reg == (count == last_l + 1));
      a_count_load : `RDS_SEQ_CHECK (accept_since ? count == 0 : count == cmd_count + 1);
    end
  end

  // Count of the last command
  always_comb begin
    if (started && cmd_seen && !cmd_valid) begin
      a_count_held : `RDS_SEQ_CHECK (last_count == cmd_count);
    end
    if (started && !cmd_seen && !cmd_valid && run) a_count_first : `RDS_SEQ_CHECK (accept_since);
  end

  // Gap pipeline of the running job, exact in the sums
  // The bound on the sums keeps the 24-bit sums from wrapping.
  always_comb begin
    if (started && run) begin
      a_sum_bound : `RDS_SEQ_CHECK (product1 >= 0 && product1 <= 63 * count && product2 >= 0
          && product2 <= 63 * count);
      a_gap1 : `RDS_SEQ_CHECK (gap1 == q1 + product1 + 2 * e1);
      a_gap2 : `RDS_SEQ_CHECK (gap2 == q2 + product2 + 2 * e2);
      a_gap_next : `RDS_SEQ_CHECK (gap_next == cost_after);
      a_gap_cur : `RDS_SEQ_CHECK (dut.gap_cur_reg == 9'(cost_now));
      a_bnd_lane : `RDS_SEQ_CHECK (bnd_lane == ((count == 0) ? 0 : cost_before - cost_now));
    end
  end

  // Band before the first normal cell
  always_comb begin
    if (started && run && count <= 1) begin
      a_band_start : `RDS_SEQ_CHECK (32'(dut.top_col_reg) == 32'(dut.row_lo_reg) - 1 + count);
    end
  end

  // Every valid command
  always_comb begin
    if (started && cmd_valid) begin
      a_cmd_count : `RDS_SEQ_CHECK (cmd_count >= 0 && cmd_count <= COUNT_MAX);
      a_cmd_sum_lane : `RDS_SEQ_CHECK (cmd_lane == cmd_sum_lane);
      if (cmd_count < 2) a_cmd_no_normal : `RDS_SEQ_CHECK (cmd_nhe <= cmd_nlo);
      if (!cmd_seen) a_cmd_first : `RDS_SEQ_CHECK (cmd_count == 0);
      else begin
        a_cmd_next : `RDS_SEQ_CHECK (cmd_after_accept ? cmd_count == 0
            : cmd_count == last_count + 1);
      end
    end
  end

`ifdef RDS_SEQ_PRODUCT_CHECK
  // Products of the count and the extension costs
  int count_e1;
  int count_e2;
  int cmd_count_e1;
  int cmd_count_e2;

  assign count_e1 = count * e1;
  assign count_e2 = count * e2;
  assign cmd_count_e1 = cmd_count * cmd_e1;
  assign cmd_count_e2 = cmd_count * cmd_e2;

  always_comb begin
    if (started && run) begin
      a_product : `RDS_SEQ_PRODUCT_CHECK (product1 == count_e1 && product2 == count_e2);
    end
    if (started && cmd_valid) begin
      a_cmd_product : `RDS_SEQ_PRODUCT_CHECK (cmd_product1 == cmd_count_e1
          && cmd_product2 == cmd_count_e2);
    end
  end
`endif

`ifdef RDS_SEQ_LANE_PRODUCT
  // Take identities of the products between one cycle and the next
  // The solver does not carry a product through the multiplexer that picks
  // the next count, so these give it the step. Each is an identity of 32-bit
  // arithmetic, such as (x + 1) * e == x * e + e, so they remove no
  // behaviour. Task bnd_lane_identities proves all eight, in this order, in
  // rds_lane_identities.sv.
  int past_count;
  int past_cmd_count;
  logic [`RDS_GAP_W-1:0] past_e1_reg;
  logic [`RDS_GAP_W-1:0] past_e2_reg;
  logic [`RDS_GAP_W-1:0] past_cmd_e1_field;
  logic [`RDS_GAP_W-1:0] past_cmd_e2_field;

  always_ff @(posedge clk) begin
    past_count <= count;
    past_cmd_count <= cmd_count;
    past_e1_reg <= dut.e1_reg;
    past_e2_reg <= dut.e2_reg;
    past_cmd_e1_field <= cmd_e1_field;
    past_cmd_e2_field <= cmd_e2_field;
  end

  int past_e1;
  int past_e2;
  int past_cmd_e1;
  int past_cmd_e2;
  int past_count_e1;
  int past_count_e2;
  int past_cmd_count_e1;
  int past_cmd_count_e2;

  assign past_e1 = 32'(past_e1_reg);
  assign past_e2 = 32'(past_e2_reg);
  assign past_cmd_e1 = 32'(past_cmd_e1_field);
  assign past_cmd_e2 = 32'(past_cmd_e2_field);
  assign past_count_e1 = past_count * past_e1;
  assign past_count_e2 = past_count * past_e2;
  assign past_cmd_count_e1 = past_cmd_count * past_cmd_e1;
  assign past_cmd_count_e2 = past_cmd_count * past_cmd_e2;

  wire same_e1 = (dut.e1_reg == past_e1_reg);
  wire same_e2 = (dut.e2_reg == past_e2_reg);
  wire load_e1 = (cmd_e1_field == past_e1_reg);
  wire load_e2 = (cmd_e2_field == past_e2_reg);
  wire held_e1 = (cmd_e1_field == past_cmd_e1_field);
  wire held_e2 = (cmd_e2_field == past_cmd_e2_field);

  always_comb begin
    if (count == past_count && same_e1) assume (count_e1 == past_count_e1);
    if (count == past_count && same_e2) assume (count_e2 == past_count_e2);
    if (count == past_count + 1 && same_e1) assume (count_e1 == past_count_e1 + past_e1);
    if (count == past_count + 1 && same_e2) assume (count_e2 == past_count_e2 + past_e2);
    if (cmd_count == past_count && load_e1) assume (cmd_count_e1 == past_count_e1);
    if (cmd_count == past_count && load_e2) assume (cmd_count_e2 == past_count_e2);
    if (cmd_count == past_cmd_count && held_e1) assume (cmd_count_e1 == past_cmd_count_e1);
    if (cmd_count == past_cmd_count && held_e2) assume (cmd_count_e2 == past_cmd_count_e2);
  end
`endif

`ifdef RDS_SEQ_LANE_EXACT
  // Lane of every valid command, from its own mode and gaps
  int cmd_expected;

  assign cmd_expected = lane_of(cmd_count - 2, cmd_mode, cmd_q1, cmd_e1, cmd_q2, cmd_e2);

  always_comb begin
    if (started && cmd_valid) a_cmd_lane : assert (cmd_lane == cmd_expected);
  end
`endif

`ifdef RDS_SEQ_LANE_COVER
  // Reach the extreme lanes on a row 0 cell after the first
  always_comb begin
    if (started && rst_n && cmd_valid && cmd_o[`RDS_CMD_ROW0_OK]) begin
      c_lane_min : cover (cmd_lane == -126);
      c_lane_step : cover (cmd_lane == -1 && cmd_count >= 4);
    end
  end

  // Cross from one piece of g to the other
  // With q1 = 0, e1 = 10, q2 = 60 and e2 = 1, g(6) = 60 lies on the first
  // piece and g(7) = 67 on the second, so the lane of count 7 is -7.
  wire piece_gaps = (cmd_mode == `RDS_MODE_GLOBAL) && (cmd_q1 == 0) && (cmd_e1 == 10) &&
      (cmd_q2 == 60) && (cmd_e2 == 1);

  always_comb begin
    if (started && rst_n && cmd_valid && piece_gaps) begin
      c_lane_piece : cover (cmd_count == 7 && cmd_lane == -7);
    end
  end
`endif

`undef RDS_SEQ_CHECK
`ifdef RDS_SEQ_PRODUCT_CHECK
`undef RDS_SEQ_PRODUCT_CHECK
`endif

endmodule
