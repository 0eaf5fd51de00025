// Chain, one tile and its traceback for synthesis

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_chain_array (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                    `RDS_PART_W-1:0] part_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] lead_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] idle_o,
    // Chain jobs and sequences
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
    output wire [                `RDS_NUM_ARRAYS-1:0] flush_o,
    // Chain results
    output wire [                `RDS_NUM_ARRAYS-1:0] ads_valid_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_ADS_W-1:0] ads_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] job_start_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_JOB_W-1:0] maxz_job_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] term_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_valid_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_done_i,
    // Other arrays
    output wire [ (`RDS_NUM_ARRAYS-1)*`RDS_CMD_W-1:0] other_cmd_o,
    input  wire [(`RDS_NUM_ARRAYS-1)*`RDS_RING_W-1:0] other_ring_i,
    output wire [(`RDS_NUM_ARRAYS-1)*`RDS_RING_W-1:0] other_ring_o,
    output wire [                `RDS_NUM_ARRAYS-2:0] other_tbj_start_o,
    input  wire [                `RDS_NUM_ARRAYS-2:0] other_tbj_dir_i,
    input  wire [                `RDS_NUM_ARRAYS-2:0] other_tbj_block_i,
    output wire [                `RDS_NUM_ARRAYS-2:0] other_tbw_req_o,
    output wire [(`RDS_NUM_ARRAYS-1)*`RDS_DIAG_W-1:0] other_tbw_d_o,
    input  wire [                `RDS_NUM_ARRAYS-2:0] other_tbw_hold_i,
    // Array busy cycles
    output wire                                       dir_valid_o,
    output wire [                    `RDS_DIAG_W-1:0] dir_d_o,
    // Traceback jobs
    input  wire                                       tb_job_valid_i,
    output wire                                       tb_job_ready_o,
    input  wire [                     `RDS_RES_W-1:0] tb_job_res_i,
    input  wire [                     `RDS_CTX_W-1:0] tb_job_ctx_i,
    output wire                                       cpl_valid_o,
    input  wire                                       cpl_ready_i,
    output wire [                     `RDS_RES_W-1:0] cpl_res_o,
    output wire [                     `RDS_CTX_W-1:0] cpl_ctx_o,
    output wire [                               31:0] cpl_op_count_o,
    output wire [                               31:0] cpl_first_o,
    output wire [                               15:0] cpl_start_i_o,
    output wire [                               15:0] cpl_start_j_o,
    output wire                                       cpl_tb_trap_o,
    input  wire [                `RDS_NUM_QUEUES-1:0] squash_i,
    input  wire [     `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    output wire                                       commit_valid_o,
    output wire [                   `RDS_QUEUE_W-1:0] commit_queue_o,
    output wire [                     `RDS_IDX_W-1:0] commit_seq_o,
    output wire [                     `RDS_IDX_W-1:0] commit_index_o,
    output wire [                   `RDS_CAUSE_W-1:0] commit_cause_o,
    output wire                                       commit_last_ok_o,
    output wire [                    `RDS_DIAG_W-1:0] commit_last_d_o,
    output wire [                   `RDS_SCORE_W-1:0] commit_score_o,
    // Record writes
    output wire                                       rb_valid_o,
    input  wire                                       rb_ready_i,
    output wire [                `RDS_AXI_ADDR_W-1:0] rb_addr_o,
    output wire [                                3:0] rb_len_o,
    output wire [                   `RDS_QUEUE_W-1:0] rb_queue_o,
    output wire [                     `RDS_IDX_W-1:0] rb_seq_o,
    output wire                                       rw_valid_o,
    input  wire                                       rw_ready_i,
    output wire [                `RDS_AXI_DATA_W-1:0] rw_data_o,
    output wire [              `RDS_AXI_DATA_W/8-1:0] rw_strb_o,
    output wire                                       rw_last_o,
    input  wire                                       rr_valid_i,
    input  wire                                       rr_err_i,
    output wire                                       tb_idle_o
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer RW = `RDS_RING_W;
  localparam integer CW = `RDS_CMD_W;
  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer DW = `RDS_DIAG_W;
  localparam integer WIN_W = `RDS_TB_WIN * 8;

  wire [ARRAYS*CW-1:0] cmd;
  wire [ARRAYS*2-1:0] band;
  wire [ARRAYS*2-1:0] position;
  wire [ARRAYS*RW-1:0] ring_in;
  wire [RW-1:0] ring_out;
  wire [`RDS_EDGE_W-1:0] edge_bus;
  wire [`RDS_PRT_W-1:0] part;
  wire [ARRAYS-1:0] tbj_start;
  wire [ARRAYS-1:0] tbw_req;
  wire [ARRAYS*DW-1:0] tbw_d;
  wire tbj_dir;
  wire tbj_block;
  wire tbw_hold;

  // Chain switch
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
      .flush_o         (flush_o),
      .tbj_start_o     (tbj_start),
      .tbj_dir_i       ({other_tbj_dir_i, tbj_dir}),
      .tbj_block_i     ({other_tbj_block_i, tbj_block}),
      .tbw_req_o       (tbw_req),
      .tbw_d_o         (tbw_d),
      .tbw_hold_i      ({other_tbw_hold_i, tbw_hold}),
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
      .array_edge_i    ({ARRAYS{edge_bus}}),
      .array_part_i    ({ARRAYS{part}})
  );

  assign other_cmd_o = cmd[ARRAYS*CW-1:CW];
  assign other_ring_o = ring_in[ARRAYS*RW-1:RW];
  assign other_tbj_start_o = tbj_start[ARRAYS-1:1];
  assign other_tbw_req_o = tbw_req[ARRAYS-1:1];
  assign other_tbw_d_o = tbw_d[ARRAYS*DW-1:DW];

  // Tile zero: the array, its traceback store and the store's read window
  wire rd_valid;
  wire [AW-1:0] rd_addr0;
  wire [AW-1:0] rd_addr1;
  wire rd_two;
  wire [15:0] rd_base;
  wire tile_rt_valid;
  wire [WIN_W-1:0] tile_rt_bytes0;
  wire [WIN_W-1:0] tile_rt_bytes1;
  wire tile_idle;

  rds_tile u_tile (
      .clk        (clk),
      .rst_n      (rst_n),
      .band_i     (band[1:0]),
      .position_i (position[1:0]),
      .cmd_i      (cmd[CW-1:0]),
      .ring_i     (ring_in[RW-1:0]),
      .ring_o     (ring_out),
      .edge_o     (edge_bus),
      .part_o     (part),
      .dir_valid_o(dir_valid_o),
      .dir_d_o    (dir_d_o),
      .rd_valid_i (rd_valid),
      .rd_addr0_i (rd_addr0),
      .rd_addr1_i (rd_addr1),
      .rd_two_i   (rd_two),
      .rd_base_i  (rd_base),
      .rt_valid_o (tile_rt_valid),
      .rt_bytes0_o(tile_rt_bytes0),
      .rt_bytes1_o(tile_rt_bytes1),
      .idle_o     (tile_idle)
  );

  // Register the read windows, as the traceback unit does after its merge,
  // so that the engine paths are timed as they are in the whole block.
  reg rt_valid_reg;
  reg [WIN_W-1:0] rt_bytes0_reg;
  reg [WIN_W-1:0] rt_bytes1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_valid_reg  <= 1'b0;
      rt_bytes0_reg <= {WIN_W{1'b0}};
      rt_bytes1_reg <= {WIN_W{1'b0}};
    end else begin
      rt_valid_reg  <= tile_rt_valid;
      rt_bytes0_reg <= tile_rt_bytes0;
      rt_bytes1_reg <= tile_rt_bytes1;
    end
  end

  // Allocation unit and engine
  wire alloc_idle;
  wire engine_idle;
  wire walk_dir;
  wire [DW-1:0] walk_front;
  wire walk_active;
  wire retire;

  rds_tballoc u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbj_start_i  (tbj_start[0]),
      .tbj_dir_o    (tbj_dir),
      .tbj_block_o  (tbj_block),
      .tbw_req_i    (tbw_req[0]),
      .tbw_d_i      (tbw_d[DW-1:0]),
      .tbw_hold_o   (tbw_hold),
      .walk_dir_o   (walk_dir),
      .walk_front_i (walk_front),
      .walk_active_i(walk_active),
      .retire_i     (retire),
      .rd_issue_i   (rd_valid),
      .rd_return_i  (rt_valid_reg),
      .idle_o       (alloc_idle)
  );

  rds_tbeng u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid_i     (tb_job_valid_i),
      .job_ready_o     (tb_job_ready_o),
      .job_res_i       (tb_job_res_i),
      .job_ctx_i       (tb_job_ctx_i),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_res_o       (cpl_res_o),
      .cpl_ctx_o       (cpl_ctx_o),
      .cpl_op_count_o  (cpl_op_count_o),
      .cpl_first_o     (cpl_first_o),
      .cpl_start_i_o   (cpl_start_i_o),
      .cpl_start_j_o   (cpl_start_j_o),
      .cpl_tb_trap_o   (cpl_tb_trap_o),
      .squash_i        (squash_i),
      .squash_seq_i    (squash_seq_i),
      .walk_dir_i      (walk_dir),
      .walk_front_o    (walk_front),
      .walk_active_o   (walk_active),
      .retire_o        (retire),
      .commit_valid_o  (commit_valid_o),
      .commit_queue_o  (commit_queue_o),
      .commit_seq_o    (commit_seq_o),
      .commit_index_o  (commit_index_o),
      .commit_cause_o  (commit_cause_o),
      .commit_last_ok_o(commit_last_ok_o),
      .commit_last_d_o (commit_last_d_o),
      .commit_score_o  (commit_score_o),
      .rd_valid_o      (rd_valid),
      .rd_addr0_o      (rd_addr0),
      .rd_addr1_o      (rd_addr1),
      .rd_two_o        (rd_two),
      .rd_base_o       (rd_base),
      .rt_valid_i      (rt_valid_reg),
      .rt_bytes0_i     (rt_bytes0_reg),
      .rt_bytes1_i     (rt_bytes1_reg),
      .rb_valid_o      (rb_valid_o),
      .rb_ready_i      (rb_ready_i),
      .rb_addr_o       (rb_addr_o),
      .rb_len_o        (rb_len_o),
      .rb_queue_o      (rb_queue_o),
      .rb_seq_o        (rb_seq_o),
      .rw_valid_o      (rw_valid_o),
      .rw_ready_i      (rw_ready_i),
      .rw_data_o       (rw_data_o),
      .rw_strb_o       (rw_strb_o),
      .rw_last_o       (rw_last_o),
      .rr_valid_i      (rr_valid_i),
      .rr_err_i        (rr_err_i),
      .idle_o          (engine_idle)
  );

  assign tb_idle_o = tile_idle & alloc_idle & engine_idle & ~rt_valid_reg;

  // Other arrays' band and position have no load here
  wire unused = ^{band[ARRAYS*2-1:2], position[ARRAYS*2-1:2]};
endmodule
