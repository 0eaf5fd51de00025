// Hold and ring outputs of one PE

`include "rds_defs.vh"

module rds_pe_hold_prop (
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

  logic        [  `RDS_RING_W-1:0] ring_o;
  logic signed [ `RDS_SCORE_W-1:0] score_o;
  logic                            score_valid_o;
  logic        [   `RDS_DIR_W-1:0] dir_o;
  logic                            dir_valid_o;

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

  // Remember the cycle before
  logic started = 1'b0;
  logic held;
  logic advanced;
  logic reset_seen;
  logic [1:0] kind_in;
  logic left_in;
  logic up_in;
  logic diag_in;
  logic [6*`RDS_LANE_W+2:0] lanes_prev;

  wire [6*`RDS_LANE_W+2:0] lanes = {dut.u_reg, dut.v_reg, dut.x1_reg, dut.x2_reg, dut.y1_reg,
                                     dut.y2_reg, dut.kind_reg, dut.left_ok_reg};

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    held       <= rst_n && !advance_i;
    advanced   <= rst_n && advance_i;
    reset_seen <= !rst_n;
    kind_in    <= cell_kind_i;
    left_in    <= left_ok_i;
    up_in      <= up_ok_i;
    diag_in    <= diag_ok_i;
    lanes_prev <= lanes;
  end

  // Check the ring lanes, the hold, and the kind and left mask loads
  // The link proofs read the stored left mask as the effective one, which
  // is the raw mask only when the diagonal is in band or the up is not.
  always_comb begin
    a_ring_v : assert (ring_o[`RDS_RING_V] == dut.v_reg);
    a_ring_x1 : assert (ring_o[`RDS_RING_X1] == dut.x1_reg);
    a_ring_x2 : assert (ring_o[`RDS_RING_X2] == dut.x2_reg);
    a_ring_u : assert (ring_o[`RDS_RING_U] == dut.u_reg);
    if (started && held) a_hold : assert (lanes == lanes_prev);
    if (started && advanced) begin
      a_kind_load : assert (dut.kind_reg == kind_in);
      a_left_load : assert (dut.left_ok_reg == (left_in && (diag_in || !up_in)));
    end
    if (started && reset_seen) a_kind_reset : assert (dut.kind_reg == `RDS_CELL_IDLE);
  end

endmodule
