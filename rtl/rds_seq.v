// Group job sequencer

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_seq #(
    parameter integer COPIES = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         lead_i,
    input  wire [                  1:0] band_i,
    input  wire                         job_valid_i,
    output wire                         job_ready_o,
    input  wire [       `RDS_JOB_W-1:0] job_i,
    input  wire                         q_valid_i,
    output wire                         q_ready_o,
    input  wire [  `RDS_PROF_ROW_W-1:0] q_prow_i,
    input  wire                         q_bad_i,
    input  wire                         t_valid_i,
    output wire                         t_ready_o,
    input  wire [       `RDS_SYM_W-1:0] t_sym_i,
    input  wire                         t_bad_i,
    input  wire                         steer_valid_i,
    input  wire [                  1:0] steer_jid_i,
    input  wire [                  3:0] steer_slot_i,
    input  wire                         steer_both_i,
    input  wire                         steer_gt_i,
    input  wire                         steer_lt_i,
    input  wire                         term_i,
    input  wire                         res_wait_i,
    input  wire                         res_done_i,
    input  wire                         abort_i,
    input  wire                         tbj_dir_i,
    input  wire                         tbj_block_i,
    input  wire                         tbw_hold_i,
    output wire                         job_start_o,
    output wire                         tbj_start_o,
    output wire                         tbw_req_o,
    output wire [      `RDS_DIAG_W-1:0] tbw_d_o,
    output wire                         flush_o,
    output wire [COPIES*`RDS_CMD_W-1:0] cmd_o,
    output wire [   4*`RDS_COORD_W-1:0] size_store_o,
    output wire                         idle_o
);

  localparam integer CW = 18;
  localparam integer GW = 24;
  localparam integer PW = `RDS_POS_W;
  localparam integer BW = `RDS_BOUND_W;
  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer STEER_SLOTS = 16;
  localparam [4:0] PIPE_DRAIN = 5'd16;
  localparam STATE_IDLE = 1'b0;
  localparam STATE_RUN = 1'b1;
  localparam signed [CW-1:0] BOUND_MAX = 18'sd256;
  localparam signed [CW-1:0] STEER_BACK = `RDS_STEER_LAG + 1;
  localparam signed [CW-1:0] DEPTH_L = `RDS_TB_DEPTH + 2;

  // Group geometry
  reg [PW-1:0] pos_mask;
  reg [CW-1:0] half_width;
  always @(*) begin
    case (band_i)
      `RDS_BAND_128: begin
        pos_mask   = 8'h7f;
        half_width = 18'd64;
      end
      `RDS_BAND_256: begin
        pos_mask   = 8'hff;
        half_width = 18'd128;
      end
      default: begin
        pos_mask   = 8'h3f;
        half_width = 18'd32;
      end
    endcase
  end

  // Control state
  reg state_reg;
  reg [1:0] jid_reg;
  reg [1:0] term_jid_reg;
  reg [1:0] inflight_reg;
  reg [4:0] busy_reg;
  reg [STEER_SLOTS-1:0] steer_valid_reg;
  reg [STEER_SLOTS-1:0] steer_both_reg;
  reg [STEER_SLOTS-1:0] steer_gt_reg;
  reg [STEER_SLOTS-1:0] steer_lt_reg;
  reg cmd_valid_reg;
  reg flush_reg;
  reg job_seen_reg;
  reg trap_next_reg;
  reg abort_run_reg;
  reg abort_start_reg;
  reg drop_reg;

  // Traceback state of the running job and of the offered one
  reg job_tb_reg;
  reg fill_down_reg;
  reg offer_tb_reg;

  // Band state for the next command
  reg signed [CW-1:0] l_reg;
  reg signed [CW-1:0] last_l_reg;
  reg signed [CW-1:0] lo_reg;
  reg signed [CW-1:0] bottom_reg;
  reg signed [CW-1:0] top_col_reg;
  reg signed [CW-1:0] row_lo_reg;
  reg signed [CW-1:0] row_he_reg;
  reg signed [CW-1:0] col_lo_reg;
  reg signed [CW-1:0] q_next_reg;
  reg signed [CW-1:0] t_next_reg;
  reg signed [CW-1:0] m_reg;
  reg signed [CW-1:0] n_reg;
  reg move_right_reg;
  reg move_down_reg;
  reg move_right_prev_reg;
  reg move_down_prev_reg;

  // Job parameters
  reg [1:0] mode_reg;
  reg [`RDS_GAP_W-1:0] q1_reg;
  reg [`RDS_GAP_W-1:0] e1_reg;
  reg [`RDS_GAP_W-1:0] q2_reg;
  reg [`RDS_GAP_W-1:0] e2_reg;
  reg [2*`RDS_COORD_W-1:0] size_store_reg[0:1];

  // Boundary gap pipeline
  reg [GW-1:0] gap1_reg;
  reg [GW-1:0] gap2_reg;
  reg [GW-1:0] gap_next_reg;
  reg [`RDS_LANE_W-1:0] gap_cur_reg;
  reg signed [`RDS_LANE_W-1:0] bnd_lane_reg;
  reg signed [`RDS_SCORE_W-1:0] bnd_score_reg;

  // Command output
  reg [`RDS_CMD_W-1:1] cmd_data_reg;
  reg [`RDS_RED_W-1:0] last_red_reg;

  // Start values of the offered job, formed a cycle ahead of its acceptance
  reg signed [CW-1:0] init_last_l_reg;
  reg signed [CW-1:0] init_row_he_reg;
  reg signed [CW-1:0] init_col_lo_reg;
  reg [GW-1:0] init_gap1_reg;
  reg [GW-1:0] init_gap2_reg;
  reg [GW-1:0] init_gap_next_reg;

  // Decode the job
  wire signed [CW-1:0] job_m = {2'b00, job_i[`RDS_JOB_M_LEN]};
  wire signed [CW-1:0] job_n = {2'b00, job_i[`RDS_JOB_N_LEN]};
  wire [`RDS_GAP_W-1:0] job_q1 = job_i[`RDS_JOB_Q1];
  wire [`RDS_GAP_W-1:0] job_e1 = job_i[`RDS_JOB_E1];
  wire [`RDS_GAP_W-1:0] job_q2 = job_i[`RDS_JOB_Q2];
  wire [`RDS_GAP_W-1:0] job_e2 = job_i[`RDS_JOB_E2];
  wire [GW-1:0] job_open1 = {{(GW - `RDS_GAP_W) {1'b0}}, job_q1} + {{(GW - `RDS_GAP_W) {1'b0}}, job_e1};
  wire [GW-1:0] job_open2 = {{(GW - `RDS_GAP_W) {1'b0}}, job_q2} + {{(GW - `RDS_GAP_W) {1'b0}}, job_e2};
  wire [GW-1:0] job_gap1 = (job_open1 < job_open2) ? job_open1 : job_open2;

  wire job_tb = job_i[`RDS_JOB_TB_EN];

  // The maximum unit takes the job's Z-drop, bonus and tag fields
  wire unused_job_fields = ^{
    job_i[`RDS_JOB_BAND],
    job_i[`RDS_JOB_ZDROP_EN],
    job_i[`RDS_JOB_ZDROP],
    job_i[`RDS_JOB_BONUS],
    job_i[`RDS_JOB_TAG]
  };

  wire state_idle = (state_reg == STATE_IDLE);
  wire state_run = (state_reg == STATE_RUN);

  // Classify the next command
  wire is_flush = state_run && flush_reg;
  wire is_real = (l_reg >= 18'sd2) && (l_reg <= last_l_reg);
  wire need_move = (l_reg >= 18'sd2) && (l_reg < last_l_reg);

  // Forced moves
  wire rule_right = (bottom_reg >= m_reg);
  wire rule_down = (top_col_reg >= n_reg);

  // Steering from anti-diagonal d + 1 - K
  wire steer_use = (l_reg >= STEER_BACK);
  wire [3:0] steer_slot = l_reg[3:0] - STEER_BACK[3:0];
  wire steer_write = steer_valid_i && (steer_jid_i == jid_reg) && !state_idle;
  wire steer_have = steer_valid_reg[steer_slot];
  wire steer_decides = steer_use && steer_both_reg[steer_slot] &&
      (steer_gt_reg[steer_slot] || steer_lt_reg[steer_slot]);
  wire default_down = ~l_reg[0];
  wire steer_down = steer_decides ? steer_lt_reg[steer_slot] : default_down;
  wire move_down = need_move && !rule_right && (rule_down || steer_down);
  wire move_right = need_move && !move_down;
  wire steer_wait = need_move && !rule_right && !rule_down && steer_use && !steer_have;

  // Band after the move
  wire signed [CW-1:0] down_step = {{(CW - 1) {1'b0}}, move_down};
  wire signed [CW-1:0] col_step = {{(CW - 1) {1'b0}}, ~move_down};
  wire signed [CW-1:0] lo_next = lo_reg + down_step;
  wire signed [CW-1:0] bottom_next = bottom_reg + down_step;
  wire signed [CW-1:0] top_col_next = top_col_reg + col_step;

  // Residues for the cells of the next anti-diagonal
  wire q_fits_now = (q_next_reg <= bottom_reg);
  wire q_fits_down = (q_next_reg <= bottom_reg + 18'sd1);
  wire need_q = state_run && (q_next_reg <= m_reg) && (q_next_reg <= l_reg) &&
      (move_down ? q_fits_down : q_fits_now);
  wire t_fits_now = (t_next_reg <= top_col_reg);
  wire t_fits_right = (t_next_reg <= top_col_reg + 18'sd1);
  wire need_t = state_run && (t_next_reg <= n_reg) && (t_next_reg <= l_reg) &&
      (move_down ? t_fits_now : t_fits_right);
  wire [PW-1:0] inj_row = l_reg[PW-1:0] + 8'd1 - t_next_reg[PW-1:0];
  wire left_over = (q_next_reg <= m_reg) || (t_next_reg <= n_reg);

  // Traceback rows. Anti-diagonals from the store depth on are not written,
  // and the first of them traps the job.
  wire [`RDS_DIAG_W-1:0] diag = l_reg[`RDS_DIAG_W-1:0] - 16'd2;
  wire tb_write = job_tb_reg && is_real && (l_reg < DEPTH_L);
  wire depth_trap = job_tb_reg && (l_reg == DEPTH_L);
  wire [AW-1:0] tb_row = fill_down_reg ? ~diag[AW-1:0] : diag[AW-1:0];
  wire tb_hold = tb_write && tbw_hold_i;

  // Stop on termination of the running job
  wire stop = term_i && (term_jid_reg == jid_reg) && state_run && !is_flush;

  // An aborted job ends with one marker command instead of its next
  // anti-diagonal. The marker takes no residue and carries the last issued
  // summary with the trap flag, so the maximum unit always sees the job end.
  wire mark = state_run && !is_flush && !stop && (abort_run_reg || abort_start_reg);

  // Issue
  wire go = state_run && !stop && !mark && !(need_q && !q_valid_i) && !(need_t && !t_valid_i) &&
      !steer_wait && !tb_hold;
  wire q_ready = go && need_q;
  wire t_ready = go && need_t;

  // A job that ends before its last anti-diagonal takes none of its other
  // residues. The flush pulse tells the feeder to drop them.
  wire job_end = stop || mark;

  // A residue taken now is first needed on the next anti-diagonal
  wire bad_take = go && ((need_q && q_bad_i) || (need_t && t_bad_i));

  // Accept a job once its start values are ready. The maximum unit learns of
  // the job in the same cycle, and may not while it holds a result.
  wire slot_free = (inflight_reg <= 2'd1) && !res_wait_i;
  wire tb_blocked = offer_tb_reg && tbj_block_i;
  assign job_ready_o = lead_i && job_seen_reg && slot_free && !tb_blocked &&
      (state_idle || is_flush);
  wire accept = job_ready_o && job_valid_i;

  // Find the target of an abort, the oldest job whose result is not yet taken
  wire older_done = (inflight_reg == 2'd1) || ((inflight_reg == 2'd2) && res_done_i);
  wire abort_run = lead_i && abort_i && state_run && !is_flush && older_done;
  wire abort_start = lead_i && abort_i && accept && (inflight_reg == {1'b0, res_done_i});

  // Clamp an offset bound to 0..256
  function [BW-1:0] clamp_bound;
    input signed [CW-1:0] value;
    begin
      if (value < 0) clamp_bound = {BW{1'b0}};
      else if (value > BOUND_MAX) clamp_bound = BOUND_MAX[BW-1:0];
      else clamp_bound = value[BW-1:0];
    end
  endfunction

  // Form the command
  wire signed [CW-1:0] cell_lo_bound = (row_lo_reg > col_lo_reg) ? row_lo_reg : col_lo_reg;
  wire signed [CW-1:0] cell_he_bound = (row_he_reg < top_col_reg) ? row_he_reg : top_col_reg;
  wire [PW-1:0] last_col_row = l_reg[PW-1:0] - n_reg[PW-1:0];
  wire row0_ok = (lo_reg <= 0) && (l_reg <= n_reg);
  wire col0_ok = (l_reg >= 18'sd1) && (l_reg <= m_reg) && (top_col_reg >= 0) &&
      (l_reg <= bottom_reg);
  wire local_mode = (mode_reg == `RDS_MODE_LOCAL);
  wire lrow_ok = (row_he_reg >= 18'sd1) && rule_right;
  wire lcol_ok = (col_lo_reg >= 0) && (col_lo_reg < 2 * half_width);
  wire [PW-1:0] top_pos = lo_reg[PW-1:0] & pos_mask;

  reg [`RDS_TAG_W-1:0] tag;
  reg [`RDS_RED_W-1:0] red;
  reg [`RDS_CMD_W-1:1] cmd_data;
  always @(*) begin
    tag = {`RDS_TAG_W{1'b0}};
    tag[`RDS_TAG_JID] = jid_reg;
    tag[`RDS_TAG_LAST] = (l_reg == last_l_reg);
    tag[`RDS_TAG_D] = diag;
    tag[`RDS_TAG_LO] = lo_reg[`RDS_COORD_W-1:0];
    tag[`RDS_TAG_TRAP] = trap_next_reg || depth_trap;

    red = {`RDS_RED_W{1'b0}};
    red[`RDS_RED_REAL] = is_real;
    red[`RDS_RED_TOP] = top_pos;
    red[`RDS_RED_BOT] = bottom_reg[PW-1:0] & pos_mask;
    red[`RDS_RED_LROW_OK] = lrow_ok;
    red[`RDS_RED_LROW_POS] = m_reg[PW-1:0] & pos_mask;
    red[`RDS_RED_LCOL_OK] = lcol_ok;
    red[`RDS_RED_LCOL_POS] = last_col_row & pos_mask;
    red[`RDS_RED_TAG] = tag;

    cmd_data = {(`RDS_CMD_W - 1) {1'b0}};
    cmd_data[`RDS_CMD_REAL] = is_real;
    cmd_data[`RDS_CMD_D] = diag;
    cmd_data[`RDS_CMD_TOP] = top_pos;
    cmd_data[`RDS_CMD_NLO] = clamp_bound(cell_lo_bound);
    cmd_data[`RDS_CMD_NHE] = clamp_bound(cell_he_bound);
    cmd_data[`RDS_CMD_ROW0_OK] = row0_ok;
    cmd_data[`RDS_CMD_COL0_OK] = col0_ok;
    cmd_data[`RDS_CMD_COL0_POS] = l_reg[PW-1:0] & pos_mask;
    cmd_data[`RDS_CMD_MASK_UP] = move_right_reg;
    cmd_data[`RDS_CMD_MASK_LEFT] = move_down_reg;
    cmd_data[`RDS_CMD_MASK_DTOP] = move_right_reg && move_right_prev_reg;
    cmd_data[`RDS_CMD_MASK_DBOT] = move_down_reg && move_down_prev_reg;
    cmd_data[`RDS_CMD_BND_LANE] = local_mode ? {`RDS_LANE_W{1'b0}} : bnd_lane_reg;
    cmd_data[`RDS_CMD_BND_SCORE] = local_mode ? {`RDS_SCORE_W{1'b0}} : bnd_score_reg;
    cmd_data[`RDS_CMD_MODE] = mode_reg;
    cmd_data[`RDS_CMD_Q1] = q1_reg;
    cmd_data[`RDS_CMD_E1] = e1_reg;
    cmd_data[`RDS_CMD_Q2] = q2_reg;
    cmd_data[`RDS_CMD_E2] = e2_reg;
    cmd_data[`RDS_CMD_LOAD] = need_q;
    cmd_data[`RDS_CMD_LOAD_POS] = q_next_reg[PW-1:0] & pos_mask;
    cmd_data[`RDS_CMD_PROW] = q_prow_i;
    cmd_data[`RDS_CMD_INJ] = need_t;
    cmd_data[`RDS_CMD_INJ_POS] = inj_row & pos_mask;
    cmd_data[`RDS_CMD_TSYM] = t_sym_i;
    cmd_data[`RDS_CMD_RED] = last_red_reg;
    cmd_data[`RDS_CMD_TBW] = tb_write;
    cmd_data[`RDS_CMD_TBA] = tb_row;
  end

  // Form the marker. Before anti-diagonal 0 has been issued, it stands in as
  // anti-diagonal 0 of the job, so the job still starts in the maximum unit.
  wire mark_first = (l_reg <= 18'sd2);
  reg [`RDS_TAG_W-1:0] mark_tag;
  reg [`RDS_RED_W-1:0] mark_red;
  reg [`RDS_CMD_W-1:1] mark_data;
  always @(*) begin
    mark_tag = last_red_reg[`RDS_RED_TAG];
    mark_red = last_red_reg;
    if (mark_first) begin
      mark_tag = {`RDS_TAG_W{1'b0}};
      mark_tag[`RDS_TAG_JID] = jid_reg;
      mark_red = {`RDS_RED_W{1'b0}};
      mark_red[`RDS_RED_REAL] = 1'b1;
    end
    mark_tag[`RDS_TAG_TRAP] = 1'b1;
    mark_red[`RDS_RED_TAG] = mark_tag;

    // Leave every cell idle
    mark_data = cmd_data;
    mark_data[`RDS_CMD_REAL] = 1'b0;
    mark_data[`RDS_CMD_NLO] = {BW{1'b0}};
    mark_data[`RDS_CMD_NHE] = {BW{1'b0}};
    mark_data[`RDS_CMD_ROW0_OK] = 1'b0;
    mark_data[`RDS_CMD_COL0_OK] = 1'b0;
    mark_data[`RDS_CMD_LOAD] = 1'b0;
    mark_data[`RDS_CMD_INJ] = 1'b0;
    mark_data[`RDS_CMD_RED] = mark_red;
    mark_data[`RDS_CMD_TBW] = 1'b0;
  end

  // Sequencer state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      jid_reg <= 2'd0;
      term_jid_reg <= 2'd1;
      inflight_reg <= 2'd0;
      busy_reg <= 5'd0;
      cmd_valid_reg <= 1'b0;
      steer_valid_reg <= {STEER_SLOTS{1'b0}};
      last_red_reg <= {`RDS_RED_W{1'b0}};
      l_reg <= 18'sd0;
      last_l_reg <= 18'sd0;
      q_next_reg <= 18'sd1;
      t_next_reg <= 18'sd1;
      m_reg <= 18'sd0;
      n_reg <= 18'sd0;
      move_right_reg <= 1'b0;
      move_down_reg <= 1'b0;
      move_right_prev_reg <= 1'b0;
      move_down_prev_reg <= 1'b0;
      flush_reg <= 1'b0;
      job_seen_reg <= 1'b0;
      trap_next_reg <= 1'b0;
      abort_run_reg <= 1'b0;
      abort_start_reg <= 1'b0;
      drop_reg <= 1'b0;
      job_tb_reg <= 1'b0;
      fill_down_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= go || mark;
      job_seen_reg <= lead_i && job_valid_i && !accept;
      abort_run_reg <= abort_run;
      abort_start_reg <= abort_start;
      drop_reg <= job_end && left_over;

      // Carry a bad residue to the anti-diagonal that needs it
      if (accept) trap_next_reg <= 1'b0;
      else if (go) trap_next_reg <= bad_take;

      // Mark the command after the last anti-diagonal
      if (accept) flush_reg <= 1'b0;
      else if (go) flush_reg <= (l_reg == last_l_reg);

      // Count jobs awaiting their result
      inflight_reg <= inflight_reg + {1'b0, accept} - {1'b0, res_done_i};

      // Track the pipeline behind the last command
      if (go || mark) busy_reg <= PIPE_DRAIN;
      else if (busy_reg != 5'd0) busy_reg <= busy_reg - 5'd1;

      // Match termination pulses to jobs in order
      if (term_i) term_jid_reg <= term_jid_reg + 2'd1;

      // Keep steering results of the running job
      if (accept) steer_valid_reg <= {STEER_SLOTS{1'b0}};
      else if (steer_write) steer_valid_reg[steer_slot_i] <= 1'b1;

      // Drop the run-ahead anti-diagonal of a stopped job, which no later
      // advance of this job will sample
      if (go) last_red_reg <= red;
      else if (stop || mark) last_red_reg[`RDS_RED_REAL] <= 1'b0;

      if (accept) begin
        state_reg <= STATE_RUN;
        jid_reg <= jid_reg + 2'd1;
        l_reg <= 18'sd0;
        last_l_reg <= init_last_l_reg;
        m_reg <= job_m;
        n_reg <= job_n;
        q_next_reg <= 18'sd1;
        t_next_reg <= 18'sd1;
        move_right_reg <= 1'b0;
        move_down_reg <= 1'b0;
        move_right_prev_reg <= 1'b0;
        move_down_prev_reg <= 1'b0;
        job_tb_reg <= job_tb;
        fill_down_reg <= tbj_dir_i;
      end else if (go) begin
        l_reg <= l_reg + 18'sd1;
        move_right_reg <= move_right;
        move_down_reg <= move_down;
        move_right_prev_reg <= move_right_reg;
        move_down_prev_reg <= move_down_reg;
        if (need_q) q_next_reg <= q_next_reg + 18'sd1;
        if (need_t) t_next_reg <= t_next_reg + 18'sd1;
        if (is_flush) state_reg <= STATE_IDLE;
      end else if (job_end) begin
        state_reg <= STATE_IDLE;
      end
    end
  end

  // Band and boundary datapath
  always @(posedge clk) begin
    if (accept) begin
      lo_reg <= 18'sd2 - half_width;
      bottom_reg <= 18'sd1 + half_width;
      top_col_reg <= half_width - 18'sd2;
      row_lo_reg <= half_width - 18'sd1;
      row_he_reg <= init_row_he_reg;
      col_lo_reg <= init_col_lo_reg;
      mode_reg <= job_i[`RDS_JOB_MODE];
      q1_reg <= job_q1;
      e1_reg <= job_e1;
      q2_reg <= job_q2;
      e2_reg <= job_e2;
      gap1_reg <= init_gap1_reg;
      gap2_reg <= init_gap2_reg;
      gap_next_reg <= init_gap_next_reg;
      gap_cur_reg <= {`RDS_LANE_W{1'b0}};
      bnd_lane_reg <= {`RDS_LANE_W{1'b0}};
      bnd_score_reg <= {`RDS_SCORE_W{1'b0}};
      size_store_reg[~jid_reg[0]] <= {job_i[`RDS_JOB_N_LEN], job_i[`RDS_JOB_M_LEN]};
    end else if (go) begin
      lo_reg <= lo_next;
      bottom_reg <= bottom_next;
      top_col_reg <= top_col_next;
      row_lo_reg <= row_lo_reg - down_step;
      row_he_reg <= row_he_reg - down_step;
      col_lo_reg <= col_lo_reg + col_step;

      // Step g(l) = min(q1 + l*e1, q2 + l*e2) by one anti-diagonal
      gap1_reg <= gap1_reg + {{(GW - `RDS_GAP_W) {1'b0}}, e1_reg};
      gap2_reg <= gap2_reg + {{(GW - `RDS_GAP_W) {1'b0}}, e2_reg};
      gap_next_reg <= (gap1_reg < gap2_reg) ? gap1_reg : gap2_reg;
      gap_cur_reg <= gap_next_reg[`RDS_LANE_W-1:0];
      bnd_lane_reg <= gap_cur_reg - gap_next_reg[`RDS_LANE_W-1:0];
      bnd_score_reg <= {`RDS_SCORE_W{1'b0}} - {{(`RDS_SCORE_W - GW) {1'b0}}, gap_next_reg};
    end
    if (go) cmd_data_reg <= cmd_data;
    else if (mark) cmd_data_reg <= mark_data;

    // Follow the offered job, which holds still until it is taken
    init_last_l_reg <= job_m + job_n;
    init_row_he_reg <= job_m + half_width - 18'sd1;
    init_col_lo_reg <= half_width - 18'sd2 - job_n;
    init_gap1_reg <= {{(GW - `RDS_GAP_W) {1'b0}}, job_q1} +
        {{(GW - `RDS_GAP_W - 1) {1'b0}}, job_e1, 1'b0};
    init_gap2_reg <= {{(GW - `RDS_GAP_W) {1'b0}}, job_q2} +
        {{(GW - `RDS_GAP_W - 1) {1'b0}}, job_e2, 1'b0};
    init_gap_next_reg <= job_gap1;
    offer_tb_reg <= job_tb;
    if (steer_write) begin
      steer_both_reg[steer_slot_i] <= steer_both_i;
      steer_gt_reg[steer_slot_i]   <= steer_gt_i;
      steer_lt_reg[steer_slot_i]   <= steer_lt_i;
    end
  end

  // Copy the command for each further array of the group
  // Every array takes its command from a register of its own, so that no net
  // drives two arrays. The copies carry keep, so that synthesis does not join
  // them again.
  genvar copy;
  generate
    for (copy = 1; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg copy_valid_reg;
      (* keep *) reg [`RDS_CMD_W-1:1] copy_data_reg;
      always @(posedge clk) begin
        if (!rst_n) copy_valid_reg <= 1'b0;
        else copy_valid_reg <= go || mark;
        if (go) copy_data_reg <= cmd_data;
        else if (mark) copy_data_reg <= mark_data;
      end

      assign cmd_o[copy*`RDS_CMD_W+:`RDS_CMD_W] = {copy_data_reg, copy_valid_reg};
    end
  endgenerate

  // Outputs
  assign cmd_o[0+:`RDS_CMD_W] = {cmd_data_reg, cmd_valid_reg};
  assign q_ready_o = lead_i && q_ready;
  assign t_ready_o = lead_i && t_ready;
  assign job_start_o = accept;
  assign tbj_start_o = accept && job_tb;
  assign tbw_req_o = state_run && tb_write;
  assign tbw_d_o = (l_reg < 18'sd2) ? {`RDS_DIAG_W{1'b0}} : diag;
  assign flush_o = drop_reg;
  assign size_store_o = {size_store_reg[1], size_store_reg[0]};
  assign idle_o = state_idle && (inflight_reg == 2'd0) && (busy_reg == 5'd0);

endmodule
