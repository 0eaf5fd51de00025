// Processing element

`include "rds_defs.vh"

module rds_pe (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire        [                1:0] mode_i,
    input  wire        [     `RDS_GAP_W-1:0] gap_q1_i,
    input  wire        [     `RDS_GAP_W-1:0] gap_e1_i,
    input  wire        [     `RDS_GAP_W-1:0] gap_q2_i,
    input  wire        [     `RDS_GAP_W-1:0] gap_e2_i,
    input  wire                              advance_i,
    input  wire        [                1:0] cell_kind_i,
    input  wire                              up_ok_i,
    input  wire                              left_ok_i,
    input  wire                              diag_ok_i,
    input  wire signed [    `RDS_LANE_W-1:0] bnd_lane_i,
    input  wire signed [   `RDS_SCORE_W-1:0] bnd_score_i,
    input  wire                              load_row_i,
    input  wire        [`RDS_PROF_ROW_W-1:0] prow_i,
    input  wire                              inject_t_i,
    input  wire        [     `RDS_SYM_W-1:0] tsym_i,
    input  wire        [    `RDS_RING_W-1:0] ring_i,
    output wire        [    `RDS_RING_W-1:0] ring_o,
    output wire signed [   `RDS_SCORE_W-1:0] score_o,
    output wire                              score_valid_o,
    output wire        [     `RDS_DIR_W-1:0] dir_o,
    output wire                              dir_valid_o
);

  localparam LANE_W = `RDS_LANE_W;
  localparam SCORE_W = `RDS_SCORE_W;
  localparam SAT_W = `RDS_SAT_W;
  localparam SUB_W = `RDS_SUB_W;
  localparam SYM_W = `RDS_SYM_W;
  localparam GAP_W = `RDS_GAP_W;
  localparam DIR_W = `RDS_DIR_W;
  localparam ROW_W = `RDS_PROF_ROW_W;

  // Sums of up to four lanes in range, a gap cost and a small saturated score
  // lie within 10 bits. One more bit keeps the signs clear of the edge.
  localparam WIDE_W = 11;
  localparam SMALL_W = 8;

  // Candidates in tie order
  // The three zero candidates never compete with each other.
  localparam NUM_CAND = 8;
  localparam CAND_ZERO = 0;
  localparam CAND_ZERO_UP = 1;
  localparam CAND_ZERO_LEFT = 2;
  localparam CAND_DIAG = 3;
  localparam CAND_E1 = 4;
  localparam CAND_F1 = 5;
  localparam CAND_E2 = 6;
  localparam CAND_F2 = 7;

  localparam [SAT_W-1:0] SAT_MAX = `RDS_SAT_MAX;
  localparam signed [WIDE_W-1:0] ONE = 1;

  // State
  reg         [  ROW_W-1:0] prow_reg;
  reg         [  SYM_W-1:0] sym_reg;
  reg signed  [  SUB_W-1:0] sub_reg;
  reg signed  [ LANE_W-1:0] u_reg;
  reg signed  [ LANE_W-1:0] v_reg;
  reg signed  [ LANE_W-1:0] x1_reg;
  reg signed  [ LANE_W-1:0] x2_reg;
  reg signed  [ LANE_W-1:0] y1_reg;
  reg signed  [ LANE_W-1:0] y2_reg;
  reg         [        1:0] kind_reg;
  reg                       left_ok_reg;
  reg signed  [SCORE_W-1:0] bnd_score_reg;
  reg signed  [SCORE_W-1:0] abs_reg;
  reg         [  SAT_W-1:0] sat_reg;
  reg         [  SAT_W-1:0] base_reg;
  reg                       score_valid_reg;
  reg         [  DIR_W-1:0] dir_reg;
  reg                       dir_valid_reg;

  wire        [  ROW_W-1:0] prow_next;
  wire        [  SYM_W-1:0] sym_next;
  wire signed [  SUB_W-1:0] sub_next;
  reg signed  [ LANE_W-1:0] u_next;
  reg signed  [ LANE_W-1:0] v_next;
  reg signed  [ LANE_W-1:0] x1_next;
  reg signed  [ LANE_W-1:0] x2_next;
  reg signed  [ LANE_W-1:0] y1_next;
  reg signed  [ LANE_W-1:0] y2_next;
  wire                      left_ok_next;
  reg signed  [SCORE_W-1:0] abs_next;
  wire        [  SAT_W-1:0] sat_next;
  wire        [  SAT_W-1:0] base_next;
  wire                      score_valid_next;
  reg         [  DIR_W-1:0] dir_next;
  wire                      dir_valid_next;

  // Unpack predecessor
  wire signed [ LANE_W-1:0] ring_v = ring_i[`RDS_RING_V];
  wire signed [ LANE_W-1:0] ring_x1 = ring_i[`RDS_RING_X1];
  wire signed [ LANE_W-1:0] ring_x2 = ring_i[`RDS_RING_X2];
  wire signed [ LANE_W-1:0] ring_u = ring_i[`RDS_RING_U];
  wire        [  SYM_W-1:0] ring_sym = ring_i[`RDS_RING_SYM];
  wire signed [SCORE_W-1:0] ring_abs = ring_i[`RDS_RING_ABS];
  wire        [  SAT_W-1:0] ring_sat = ring_i[`RDS_RING_SAT];
  wire        [  SAT_W-1:0] ring_base = ring_i[`RDS_RING_BASE];
  wire        [  SAT_W-1:0] ring_sat_now = ring_i[`RDS_RING_SAT_NOW];

  // Profile lookup for the next cell
  wire        [  ROW_W-1:0] row_sel = load_row_i ? prow_i : prow_reg;

  assign sym_next  = inject_t_i ? tsym_i : ring_sym;
  assign sub_next  = row_sel[SUB_W*sym_next+:SUB_W];
  assign prow_next = load_row_i ? prow_i : prow_reg;

  // Widen operands
  wire signed [  WIDE_W-1:0] up_v = {{(WIDE_W - LANE_W) {ring_v[LANE_W-1]}}, ring_v};
  wire signed [  WIDE_W-1:0] up_x1 = {{(WIDE_W - LANE_W) {ring_x1[LANE_W-1]}}, ring_x1};
  wire signed [  WIDE_W-1:0] up_x2 = {{(WIDE_W - LANE_W) {ring_x2[LANE_W-1]}}, ring_x2};
  wire signed [  WIDE_W-1:0] up_u = {{(WIDE_W - LANE_W) {ring_u[LANE_W-1]}}, ring_u};
  wire signed [  WIDE_W-1:0] left_u = {{(WIDE_W - LANE_W) {u_reg[LANE_W-1]}}, u_reg};
  wire signed [  WIDE_W-1:0] left_v = {{(WIDE_W - LANE_W) {v_reg[LANE_W-1]}}, v_reg};
  wire signed [  WIDE_W-1:0] left_y1 = {{(WIDE_W - LANE_W) {y1_reg[LANE_W-1]}}, y1_reg};
  wire signed [  WIDE_W-1:0] left_y2 = {{(WIDE_W - LANE_W) {y2_reg[LANE_W-1]}}, y2_reg};
  wire signed [  WIDE_W-1:0] sub = {{(WIDE_W - SUB_W) {sub_reg[SUB_W-1]}}, sub_reg};
  wire signed [  WIDE_W-1:0] q1 = {{(WIDE_W - GAP_W) {1'b0}}, gap_q1_i};
  wire signed [  WIDE_W-1:0] q2 = {{(WIDE_W - GAP_W) {1'b0}}, gap_q2_i};

  // Small saturated scores
  // A zero candidate can win only against a neighbour score below 253, so
  // the PE drops it when the saturated score is 256 or more and adds only the
  // low eight bits otherwise. This keeps every sum within 11 bits.
  wire                       diag_small = ~|ring_sat[SAT_W-1:SMALL_W];
  wire                       up_base_small = ~|ring_base[SAT_W-1:SMALL_W];
  wire                       left_base_small = ~|sat_reg[SAT_W-1:SMALL_W];
  wire signed [  WIDE_W-1:0] sat_diag = {{(WIDE_W - SMALL_W) {1'b0}}, ring_sat[SMALL_W-1:0]};
  wire signed [  WIDE_W-1:0] up_base = {{(WIDE_W - SMALL_W) {1'b0}}, ring_base[SMALL_W-1:0]};
  wire signed [  WIDE_W-1:0] left_base = {{(WIDE_W - SMALL_W) {1'b0}}, sat_reg[SMALL_W-1:0]};

  // Lane-width operands
  // Output lanes are formed modulo 2^9, which is exact for every lane in
  // range, so their sums need no wide operands.
  wire signed [  LANE_W-1:0] sub_lane = {{(LANE_W - SUB_W) {sub_reg[SUB_W-1]}}, sub_reg};
  wire signed [  LANE_W-1:0] q1_lane = {{(LANE_W - GAP_W) {1'b0}}, gap_q1_i};
  wire signed [  LANE_W-1:0] e1_lane = {{(LANE_W - GAP_W) {1'b0}}, gap_e1_i};
  wire signed [  LANE_W-1:0] q2_lane = {{(LANE_W - GAP_W) {1'b0}}, gap_q2_i};
  wire signed [  LANE_W-1:0] e2_lane = {{(LANE_W - GAP_W) {1'b0}}, gap_e2_i};
  wire signed [  LANE_W-1:0] sat_diag_lane = {{(LANE_W - SMALL_W) {1'b0}}, ring_sat[SMALL_W-1:0]};
  wire signed [  LANE_W-1:0] up_base_lane = {{(LANE_W - SMALL_W) {1'b0}}, ring_base[SMALL_W-1:0]};
  wire signed [  LANE_W-1:0] left_base_lane = {{(LANE_W - SMALL_W) {1'b0}}, sat_reg[SMALL_W-1:0]};

  // Gap state forced by a mask or a boundary
  wire signed [  LANE_W-1:0] open1 = -(q1_lane + e1_lane);
  wire signed [  LANE_W-1:0] open2 = -(q2_lane + e2_lane);

  // Effective masks
  // A masked diagonal with both neighbours in band cannot occur in a band.
  // The PE then drops the left side so that the cell stays the up-only form.
  wire                       local_mode = (mode_i == `RDS_MODE_LOCAL);
  wire                       up_ok = up_ok_i;
  wire                       left_ok = left_ok_i & (diag_ok_i | ~up_ok_i);
  wire                       diag_ok = diag_ok_i;
  wire                       edge_up = ~diag_ok & up_ok;
  wire                       edge_left = ~diag_ok & left_ok;

  // Pairwise comparisons, earlier minus later
  // The zero candidate is -sat(H(i-1,j-1)) with the diagonal in band. At an
  // edge it is -(sat(H(i-2,j)) + u(i-1,j)) from above or
  // -(sat(H(i,j-2)) + v(i,j-1)) from the left, and only the gap candidates of
  // that side compete with it.
  wire signed [  WIDE_W-1:0] cmp_zero_diag = -sat_diag - sub;
  wire signed [  WIDE_W-1:0] cmp_zero_e1 = -up_x1 - up_v - sat_diag;
  wire signed [  WIDE_W-1:0] cmp_zero_f1 = -left_y1 - left_u - sat_diag;
  wire signed [  WIDE_W-1:0] cmp_zero_e2 = -up_x2 - up_v - sat_diag;
  wire signed [  WIDE_W-1:0] cmp_zero_f2 = -left_y2 - left_u - sat_diag;
  wire signed [  WIDE_W-1:0] cmp_zero_up_e1 = -up_x1 - up_u - up_base;
  wire signed [  WIDE_W-1:0] cmp_zero_up_e2 = -up_x2 - up_u - up_base;
  wire signed [  WIDE_W-1:0] cmp_zero_left_f1 = -left_y1 - left_v - left_base;
  wire signed [  WIDE_W-1:0] cmp_zero_left_f2 = -left_y2 - left_v - left_base;
  wire signed [  WIDE_W-1:0] cmp_diag_e1 = sub - up_x1 - up_v;
  wire signed [  WIDE_W-1:0] cmp_diag_f1 = sub - left_y1 - left_u;
  wire signed [  WIDE_W-1:0] cmp_diag_e2 = sub - up_x2 - up_v;
  wire signed [  WIDE_W-1:0] cmp_diag_f2 = sub - left_y2 - left_u;
  wire signed [  WIDE_W-1:0] cmp_e1_f1 = up_x1 + up_v - left_y1 - left_u;
  wire signed [  WIDE_W-1:0] cmp_e1_e2 = up_x1 - up_x2;
  wire signed [  WIDE_W-1:0] cmp_e1_f2 = up_x1 + up_v - left_y2 - left_u;
  wire signed [  WIDE_W-1:0] cmp_f1_e2 = left_y1 + left_u - up_x2 - up_v;
  wire signed [  WIDE_W-1:0] cmp_f1_f2 = left_y1 - left_y2;
  wire signed [  WIDE_W-1:0] cmp_e2_f2 = up_x2 + up_v - left_y2 - left_u;

  // Sign bits, set where the earlier candidate is below the later one
  wire                       below_zero_diag = cmp_zero_diag[WIDE_W-1];
  wire                       below_zero_e1 = cmp_zero_e1[WIDE_W-1];
  wire                       below_zero_f1 = cmp_zero_f1[WIDE_W-1];
  wire                       below_zero_e2 = cmp_zero_e2[WIDE_W-1];
  wire                       below_zero_f2 = cmp_zero_f2[WIDE_W-1];
  wire                       below_zero_up_e1 = cmp_zero_up_e1[WIDE_W-1];
  wire                       below_zero_up_e2 = cmp_zero_up_e2[WIDE_W-1];
  wire                       below_zero_left_f1 = cmp_zero_left_f1[WIDE_W-1];
  wire                       below_zero_left_f2 = cmp_zero_left_f2[WIDE_W-1];
  wire                       below_diag_e1 = cmp_diag_e1[WIDE_W-1];
  wire                       below_diag_f1 = cmp_diag_f1[WIDE_W-1];
  wire                       below_diag_e2 = cmp_diag_e2[WIDE_W-1];
  wire                       below_diag_f2 = cmp_diag_f2[WIDE_W-1];
  wire                       below_e1_f1 = cmp_e1_f1[WIDE_W-1];
  wire                       below_e1_e2 = cmp_e1_e2[WIDE_W-1];
  wire                       below_e1_f2 = cmp_e1_f2[WIDE_W-1];
  wire                       below_f1_e2 = cmp_f1_e2[WIDE_W-1];
  wire                       below_f1_f2 = cmp_f1_f2[WIDE_W-1];
  wire                       below_e2_f2 = cmp_e2_f2[WIDE_W-1];

  // Candidate enables
  wire        [NUM_CAND-1:0] enable;

  assign enable[CAND_ZERO]      = local_mode & diag_ok & diag_small;
  assign enable[CAND_ZERO_UP]   = local_mode & edge_up & up_base_small;
  assign enable[CAND_ZERO_LEFT] = local_mode & edge_left & left_base_small;
  assign enable[CAND_DIAG]      = diag_ok;
  assign enable[CAND_E1]        = up_ok;
  assign enable[CAND_F1]        = left_ok;
  assign enable[CAND_E2]        = up_ok;
  assign enable[CAND_F2]        = left_ok;

  // One-hot winner
  // A candidate wins when it is strictly above every enabled earlier one and
  // not below any enabled later one.
  wire [NUM_CAND-1:0] win;

  assign win[CAND_ZERO] = enable[CAND_ZERO]
      & (~enable[CAND_DIAG] | ~below_zero_diag)
      & (~enable[CAND_E1] | ~below_zero_e1)
      & (~enable[CAND_F1] | ~below_zero_f1)
      & (~enable[CAND_E2] | ~below_zero_e2)
      & (~enable[CAND_F2] | ~below_zero_f2);
  assign win[CAND_ZERO_UP] = enable[CAND_ZERO_UP]
      & (~enable[CAND_E1] | ~below_zero_up_e1)
      & (~enable[CAND_E2] | ~below_zero_up_e2);
  assign win[CAND_ZERO_LEFT] = enable[CAND_ZERO_LEFT]
      & (~enable[CAND_F1] | ~below_zero_left_f1)
      & (~enable[CAND_F2] | ~below_zero_left_f2);
  assign win[CAND_DIAG] = enable[CAND_DIAG]
      & (~enable[CAND_ZERO] | below_zero_diag)
      & (~enable[CAND_E1] | ~below_diag_e1)
      & (~enable[CAND_F1] | ~below_diag_f1)
      & (~enable[CAND_E2] | ~below_diag_e2)
      & (~enable[CAND_F2] | ~below_diag_f2);
  assign win[CAND_E1] = enable[CAND_E1]
      & (~enable[CAND_ZERO] | below_zero_e1)
      & (~enable[CAND_ZERO_UP] | below_zero_up_e1)
      & (~enable[CAND_DIAG] | below_diag_e1)
      & (~enable[CAND_F1] | ~below_e1_f1)
      & (~enable[CAND_E2] | ~below_e1_e2)
      & (~enable[CAND_F2] | ~below_e1_f2);
  assign win[CAND_F1] = enable[CAND_F1]
      & (~enable[CAND_ZERO] | below_zero_f1)
      & (~enable[CAND_ZERO_LEFT] | below_zero_left_f1)
      & (~enable[CAND_DIAG] | below_diag_f1)
      & (~enable[CAND_E1] | below_e1_f1)
      & (~enable[CAND_E2] | ~below_f1_e2)
      & (~enable[CAND_F2] | ~below_f1_f2);
  assign win[CAND_E2] = enable[CAND_E2]
      & (~enable[CAND_ZERO] | below_zero_e2)
      & (~enable[CAND_ZERO_UP] | below_zero_up_e2)
      & (~enable[CAND_DIAG] | below_diag_e2)
      & (~enable[CAND_E1] | below_e1_e2)
      & (~enable[CAND_F1] | below_f1_e2)
      & (~enable[CAND_F2] | ~below_e2_f2);
  assign win[CAND_F2] = enable[CAND_F2]
      & (~enable[CAND_ZERO] | below_zero_f2)
      & (~enable[CAND_ZERO_LEFT] | below_zero_left_f2)
      & (~enable[CAND_DIAG] | below_diag_f2)
      & (~enable[CAND_E1] | below_e1_f2)
      & (~enable[CAND_F1] | below_f1_f2)
      & (~enable[CAND_E2] | below_e2_f2);

  // Vertical difference for each winner
  wire signed [  LANE_W-1:0] u_by_zero = -sat_diag_lane - ring_v;
  wire signed [  LANE_W-1:0] u_by_zero_up = -up_base_lane - ring_u;
  wire signed [  LANE_W-1:0] u_by_diag = sub_lane - ring_v;
  wire signed [  LANE_W-1:0] u_by_e1 = ring_x1;
  wire signed [  LANE_W-1:0] u_by_f1 = y1_reg + u_reg - ring_v;
  wire signed [  LANE_W-1:0] u_by_e2 = ring_x2;
  wire signed [  LANE_W-1:0] u_by_f2 = y2_reg + u_reg - ring_v;

  // Horizontal difference for each winner
  wire signed [  LANE_W-1:0] v_by_zero = -sat_diag_lane - u_reg;
  wire signed [  LANE_W-1:0] v_by_zero_left = -left_base_lane - v_reg;
  wire signed [  LANE_W-1:0] v_by_diag = sub_lane - u_reg;
  wire signed [  LANE_W-1:0] v_by_e1 = ring_x1 + ring_v - u_reg;
  wire signed [  LANE_W-1:0] v_by_f1 = y1_reg;
  wire signed [  LANE_W-1:0] v_by_e2 = ring_x2 + ring_v - u_reg;
  wire signed [  LANE_W-1:0] v_by_f2 = y2_reg;

  // Gap extension tests for each winner
  // Extending wins when the extended value is above -q, that is when
  // (extended value + q - 1) is not negative.
  wire signed [  WIDE_W-1:0] xt1_by_zero = up_x1 + up_v + sat_diag + q1 - ONE;
  wire signed [  WIDE_W-1:0] xt1_by_zero_up = up_x1 + up_u + up_base + q1 - ONE;
  wire signed [  WIDE_W-1:0] xt1_by_diag = up_x1 + up_v - sub + q1 - ONE;
  wire signed [  WIDE_W-1:0] xt1_by_f1 = up_x1 + up_v - left_y1 - left_u + q1 - ONE;
  wire signed [  WIDE_W-1:0] xt1_by_e2 = up_x1 - up_x2 + q1 - ONE;
  wire signed [  WIDE_W-1:0] xt1_by_f2 = up_x1 + up_v - left_y2 - left_u + q1 - ONE;
  wire signed [  WIDE_W-1:0] xt2_by_zero = up_x2 + up_v + sat_diag + q2 - ONE;
  wire signed [  WIDE_W-1:0] xt2_by_zero_up = up_x2 + up_u + up_base + q2 - ONE;
  wire signed [  WIDE_W-1:0] xt2_by_diag = up_x2 + up_v - sub + q2 - ONE;
  wire signed [  WIDE_W-1:0] xt2_by_e1 = up_x2 - up_x1 + q2 - ONE;
  wire signed [  WIDE_W-1:0] xt2_by_f1 = up_x2 + up_v - left_y1 - left_u + q2 - ONE;
  wire signed [  WIDE_W-1:0] xt2_by_f2 = up_x2 + up_v - left_y2 - left_u + q2 - ONE;
  wire signed [  WIDE_W-1:0] yt1_by_zero = left_y1 + left_u + sat_diag + q1 - ONE;
  wire signed [  WIDE_W-1:0] yt1_by_zero_left = left_y1 + left_v + left_base + q1 - ONE;
  wire signed [  WIDE_W-1:0] yt1_by_diag = left_y1 + left_u - sub + q1 - ONE;
  wire signed [  WIDE_W-1:0] yt1_by_e1 = left_y1 + left_u - up_x1 - up_v + q1 - ONE;
  wire signed [  WIDE_W-1:0] yt1_by_e2 = left_y1 + left_u - up_x2 - up_v + q1 - ONE;
  wire signed [  WIDE_W-1:0] yt1_by_f2 = left_y1 - left_y2 + q1 - ONE;
  wire signed [  WIDE_W-1:0] yt2_by_zero = left_y2 + left_u + sat_diag + q2 - ONE;
  wire signed [  WIDE_W-1:0] yt2_by_zero_left = left_y2 + left_v + left_base + q2 - ONE;
  wire signed [  WIDE_W-1:0] yt2_by_diag = left_y2 + left_u - sub + q2 - ONE;
  wire signed [  WIDE_W-1:0] yt2_by_e1 = left_y2 + left_u - up_x1 - up_v + q2 - ONE;
  wire signed [  WIDE_W-1:0] yt2_by_f1 = left_y2 - left_y1 + q2 - ONE;
  wire signed [  WIDE_W-1:0] yt2_by_e2 = left_y2 + left_u - up_x2 - up_v + q2 - ONE;

  // Extended gap values for each winner
  wire signed [  LANE_W-1:0] xw1_by_zero = ring_x1 + ring_v + sat_diag_lane - e1_lane;
  wire signed [  LANE_W-1:0] xw1_by_zero_up = ring_x1 + ring_u + up_base_lane - e1_lane;
  wire signed [  LANE_W-1:0] xw1_by_diag = ring_x1 + ring_v - sub_lane - e1_lane;
  wire signed [  LANE_W-1:0] xw1_by_f1 = ring_x1 + ring_v - y1_reg - u_reg - e1_lane;
  wire signed [  LANE_W-1:0] xw1_by_e2 = ring_x1 - ring_x2 - e1_lane;
  wire signed [  LANE_W-1:0] xw1_by_f2 = ring_x1 + ring_v - y2_reg - u_reg - e1_lane;
  wire signed [  LANE_W-1:0] xw2_by_zero = ring_x2 + ring_v + sat_diag_lane - e2_lane;
  wire signed [  LANE_W-1:0] xw2_by_zero_up = ring_x2 + ring_u + up_base_lane - e2_lane;
  wire signed [  LANE_W-1:0] xw2_by_diag = ring_x2 + ring_v - sub_lane - e2_lane;
  wire signed [  LANE_W-1:0] xw2_by_e1 = ring_x2 - ring_x1 - e2_lane;
  wire signed [  LANE_W-1:0] xw2_by_f1 = ring_x2 + ring_v - y1_reg - u_reg - e2_lane;
  wire signed [  LANE_W-1:0] xw2_by_f2 = ring_x2 + ring_v - y2_reg - u_reg - e2_lane;
  wire signed [  LANE_W-1:0] yw1_by_zero = y1_reg + u_reg + sat_diag_lane - e1_lane;
  wire signed [  LANE_W-1:0] yw1_by_zero_left = y1_reg + v_reg + left_base_lane - e1_lane;
  wire signed [  LANE_W-1:0] yw1_by_diag = y1_reg + u_reg - sub_lane - e1_lane;
  wire signed [  LANE_W-1:0] yw1_by_e1 = y1_reg + u_reg - ring_x1 - ring_v - e1_lane;
  wire signed [  LANE_W-1:0] yw1_by_e2 = y1_reg + u_reg - ring_x2 - ring_v - e1_lane;
  wire signed [  LANE_W-1:0] yw1_by_f2 = y1_reg - y2_reg - e1_lane;
  wire signed [  LANE_W-1:0] yw2_by_zero = y2_reg + u_reg + sat_diag_lane - e2_lane;
  wire signed [  LANE_W-1:0] yw2_by_zero_left = y2_reg + v_reg + left_base_lane - e2_lane;
  wire signed [  LANE_W-1:0] yw2_by_diag = y2_reg + u_reg - sub_lane - e2_lane;
  wire signed [  LANE_W-1:0] yw2_by_e1 = y2_reg + u_reg - ring_x1 - ring_v - e2_lane;
  wire signed [  LANE_W-1:0] yw2_by_f1 = y2_reg - y1_reg - e2_lane;
  wire signed [  LANE_W-1:0] yw2_by_e2 = y2_reg + u_reg - ring_x2 - ring_v - e2_lane;

  // Extend flags for each winner
  // The winner's own gap state extends exactly when q is not zero. A zero
  // candidate of the other side never wins while this side is in band.
  wire                       q1_nonzero = |gap_q1_i;
  wire                       q2_nonzero = |gap_q2_i;
  wire        [NUM_CAND-1:0] ext_x1;
  wire        [NUM_CAND-1:0] ext_x2;
  wire        [NUM_CAND-1:0] ext_y1;
  wire        [NUM_CAND-1:0] ext_y2;

  assign ext_x1 = {
    ~xt1_by_f2[WIDE_W-1],
    ~xt1_by_e2[WIDE_W-1],
    ~xt1_by_f1[WIDE_W-1],
    q1_nonzero,
    ~xt1_by_diag[WIDE_W-1],
    1'b0,
    ~xt1_by_zero_up[WIDE_W-1],
    ~xt1_by_zero[WIDE_W-1]
  };
  assign ext_x2 = {
    ~xt2_by_f2[WIDE_W-1],
    q2_nonzero,
    ~xt2_by_f1[WIDE_W-1],
    ~xt2_by_e1[WIDE_W-1],
    ~xt2_by_diag[WIDE_W-1],
    1'b0,
    ~xt2_by_zero_up[WIDE_W-1],
    ~xt2_by_zero[WIDE_W-1]
  };
  assign ext_y1 = {
    ~yt1_by_f2[WIDE_W-1],
    ~yt1_by_e2[WIDE_W-1],
    q1_nonzero,
    ~yt1_by_e1[WIDE_W-1],
    ~yt1_by_diag[WIDE_W-1],
    ~yt1_by_zero_left[WIDE_W-1],
    1'b0,
    ~yt1_by_zero[WIDE_W-1]
  };
  assign ext_y2 = {
    q2_nonzero,
    ~yt2_by_e2[WIDE_W-1],
    ~yt2_by_f1[WIDE_W-1],
    ~yt2_by_e1[WIDE_W-1],
    ~yt2_by_diag[WIDE_W-1],
    ~yt2_by_zero_left[WIDE_W-1],
    1'b0,
    ~yt2_by_zero[WIDE_W-1]
  };

  // Gap lane for each winner
  wire signed [LANE_W-1:0] neg_e1 = -e1_lane;
  wire signed [LANE_W-1:0] neg_e2 = -e2_lane;
  wire signed [LANE_W-1:0] x1_by_zero = ext_x1[CAND_ZERO] ? xw1_by_zero : open1;
  wire signed [LANE_W-1:0] x1_by_zero_up = ext_x1[CAND_ZERO_UP] ? xw1_by_zero_up : open1;
  wire signed [LANE_W-1:0] x1_by_diag = ext_x1[CAND_DIAG] ? xw1_by_diag : open1;
  wire signed [LANE_W-1:0] x1_by_f1 = ext_x1[CAND_F1] ? xw1_by_f1 : open1;
  wire signed [LANE_W-1:0] x1_by_e2 = ext_x1[CAND_E2] ? xw1_by_e2 : open1;
  wire signed [LANE_W-1:0] x1_by_f2 = ext_x1[CAND_F2] ? xw1_by_f2 : open1;
  wire signed [LANE_W-1:0] x2_by_zero = ext_x2[CAND_ZERO] ? xw2_by_zero : open2;
  wire signed [LANE_W-1:0] x2_by_zero_up = ext_x2[CAND_ZERO_UP] ? xw2_by_zero_up : open2;
  wire signed [LANE_W-1:0] x2_by_diag = ext_x2[CAND_DIAG] ? xw2_by_diag : open2;
  wire signed [LANE_W-1:0] x2_by_e1 = ext_x2[CAND_E1] ? xw2_by_e1 : open2;
  wire signed [LANE_W-1:0] x2_by_f1 = ext_x2[CAND_F1] ? xw2_by_f1 : open2;
  wire signed [LANE_W-1:0] x2_by_f2 = ext_x2[CAND_F2] ? xw2_by_f2 : open2;
  wire signed [LANE_W-1:0] y1_by_zero = ext_y1[CAND_ZERO] ? yw1_by_zero : open1;
  wire signed [LANE_W-1:0] y1_by_zero_left = ext_y1[CAND_ZERO_LEFT] ? yw1_by_zero_left : open1;
  wire signed [LANE_W-1:0] y1_by_diag = ext_y1[CAND_DIAG] ? yw1_by_diag : open1;
  wire signed [LANE_W-1:0] y1_by_e1 = ext_y1[CAND_E1] ? yw1_by_e1 : open1;
  wire signed [LANE_W-1:0] y1_by_e2 = ext_y1[CAND_E2] ? yw1_by_e2 : open1;
  wire signed [LANE_W-1:0] y1_by_f2 = ext_y1[CAND_F2] ? yw1_by_f2 : open1;
  wire signed [LANE_W-1:0] y2_by_zero = ext_y2[CAND_ZERO] ? yw2_by_zero : open2;
  wire signed [LANE_W-1:0] y2_by_zero_left = ext_y2[CAND_ZERO_LEFT] ? yw2_by_zero_left : open2;
  wire signed [LANE_W-1:0] y2_by_diag = ext_y2[CAND_DIAG] ? yw2_by_diag : open2;
  wire signed [LANE_W-1:0] y2_by_e1 = ext_y2[CAND_E1] ? yw2_by_e1 : open2;
  wire signed [LANE_W-1:0] y2_by_f1 = ext_y2[CAND_F1] ? yw2_by_f1 : open2;
  wire signed [LANE_W-1:0] y2_by_e2 = ext_y2[CAND_E2] ? yw2_by_e2 : open2;

  // Select by winner
  // Both edge zero candidates share one input. The one of the side that is
  // out of band never wins while the lane being picked is used.
  function [LANE_W-1:0] pick_lane;
    input [NUM_CAND-1:0] onehot;
    input [LANE_W-1:0] by_zero;
    input [LANE_W-1:0] by_zero_edge;
    input [LANE_W-1:0] by_diag;
    input [LANE_W-1:0] by_e1;
    input [LANE_W-1:0] by_f1;
    input [LANE_W-1:0] by_e2;
    input [LANE_W-1:0] by_f2;
    begin
      pick_lane = ({LANE_W{onehot[CAND_ZERO]}} & by_zero)
          | ({LANE_W{onehot[CAND_ZERO_UP] | onehot[CAND_ZERO_LEFT]}} & by_zero_edge)
          | ({LANE_W{onehot[CAND_DIAG]}} & by_diag)
          | ({LANE_W{onehot[CAND_E1]}} & by_e1)
          | ({LANE_W{onehot[CAND_F1]}} & by_f1)
          | ({LANE_W{onehot[CAND_E2]}} & by_e2)
          | ({LANE_W{onehot[CAND_F2]}} & by_f2);
    end
  endfunction

  wire signed [LANE_W-1:0] u_cell = pick_lane(
      win, u_by_zero, u_by_zero_up, u_by_diag, u_by_e1, u_by_f1, u_by_e2, u_by_f2
  );
  wire signed [LANE_W-1:0] v_cell = pick_lane(
      win, v_by_zero, v_by_zero_left, v_by_diag, v_by_e1, v_by_f1, v_by_e2, v_by_f2
  );
  wire signed [LANE_W-1:0] x1_cell = pick_lane(
      win, x1_by_zero, x1_by_zero_up, x1_by_diag, neg_e1, x1_by_f1, x1_by_e2, x1_by_f2
  );
  wire signed [LANE_W-1:0] x2_cell = pick_lane(
      win, x2_by_zero, x2_by_zero_up, x2_by_diag, x2_by_e1, x2_by_f1, neg_e2, x2_by_f2
  );
  wire signed [LANE_W-1:0] y1_cell = pick_lane(
      win, y1_by_zero, y1_by_zero_left, y1_by_diag, y1_by_e1, neg_e1, y1_by_e2, y1_by_f2
  );
  wire signed [LANE_W-1:0] y2_cell = pick_lane(
      win, y2_by_zero, y2_by_zero_left, y2_by_diag, y2_by_e1, y2_by_f1, y2_by_e2, neg_e2
  );

  // Direction byte
  wire win_zero_any = win[CAND_ZERO] | win[CAND_ZERO_UP] | win[CAND_ZERO_LEFT];
  wire [           2:0] origin =
      ({3{win_zero_any}} & `RDS_ORIGIN_ZERO)
      | ({3{win[CAND_E1]}} & `RDS_ORIGIN_E1)
      | ({3{win[CAND_F1]}} & `RDS_ORIGIN_F1)
      | ({3{win[CAND_E2]}} & `RDS_ORIGIN_E2)
      | ({3{win[CAND_F2]}} & `RDS_ORIGIN_F2);
  wire dir_ext_x1 = up_ok & |(win & ext_x1);
  wire dir_ext_x2 = up_ok & |(win & ext_x2);
  wire dir_ext_y1 = left_ok & |(win & ext_y1);
  wire dir_ext_y2 = left_ok & |(win & ext_y2);

  // Lanes by cell kind
  always @(*) begin
    u_next   = {LANE_W{1'b0}};
    v_next   = {LANE_W{1'b0}};
    x1_next  = {LANE_W{1'b0}};
    x2_next  = {LANE_W{1'b0}};
    y1_next  = {LANE_W{1'b0}};
    y2_next  = {LANE_W{1'b0}};
    dir_next = {DIR_W{1'b0}};
    case (cell_kind_i)
      `RDS_CELL_NORMAL: begin
        u_next = up_ok ? u_cell : {LANE_W{1'b0}};
        v_next = left_ok ? v_cell : {LANE_W{1'b0}};
        x1_next = up_ok ? x1_cell : open1;
        x2_next = up_ok ? x2_cell : open2;
        y1_next = left_ok ? y1_cell : open1;
        y2_next = left_ok ? y2_cell : open2;
        dir_next[`RDS_DIR_ORIGIN] = origin;
        dir_next[`RDS_DIR_EXT_X1] = dir_ext_x1;
        dir_next[`RDS_DIR_EXT_Y1] = dir_ext_y1;
        dir_next[`RDS_DIR_EXT_X2] = dir_ext_x2;
        dir_next[`RDS_DIR_EXT_Y2] = dir_ext_y2;
      end
      `RDS_CELL_BND_ROW: begin
        v_next  = bnd_lane_i;
        x1_next = open1;
        x2_next = open2;
      end
      `RDS_CELL_BND_COL: begin
        u_next  = bnd_lane_i;
        y1_next = open1;
        y2_next = open2;
      end
      default: begin
      end
    endcase
  end

  assign left_ok_next   = left_ok;
  assign dir_valid_next = (cell_kind_i == `RDS_CELL_NORMAL);

  // Absolute score one anti-diagonal behind
  wire signed [SCORE_W-1:0] abs_from = left_ok_reg ? abs_reg : ring_abs;
  wire signed [ LANE_W-1:0] abs_step = left_ok_reg ? v_reg : u_reg;
  wire signed [SCORE_W-1:0] abs_step_wide = {{(SCORE_W - LANE_W) {abs_step[LANE_W-1]}}, abs_step};
  wire signed [SCORE_W-1:0] abs_sum = abs_from + abs_step_wide;

  always @(*) begin
    case (kind_reg)
      `RDS_CELL_NORMAL: abs_next = abs_sum;
      `RDS_CELL_BND_ROW: abs_next = bnd_score_reg;
      `RDS_CELL_BND_COL: abs_next = bnd_score_reg;
      default: abs_next = {SCORE_W{1'b0}};
    endcase
  end

  // Saturate for the zero candidates
  wire abs_negative = abs_next[SCORE_W-1];
  wire abs_above = |abs_next[SCORE_W-2:SAT_W];

  assign sat_next = abs_negative ? {SAT_W{1'b0}} : abs_above ? SAT_MAX : abs_next[SAT_W-1:0];
  assign base_next = ring_sat_now;
  assign score_valid_next = (kind_reg == `RDS_CELL_NORMAL);

  // Registers
  // The profile row is data that is loaded before its first lookup, so it
  // takes no reset.
  always @(posedge clk) begin
    if (advance_i) begin
      prow_reg <= prow_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_reg         <= {SYM_W{1'b0}};
      sub_reg         <= {SUB_W{1'b0}};
      u_reg           <= {LANE_W{1'b0}};
      v_reg           <= {LANE_W{1'b0}};
      x1_reg          <= {LANE_W{1'b0}};
      x2_reg          <= {LANE_W{1'b0}};
      y1_reg          <= {LANE_W{1'b0}};
      y2_reg          <= {LANE_W{1'b0}};
      kind_reg        <= `RDS_CELL_IDLE;
      left_ok_reg     <= 1'b0;
      bnd_score_reg   <= {SCORE_W{1'b0}};
      abs_reg         <= {SCORE_W{1'b0}};
      sat_reg         <= {SAT_W{1'b0}};
      base_reg        <= {SAT_W{1'b0}};
      score_valid_reg <= 1'b0;
      dir_reg         <= {DIR_W{1'b0}};
      dir_valid_reg   <= 1'b0;
    end else if (advance_i) begin
      sym_reg         <= sym_next;
      sub_reg         <= sub_next;
      u_reg           <= u_next;
      v_reg           <= v_next;
      x1_reg          <= x1_next;
      x2_reg          <= x2_next;
      y1_reg          <= y1_next;
      y2_reg          <= y2_next;
      kind_reg        <= cell_kind_i;
      left_ok_reg     <= left_ok_next;
      bnd_score_reg   <= bnd_score_i;
      abs_reg         <= abs_next;
      sat_reg         <= sat_next;
      base_reg        <= base_next;
      score_valid_reg <= score_valid_next;
      dir_reg         <= dir_next;
      dir_valid_reg   <= dir_valid_next;
    end
  end

  // Outputs
  // The saturated score of this cycle leaves without a register. The
  // successor only captures it as its up-only base, so it never reaches a
  // lane sum in the same cycle.
  assign ring_o[`RDS_RING_V]       = v_reg;
  assign ring_o[`RDS_RING_X1]      = x1_reg;
  assign ring_o[`RDS_RING_X2]      = x2_reg;
  assign ring_o[`RDS_RING_U]       = u_reg;
  assign ring_o[`RDS_RING_SYM]     = sym_reg;
  assign ring_o[`RDS_RING_ABS]     = abs_reg;
  assign ring_o[`RDS_RING_SAT]     = sat_reg;
  assign ring_o[`RDS_RING_BASE]    = base_reg;
  assign ring_o[`RDS_RING_SAT_NOW] = sat_next;

  assign score_o                   = abs_reg;
  assign score_valid_o             = score_valid_reg;
  assign dir_o                     = dir_reg;
  assign dir_valid_o               = dir_valid_reg;

endmodule
