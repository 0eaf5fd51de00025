// PE array checker

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_array_chk #(
    parameter int PES = `RDS_ARRAY_PES,
    parameter int GROUPS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] band_i,
    input logic               cmd_valid_reg,
    input logic               b_valid_reg,
    input logic               c_valid_reg,
    input logic [  PES-1:0]   advance_reg,
    input logic [2*PES-1:0]   kind_reg,
    input logic [  PES-1:0]   up_ok_reg,
    input logic [  PES-1:0]   left_ok_reg,
    input logic [  PES-1:0]   diag_ok_reg,
    input logic [  PES-1:0]   load_reg,
    input logic [  PES-1:0]   inject_reg,
    input logic               dir_valid_o,
    input logic               dir_we_o,
    input logic [  PES-1:0]   pe_dir_valid,
    input logic [`RDS_PRT_W-1:0] part_o,
    input logic [GROUPS*2-1:0] mode_copies,
    input logic [GROUPS*`RDS_SCORE_W-1:0] bnd_score_copies,
    input logic [GROUPS*`RDS_PROF_ROW_W-1:0] prow_copies,
    input logic [GROUPS*`RDS_SYM_W-1:0] tsym_copies,
    input logic [PES*4*`RDS_GAP_W-1:0] gaps_copies,
    input logic [PES*`RDS_LANE_W-1:0] bnd_lane_copies,
    input logic [`RDS_DIAG_W-1:0] b_d_reg
);

  import rds_lane_pkg::*;

  // Count PEs holding one cell kind
  function automatic int count_kind(logic [2*PES-1:0] kinds, logic [1:0] kind);
    int n = 0;
    for (int k = 0; k < PES; k++) if (kinds[2*k+:2] == kind) n++;
    return n;
  endfunction

  // Read the anti-diagonal of the cells as a signed number. A boundary cell
  // lies on anti-diagonal -2 to the specification's DNA length limit less 2,
  // where this is exact.
  int cell_d;
  assign cell_d = int'($signed(b_d_reg));

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Every PE advances or holds together
  p_advance_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (advance_reg == '0) || (advance_reg == '1));
  p_advance_follows_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> advance_reg[0] == b_valid_reg);
  p_hold_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_valid_reg |=> advance_reg[0]);

  // One row and one column enter per anti-diagonal at most
  p_one_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(load_reg));
  p_one_inject :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(inject_reg));

  // One boundary cell of each kind
  p_one_row_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> count_kind(kind_reg, `RDS_CELL_BND_ROW) <= 1);
  p_one_column_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> count_kind(kind_reg, `RDS_CELL_BND_COL) <= 1);

  // Only the band edges lose a neighbour
  p_one_up_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(~up_ok_reg));
  p_one_left_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(~left_ok_reg));
  p_one_diag_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(~diag_ok_reg));
  p_diag_mask_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> ((~diag_ok_reg) & up_ok_reg & left_ok_reg) == '0);

  // Band shape between neighbouring PEs
  // The lane proof takes these for a PE and the PE before it. PE 0 is checked
  // only in a 64-wide group, whose ring closes on the last PE of the same
  // array. In a wider group it reads another array.
  logic [2*PES-1:0] kind_last;
  logic [2*PES-1:0] kind_before;
  logic [  PES-1:0] left_last;
  logic [  PES-1:0] up_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_last   <= {PES{`RDS_CELL_IDLE}};
      kind_before <= {PES{`RDS_CELL_IDLE}};
      left_last   <= '0;
      up_last     <= '0;
    end else if (advance_reg[0]) begin
      up_last     <= up_ok_reg;
      kind_last   <= kind_reg;
      kind_before <= kind_last;
      left_last   <= left_ok_reg & (diag_ok_reg | ~up_ok_reg);
    end
  end

  for (genvar k = 0; k < PES; k++) begin : g_band_own
    wire normal = advance_reg[0] && (kind_reg[2*k+:2] == `RDS_CELL_NORMAL);
    wire left_read = left_ok_reg[k] && (diag_ok_reg[k] || !up_ok_reg[k]);
    wire was_normal = (kind_last[2*k+:2] == `RDS_CELL_NORMAL);
    wire boundary = advance_reg[0] && (kind_reg[2*k+:2] == `RDS_CELL_BND_ROW
        || kind_reg[2*k+:2] == `RDS_CELL_BND_COL);

    p_band_left_own_cell :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && normal && left_read |-> was_normal || kind_last[2*k+:2] == `RDS_CELL_BND_COL)
    else $error("rds_array: PE %0d reads a left neighbour it did not compute", k);

    p_band_row_keeps_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && normal && left_ok_reg[k] && (up_ok_reg[k] || diag_ok_reg[k]) && was_normal
        |-> up_last[k])
    else $error("rds_array: the row of PE %0d regained its up neighbour", k);

    wire signed [`RDS_LANE_W-1:0] lane = bnd_lane_copies[k*`RDS_LANE_W+:`RDS_LANE_W];
    int lane_expected;
    assign lane_expected = lane_of(cell_d, mode_copies[(k/(PES/GROUPS))*2+:2],
                                   gaps_copies[k*4*`RDS_GAP_W+:4*`RDS_GAP_W]);

    p_boundary_lane_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && boundary |-> int'(lane) == lane_expected)
    else $error("rds_array: boundary lane %0d of PE %0d on anti-diagonal %0d, expected %0d",
                $sampled(lane), k, $sampled(cell_d), $sampled(lane_expected));
  end

  for (genvar k = 0; k < PES; k++) begin : g_band
    localparam int UP = (k + PES - 1) % PES;
    wire checked = (k != 0) || (band_i == `RDS_BAND_64);
    wire normal = checked && advance_reg[0] && (kind_reg[2*k+:2] == `RDS_CELL_NORMAL);
    wire up_kind_normal = (kind_last[2*UP+:2] == `RDS_CELL_NORMAL);
    wire up_kind_row = (kind_last[2*UP+:2] == `RDS_CELL_BND_ROW);

    p_band_up_computed :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && normal && up_ok_reg[k] |-> up_kind_normal || up_kind_row)
    else $error("rds_array: PE %0d reads an up neighbour that was not computed", k);

    p_band_up_keeps_left :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && normal && up_ok_reg[k] && diag_ok_reg[k] && up_kind_normal |-> left_last[UP])
    else $error("rds_array: PE %0d reads a new bottom row above it", k);

    p_band_row_zero_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && normal && up_ok_reg[k] && left_ok_reg[k] && up_kind_row
        && kind_last[2*k+:2] == `RDS_CELL_NORMAL
        |-> kind_before[2*UP+:2] == `RDS_CELL_BND_ROW)
    else $error("rds_array: row 0 above PE %0d follows another row", k);
  end

  // Column 1 reads column 0 from the top down
  for (genvar k = 0; k < PES; k++) begin : g_band_column1
    localparam int UP = (k + PES - 1) % PES;
    wire checked = (k != 0) || (band_i == `RDS_BAND_64);
    wire reads_column0 = advance_reg[0] && (kind_reg[2*k+:2] == `RDS_CELL_NORMAL) && up_ok_reg[k]
        && left_ok_reg[k] && (kind_last[2*k+:2] == `RDS_CELL_BND_COL);
    wire up_kind_normal = (kind_last[2*UP+:2] == `RDS_CELL_NORMAL);

    p_band_column1_above :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && checked && reads_column0 && up_kind_normal
        |-> left_last[UP] && kind_before[2*UP+:2] == `RDS_CELL_BND_COL)
    else $error("rds_array: PE %0d reads column 0 below a cell that did not", k);
  end

  // Direction beats follow an advance
  p_dir_after_advance :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && dir_valid_o |-> c_valid_reg);
  p_write_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && dir_we_o |-> dir_valid_o);
  p_dir_bytes_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (pe_dir_valid != '0) && c_valid_reg |-> dir_valid_o);

  // Partial counts stay within the array
  p_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && part_o[`RDS_PRT_VALID] |-> int'(part_o[`RDS_PRT_COUNT]) <= PES);

  // Every PE gets the same broadcast from its own copy
  // Fields that a command leaves unknown must stay alike too, so the compares
  // are four-state.
  for (genvar g = 1; g < GROUPS; g++) begin : g_group_copy
    p_group_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && b_valid_reg |->
        mode_copies[g*2+:2] === mode_copies[1:0] &&
        bnd_score_copies[g*`RDS_SCORE_W+:`RDS_SCORE_W] === bnd_score_copies[`RDS_SCORE_W-1:0] &&
        prow_copies[g*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W] === prow_copies[`RDS_PROF_ROW_W-1:0] &&
        tsym_copies[g*`RDS_SYM_W+:`RDS_SYM_W] === tsym_copies[`RDS_SYM_W-1:0])
    else $error("rds_array: broadcast copy of group %0d differs from group 0", g);
  end

  for (genvar k = 1; k < PES; k++) begin : g_pe_copy
    p_pe_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && b_valid_reg |->
        gaps_copies[k*4*`RDS_GAP_W+:4*`RDS_GAP_W] === gaps_copies[4*`RDS_GAP_W-1:0] &&
        bnd_lane_copies[k*`RDS_LANE_W+:`RDS_LANE_W] === bnd_lane_copies[`RDS_LANE_W-1:0])
    else $error("rds_array: gap or lane copy of PE %0d differs from PE 0", k);
  end

endmodule

bind rds_array rds_array_chk u_rds_array_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .band_i       (band_i),
    .cmd_valid_reg(cmd_valid_reg),
    .b_valid_reg  (b_valid_reg),
    .c_valid_reg  (c_valid_reg),
    .advance_reg  (advance_reg),
    .kind_reg     (kind_reg),
    .up_ok_reg    (up_ok_reg),
    .left_ok_reg  (left_ok_reg),
    .diag_ok_reg  (diag_ok_reg),
    .load_reg     (load_reg),
    .inject_reg   (inject_reg),
    .dir_valid_o  (dir_valid_o),
    .dir_we_o     (dir_we_o),
    .pe_dir_valid (pe_dir_valid),
    .part_o       (part_o),
    .mode_copies  (mode_copies),
    .bnd_score_copies(bnd_score_copies),
    .prow_copies  (prow_copies),
    .tsym_copies  (tsym_copies),
    .gaps_copies  (gaps_copies),
    .bnd_lane_copies(bnd_lane_copies),
    .b_d_reg      (b_d_reg)
);
