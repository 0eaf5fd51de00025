// Maximum, Z-drop and termination

`include "rds_defs.vh"

module rds_maxz (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   job_start_i,
    input  wire [ `RDS_JOB_W-1:0] job_i,
    input  wire                   abort_i,
    input  wire                   ads_valid_i,
    input  wire [ `RDS_ADS_W-1:0] ads_i,
    output wire                   term_o,
    output wire [`RDS_DIAG_W-1:0] term_d_o,
    output wire [`RDS_TERM_W-1:0] term_reason_o,
    output wire [`RDS_DIAG_W-1:0] commit_d_o,
    output wire                   commit_ok_o,
    output wire                   res_valid_o,
    input  wire                   res_ready_i,
    output wire [ `RDS_RES_W-1:0] res_o
);

  localparam SCORE_W = `RDS_SCORE_W;
  localparam COORD_W = `RDS_COORD_W;
  localparam DIAG_W = `RDS_DIAG_W;
  localparam GAP_W = `RDS_GAP_W;
  localparam TERM_W = `RDS_TERM_W;
  localparam ADS_W = `RDS_ADS_W;
  localparam RES_W = `RDS_RES_W;
  localparam PARAM_W = 16;
  localparam CELLS_IN_W = 9;
  localparam CELLS_W = 32;

  // Job slots
  localparam SLOT_COUNT = 4;
  localparam SLOT_W = 2;
  localparam PTR_W = SLOT_W + 1;

  // Z-drop arithmetic
  localparam WIDE_W = SCORE_W + 1;
  localparam DIST_W = COORD_W + 1;
  localparam LIMIT_W = DIST_W + GAP_W + 1;

  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [DIAG_W-1:0] DIAG_ONE = 1;
  localparam [DIAG_W-1:0] TB_DEPTH = `RDS_TB_DEPTH;

  // Job fields
  wire [COORD_W-1:0] job_m_len = job_i[`RDS_JOB_M_LEN];
  wire [COORD_W-1:0] job_n_len = job_i[`RDS_JOB_N_LEN];
  wire [1:0] job_mode = job_i[`RDS_JOB_MODE];
  wire job_zcheck = job_i[`RDS_JOB_ZDROP_EN] && (job_mode != `RDS_MODE_GLOBAL);
  wire unused_job_bits = ^{
    job_i[`RDS_JOB_BAND],
    job_i[`RDS_JOB_Q1],
    job_i[`RDS_JOB_E1],
    job_i[`RDS_JOB_Q2]
  };

  // Job slot state
  reg [PTR_W-1:0] write_ptr_reg;
  reg epoch_reg;
  reg [COORD_W-1:0] slot_m_len_reg[0:SLOT_COUNT-1];
  reg [COORD_W-1:0] slot_n_len_reg[0:SLOT_COUNT-1];
  reg [1:0] slot_mode_reg[0:SLOT_COUNT-1];
  reg slot_zcheck_reg[0:SLOT_COUNT-1];
  reg [PARAM_W-1:0] slot_zdrop_reg[0:SLOT_COUNT-1];
  reg [GAP_W-1:0] slot_e2_reg[0:SLOT_COUNT-1];
  reg [PARAM_W-1:0] slot_bonus_reg[0:SLOT_COUNT-1];
  reg [PARAM_W-1:0] slot_tag_reg[0:SLOT_COUNT-1];
  reg slot_epoch_reg[0:SLOT_COUNT-1];
  reg slot_tb_reg[0:SLOT_COUNT-1];
  reg [SLOT_COUNT-1:0] slot_abort_reg;

  // Front state
  reg [PTR_W-1:0] front_ptr_reg;
  reg [PTR_W-1:0] front_job_ptr_reg;
  reg front_live_reg;
  reg signed [SCORE_W-1:0] spec_gmax_reg;
  reg [COORD_W-1:0] spec_gmax_i_reg;
  reg [COORD_W-1:0] spec_gmax_j_reg;

  // Pipeline stages
  reg s1_valid_reg;
  reg [ADS_W-1:0] s1_ads_reg;
  reg s1_first_reg;

  reg s2_valid_reg;
  reg s2_ok_reg;
  reg s2_first_reg;
  reg [PTR_W-1:0] s2_ptr_reg;
  reg [ADS_W-1:0] s2_ads_reg;
  reg s2_better_reg;
  reg [SCORE_W-1:0] s2_base_reg;
  reg [DIST_W-1:0] s2_row_dist_reg;
  reg [DIST_W-1:0] s2_col_dist_reg;

  reg s3_valid_reg;
  reg s3_ok_reg;
  reg s3_first_reg;
  reg [PTR_W-1:0] s3_ptr_reg;
  reg [ADS_W-1:0] s3_ads_reg;
  reg s3_better_reg;
  reg s3_zcand_reg;
  reg [WIDE_W-1:0] s3_drop_reg;
  reg [DIST_W-1:0] s3_dist_reg;
  reg [GAP_W-1:0] s3_e2_reg;
  reg [PARAM_W-1:0] s3_zdrop_reg;

  reg s4_valid_reg;
  reg s4_ok_reg;
  reg s4_first_reg;
  reg [PTR_W-1:0] s4_ptr_reg;
  reg [ADS_W-1:0] s4_ads_reg;
  reg s4_better_reg;
  reg s4_zcand_reg;
  reg [WIDE_W-1:0] s4_drop_reg;
  reg [LIMIT_W-1:0] s4_limit_reg;

  reg s5_valid_reg;
  reg s5_ok_reg;
  reg s5_first_reg;
  reg [PTR_W-1:0] s5_ptr_reg;
  reg [ADS_W-1:0] s5_ads_reg;
  reg s5_better_reg;
  reg s5_zfire_reg;
  reg [WIDE_W-1:0] s5_lrow_bonus_reg;

  // Job context state
  reg live_reg;
  reg context_any_reg;
  reg [PTR_W-1:0] context_ptr_reg;
  reg [DIAG_W-1:0] expect_d_reg;
  reg [DIAG_W-1:0] commit_d_reg;
  reg commit_ok_reg;
  reg signed [SCORE_W-1:0] gmax_reg;
  reg [COORD_W-1:0] gmax_i_reg;
  reg [COORD_W-1:0] gmax_j_reg;
  reg signed [SCORE_W-1:0] mqe_reg;
  reg [COORD_W-1:0] mqe_j_reg;
  reg mqe_ok_reg;
  reg [WIDE_W-1:0] mqe_bonus_reg;
  reg signed [SCORE_W-1:0] mte_reg;
  reg [COORD_W-1:0] mte_i_reg;
  reg mte_ok_reg;
  reg [CELLS_W-1:0] cells_reg;

  // Termination and finished job
  reg term_reg;
  reg [DIAG_W-1:0] term_d_reg;
  reg [TERM_W-1:0] term_reason_reg;
  reg fin_valid_reg;
  reg [DIAG_W-1:0] fin_d_reg;
  reg fin_last_ok_reg;
  reg [TERM_W-1:0] fin_reason_reg;
  reg [SCORE_W-1:0] fin_last_max_reg;
  reg [SCORE_W-1:0] fin_gmax_reg;
  reg [COORD_W-1:0] fin_gmax_i_reg;
  reg [COORD_W-1:0] fin_gmax_j_reg;
  reg [SCORE_W-1:0] fin_mqe_reg;
  reg [COORD_W-1:0] fin_mqe_j_reg;
  reg fin_mqe_ok_reg;
  reg [WIDE_W-1:0] fin_mqe_bonus_reg;
  reg [SCORE_W-1:0] fin_mte_reg;
  reg [COORD_W-1:0] fin_mte_i_reg;
  reg fin_mte_ok_reg;
  reg [CELLS_W-1:0] fin_cells_reg;
  reg [COORD_W-1:0] fin_m_len_reg;
  reg [COORD_W-1:0] fin_n_len_reg;
  reg [1:0] fin_mode_reg;
  reg [PARAM_W-1:0] fin_tag_reg;
  reg fin_depth_reg;

  // Result
  reg res_valid_reg;
  reg [RES_W-1:0] res_reg;

  // Count slots in use
  wire [PTR_W-1:0] slots_used = write_ptr_reg - context_ptr_reg;
  wire pending_any = context_any_reg ? (slots_used > PTR_ONE) : (slots_used != {PTR_W{1'b0}});
  wire [SLOT_W-1:0] write_slot = write_ptr_reg[SLOT_W-1:0];

  // Store a started job
  always @(posedge clk) begin
    if (job_start_i) begin
      slot_m_len_reg[write_slot]  <= job_m_len;
      slot_n_len_reg[write_slot]  <= job_n_len;
      slot_mode_reg[write_slot]   <= job_mode;
      slot_zcheck_reg[write_slot] <= job_zcheck;
      slot_zdrop_reg[write_slot]  <= job_i[`RDS_JOB_ZDROP];
      slot_e2_reg[write_slot]     <= job_i[`RDS_JOB_E2];
      slot_bonus_reg[write_slot]  <= job_i[`RDS_JOB_BONUS];
      slot_tag_reg[write_slot]    <= job_i[`RDS_JOB_TAG];
      slot_epoch_reg[write_slot]  <= ~epoch_reg;
      slot_tb_reg[write_slot]     <= job_i[`RDS_JOB_TB_EN];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      epoch_reg     <= 1'b0;
    end else if (job_start_i) begin
      write_ptr_reg <= write_ptr_reg + PTR_ONE;
      epoch_reg     <= ~epoch_reg;
    end
  end

  // Register the summary
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= ads_valid_i;
    end
  end

  always @(posedge clk) begin
    s1_ads_reg   <= ads_i;
    s1_first_reg <= (ads_i[`RDS_ADS_D] == {DIAG_W{1'b0}});
  end

  // Front summary fields
  wire s1_any = s1_ads_reg[`RDS_ADS_ANY];
  wire signed [SCORE_W-1:0] s1_max = s1_ads_reg[`RDS_ADS_MAX];
  wire [COORD_W-1:0] s1_max_i = s1_ads_reg[`RDS_ADS_MAX_I];
  wire [COORD_W-1:0] s1_max_j = s1_ads_reg[`RDS_ADS_MAX_J];
  wire s1_epoch = s1_ads_reg[`RDS_ADS_EPOCH];

  // Match the summary to its job
  wire [SLOT_W-1:0] front_take_slot = front_ptr_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] front_job_slot = front_job_ptr_reg[SLOT_W-1:0];
  wire front_take_ok = (front_ptr_reg != write_ptr_reg) &&
      (s1_epoch == slot_epoch_reg[front_take_slot]);
  wire front_keep_ok = front_live_reg && (s1_epoch == slot_epoch_reg[front_job_slot]);
  wire s2_ok_next = s1_first_reg ? front_take_ok : front_keep_ok;
  wire [PTR_W-1:0] s2_ptr_next = s1_first_reg ? front_ptr_reg : front_job_ptr_reg;
  wire front_apply = s1_valid_reg && s2_ok_next;
  wire front_take = front_apply && s1_first_reg;

  // Start from the maximum before this anti-diagonal
  wire signed [SCORE_W-1:0] base_gmax = s1_first_reg ? {SCORE_W{1'b0}} : spec_gmax_reg;
  wire [COORD_W-1:0] base_gmax_i = s1_first_reg ? {COORD_W{1'b0}} : spec_gmax_i_reg;
  wire [COORD_W-1:0] base_gmax_j = s1_first_reg ? {COORD_W{1'b0}} : spec_gmax_j_reg;

  // The comparison is made against both bases and selected afterwards,
  // which keeps the base multiplexer out of this one-cycle loop.
  wire above_zero = !s1_max[SCORE_W-1] && (s1_max != {SCORE_W{1'b0}});
  wire above_spec = (s1_max > spec_gmax_reg);
  wire s2_better_next = s1_any && (s1_first_reg ? above_zero : above_spec);

  // Measure the cell from the maximum cell
  wire [DIST_W-1:0] s2_row_dist_next = {1'b0, s1_max_i} - {1'b0, base_gmax_i};
  wire [DIST_W-1:0] s2_col_dist_next = {1'b0, s1_max_j} - {1'b0, base_gmax_j};

  // The front keeps its own running maximum, so every summary reaches the
  // Z-drop test with the maximum it must be measured against, with no
  // forwarding. The front also runs on past a termination. The commit stage
  // drops those summaries, and anti-diagonal 0 of the next job restarts it.
  always @(posedge clk) begin
    if (!rst_n) begin
      front_ptr_reg     <= {PTR_W{1'b0}};
      front_job_ptr_reg <= {PTR_W{1'b0}};
      front_live_reg    <= 1'b0;
      spec_gmax_reg     <= {SCORE_W{1'b0}};
      spec_gmax_i_reg   <= {COORD_W{1'b0}};
      spec_gmax_j_reg   <= {COORD_W{1'b0}};
    end else begin
      if (front_take) begin
        front_ptr_reg     <= front_ptr_reg + PTR_ONE;
        front_job_ptr_reg <= front_ptr_reg;
        front_live_reg    <= 1'b1;
      end
      if (front_apply) begin
        spec_gmax_reg   <= s2_better_next ? s1_max : base_gmax;
        spec_gmax_i_reg <= s2_better_next ? s1_max_i : base_gmax_i;
        spec_gmax_j_reg <= s2_better_next ? s1_max_j : base_gmax_j;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_ok_reg       <= s2_ok_next;
    s2_first_reg    <= s1_first_reg;
    s2_ptr_reg      <= s2_ptr_next;
    s2_ads_reg      <= s1_ads_reg;
    s2_better_reg   <= s2_better_next;
    s2_base_reg     <= base_gmax;
    s2_row_dist_reg <= s2_row_dist_next;
    s2_col_dist_reg <= s2_col_dist_next;
  end

  // Form the diagonal distance and the drop
  wire [SLOT_W-1:0] s2_slot = s2_ptr_reg[SLOT_W-1:0];
  wire s2_inside = !s2_row_dist_reg[DIST_W-1] && !s2_col_dist_reg[DIST_W-1];
  wire [DIST_W:0] s2_offset = {s2_row_dist_reg[DIST_W-1], s2_row_dist_reg} -
      {s2_col_dist_reg[DIST_W-1], s2_col_dist_reg};
  wire [DIST_W-1:0] s2_offset_neg = s2_col_dist_reg - s2_row_dist_reg;
  wire [DIST_W-1:0] s3_dist_next = s2_offset[DIST_W] ? s2_offset_neg : s2_offset[DIST_W-1:0];
  wire [SCORE_W-1:0] s2_max = s2_ads_reg[`RDS_ADS_MAX];
  wire [WIDE_W-1:0] s3_drop_next = {s2_base_reg[SCORE_W-1], s2_base_reg} -
      {s2_max[SCORE_W-1], s2_max};
  wire s3_zcand_next = s2_ads_reg[`RDS_ADS_ANY] && !s2_better_reg && s2_inside &&
      slot_zcheck_reg[s2_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_ok_reg     <= s2_ok_reg;
    s3_first_reg  <= s2_first_reg;
    s3_ptr_reg    <= s2_ptr_reg;
    s3_ads_reg    <= s2_ads_reg;
    s3_better_reg <= s2_better_reg;
    s3_zcand_reg  <= s3_zcand_next;
    s3_drop_reg   <= s3_drop_next;
    s3_dist_reg   <= s3_dist_next;
    s3_e2_reg     <= slot_e2_reg[s2_slot];
    s3_zdrop_reg  <= slot_zdrop_reg[s2_slot];
  end

  // Form the allowed drop, zdrop + l * e2
  wire [LIMIT_W-1:0] s4_limit_next = s3_dist_reg * s3_e2_reg +
      {{(LIMIT_W - PARAM_W) {1'b0}}, s3_zdrop_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_ok_reg     <= s3_ok_reg;
    s4_first_reg  <= s3_first_reg;
    s4_ptr_reg    <= s3_ptr_reg;
    s4_ads_reg    <= s3_ads_reg;
    s4_better_reg <= s3_better_reg;
    s4_zcand_reg  <= s3_zcand_reg;
    s4_drop_reg   <= s3_drop_reg;
    s4_limit_reg  <= s4_limit_next;
  end

  // Decide Z-drop and add the end bonus
  wire [SLOT_W-1:0] s4_slot = s4_ptr_reg[SLOT_W-1:0];
  wire [SCORE_W-1:0] s4_lrow = s4_ads_reg[`RDS_ADS_LROW];
  wire signed [WIDE_W-1:0] s4_drop = s4_drop_reg;
  wire signed [WIDE_W-1:0] s4_limit = {{(WIDE_W - LIMIT_W) {1'b0}}, s4_limit_reg};
  wire s5_zfire_next = s4_zcand_reg && (s4_drop > s4_limit);
  wire [WIDE_W-1:0] s5_lrow_bonus_next = {s4_lrow[SCORE_W-1], s4_lrow} +
      {{(WIDE_W - PARAM_W) {1'b0}}, slot_bonus_reg[s4_slot]};

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_ok_reg         <= s4_ok_reg;
    s5_first_reg      <= s4_first_reg;
    s5_ptr_reg        <= s4_ptr_reg;
    s5_ads_reg        <= s4_ads_reg;
    s5_better_reg     <= s4_better_reg;
    s5_zfire_reg      <= s5_zfire_next;
    s5_lrow_bonus_reg <= s5_lrow_bonus_next;
  end

  // Commit summary fields
  wire [DIAG_W-1:0] s5_d = s5_ads_reg[`RDS_ADS_D];
  wire signed [SCORE_W-1:0] s5_max = s5_ads_reg[`RDS_ADS_MAX];
  wire [COORD_W-1:0] s5_max_i = s5_ads_reg[`RDS_ADS_MAX_I];
  wire [COORD_W-1:0] s5_max_j = s5_ads_reg[`RDS_ADS_MAX_J];
  wire s5_lrow_ok = s5_ads_reg[`RDS_ADS_LROW_OK];
  wire signed [SCORE_W-1:0] s5_lrow = s5_ads_reg[`RDS_ADS_LROW];
  wire [COORD_W-1:0] s5_lrow_j = s5_ads_reg[`RDS_ADS_LROW_J];
  wire s5_lcol_ok = s5_ads_reg[`RDS_ADS_LCOL_OK];
  wire signed [SCORE_W-1:0] s5_lcol = s5_ads_reg[`RDS_ADS_LCOL];
  wire [COORD_W-1:0] s5_lcol_i = s5_ads_reg[`RDS_ADS_LCOL_I];
  wire s5_last = s5_ads_reg[`RDS_ADS_LAST];
  wire [CELLS_IN_W-1:0] s5_cells = s5_ads_reg[`RDS_ADS_CELLS];
  wire s5_trap = s5_ads_reg[`RDS_ADS_TRAP];
  wire [SLOT_W-1:0] s5_slot = s5_ptr_reg[SLOT_W-1:0];
  wire unused_s5_bits = ^{s5_ads_reg[`RDS_ADS_ANY], s5_ads_reg[`RDS_ADS_EPOCH]};

  // Accept the next anti-diagonal of the job
  wire activate = s5_valid_reg && s5_ok_reg && s5_first_reg;
  wire extend = s5_valid_reg && s5_ok_reg && !s5_first_reg && live_reg &&
      (s5_ptr_reg == context_ptr_reg) && (s5_d == expect_d_reg);
  wire accept = activate || extend;
  wire terminate = accept && (s5_trap || s5_zfire_reg || s5_last);

  // Find the target of an abort: the waiting result, the finished job, the
  // job ending now, or else the oldest job still running
  wire res_hold = res_valid_reg && !res_ready_i;
  wire abort_res = abort_i && res_hold;
  wire abort_fin = abort_i && !res_hold && fin_valid_reg;
  wire abort_end = abort_i && !res_hold && !fin_valid_reg && terminate;
  wire abort_run = abort_i && !res_hold && !fin_valid_reg && !terminate;
  wire [PTR_W-1:0] oldest_ptr = context_ptr_reg +
      {{(PTR_W - 1) {1'b0}}, context_any_reg && !live_reg};
  wire [SLOT_W-1:0] oldest_slot = oldest_ptr[SLOT_W-1:0];

  // A trap applies before anything else of its anti-diagonal
  wire trap_end = s5_trap || slot_abort_reg[s5_slot] || abort_end;
  wire [TERM_W-1:0] reason = trap_end ? `RDS_TERM_TRAP :
      (s5_zfire_reg ? `RDS_TERM_ZDROP : `RDS_TERM_END);
  wire use_diag = !s5_trap;
  wire end_last_ok = !(s5_trap && activate);
  wire [DIAG_W-1:0] end_d = !s5_trap ? s5_d : (activate ? {DIAG_W{1'b0}} : s5_d - DIAG_ONE);

  // A trap on the first anti-diagonal past the traceback store is the depth
  // cause, whatever residue trap falls on it too
  wire depth_end = s5_trap && (s5_d == TB_DEPTH) && slot_tb_reg[s5_slot];

  // Update the global maximum
  wire signed [SCORE_W-1:0] gmax_base = activate ? {SCORE_W{1'b0}} : gmax_reg;
  wire [COORD_W-1:0] gmax_i_base = activate ? {COORD_W{1'b0}} : gmax_i_reg;
  wire [COORD_W-1:0] gmax_j_base = activate ? {COORD_W{1'b0}} : gmax_j_reg;
  wire gmax_take = s5_better_reg && use_diag;
  wire signed [SCORE_W-1:0] gmax_after = gmax_take ? s5_max : gmax_base;
  wire [COORD_W-1:0] gmax_i_after = gmax_take ? s5_max_i : gmax_i_base;
  wire [COORD_W-1:0] gmax_j_after = gmax_take ? s5_max_j : gmax_j_base;

  // Update the end maxima
  wire mqe_take = use_diag && s5_lrow_ok && (activate || !mqe_ok_reg || (s5_lrow > mqe_reg));
  wire mqe_ok_after = mqe_take || (!activate && mqe_ok_reg);
  wire signed [SCORE_W-1:0] mqe_after = mqe_take ? s5_lrow : mqe_reg;
  wire [COORD_W-1:0] mqe_j_after = mqe_take ? s5_lrow_j : mqe_j_reg;
  wire [WIDE_W-1:0] mqe_bonus_after = mqe_take ? s5_lrow_bonus_reg : mqe_bonus_reg;

  wire mte_take = use_diag && s5_lcol_ok && (activate || !mte_ok_reg || (s5_lcol > mte_reg));
  wire mte_ok_after = mte_take || (!activate && mte_ok_reg);
  wire signed [SCORE_W-1:0] mte_after = mte_take ? s5_lcol : mte_reg;
  wire [COORD_W-1:0] mte_i_after = mte_take ? s5_lcol_i : mte_i_reg;

  // Count useful cells
  wire [CELLS_IN_W-1:0] cells_taken = use_diag ? s5_cells : {CELLS_IN_W{1'b0}};
  wire [CELLS_W-1:0] cells_after = (activate ? {CELLS_W{1'b0}} : cells_reg) +
      {{(CELLS_W - CELLS_IN_W) {1'b0}}, cells_taken};

  // The commit point stops describing the core's job once this one has
  // ended and another is queued or starting, so it is withdrawn then.
  wire live_next = accept ? !terminate : live_reg;
  wire commit_drop = !live_reg && (job_start_i || pending_any);
  wire commit_ok_next = accept ? end_last_ok : (commit_ok_reg && !commit_drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg        <= 1'b0;
      context_any_reg <= 1'b0;
      context_ptr_reg <= {PTR_W{1'b0}};
      expect_d_reg    <= {DIAG_W{1'b0}};
      commit_d_reg    <= {DIAG_W{1'b0}};
      commit_ok_reg   <= 1'b0;
      gmax_reg        <= {SCORE_W{1'b0}};
      gmax_i_reg      <= {COORD_W{1'b0}};
      gmax_j_reg      <= {COORD_W{1'b0}};
      mqe_reg         <= {SCORE_W{1'b0}};
      mqe_j_reg       <= {COORD_W{1'b0}};
      mqe_ok_reg      <= 1'b0;
      mqe_bonus_reg   <= {WIDE_W{1'b0}};
      mte_reg         <= {SCORE_W{1'b0}};
      mte_i_reg       <= {COORD_W{1'b0}};
      mte_ok_reg      <= 1'b0;
      cells_reg       <= {CELLS_W{1'b0}};
    end else begin
      live_reg      <= live_next;
      commit_ok_reg <= commit_ok_next;
      if (activate) begin
        context_any_reg <= 1'b1;
        context_ptr_reg <= s5_ptr_reg;
      end
      if (accept) begin
        expect_d_reg  <= s5_d + DIAG_ONE;
        commit_d_reg  <= end_d;
        gmax_reg      <= gmax_after;
        gmax_i_reg    <= gmax_i_after;
        gmax_j_reg    <= gmax_j_after;
        mqe_reg       <= mqe_after;
        mqe_j_reg     <= mqe_j_after;
        mqe_ok_reg    <= mqe_ok_after;
        mqe_bonus_reg <= mqe_bonus_after;
        mte_reg       <= mte_after;
        mte_i_reg     <= mte_i_after;
        mte_ok_reg    <= mte_ok_after;
        cells_reg     <= cells_after;
      end
    end
  end

  // Report termination
  always @(posedge clk) begin
    if (!rst_n) begin
      term_reg        <= 1'b0;
      term_d_reg      <= {DIAG_W{1'b0}};
      term_reason_reg <= `RDS_TERM_END;
    end else begin
      term_reg <= terminate;
      if (terminate) begin
        term_d_reg      <= end_d;
        term_reason_reg <= reason;
      end
    end
  end

  // Mark aborted jobs that have not ended. The slot of a job that starts
  // now is written here too, and the abort wins if it targets that job.
  always @(posedge clk) begin
    if (!rst_n) slot_abort_reg <= {SLOT_COUNT{1'b0}};
    else begin
      if (abort_run) slot_abort_reg[oldest_slot] <= 1'b1;
      if (job_start_i) slot_abort_reg[write_slot] <= abort_run && (oldest_ptr == write_ptr_reg);
    end
  end

  // Hold the finished job until the result register is free
  wire fin_move = fin_valid_reg && (!res_valid_reg || res_ready_i);
  wire fin_valid_next = terminate || (fin_valid_reg && !fin_move);

  always @(posedge clk) begin
    if (!rst_n) begin
      fin_valid_reg <= 1'b0;
    end else begin
      fin_valid_reg <= fin_valid_next;
    end
  end

  always @(posedge clk) begin
    if (terminate) begin
      fin_d_reg         <= end_d;
      fin_last_ok_reg   <= end_last_ok;
      fin_reason_reg    <= reason;
      fin_last_max_reg  <= s5_max;
      fin_gmax_reg      <= gmax_after;
      fin_gmax_i_reg    <= gmax_i_after;
      fin_gmax_j_reg    <= gmax_j_after;
      fin_mqe_reg       <= mqe_ok_after ? mqe_after : {SCORE_W{1'b0}};
      fin_mqe_j_reg     <= mqe_ok_after ? mqe_j_after : {COORD_W{1'b0}};
      fin_mqe_ok_reg    <= mqe_ok_after;
      fin_mqe_bonus_reg <= mqe_bonus_after;
      fin_mte_reg       <= mte_ok_after ? mte_after : {SCORE_W{1'b0}};
      fin_mte_i_reg     <= mte_ok_after ? mte_i_after : {COORD_W{1'b0}};
      fin_mte_ok_reg    <= mte_ok_after;
      fin_cells_reg     <= cells_after;
      fin_m_len_reg     <= slot_m_len_reg[s5_slot];
      fin_n_len_reg     <= slot_n_len_reg[s5_slot];
      fin_mode_reg      <= slot_mode_reg[s5_slot];
      fin_tag_reg       <= slot_tag_reg[s5_slot];
      fin_depth_reg     <= depth_end;
    end
  end

  // Choose the result score and end cell by mode. A trapped job reports its
  // global maximum in every mode.
  wire fin_trapped = (fin_reason_reg == `RDS_TERM_TRAP);
  wire fin_global = (fin_mode_reg == `RDS_MODE_GLOBAL) && !fin_trapped;
  wire signed [WIDE_W-1:0] fin_bonus_score = fin_mqe_bonus_reg;
  wire signed [WIDE_W-1:0] fin_gmax_wide = {fin_gmax_reg[SCORE_W-1], fin_gmax_reg};
  wire fin_bonus_wins = (fin_mode_reg == `RDS_MODE_EXTEND) && !fin_trapped && fin_mqe_ok_reg &&
      (fin_bonus_score > fin_gmax_wide);
  reg [RES_W-1:0] res_next;

  always @(*) begin
    res_next = {RES_W{1'b0}};
    if (fin_global) begin
      res_next[`RDS_RES_SCORE] = fin_last_max_reg;
      res_next[`RDS_RES_END_I] = fin_m_len_reg;
      res_next[`RDS_RES_END_J] = fin_n_len_reg;
    end else if (fin_bonus_wins) begin
      res_next[`RDS_RES_SCORE] = fin_mqe_bonus_reg[SCORE_W-1:0];
      res_next[`RDS_RES_END_I] = fin_m_len_reg;
      res_next[`RDS_RES_END_J] = fin_mqe_j_reg;
    end else begin
      res_next[`RDS_RES_SCORE] = fin_gmax_reg;
      res_next[`RDS_RES_END_I] = fin_gmax_i_reg;
      res_next[`RDS_RES_END_J] = fin_gmax_j_reg;
    end
    res_next[`RDS_RES_GMAX]      = fin_gmax_reg;
    res_next[`RDS_RES_GMAX_I]    = fin_gmax_i_reg;
    res_next[`RDS_RES_GMAX_J]    = fin_gmax_j_reg;
    res_next[`RDS_RES_MQE]       = fin_mqe_reg;
    res_next[`RDS_RES_MQE_J]     = fin_mqe_j_reg;
    res_next[`RDS_RES_MQE_OK]    = fin_mqe_ok_reg;
    res_next[`RDS_RES_MTE]       = fin_mte_reg;
    res_next[`RDS_RES_MTE_I]     = fin_mte_i_reg;
    res_next[`RDS_RES_MTE_OK]    = fin_mte_ok_reg;
    res_next[`RDS_RES_TERM]      = abort_fin ? `RDS_TERM_TRAP : fin_reason_reg;
    res_next[`RDS_RES_LAST_D]    = fin_d_reg;
    res_next[`RDS_RES_LAST_D_OK] = fin_last_ok_reg;
    res_next[`RDS_RES_CELLS]     = fin_cells_reg;
    res_next[`RDS_RES_TAG]       = fin_tag_reg;
    res_next[`RDS_RES_DEPTH]     = fin_depth_reg;
  end

  // Present the result
  wire res_valid_next = fin_move || (res_valid_reg && !res_ready_i);

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= res_valid_next;
    end
  end

  always @(posedge clk) begin
    if (fin_move) begin
      res_reg <= res_next;
    end else if (abort_res) begin
      res_reg[`RDS_RES_TERM] <= `RDS_TERM_TRAP;
    end
  end

  assign term_o        = term_reg;
  assign term_d_o      = term_d_reg;
  assign term_reason_o = term_reason_reg;
  assign commit_d_o    = commit_d_reg;
  assign commit_ok_o   = commit_ok_reg;
  assign res_valid_o   = res_valid_reg;
  assign res_o         = res_reg;

endmodule
