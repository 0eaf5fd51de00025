// Alignment core

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_core (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                    `RDS_PART_W-1:0] part_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] idle_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] job_valid_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] job_ready_o,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_JOB_W-1:0] job_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] q_valid_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] q_ready_o,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_SYM_W-1:0] q_sym_i,
    input  wire [`RDS_NUM_ARRAYS*`RDS_PROF_ROW_W-1:0] q_prow_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] q_bad_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] t_valid_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] t_ready_o,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_SYM_W-1:0] t_sym_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] t_bad_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] abort_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] flush_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] res_valid_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_ready_i,
    output wire [     `RDS_NUM_ARRAYS*`RDS_RES_W-1:0] res_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] dir_valid_o,
    output wire [    `RDS_NUM_ARRAYS*`RDS_DIAG_W-1:0] dir_d_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] rd_valid_i,
    input  wire [ `RDS_NUM_ARRAYS*`RDS_TB_ADDR_W-1:0] rd_addr0_i,
    input  wire [ `RDS_NUM_ARRAYS*`RDS_TB_ADDR_W-1:0] rd_addr1_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] rd_two_i,
    input  wire [             `RDS_NUM_ARRAYS*16-1:0] rd_base_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] rt_valid_o,
    output wire [  `RDS_NUM_ARRAYS*`RDS_TB_WIN*8-1:0] rt_bytes0_o,
    output wire [  `RDS_NUM_ARRAYS*`RDS_TB_WIN*8-1:0] rt_bytes1_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] tile_idle_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] tbj_start_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] tbj_dir_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] tbj_block_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] tbw_req_o,
    output wire [    `RDS_NUM_ARRAYS*`RDS_DIAG_W-1:0] tbw_d_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] tbw_hold_i
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer RW = `RDS_RING_W;
  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer WIN_W = `RDS_TB_WIN * 8;

  wire [ARRAYS-1:0] lead;
  wire [ARRAYS-1:0] ads_valid;
  wire [ARRAYS*`RDS_ADS_W-1:0] ads;
  wire [ARRAYS-1:0] job_start;
  wire [ARRAYS*`RDS_JOB_W-1:0] maxz_job;
  wire [ARRAYS-1:0] term;
  wire [ARRAYS-1:0] res_done;
  wire [ARRAYS-1:0] maxz_res_valid;
  wire [ARRAYS*`RDS_CMD_W-1:0] array_cmd;
  wire [ARRAYS*2-1:0] array_band;
  wire [ARRAYS*2-1:0] array_position;
  wire [ARRAYS*RW-1:0] ring_out;
  wire [ARRAYS*RW-1:0] ring_in;
  wire [ARRAYS*`RDS_EDGE_W-1:0] array_edge;
  wire [ARRAYS*`RDS_PRT_W-1:0] array_part;

  // The profile row carries every substitution score of a query residue, so the
  // residue itself is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ARRAYS*`RDS_SYM_W-1:0] unused_q_sym = q_sym_i;
  /* verilator lint_on UNUSEDSIGNAL */

  rds_chain u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .part_i          (part_i),
      .lead_o          (lead),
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
      .flush_o         (flush_o),
      .tbj_start_o     (tbj_start_o),
      .tbj_dir_i       (tbj_dir_i),
      .tbj_block_i     (tbj_block_i),
      .tbw_req_o       (tbw_req_o),
      .tbw_d_o         (tbw_d_o),
      .tbw_hold_i      (tbw_hold_i),
      .ads_valid_o     (ads_valid),
      .ads_o           (ads),
      .job_start_o     (job_start),
      .maxz_job_o      (maxz_job),
      .term_i          (term),
      .res_valid_i     (maxz_res_valid),
      .res_done_i      (res_done),
      .array_cmd_o     (array_cmd),
      .array_band_o    (array_band),
      .array_position_o(array_position),
      .array_ring_i    (ring_out),
      .array_ring_o    (ring_in),
      .array_edge_i    (array_edge),
      .array_part_i    (array_part)
  );

  genvar a;
  generate
    for (a = 0; a < ARRAYS; a = a + 1) begin : g_array
      rds_tile u_tile (
          .clk        (clk),
          .rst_n      (rst_n),
          .band_i     (array_band[2*a+:2]),
          .position_i (array_position[2*a+:2]),
          .cmd_i      (array_cmd[a*`RDS_CMD_W+:`RDS_CMD_W]),
          .ring_i     (ring_in[a*RW+:RW]),
          .ring_o     (ring_out[a*RW+:RW]),
          .edge_o     (array_edge[a*`RDS_EDGE_W+:`RDS_EDGE_W]),
          .part_o     (array_part[a*`RDS_PRT_W+:`RDS_PRT_W]),
          .dir_valid_o(dir_valid_o[a]),
          .dir_d_o    (dir_d_o[a*`RDS_DIAG_W+:`RDS_DIAG_W]),
          .rd_valid_i (rd_valid_i[a]),
          .rd_addr0_i (rd_addr0_i[a*AW+:AW]),
          .rd_addr1_i (rd_addr1_i[a*AW+:AW]),
          .rd_two_i   (rd_two_i[a]),
          .rd_base_i  (rd_base_i[a*16+:16]),
          .rt_valid_o (rt_valid_o[a]),
          .rt_bytes0_o(rt_bytes0_o[a*WIN_W+:WIN_W]),
          .rt_bytes1_o(rt_bytes1_o[a*WIN_W+:WIN_W]),
          .idle_o     (tile_idle_o[a])
      );

      // Commit point and termination detail are for the trap unit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`RDS_DIAG_W-1:0] term_d;
      wire [`RDS_TERM_W-1:0] term_reason;
      wire [`RDS_DIAG_W-1:0] commit_d;
      wire commit_ok;
      /* verilator lint_on UNUSEDSIGNAL */

      rds_maxz u_maxz (
          .clk          (clk),
          .rst_n        (rst_n),
          .job_start_i  (job_start[a]),
          .job_i        (maxz_job[a*`RDS_JOB_W+:`RDS_JOB_W]),
          .abort_i      (abort_i[a] && lead[a]),
          .ads_valid_i  (ads_valid[a]),
          .ads_i        (ads[a*`RDS_ADS_W+:`RDS_ADS_W]),
          .term_o       (term[a]),
          .term_d_o     (term_d),
          .term_reason_o(term_reason),
          .commit_d_o   (commit_d),
          .commit_ok_o  (commit_ok),
          .res_valid_o  (maxz_res_valid[a]),
          .res_ready_i  (res_ready_i[a] && lead[a]),
          .res_o        (res_o[a*`RDS_RES_W+:`RDS_RES_W])
      );

      assign res_valid_o[a] = maxz_res_valid[a] && lead[a];
      assign res_done[a] = res_valid_o[a] && res_ready_i[a];
    end
  endgenerate

endmodule
