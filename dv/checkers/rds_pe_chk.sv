// PE checker

`include "rds_defs.vh"

module rds_pe_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              advance_i,
    input logic        [                1:0] cell_kind_i,
    input logic                              up_ok_i,
    input logic                              left_ok_i,
    input logic        [`RDS_PROF_ROW_W-1:0] prow_reg,
    input logic        [     `RDS_SYM_W-1:0] sym_reg,
    input logic signed [     `RDS_SUB_W-1:0] sub_reg,
    input logic signed [    `RDS_LANE_W-1:0] u_reg,
    input logic signed [    `RDS_LANE_W-1:0] v_reg,
    input logic signed [    `RDS_LANE_W-1:0] x1_reg,
    input logic signed [    `RDS_LANE_W-1:0] x2_reg,
    input logic signed [    `RDS_LANE_W-1:0] y1_reg,
    input logic signed [    `RDS_LANE_W-1:0] y2_reg,
    input logic        [                1:0] kind_reg,
    input logic                              left_ok_reg,
    input logic signed [   `RDS_SCORE_W-1:0] bnd_score_reg,
    input logic signed [   `RDS_SCORE_W-1:0] abs_reg,
    input logic        [     `RDS_SAT_W-1:0] sat_reg,
    input logic        [     `RDS_SAT_W-1:0] base_reg,
    input logic                              score_valid_reg,
    input logic        [     `RDS_DIR_W-1:0] dir_reg,
    input logic                              dir_valid_reg
);

  localparam int LANE_MIN = -126;
  localparam int LANE_MAX = 189;
  localparam int GAP_MIN = -126;
  localparam int GAP_MAX = 0;

  // Group the state
  localparam int STATE_W = `RDS_PROF_ROW_W + `RDS_SYM_W + `RDS_SUB_W + 6 * `RDS_LANE_W + 3
      + 2 * `RDS_SCORE_W + 2 * `RDS_SAT_W + 1 + `RDS_DIR_W + 1;

  logic [STATE_W-1:0] state;

  assign state = {
    prow_reg,
    sym_reg,
    sub_reg,
    u_reg,
    v_reg,
    x1_reg,
    x2_reg,
    y1_reg,
    y2_reg,
    kind_reg,
    left_ok_reg,
    bnd_score_reg,
    abs_reg,
    sat_reg,
    base_reg,
    score_valid_reg,
    dir_reg,
    dir_valid_reg
  };

  wire normal = advance_i && (cell_kind_i == `RDS_CELL_NORMAL);
  wire lane_ok = (u_reg >= LANE_MIN) && (u_reg <= LANE_MAX) && (v_reg >= LANE_MIN) && (v_reg <= LANE_MAX);
  wire gap_ok = (x1_reg >= GAP_MIN) && (x1_reg <= GAP_MAX) && (x2_reg >= GAP_MIN) && (x2_reg <= GAP_MAX)
      && (y1_reg >= GAP_MIN) && (y1_reg <= GAP_MAX) && (y2_reg >= GAP_MIN) && (y2_reg <= GAP_MAX);

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Lanes of a computed cell
  lanes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && normal |=> lane_ok && gap_ok)
  else
    $error(
        "rds_pe_chk: lane out of range (u %0d v %0d x1 %0d x2 %0d y1 %0d y2 %0d)",
        u_reg,
        v_reg,
        x1_reg,
        x2_reg,
        y1_reg,
        y2_reg
    );

  masked_up_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && normal && !up_ok_i |=> u_reg == 0)
  else $error("rds_pe_chk: u lane toward a masked up neighbour is %0d", u_reg);

  masked_left_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && normal && !left_ok_i |=> v_reg == 0)
  else $error("rds_pe_chk: v lane toward a masked left neighbour is %0d", v_reg);

  // Hold without advance
  state_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !advance_i |=> state === $past(state))
  else $error("rds_pe_chk: a register moved while advance was low");

  // Direction byte
  direction_byte_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> !dir_reg[7] && dir_reg[2:0] <= `RDS_ORIGIN_ZERO)
  else $error("rds_pe_chk: direction byte %02h", dir_reg);

  direction_only_for_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_i |=> dir_valid_reg == $past(
      cell_kind_i == `RDS_CELL_NORMAL
  ))
  else $error("rds_pe_chk: direction valid does not follow the cell kind");

endmodule

bind rds_pe rds_pe_chk u_rds_pe_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .advance_i      (advance_i),
    .cell_kind_i    (cell_kind_i),
    .up_ok_i        (up_ok_i),
    .left_ok_i      (left_ok_i),
    .prow_reg       (prow_reg),
    .sym_reg        (sym_reg),
    .sub_reg        (sub_reg),
    .u_reg          (u_reg),
    .v_reg          (v_reg),
    .x1_reg         (x1_reg),
    .x2_reg         (x2_reg),
    .y1_reg         (y1_reg),
    .y2_reg         (y2_reg),
    .kind_reg       (kind_reg),
    .left_ok_reg    (left_ok_reg),
    .bnd_score_reg  (bnd_score_reg),
    .abs_reg        (abs_reg),
    .sat_reg        (sat_reg),
    .base_reg       (base_reg),
    .score_valid_reg(score_valid_reg),
    .dir_reg        (dir_reg),
    .dir_valid_reg  (dir_valid_reg)
);
