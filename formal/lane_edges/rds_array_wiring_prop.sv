// Ring and control wiring of one array

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_array_wiring_prop (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] band_i,
    input logic [            1:0] position_i,
    input logic [ `RDS_CMD_W-1:0] cmd_i,
    input logic [`RDS_RING_W-1:0] ring_i
);

  localparam int PES = `RDS_ARRAY_PES;
  localparam int GROUPS = 8;

  logic [   `RDS_RING_W-1:0] ring_o;
  logic [   `RDS_EDGE_W-1:0] edge_o;
  logic [    `RDS_PRT_W-1:0] part_o;
  logic                      dir_valid_o;
  logic [   `RDS_DIAG_W-1:0] dir_d_o;
  logic [             511:0] dir_bytes_o;
  logic                      dir_we_o;
  logic [`RDS_TB_ADDR_W-1:0] dir_addr_o;

  rds_array dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .band_i     (band_i),
      .position_i (position_i),
      .cmd_i      (cmd_i),
      .ring_i     (ring_i),
      .ring_o     (ring_o),
      .edge_o     (edge_o),
      .part_o     (part_o),
      .dir_valid_o(dir_valid_o),
      .dir_d_o    (dir_d_o),
      .dir_bytes_o(dir_bytes_o),
      .dir_we_o   (dir_we_o),
      .dir_addr_o (dir_addr_o)
  );

  // Check the ring ends
  always_comb begin
    a_ring_in : assert (dut.g_pe[0].u_pe.ring_i == ring_i);
    a_ring_out : assert (ring_o == dut.g_pe[PES-1].u_pe.ring_o);
  end

  // Check the controls and ring of each PE
  // The link proofs take the up neighbour as the PE before on the ring, and
  // the array proof shows the control registers, not the PE ports.
  for (genvar k = 0; k < PES; k++) begin : g_pe
    localparam int GROUP = k / (PES / GROUPS);

    always_comb begin
      a_kind : assert (dut.g_pe[k].u_pe.cell_kind_i == dut.kind_reg[2*k+:2]);
      a_mode : assert (dut.g_pe[k].u_pe.mode_i == dut.mode_copies[GROUP*2+:2]);
      a_gaps : assert ({dut.g_pe[k].u_pe.gap_e2_i, dut.g_pe[k].u_pe.gap_q2_i,
                        dut.g_pe[k].u_pe.gap_e1_i, dut.g_pe[k].u_pe.gap_q1_i}
                       == dut.gaps_copies[k*4*`RDS_GAP_W+:4*`RDS_GAP_W]);
      a_lane : assert (dut.g_pe[k].u_pe.bnd_lane_i
                       == dut.bnd_lane_copies[k*`RDS_LANE_W+:`RDS_LANE_W]);
      a_advance : assert (dut.g_pe[k].u_pe.advance_i == dut.advance_reg[k]);
      a_masks : assert (dut.g_pe[k].u_pe.up_ok_i == dut.up_ok_reg[k]
                        && dut.g_pe[k].u_pe.left_ok_i == dut.left_ok_reg[k]
                        && dut.g_pe[k].u_pe.diag_ok_i == dut.diag_ok_reg[k]);
    end

    if (k > 0) begin : g_ring
      always_comb a_ring : assert (dut.g_pe[k].u_pe.ring_i == dut.g_pe[k-1].u_pe.ring_o);
    end
  end

endmodule
