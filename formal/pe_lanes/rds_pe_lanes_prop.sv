// PE lane proofs

`include "rds_defs.vh"

module rds_pe_lanes_prop (
    input logic                              clk,
    input logic                              rst_n,
    input logic        [                1:0] mode_i,
    input logic        [     `RDS_GAP_W-1:0] gap_q1_i,
    input logic        [     `RDS_GAP_W-1:0] gap_e1_i,
    input logic        [     `RDS_GAP_W-1:0] gap_q2_i,
    input logic        [     `RDS_GAP_W-1:0] gap_e2_i,
    input logic                              advance_i,
    input logic        [                1:0] cell_kind_i,
    input logic                              up_ok_i,
    input logic                              left_ok_i,
    input logic                              diag_ok_i,
    input logic signed [    `RDS_LANE_W-1:0] bnd_lane_i,
    input logic signed [   `RDS_SCORE_W-1:0] bnd_score_i,
    input logic                              load_row_i,
    input logic        [`RDS_PROF_ROW_W-1:0] prow_i,
    input logic                              inject_t_i,
    input logic        [     `RDS_SYM_W-1:0] tsym_i,
    input logic        [    `RDS_RING_W-1:0] ring_i
);

  localparam int LANE_MIN = -126;
  localparam int LANE_MAX = 189;
  localparam int GAP_MIN = -126;
  localparam int GAP_MAX = 0;

  logic [`RDS_RING_W-1:0] ring_o;
  logic signed [`RDS_SCORE_W-1:0] score_o;
  logic score_valid_o;
  logic [`RDS_DIR_W-1:0] dir_o;
  logic dir_valid_o;

  rds_pe dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode_i       (mode_i),
      .gap_q1_i     (gap_q1_i),
      .gap_e1_i     (gap_e1_i),
      .gap_q2_i     (gap_q2_i),
      .gap_e2_i     (gap_e2_i),
      .advance_i    (advance_i),
      .cell_kind_i  (cell_kind_i),
      .up_ok_i      (up_ok_i),
      .left_ok_i    (left_ok_i),
      .diag_ok_i    (diag_ok_i),
      .bnd_lane_i   (bnd_lane_i),
      .bnd_score_i  (bnd_score_i),
      .load_row_i   (load_row_i),
      .prow_i       (prow_i),
      .inject_t_i   (inject_t_i),
      .tsym_i       (tsym_i),
      .ring_i       (ring_i),
      .ring_o       (ring_o),
      .score_o      (score_o),
      .score_valid_o(score_valid_o),
      .dir_o        (dir_o),
      .dir_valid_o  (dir_valid_o)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Widen the lanes
  int up_v;
  int up_x1;
  int up_x2;
  int up_u;
  int left_u;
  int left_y1;
  int left_y2;
  int left_v;
  int bnd_lane;

  assign up_v = 32'(signed'(ring_i[`RDS_RING_V]));
  assign up_x1 = 32'(signed'(ring_i[`RDS_RING_X1]));
  assign up_x2 = 32'(signed'(ring_i[`RDS_RING_X2]));
  assign up_u = 32'(signed'(ring_i[`RDS_RING_U]));
  assign left_u = 32'(dut.u_reg);
  assign left_y1 = 32'(dut.y1_reg);
  assign left_y2 = 32'(dut.y2_reg);
  assign left_v = 32'(dut.v_reg);
  assign bnd_lane = 32'(bnd_lane_i);

  // Input contract
  wire full_cell = (cell_kind_i == `RDS_CELL_NORMAL) && up_ok_i && left_ok_i && diag_ok_i;

  always_comb begin
    assume (up_v >= LANE_MIN && up_v <= LANE_MAX);
    assume (up_u >= LANE_MIN && up_u <= LANE_MAX);
    assume (up_x1 >= GAP_MIN && up_x1 <= GAP_MAX);
    assume (up_x2 >= GAP_MIN && up_x2 <= GAP_MAX);
    assume (bnd_lane >= LANE_MIN && bnd_lane <= LANE_MAX);
    if (full_cell) begin
      assume (left_y1 + left_u - up_v <= LANE_MAX);
      assume (left_y2 + left_u - up_v <= LANE_MAX);
      assume (up_x1 + up_v - left_u <= LANE_MAX);
      assume (up_x2 + up_v - left_u <= LANE_MAX);
    end
  end

  // Stored lanes stay in range
  always_comb begin
    if (started && rst_n) begin
      assert (left_u >= LANE_MIN && left_u <= LANE_MAX);
      assert (left_v >= LANE_MIN && left_v <= LANE_MAX);
      assert (32'(dut.x1_reg) >= GAP_MIN && 32'(dut.x1_reg) <= GAP_MAX);
      assert (32'(dut.x2_reg) >= GAP_MIN && 32'(dut.x2_reg) <= GAP_MAX);
      assert (left_y1 >= GAP_MIN && left_y1 <= GAP_MAX);
      assert (left_y2 >= GAP_MIN && left_y2 <= GAP_MAX);
    end
  end

`ifdef RDS_PE_LANES_COVER
  // Cell shape of the last advance
  localparam logic [2:0] HELD_OTHER = 3'd0;
  localparam logic [2:0] HELD_FULL = 3'd1;
  localparam logic [2:0] HELD_UP_EDGE = 3'd2;
  localparam logic [2:0] HELD_LEFT_EDGE = 3'd3;
  localparam logic [2:0] HELD_ROW = 3'd4;
  localparam logic [2:0] HELD_COLUMN = 3'd5;

  wire normal = (cell_kind_i == `RDS_CELL_NORMAL);
  wire up_edge = normal && !diag_ok_i && up_ok_i && !left_ok_i;
  wire left_edge = normal && !diag_ok_i && left_ok_i && !up_ok_i;
  logic [2:0] shape;
  logic [2:0] held;

  always_comb begin
    shape = HELD_OTHER;
    if (full_cell) shape = HELD_FULL;
    else if (up_edge) shape = HELD_UP_EDGE;
    else if (left_edge) shape = HELD_LEFT_EDGE;
    else if (cell_kind_i == `RDS_CELL_BND_ROW) shape = HELD_ROW;
    else if (cell_kind_i == `RDS_CELL_BND_COL) shape = HELD_COLUMN;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held <= HELD_OTHER;
    else if (advance_i) held <= shape;
  end

  wire live = started && rst_n;
  wire after_full = live && (held == HELD_FULL);

  // Reach both ends of every lane from a full cell
  always_comb begin
    if (after_full) begin
      c_full_u_max : cover (left_u == LANE_MAX);
      c_full_u_min : cover (left_u == LANE_MIN);
      c_full_v_max : cover (left_v == LANE_MAX);
      c_full_v_min : cover (left_v == LANE_MIN);
      c_full_x1_max : cover (32'(dut.x1_reg) == GAP_MAX);
      c_full_x1_min : cover (32'(dut.x1_reg) == GAP_MIN);
      c_full_x2_max : cover (32'(dut.x2_reg) == GAP_MAX);
      c_full_x2_min : cover (32'(dut.x2_reg) == GAP_MIN);
      c_full_y1_max : cover (left_y1 == GAP_MAX);
      c_full_y1_min : cover (left_y1 == GAP_MIN);
      c_full_y2_max : cover (left_y2 == GAP_MAX);
      c_full_y2_min : cover (left_y2 == GAP_MIN);
    end
  end

  // Reach both ends of the lane an edge or boundary cell forms
  // An edge cell picks a gap lane, at most 0, or the local zero, at most
  // 126, so 126 is its top.
  always_comb begin
    if (live) begin
      c_up_edge_max : cover (held == HELD_UP_EDGE && left_u == 126);
      c_up_edge_min : cover (held == HELD_UP_EDGE && left_u == LANE_MIN);
      c_left_edge_max : cover (held == HELD_LEFT_EDGE && left_v == 126);
      c_left_edge_min : cover (held == HELD_LEFT_EDGE && left_v == LANE_MIN);
      c_row_max : cover (held == HELD_ROW && left_v == LANE_MAX);
      c_row_min : cover (held == HELD_ROW && left_v == LANE_MIN);
      c_column_max : cover (held == HELD_COLUMN && left_u == LANE_MAX);
      c_column_min : cover (held == HELD_COLUMN && left_u == LANE_MIN);
    end
  end

  // Meet both cross-lane bounds at a full cell
  always_comb begin
    if (live && full_cell) begin
      c_cross_left1 : cover (left_y1 + left_u - up_v == LANE_MAX);
      c_cross_left2 : cover (left_y2 + left_u - up_v == LANE_MAX);
      c_cross_up1 : cover (up_x1 + up_v - left_u == LANE_MAX);
      c_cross_up2 : cover (up_x2 + up_v - left_u == LANE_MAX);
    end
  end
`endif

`ifdef RDS_PE_CELL_CHECK
  // Reference cell in plain integers
  // The cell task also proves the PE's collapsed sums equal to the chapter's
  // formulas for every input within the contract.
  int ref_u;
  int ref_v;
  int ref_x1;
  int ref_x2;
  int ref_y1;
  int ref_y2;
  int ref_dir;
  bit ref_legal;

  int q1;
  int e1;
  int q2;
  int e2;
  int sub;
  int sat_diag;
  int sat_up_base;
  int sat_left_base;

  assign q1 = 32'(gap_q1_i);
  assign e1 = 32'(gap_e1_i);
  assign q2 = 32'(gap_q2_i);
  assign e2 = 32'(gap_e2_i);
  assign sub = 32'(dut.sub_reg);
  assign sat_diag = 32'(ring_i[`RDS_RING_SAT]);
  assign sat_up_base = 32'(ring_i[`RDS_RING_BASE]);
  assign sat_left_base = 32'(dut.sat_reg);

  always_comb begin
    int a1;
    int a2;
    int b1;
    int b2;
    int best;
    int origin;
    bit local_mode;
    local_mode = (mode_i == `RDS_MODE_LOCAL);
    a1 = up_x1 + up_v;
    a2 = up_x2 + up_v;
    b1 = left_y1 + left_u;
    b2 = left_y2 + left_u;
    ref_u = 0;
    ref_v = 0;
    ref_x1 = -q1 - e1;
    ref_x2 = -q2 - e2;
    ref_y1 = -q1 - e1;
    ref_y2 = -q2 - e2;
    ref_dir = 0;
    ref_legal = 1'b1;
    best = 0;
    origin = 0;
    if (diag_ok_i && (up_ok_i || left_ok_i)) begin
      best   = sub;
      origin = `RDS_ORIGIN_DIAG;
      if (local_mode && -sat_diag >= best) begin
        best   = -sat_diag;
        origin = `RDS_ORIGIN_ZERO;
      end
      if (up_ok_i && a1 > best) begin
        best   = a1;
        origin = `RDS_ORIGIN_E1;
      end
      if (left_ok_i && b1 > best) begin
        best   = b1;
        origin = `RDS_ORIGIN_F1;
      end
      if (up_ok_i && a2 > best) begin
        best   = a2;
        origin = `RDS_ORIGIN_E2;
      end
      if (left_ok_i && b2 > best) begin
        best   = b2;
        origin = `RDS_ORIGIN_F2;
      end
      ref_dir = origin;
      if (up_ok_i) begin
        ref_u  = best - up_v;
        ref_x1 = ((a1 - best > -q1) ? a1 - best : -q1) - e1;
        ref_x2 = ((a2 - best > -q2) ? a2 - best : -q2) - e2;
        if (a1 - best > -q1) ref_dir = ref_dir | 8'h08;
        if (a2 - best > -q2) ref_dir = ref_dir | 8'h20;
      end
      if (left_ok_i) begin
        ref_v  = best - left_u;
        ref_y1 = ((b1 - best > -q1) ? b1 - best : -q1) - e1;
        ref_y2 = ((b2 - best > -q2) ? b2 - best : -q2) - e2;
        if (b1 - best > -q1) ref_dir = ref_dir | 8'h10;
        if (b2 - best > -q2) ref_dir = ref_dir | 8'h40;
      end
    end else if (!diag_ok_i && up_ok_i && !left_ok_i) begin
      if (local_mode && -(sat_up_base + up_u) >= up_x1 && -(sat_up_base + up_u) >= up_x2) begin
        best   = -(sat_up_base + up_u);
        origin = `RDS_ORIGIN_ZERO;
      end else if (up_x2 > up_x1) begin
        best   = up_x2;
        origin = `RDS_ORIGIN_E2;
      end else begin
        best   = up_x1;
        origin = `RDS_ORIGIN_E1;
      end
      ref_u   = best;
      ref_x1  = ((up_x1 - best > -q1) ? up_x1 - best : -q1) - e1;
      ref_x2  = ((up_x2 - best > -q2) ? up_x2 - best : -q2) - e2;
      ref_dir = origin;
      if (up_x1 - best > -q1) ref_dir = ref_dir | 8'h08;
      if (up_x2 - best > -q2) ref_dir = ref_dir | 8'h20;
    end else if (!diag_ok_i && left_ok_i && !up_ok_i) begin
      if (local_mode && -(sat_left_base + left_v) >= left_y1 && -(sat_left_base + left_v) >= left_y2) begin
        best   = -(sat_left_base + left_v);
        origin = `RDS_ORIGIN_ZERO;
      end else if (left_y2 > left_y1) begin
        best   = left_y2;
        origin = `RDS_ORIGIN_F2;
      end else begin
        best   = left_y1;
        origin = `RDS_ORIGIN_F1;
      end
      ref_v   = best;
      ref_y1  = ((left_y1 - best > -q1) ? left_y1 - best : -q1) - e1;
      ref_y2  = ((left_y2 - best > -q2) ? left_y2 - best : -q2) - e2;
      ref_dir = origin;
      if (left_y1 - best > -q1) ref_dir = ref_dir | 8'h10;
      if (left_y2 - best > -q2) ref_dir = ref_dir | 8'h40;
    end else begin
      ref_legal = 1'b0;
    end
  end

  // Collapsed cell equals the reference
  wire check_cell = started && rst_n && (cell_kind_i == `RDS_CELL_NORMAL) && ref_legal;

  always_comb begin
    if (check_cell) begin
      assert (32'(dut.u_next) == ref_u);
      assert (32'(dut.v_next) == ref_v);
      assert (32'(dut.x1_next) == ref_x1);
      assert (32'(dut.x2_next) == ref_x2);
      assert (32'(dut.y1_next) == ref_y1);
      assert (32'(dut.y2_next) == ref_y2);
      assert (32'(dut.dir_next) == ref_dir);
    end
  end

`ifdef RDS_PE_CELL_COVER
  // Mask combinations that the reference defines
  wire both_sides = diag_ok_i && up_ok_i && left_ok_i;
  wire up_diag = diag_ok_i && up_ok_i && !left_ok_i;
  wire left_diag = diag_ok_i && left_ok_i && !up_ok_i;
  wire up_only = !diag_ok_i && up_ok_i && !left_ok_i;
  wire left_only = !diag_ok_i && left_ok_i && !up_ok_i;
  wire [2:0] ref_origin = 3'(ref_dir);

  // Reach every winner of each combination
  always_comb begin
    if (check_cell) begin
      c_both_diag : cover (both_sides && ref_origin == `RDS_ORIGIN_DIAG);
      c_both_zero : cover (both_sides && ref_origin == `RDS_ORIGIN_ZERO);
      c_both_e1 : cover (both_sides && ref_origin == `RDS_ORIGIN_E1);
      c_both_f1 : cover (both_sides && ref_origin == `RDS_ORIGIN_F1);
      c_both_e2 : cover (both_sides && ref_origin == `RDS_ORIGIN_E2);
      c_both_f2 : cover (both_sides && ref_origin == `RDS_ORIGIN_F2);
      c_up_diag_diag : cover (up_diag && ref_origin == `RDS_ORIGIN_DIAG);
      c_up_diag_zero : cover (up_diag && ref_origin == `RDS_ORIGIN_ZERO);
      c_up_diag_e1 : cover (up_diag && ref_origin == `RDS_ORIGIN_E1);
      c_up_diag_e2 : cover (up_diag && ref_origin == `RDS_ORIGIN_E2);
      c_left_diag_diag : cover (left_diag && ref_origin == `RDS_ORIGIN_DIAG);
      c_left_diag_zero : cover (left_diag && ref_origin == `RDS_ORIGIN_ZERO);
      c_left_diag_f1 : cover (left_diag && ref_origin == `RDS_ORIGIN_F1);
      c_left_diag_f2 : cover (left_diag && ref_origin == `RDS_ORIGIN_F2);
      c_up_only_zero : cover (up_only && ref_origin == `RDS_ORIGIN_ZERO);
      c_up_only_e1 : cover (up_only && ref_origin == `RDS_ORIGIN_E1);
      c_up_only_e2 : cover (up_only && ref_origin == `RDS_ORIGIN_E2);
      c_left_only_zero : cover (left_only && ref_origin == `RDS_ORIGIN_ZERO);
      c_left_only_f1 : cover (left_only && ref_origin == `RDS_ORIGIN_F1);
      c_left_only_f2 : cover (left_only && ref_origin == `RDS_ORIGIN_F2);
    end
  end

  // Reach each extend flag beside a winner of another kind
  always_comb begin
    if (check_cell && both_sides) begin
      c_extend_x1 : cover ((ref_dir & 8'h08) != 0 && ref_origin != `RDS_ORIGIN_E1);
      c_extend_y1 : cover ((ref_dir & 8'h10) != 0 && ref_origin != `RDS_ORIGIN_F1);
      c_extend_x2 : cover ((ref_dir & 8'h20) != 0 && ref_origin != `RDS_ORIGIN_E2);
      c_extend_y2 : cover ((ref_dir & 8'h40) != 0 && ref_origin != `RDS_ORIGIN_F2);
    end
  end
`endif
`endif

endmodule
