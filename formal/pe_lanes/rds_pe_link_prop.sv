// PE lane contract across the ring

`include "rds_defs.vh"

// Spread of the two gap pieces
// This is c(r) = (q2 + r*e2) - (q1 + r*e1) for r = d + 1. Each product fits
// 23 bits for every anti-diagonal of the specification.
module rds_pe_link_spread (
    input  logic signed [          24:0] rows,
    input  logic        [`RDS_GAP_W-1:0] q1,
    input  logic        [`RDS_GAP_W-1:0] e1,
    input  logic        [`RDS_GAP_W-1:0] q2,
    input  logic        [`RDS_GAP_W-1:0] e2,
    output logic signed [          24:0] spread
);

  assign spread = 25'(q2) + rows * 25'(e2) - 25'(q1) - rows * 25'(e1);

endmodule

// Boundary lane and edge slack of one anti-diagonal
// With r = d + 1 and the spread c(r), g(r) = q1 + r*e1 + min(0, c(r)). The
// lane is g(r) - g(r+1), and Phi_k(r) = q_k + r*e_k - g(r) for the piece
// with the shallower extension, or 0 for the other.
module rds_pe_link_edge (
    input  logic signed [          17:0] d,
    input  logic signed [          24:0] spread,
    input  logic                         local_mode,
    input  logic        [`RDS_GAP_W-1:0] q1,
    input  logic        [`RDS_GAP_W-1:0] e1,
    input  logic        [`RDS_GAP_W-1:0] q2,
    input  logic        [`RDS_GAP_W-1:0] e2,
    output logic signed [          24:0] lane,
    output logic signed [          24:0] phi1,
    output logic signed [          24:0] phi2
);

  logic signed [24:0] q1_signed;
  logic signed [24:0] e1_signed;
  logic signed [24:0] e2_signed;
  logic signed [24:0] here;
  logic signed [24:0] next;

  assign q1_signed = q1;
  assign e1_signed = e1;
  assign e2_signed = e2;

  // Clip both ends of the step at zero
  assign here = (spread < 0) ? spread : 25'sd0;
  assign next = (spread + e2_signed - e1_signed < 0) ? spread + e2_signed - e1_signed : 25'sd0;

  assign lane = (local_mode || d == -2) ? 25'sd0
      : (d == -1) ? -(q1_signed + e1_signed + next)
      : here - next - e1_signed;
  assign phi1 = (local_mode || d < 0 || e1 > e2) ? 25'sd0 : -here;
  assign phi2 = (local_mode || d < 0 || e2 > e1) ? 25'sd0 : spread - here;

endmodule

// Step of the spread from one row to the next
module rds_pe_link_step_prop (
    input logic        [`RDS_GAP_W-1:0] gap_q1_i,
    input logic        [`RDS_GAP_W-1:0] gap_e1_i,
    input logic        [`RDS_GAP_W-1:0] gap_q2_i,
    input logic        [`RDS_GAP_W-1:0] gap_e2_i,
    input logic signed [          24:0] rows_i
);

  logic signed [24:0] spread;
  logic signed [24:0] spread_after;

  rds_pe_link_spread spread_of_rows (
      .rows  (rows_i),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread)
  );

  rds_pe_link_spread spread_of_after (
      .rows  (rows_i + 25'sd1),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread_after)
  );

  always_comb begin
    assert (spread_after == spread + 25'(gap_e2_i) - 25'(gap_e1_i));
  end

endmodule

// Spread, lane and slack against g itself
module rds_pe_link_gaps_prop (
    input logic        [           1:0] mode_i,
    input logic        [`RDS_GAP_W-1:0] gap_q1_i,
    input logic        [`RDS_GAP_W-1:0] gap_e1_i,
    input logic        [`RDS_GAP_W-1:0] gap_q2_i,
    input logic        [`RDS_GAP_W-1:0] gap_e2_i,
    input logic signed [          17:0] d_i
);

  wire local_mode = (mode_i == `RDS_MODE_LOCAL);
  logic signed [24:0] rows;
  logic signed [24:0] spread;
  logic signed [24:0] lane;
  logic signed [24:0] phi1;
  logic signed [24:0] phi2;

  assign rows = 25'(d_i) + 25'sd1;

  rds_pe_link_spread spread_of_next (
      .rows  (rows),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread)
  );

  rds_pe_link_edge edge_of_next (
      .d         (d_i),
      .spread    (spread),
      .local_mode(local_mode),
      .q1        (gap_q1_i),
      .e1        (gap_e1_i),
      .q2        (gap_q2_i),
      .e2        (gap_e2_i),
      .lane      (lane),
      .phi1      (phi1),
      .phi2      (phi2)
  );

  // Form g(r) and g(r+1) for r = d + 1
  // The products are written as in the spread, so that both share them.
  logic signed [24:0] cost1;
  logic signed [24:0] cost2;
  logic signed [24:0] cost_here;
  logic signed [24:0] cost_next;
  logic signed [24:0] lane_of_g;
  logic signed [24:0] phi1_of_g;
  logic signed [24:0] phi2_of_g;
  logic signed [24:0] spread_open;

  assign cost1 = 25'(gap_q1_i) + rows * 25'(gap_e1_i);
  assign cost2 = 25'(gap_q2_i) + rows * 25'(gap_e2_i);

  always_comb begin
    cost_here = 25'sd0;
    cost_next = 25'sd0;
    if (d_i >= 0) cost_here = (cost1 < cost2) ? cost1 : cost2;
    if (d_i >= -1) begin
      cost_next = cost1 + 25'(gap_e1_i);
      if (cost2 + 25'(gap_e2_i) < cost_next) cost_next = cost2 + 25'(gap_e2_i);
    end
  end

  // Take the definitions
  // The lane is g(d+1) - g(d+2), and 0 at d = -2 or in local mode.
  assign lane_of_g = local_mode ? 25'sd0 : cost_here - cost_next;
  assign phi1_of_g = (local_mode || d_i < 0 || gap_e1_i > gap_e2_i) ? 25'sd0 : cost1 - cost_here;
  assign phi2_of_g = (local_mode || d_i < 0 || gap_e2_i > gap_e1_i) ? 25'sd0 : cost2 - cost_here;
  assign spread_open = 25'(gap_q2_i) - 25'(gap_q1_i);

  // Check the definitions and the spread at d = -1
  always_comb begin
    if (d_i >= -2 && d_i <= 2 * `RDS_DNA_MAX_LEN - 1) begin
      assert (lane == lane_of_g);
      assert (phi1 == phi1_of_g);
      assert (phi2 == phi2_of_g);
      assert (lane >= -126 && lane <= 0);
    end
    if (d_i == -1) assert (spread == spread_open);
  end

endmodule

// Side of the spread from row 0 on
// The row r = d + 1 counts up from 0 and passes every value that an 18-bit
// d >= -1 gives, so an invariant on it holds for each of them.
module rds_pe_link_spread_prop (
    input logic clk
);

  // Hold free gap costs
  // Registers that load themselves start at any value and keep it, which
  // gives the solver one term for each cost in every cycle.
  logic        [`RDS_GAP_W-1:0] q1;
  logic        [`RDS_GAP_W-1:0] e1;
  logic        [`RDS_GAP_W-1:0] q2;
  logic        [`RDS_GAP_W-1:0] e2;
  logic signed [            24:0] rows = 25'sd0;
  logic signed [            24:0] steps = 25'sd0;
  logic signed [            24:0] spread;

  // Add up the steps beside the count
  // A property of the products alone would have to be proved outright
  // before induction takes the cycle before, which the solver cannot do in
  // reasonable time.
  always_ff @(posedge clk) begin
    q1   <= q1;
    e1   <= e1;
    q2   <= q2;
    e2   <= e2;
    rows  <= rows + 25'sd1;
    steps <= steps + 25'(e2) - 25'(e1);
  end

  rds_pe_link_spread spread_of_count (
      .rows  (rows),
      .q1    (q1),
      .e1    (e1),
      .q2    (q2),
      .e2    (e2),
      .spread(spread)
  );

  // Check the sum and the side of the spread
  // The sum and the spread agree modulo 2^25 however far the count runs.
  always_comb begin
    assert (spread == 25'(q2) - 25'(q1) + steps);
    if (rows >= 0 && rows <= 25'sd131072) begin
      if (e1 <= e2) assert (steps >= 0);
      if (e2 <= e1) assert (steps <= 0);
    end
  end

endmodule

module rds_pe_link_prop (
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
    input logic        [    `RDS_RING_W-1:0] ring_i,
    input logic signed [    `RDS_LANE_W-1:0] up_y1_i,
    input logic signed [    `RDS_LANE_W-1:0] up_y2_i,
    input logic        [                1:0] up_kind_i,
    input logic                              up_left_ok_i,
    input logic signed [                17:0] d_i
);

  localparam int LANE_MIN = -126;
  localparam int LANE_MAX = 189;
  localparam int GAP_MAX = 0;
  localparam int SCORE_MAX = 63;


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

  wire live = started && rst_n;

  // Advance in every cycle
  // A hold changes no register of a PE, so leaving it out loses no state.
  always_comb begin
    if (live) assume (advance_i);
  end

  // Hold the job's parameters
  logic [1:0] mode_held;
  logic [4*`RDS_GAP_W-1:0] gaps_held;

  always_ff @(posedge clk) begin
    mode_held <= mode_i;
    gaps_held <= {gap_e2_i, gap_q2_i, gap_e1_i, gap_q1_i};
  end

  always_comb begin
    if (started) begin
      assume (mode_i == mode_held);
      assume ({gap_e2_i, gap_q2_i, gap_e1_i, gap_q1_i} == gaps_held);
    end
  end

  int q1;
  int e1;
  int q2;
  int e2;

  assign q1 = 32'(gap_q1_i);
  assign e1 = 32'(gap_e1_i);
  assign q2 = 32'(gap_q2_i);
  assign e2 = 32'(gap_e2_i);

  // Widen the lanes
  int up_v;
  int up_x1;
  int up_x2;
  int up_u;
  int up_y1;
  int up_y2;
  int u;
  int v;
  int x1;
  int x2;
  int y1;
  int y2;
  int bnd_lane;

  assign up_v = 32'(signed'(ring_i[`RDS_RING_V]));
  assign up_x1 = 32'(signed'(ring_i[`RDS_RING_X1]));
  assign up_x2 = 32'(signed'(ring_i[`RDS_RING_X2]));
  assign up_u = 32'(signed'(ring_i[`RDS_RING_U]));
  assign up_y1 = 32'(up_y1_i);
  assign up_y2 = 32'(up_y2_i);
  assign u = 32'(dut.u_reg);
  assign v = 32'(dut.v_reg);
  assign x1 = 32'(dut.x1_reg);
  assign x2 = 32'(dut.x2_reg);
  assign y1 = 32'(dut.y1_reg);
  assign y2 = 32'(dut.y2_reg);
  assign bnd_lane = 32'(bnd_lane_i);

  // Remember the cycle before
  // These are proof registers only. The up neighbour's values are those the
  // PE read for the cell now in its registers, and the PE's own are those of
  // the cell before.
  logic up_ok_reg;
  logic [1:0] kind_prev;
  logic [1:0] up_kind_reg;
  int up_x1_reg;
  int up_x2_reg;
  int up_y1_reg;
  int up_y2_reg;
  int x1_prev;
  int x2_prev;
  int y1_prev;
  int y2_prev;

  always_ff @(posedge clk) begin
    up_ok_reg      <= up_ok_i;
    kind_prev      <= dut.kind_reg;
    up_kind_reg    <= up_kind_i;
    up_x1_reg      <= up_x1;
    up_x2_reg      <= up_x2;
    up_y1_reg      <= up_y1;
    up_y2_reg      <= up_y2;
    x1_prev        <= x1;
    x2_prev        <= x2;
    y1_prev        <= y1;
    y2_prev        <= y2;
  end

  // Cell kinds
  wire normal = (cell_kind_i == `RDS_CELL_NORMAL);
  wire was_normal = (dut.kind_reg == `RDS_CELL_NORMAL);
  wire was_bnd_col = (dut.kind_reg == `RDS_CELL_BND_COL);
  wire was_bnd_row = (dut.kind_reg == `RDS_CELL_BND_ROW);
  wire full = normal && up_ok_i && left_ok_i && diag_ok_i;
  wire up_normal = (up_kind_i == `RDS_CELL_NORMAL);
  wire up_bnd_row = (up_kind_i == `RDS_CELL_BND_ROW);
  wire up_was_normal = (up_kind_reg == `RDS_CELL_NORMAL);
  wire up_was_bnd_row = (up_kind_reg == `RDS_CELL_BND_ROW);

  // Band shape
  // These hold for the controls of a PE and of the PE before it in a band,
  // with the masks of the algorithm chapter.
  always_comb begin
    if (live && normal) begin
      // An up neighbour in band is a computed or row-0 cell
      if (up_ok_i) assume (up_normal || up_bnd_row);

      // A left neighbour in band is the PE's own last cell
      if (left_ok_i && (diag_ok_i || !up_ok_i)) assume (was_normal || was_bnd_col);

      // A masked diagonal leaves one neighbour
      if (!diag_ok_i) assume (!(up_ok_i && left_ok_i));

      // A row keeps its up neighbour until it leaves the band
      if (left_ok_i && (up_ok_i || diag_ok_i) && was_normal) assume (up_ok_reg);

      // The row above is a new bottom row only after one down move
      if (up_ok_i && diag_ok_i && up_normal) assume (up_left_ok_i);

      // The up neighbour's left neighbour is that PE's last cell
      if (up_ok_i && up_normal && up_left_ok_i)
        assume (up_was_normal || up_kind_reg == `RDS_CELL_BND_COL);

      // Row 0 stays in the same PE
      if (up_ok_i && left_ok_i && up_bnd_row && was_normal) assume (up_was_bnd_row);

      // Above a cell that reads column 0 is a cell that read column 0
      if (up_ok_i && left_ok_i && up_normal && was_bnd_col)
        assume (up_left_ok_i && up_kind_reg == `RDS_CELL_BND_COL);
    end
  end

  // Anti-diagonal, boundary lane and slack
  // The ghost d_i is the anti-diagonal of the cell now computed, and d_reg
  // that of the cell in the registers, which the up neighbour holds too.
  logic was_live;
  logic signed [17:0] d_reg;
  logic signed [24:0] spread_next;
  logic signed [24:0] spread_reg;
  logic signed [24:0] spread_open;
  logic signed [24:0] spread_step;
  logic signed [24:0] lane_next_wide;
  logic signed [24:0] lane_here_wide;
  logic signed [24:0] phi1_wide;
  logic signed [24:0] phi2_wide;
  logic signed [24:0] unused1;
  logic signed [24:0] unused2;
  int lane_next;
  int lane_here;
  int phi1;
  int phi2;

  always_ff @(posedge clk) begin
    was_live   <= live;
    d_reg      <= d_i;
    spread_reg <= spread_next;
  end

`ifdef RDS_PE_LINK_SPREAD_REG
  // Form the spread from a counted row
  // The row equals d_i + 1 in every cycle, which is checked below, but on a
  // step it is written as the row register plus one. The spread and its
  // register are then the function of the terms r + 1 and r, which the
  // solver cannot match from d_i + 1 and d_reg + 1, as those are only equal
  // in value.
  logic signed [24:0] rows_next;
  logic signed [24:0] rows_reg;
  logic signed [24:0] spread_here;
  logic signed [24:0] spread_after;
  logic signed [24:0] steps_here;

  always_ff @(posedge clk) rows_reg <= rows_next;

  assign rows_next = (started && d_i == d_reg + 1) ? rows_reg + 25'sd1 : 25'(d_i) + 25'sd1;

  rds_pe_link_spread spread_of_next (
      .rows  (rows_next),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread_next)
  );

  rds_pe_link_spread spread_of_here (
      .rows  (rows_reg),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread_here)
  );

  rds_pe_link_spread spread_of_after (
      .rows  (rows_reg + 25'sd1),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread_after)
  );
`else
  rds_pe_link_spread spread_of_next (
      .rows  (25'(d_i) + 25'sd1),
      .q1    (gap_q1_i),
      .e1    (gap_e1_i),
      .q2    (gap_q2_i),
      .e2    (gap_e2_i),
      .spread(spread_next)
  );
`endif

  rds_pe_link_edge edge_of_next (
      .d         (d_i),
      .spread    (spread_next),
      .local_mode(mode_i == `RDS_MODE_LOCAL),
      .q1        (gap_q1_i),
      .e1        (gap_e1_i),
      .q2        (gap_q2_i),
      .e2        (gap_e2_i),
      .lane      (lane_next_wide),
      .phi1      (unused1),
      .phi2      (unused2)
  );

  rds_pe_link_edge edge_of_here (
      .d         (d_reg),
      .spread    (spread_reg),
      .local_mode(mode_i == `RDS_MODE_LOCAL),
      .q1        (gap_q1_i),
      .e1        (gap_e1_i),
      .q2        (gap_q2_i),
      .e2        (gap_e2_i),
      .lane      (lane_here_wide),
      .phi1      (phi1_wide),
      .phi2      (phi2_wide)
  );

  assign lane_next = 32'(lane_next_wide);
  assign lane_here = 32'(lane_here_wide);
  assign phi1 = 32'(phi1_wide);
  assign phi2 = 32'(phi2_wide);
  assign spread_open = 25'(gap_q2_i) - 25'(gap_q1_i);
  assign spread_step = 25'(gap_e2_i) - 25'(gap_e1_i);

  // Anti-diagonal and boundary lane of each command
  always_comb begin
    if (live) begin
      assume (d_i >= -2 && d_i <= 2 * `RDS_DNA_MAX_LEN - 1);
      if (was_live) assume (d_i == d_reg + 1 || d_i == -2);
      if (normal) assume (d_i >= 0);
      if (cell_kind_i == `RDS_CELL_BND_ROW || cell_kind_i == `RDS_CELL_BND_COL)
        assume (bnd_lane == lane_next);
    end
  end

  // Take the facts that tasks link_gaps, link_step and link_spread show
  // From the second cycle on the register holds the spread of d_reg, as both
  // are loaded from d_i. Every task but link_cover cuts the spread to a free
  // value, because the solver cannot draw these facts from the products in
  // reasonable time, and with them it needs nothing else of the spread.
  // Tasks link_spread_reg and link_spread_next check these lines on the
  // true spread instead, the step in a task of its own.
`ifdef RDS_PE_LINK_SPREAD_NEXT
`define RDS_PE_SPREAD_FACT(fact)
`define RDS_PE_SPREAD_STEP(fact) assert (fact)
`elsif RDS_PE_LINK_SPREAD_REG
`define RDS_PE_SPREAD_FACT(fact) assert (fact)
`define RDS_PE_SPREAD_STEP(fact)
`else
`define RDS_PE_SPREAD_FACT(fact) assume (fact)
`define RDS_PE_SPREAD_STEP(fact) assume (fact)
`endif

  always_comb begin
    if (d_i == -1) `RDS_PE_SPREAD_FACT(spread_next == spread_open);
    if (started) begin
      if (d_reg == -1) `RDS_PE_SPREAD_FACT(spread_reg == spread_open);
      if (d_i == d_reg + 1) `RDS_PE_SPREAD_STEP(spread_next == spread_reg + spread_step);
      if (d_reg >= -1 && gap_e1_i <= gap_e2_i) `RDS_PE_SPREAD_FACT(spread_reg >= spread_open);
      if (d_reg >= -1 && gap_e2_i <= gap_e1_i) `RDS_PE_SPREAD_FACT(spread_reg <= spread_open);
    end
  end

`ifdef RDS_PE_LINK_SPREAD_REG
  // Take the step and the side of the function at the registered row
  // These are the checks of tasks link_step and link_spread for that row.
  // The side is that of c(r) - (q2 - q1) modulo 2^25, as link_spread sums it.
  assign steps_here = spread_here - spread_open;

  always_comb begin
    assume (spread_after == spread_here + 25'(gap_e2_i) - 25'(gap_e1_i));
    if (rows_reg >= 0 && rows_reg <= 25'sd131072) begin
      if (gap_e1_i <= gap_e2_i) assume (steps_here >= 0);
      if (gap_e2_i <= gap_e1_i) assume (steps_here <= 0);
    end
  end

`ifndef RDS_PE_LINK_SPREAD_NEXT
  // Check the rows and the registered spread
  always_comb begin
    assert (rows_next == 25'(d_i) + 25'sd1);
    if (started) begin
      assert (rows_reg == 25'(d_reg) + 25'sd1);
      assert (spread_reg == spread_here);
    end
  end
`endif
`endif

  // Contract of the up neighbour's lanes
  // Each line is shown below for the PE's own lanes, which the next PE reads.
  // The column step x + v minus the x before is E_k(i,j) - E_k(i,j-1).
  always_comb begin
    if (live) begin
      assume (up_v >= LANE_MIN && up_v <= LANE_MAX);
      assume (up_u >= LANE_MIN && up_u <= LANE_MAX);
      assume (up_x1 >= -(q1 + e1) && up_x1 <= GAP_MAX && up_y1 >= -(q1 + e1) && up_y1 <= GAP_MAX);
      assume (up_x2 >= -(q2 + e2) && up_x2 <= GAP_MAX && up_y2 >= -(q2 + e2) && up_y2 <= GAP_MAX);
      if (up_normal) assume (up_x1 <= -e1 && up_x2 <= -e2 && up_y1 <= -e1 && up_y2 <= -e2);
      if (up_bnd_row) begin
        assume (up_u == 0 && up_x1 == -(q1 + e1) && up_x2 == -(q2 + e2));
        assume (up_y1 == 0 && up_y2 == 0);
      end
      if (up_normal && up_left_ok_i) begin
        assume (up_v >= up_y1_reg && up_v >= up_y2_reg);
        assume (up_y1 >= up_y1_reg - up_v - e1 && up_y2 >= up_y2_reg - up_v - e2);
        assume (up_x1 + up_v - up_x1_reg <= LANE_MAX && up_x2 + up_v - up_x2_reg <= LANE_MAX);
      end
      if (up_bnd_row && up_was_bnd_row) begin
        assume (up_x1 + up_v - up_x1_reg <= LANE_MAX && up_x2 + up_v - up_x2_reg <= LANE_MAX);
      end

      // Anti-diagonal and boundary lanes
      if (up_kind_i != `RDS_CELL_IDLE) assume (was_live);
      if (up_normal) assume (d_reg >= 0);
      if (up_kind_i == `RDS_CELL_BND_COL) assume (up_u == lane_here);
      if (up_bnd_row) assume (up_v == lane_here);

      // Column 1 below a cell that read column 0
      if (up_normal && up_left_ok_i && up_kind_reg == `RDS_CELL_BND_COL)
        assume (up_x1 + up_v <= SCORE_MAX - phi1 && up_x2 + up_v <= SCORE_MAX - phi2);
    end
  end

  // Invariants
  // The range group is the contract above for the PE's own lanes, which the
  // next PE reads. The up group ties a cell to the up neighbour it read.
  // For a cell that read its up neighbour, y + u minus the y of that
  // neighbour is F_k(i,j+1) - F_k(i-1,j+1), which the row group bounds.
  // The bound group gives the anti-diagonal and boundary lane of a cell. On
  // column 1 x + v is E_k(r+1,1) - H(r,0), and on row 1 y + u is
  // F_k(1,c+1) - H(0,c). The edge groups bound them by 63 less Phi_k, the
  // amount by which piece k alone costs more than g at that row or column.
  wire inv_range = (v >= LANE_MIN && v <= LANE_MAX) && (u >= LANE_MIN && u <= LANE_MAX)
      && (x1 >= -(q1 + e1) && x1 <= GAP_MAX && y1 >= -(q1 + e1) && y1 <= GAP_MAX)
      && (x2 >= -(q2 + e2) && x2 <= GAP_MAX && y2 >= -(q2 + e2) && y2 <= GAP_MAX)
      && (!was_normal || (x1 <= -e1 && x2 <= -e2 && y1 <= -e1 && y2 <= -e2))
      && (!was_bnd_col || (v == 0 && x1 == 0 && x2 == 0
                           && y1 == -(q1 + e1) && y2 == -(q2 + e2)))
      && (!was_bnd_row || (u == 0 && x1 == -(q1 + e1) && x2 == -(q2 + e2)
                           && y1 == 0 && y2 == 0));
  wire inv_left = !(was_normal && dut.left_ok_reg)
      || (v >= y1_prev && v >= y2_prev && y1 >= y1_prev - v - e1 && y2 >= y2_prev - v - e2);
  wire inv_column = (!(was_normal && dut.left_ok_reg)
                     || (x1 + v - x1_prev <= LANE_MAX && x2 + v - x2_prev <= LANE_MAX))
      && (!(was_bnd_row && kind_prev == `RDS_CELL_BND_ROW)
          || (x1 + v - x1_prev <= LANE_MAX && x2 + v - x2_prev <= LANE_MAX));
  wire inv_up = !(was_normal && up_ok_reg)
      || (u >= up_x1_reg && u >= up_x2_reg && x1 >= up_x1_reg - u - e1 && x2 >= up_x2_reg - u - e2);
  wire inv_row = !(was_normal && up_ok_reg)
      || (y1 + u - up_y1_reg <= LANE_MAX && y2 + u - up_y2_reg <= LANE_MAX);
  wire inv_norm = (dut.kind_reg == `RDS_CELL_IDLE || was_live) && (!was_normal || d_reg >= 0);
  wire inv_bound = (!was_bnd_col || u == lane_here) && (!was_bnd_row || v == lane_here);
  wire inv_edge_column = !(was_normal && dut.left_ok_reg && kind_prev == `RDS_CELL_BND_COL)
      || (x1 + v <= SCORE_MAX - phi1 && x2 + v <= SCORE_MAX - phi2);
  wire inv_edge_row = !(was_normal && up_ok_reg && up_was_bnd_row)
      || (y1 + u <= SCORE_MAX - phi1 && y2 + u <= SCORE_MAX - phi2);
  wire inv_all = inv_range && inv_left && inv_column && inv_up && inv_row && inv_norm && inv_bound
      && inv_edge_column && inv_edge_row;

`ifdef RDS_PE_CROSS_CHECK
  always_comb begin
    if (live) assume (inv_all);
  end
`else
  // Take every group for the cycles before
  // Each task shows one group from all of them one cycle earlier, so the
  // tasks together make one induction on time.
  logic inv_reg;

  always_ff @(posedge clk) inv_reg <= !rst_n || inv_all;

  always_comb begin
    if (live) assume (inv_reg);
  end

  always_comb begin
    if (live) begin
`ifdef RDS_PE_LINK_RANGE
      assert (inv_range);
`endif
`ifdef RDS_PE_LINK_LEFT
      assert (inv_left);
`endif
`ifdef RDS_PE_LINK_COLUMN
      assert (inv_column);
`endif
`ifdef RDS_PE_LINK_UP
      assert (inv_up);
`endif
`ifdef RDS_PE_LINK_ROW
      assert (inv_row);
`endif
`ifdef RDS_PE_LINK_BOUND
      assert (inv_norm);
      assert (inv_bound);
`endif
`ifdef RDS_PE_LINK_EDGE_COLUMN
      assert (inv_edge_column);
`endif
`ifdef RDS_PE_LINK_EDGE_ROW
      assert (inv_edge_row);
`endif
    end
  end
`endif

  // Cross-lane conditions
  // The link tasks take them for every cell, as they only reach the
  // registers of the next cycle, and the cross task shows them from the
  // invariants of the same cycle. At a cell next to column 0 or row 0 the
  // edge groups bound E_k(i,1) - H(i-1,0) or F_k(1,j) - H(0,j-1) by 63, and
  // the boundary lane adds at most 126.
  wire edge_cell = was_bnd_col || up_bnd_row;
  wire column_edge = was_bnd_col && !up_bnd_row;
  wire row_edge = up_bnd_row && !was_bnd_col;

  always_comb begin
    if (live && full) begin
`ifdef RDS_PE_CROSS_CHECK
      assert (y1 + u - up_v <= LANE_MAX);
      assert (y2 + u - up_v <= LANE_MAX);
      assert (up_x1 + up_v - u <= LANE_MAX);
      assert (up_x2 + up_v - u <= LANE_MAX);
`else
      assume (y1 + u - up_v <= LANE_MAX && y2 + u - up_v <= LANE_MAX);
      assume (up_x1 + up_v - u <= LANE_MAX && up_x2 + up_v - u <= LANE_MAX);
`endif
    end
  end

`ifdef RDS_PE_LINK_COVER
  // Start the covered trace with a job
  // Without this the first cycle out of reset could sit on any
  // anti-diagonal, and a cell far from (1, 1) would be reached in two steps.
  always_comb begin
    if (live && !was_live) assume (d_i == -2);
  end

  // Reach cells the proof is about
  // These show that the assumptions leave a cell away from the boundary, and
  // each kind of cell next to it, reachable from reset. The last two reach
  // column 1 at row 3 or below and row 1 at column 3 or beyond, with a
  // nonzero boundary lane.
  always_comb begin
    if (live) begin
      cover (full && !edge_cell && was_normal && up_normal && up_was_normal);
      cover (full && column_edge);
      cover (full && row_edge);
      cover (full && was_bnd_col && up_bnd_row);
      cover (full && column_edge && d_i >= 2 && u != 0);
      cover (full && row_edge && d_i >= 2 && up_v != 0);
    end
  end

  // Reach the column group on row 0
  // Its second case is a row 0 cell after another in the same PE. The lane
  // is nonzero from anti-diagonal -1 on outside local mode, so the column
  // step there is not zero.
  always_comb begin
    if (live) cover (was_bnd_row && kind_prev == `RDS_CELL_BND_ROW && v != 0 && d_reg >= 1);
  end
`endif

endmodule
