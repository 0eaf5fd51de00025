// Chain and one array for synthesis

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_chain_array (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                    `RDS_PART_W-1:0] part_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] lead_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] idle_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] job_valid_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] job_ready_o,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_JOB_W-1:0] job_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] q_valid_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] q_ready_o,
    input  wire [`RDS_NUM_ARRAYS*`RDS_PROF_ROW_W-1:0] q_prow_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] q_bad_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] t_valid_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] t_ready_o,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_SYM_W-1:0] t_sym_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] t_bad_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] abort_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] ads_valid_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_ADS_W-1:0] ads_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] job_start_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_JOB_W-1:0] maxz_job_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] term_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_valid_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_done_i,
    output wire [ (`RDS_NUM_ARRAYS-1)*`RDS_CMD_W-1:0] other_cmd_o,
    input  wire [(`RDS_NUM_ARRAYS-1)*`RDS_RING_W-1:0] other_ring_i,
    output wire                                       dir_valid_o,
    output wire [                    `RDS_DIAG_W-1:0] dir_d_o,
    output wire [                              511:0] dir_bytes_o
);
  wire [4*`RDS_CMD_W-1:0] cmd;
  wire [7:0] band;
  wire [7:0] position;
  wire [4*`RDS_RING_W-1:0] ring_in;
  wire [`RDS_RING_W-1:0] ring_out;
  wire [`RDS_EDGE_W-1:0] edge_bus;
  wire [`RDS_PRT_W-1:0] part;

  rds_chain u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .part_i          (part_i),
      .lead_o          (lead_o),
      .idle_o          (idle_o),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job_i),
      .q_valid_i       (q_valid_i),
      .q_ready_o       (q_ready_o),
      .q_prow_i        (q_prow_i),
      .q_bad_i         (q_bad_i),
      .t_valid_i       (t_valid_i),
      .t_ready_o       (t_ready_o),
      .t_sym_i         (t_sym_i),
      .t_bad_i         (t_bad_i),
      .abort_i         (abort_i),
      .ads_valid_o     (ads_valid_o),
      .ads_o           (ads_o),
      .job_start_o     (job_start_o),
      .maxz_job_o      (maxz_job_o),
      .term_i          (term_i),
      .res_valid_i     (res_valid_i),
      .res_done_i      (res_done_i),
      .array_cmd_o     (cmd),
      .array_band_o    (band),
      .array_position_o(position),
      .array_ring_i    ({other_ring_i, ring_out}),
      .array_ring_o    (ring_in),
      .array_edge_i    ({4{edge_bus}}),
      .array_part_i    ({4{part}})
  );

  rds_array u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .band_i     (band[1:0]),
      .position_i (position[1:0]),
      .cmd_i      (cmd[`RDS_CMD_W-1:0]),
      .ring_i     (ring_in[`RDS_RING_W-1:0]),
      .ring_o     (ring_out),
      .edge_o     (edge_bus),
      .part_o     (part),
      .dir_valid_o(dir_valid_o),
      .dir_d_o    (dir_d_o),
      .dir_bytes_o(dir_bytes_o)
  );

  assign other_cmd_o = cmd[4*`RDS_CMD_W-1:`RDS_CMD_W];
  wire unused = ^{band[7:2], position[7:2], ring_in[4*`RDS_RING_W-1:`RDS_RING_W]};
endmodule
