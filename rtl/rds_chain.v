// Chain and partition switch

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_chain (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                    `RDS_PART_W-1:0] part_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] lead_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] idle_o,
    // group leader streams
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
    // traceback allocation
    output wire [                `RDS_NUM_ARRAYS-1:0] tbj_start_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] tbj_dir_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] tbj_block_i,
    output wire [                `RDS_NUM_ARRAYS-1:0] tbw_req_o,
    output wire [    `RDS_NUM_ARRAYS*`RDS_DIAG_W-1:0] tbw_d_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] tbw_hold_i,
    // maximum units
    output wire [                `RDS_NUM_ARRAYS-1:0] ads_valid_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_ADS_W-1:0] ads_o,
    output wire [                `RDS_NUM_ARRAYS-1:0] job_start_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_JOB_W-1:0] maxz_job_o,
    input  wire [                `RDS_NUM_ARRAYS-1:0] term_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_valid_i,
    input  wire [                `RDS_NUM_ARRAYS-1:0] res_done_i,
    // arrays
    output wire [     `RDS_NUM_ARRAYS*`RDS_CMD_W-1:0] array_cmd_o,
    output wire [              `RDS_NUM_ARRAYS*2-1:0] array_band_o,
    output wire [              `RDS_NUM_ARRAYS*2-1:0] array_position_o,
    input  wire [    `RDS_NUM_ARRAYS*`RDS_RING_W-1:0] array_ring_i,
    output wire [    `RDS_NUM_ARRAYS*`RDS_RING_W-1:0] array_ring_o,
    input  wire [    `RDS_NUM_ARRAYS*`RDS_EDGE_W-1:0] array_edge_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_PRT_W-1:0] array_part_i
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer RW = `RDS_RING_W;
  localparam integer CW = `RDS_CMD_W;
  localparam integer JW = `RDS_JOB_W;

  // Hold the partition
  reg [`RDS_PART_W-1:0] part_reg;
  always @(posedge clk) begin
    if (!rst_n) part_reg <= {`RDS_PART_W{1'b0}};
    else part_reg <= part_i;
  end

  wire join_all = part_reg[`RDS_PART_JOINALL];
  wire join01 = part_reg[`RDS_PART_JOIN01] || join_all;
  wire join23 = part_reg[`RDS_PART_JOIN23] || join_all;

  // Leaders and their widths
  wire [ARRAYS-1:0] lead = {!join23, !join_all, !join01, 1'b1};
  wire [1:0] band0 = join_all ? `RDS_BAND_256 : (join01 ? `RDS_BAND_128 : `RDS_BAND_64);
  wire [1:0] band2 = join23 ? `RDS_BAND_128 : `RDS_BAND_64;
  wire [2*ARRAYS-1:0] lead_band = {`RDS_BAND_64, band2, `RDS_BAND_64, band0};

  // Members of each leader's group
  wire [3:0] member0 = {join_all, join_all, join01, 1'b1};
  wire [3:0] member1 = 4'b0010;
  wire [3:0] member2 = {join23, 3'b100};
  wire [3:0] member3 = 4'b1000;
  wire [4*ARRAYS-1:0] member = {member3, member2, member1, member0};

  // Sequencers
  // Leader 0 can lead all four arrays and leader 2 two, so they keep that
  // many copies of their command.
  localparam integer COPIES = 8;
  wire [COPIES*CW-1:0] seq_cmd;
  wire [ARRAYS*4*`RDS_COORD_W-1:0] seq_size_store;
  wire [ARRAYS-1:0] seq_idle;
  wire [ARRAYS-1:0] steer_valid;
  wire [ARRAYS*2-1:0] steer_jid;
  wire [ARRAYS*4-1:0] steer_slot;
  wire [ARRAYS-1:0] steer_both;
  wire [ARRAYS-1:0] steer_gt;
  wire [ARRAYS-1:0] steer_lt;

  genvar s;
  generate
    for (s = 0; s < ARRAYS; s = s + 1) begin : g_leader
      localparam integer SEQ_COPIES = (s == 0) ? 4 : ((s == 2) ? 2 : 1);
      localparam integer FIRST_COPY = (s == 0) ? 0 : ((s == 1) ? 4 : ((s == 2) ? 5 : 7));

      rds_seq #(
          .COPIES(SEQ_COPIES)
      ) u_seq (
          .clk          (clk),
          .rst_n        (rst_n),
          .lead_i       (lead[s]),
          .band_i       (lead_band[2*s+:2]),
          .job_valid_i  (job_valid_i[s]),
          .job_ready_o  (job_ready_o[s]),
          .job_i        (job_i[s*JW+:JW]),
          .q_valid_i    (q_valid_i[s]),
          .q_ready_o    (q_ready_o[s]),
          .q_prow_i     (q_prow_i[s*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W]),
          .q_bad_i      (q_bad_i[s]),
          .t_valid_i    (t_valid_i[s]),
          .t_ready_o    (t_ready_o[s]),
          .t_sym_i      (t_sym_i[s*`RDS_SYM_W+:`RDS_SYM_W]),
          .t_bad_i      (t_bad_i[s]),
          .steer_valid_i(steer_valid[s]),
          .steer_jid_i  (steer_jid[2*s+:2]),
          .steer_slot_i (steer_slot[4*s+:4]),
          .steer_both_i (steer_both[s]),
          .steer_gt_i   (steer_gt[s]),
          .steer_lt_i   (steer_lt[s]),
          .term_i       (term_i[s]),
          .res_wait_i   (res_valid_i[s]),
          .res_done_i   (res_done_i[s]),
          .abort_i      (abort_i[s]),
          .tbj_dir_i    (tbj_dir_i[s]),
          .tbj_block_i  (tbj_block_i[s]),
          .tbw_hold_i   (tbw_hold_i[s]),
          .job_start_o  (job_start_o[s]),
          .tbj_start_o  (tbj_start_o[s]),
          .tbw_req_o    (tbw_req_o[s]),
          .tbw_d_o      (tbw_d_o[s*`RDS_DIAG_W+:`RDS_DIAG_W]),
          .flush_o      (flush_o[s]),
          .cmd_o        (seq_cmd[FIRST_COPY*CW+:SEQ_COPIES*CW]),
          .size_store_o (seq_size_store[s*4*`RDS_COORD_W+:4*`RDS_COORD_W]),
          .idle_o       (seq_idle[s])
      );

      rds_merge #(
          .LEADER(s)
      ) u_merge (
          .clk          (clk),
          .rst_n        (rst_n),
          .lead_i       (lead[s]),
          .member_i     (member[4*s+:4]),
          .part_i       (array_part_i),
          .edge_i       (array_edge_i),
          .size_store_i (seq_size_store[s*4*`RDS_COORD_W+:4*`RDS_COORD_W]),
          .steer_valid_o(steer_valid[s]),
          .steer_jid_o  (steer_jid[2*s+:2]),
          .steer_slot_o (steer_slot[4*s+:4]),
          .steer_both_o (steer_both[s]),
          .steer_gt_o   (steer_gt[s]),
          .steer_lt_o   (steer_lt[s]),
          .ads_valid_o  (ads_valid_o[s]),
          .ads_o        (ads_o[s*`RDS_ADS_W+:`RDS_ADS_W])
      );
    end
  endgenerate

  // Tell the maximum unit of each accepted job
  assign maxz_job_o = job_i;

  // Broadcast each leader's command to its group, one copy for each array
  wire [CW-1:0] cmd0_to0 = seq_cmd[0*CW+:CW];
  wire [CW-1:0] cmd0_to1 = seq_cmd[1*CW+:CW];
  wire [CW-1:0] cmd0_to2 = seq_cmd[2*CW+:CW];
  wire [CW-1:0] cmd0_to3 = seq_cmd[3*CW+:CW];
  wire [CW-1:0] cmd1_to1 = seq_cmd[4*CW+:CW];
  wire [CW-1:0] cmd2_to2 = seq_cmd[5*CW+:CW];
  wire [CW-1:0] cmd2_to3 = seq_cmd[6*CW+:CW];
  wire [CW-1:0] cmd3_to3 = seq_cmd[7*CW+:CW];
  assign array_cmd_o[0*CW+:CW] = cmd0_to0;
  assign array_cmd_o[1*CW+:CW] = join01 ? cmd0_to1 : cmd1_to1;
  assign array_cmd_o[2*CW+:CW] = join_all ? cmd0_to2 : cmd2_to2;
  assign array_cmd_o[3*CW+:CW] = join_all ? cmd0_to3 : (join23 ? cmd2_to3 : cmd3_to3);

  // Width and position of each array in its group
  // They are registered from the incoming partition, in step with part_reg,
  // with one register for each array. The copies carry keep, so that
  // synthesis does not join those of arrays 2 and 3.
  wire next_all = part_i[`RDS_PART_JOINALL];
  wire next01 = part_i[`RDS_PART_JOIN01] || next_all;
  wire next23 = part_i[`RDS_PART_JOIN23] || next_all;
  wire [1:0] next_band0 = next_all ? `RDS_BAND_256 : (next01 ? `RDS_BAND_128 : `RDS_BAND_64);
  wire [1:0] next_band2 = next23 ? `RDS_BAND_128 : `RDS_BAND_64;
  wire [1:0] next_band01 = next01 ? next_band0 : `RDS_BAND_64;
  wire [1:0] next_band23 = next_all ? `RDS_BAND_256 : next_band2;
  wire [2*ARRAYS-1:0] band_next = {next_band23, next_band23, next_band01, next_band0};
  wire [2*ARRAYS-1:0] position_next = {
    next_all ? 2'd3 : {1'b0, next23}, next_all ? 2'd2 : 2'd0, {1'b0, next01}, 2'd0
  };

  (* keep *) reg [2*ARRAYS-1:0] band_reg;
  (* keep *) reg [2*ARRAYS-1:0] position_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      band_reg <= {ARRAYS{`RDS_BAND_64}};
      position_reg <= {(2 * ARRAYS) {1'b0}};
    end else begin
      band_reg <= band_next;
      position_reg <= position_next;
    end
  end

  assign array_band_o = band_reg;
  assign array_position_o = position_reg;

  // Close the rings. The links carry no register, because the lanes and scores
  // must reach the next array's first PE in the same cycle as within an array.
  wire [RW-1:0] ring0 = array_ring_i[0*RW+:RW];
  wire [RW-1:0] ring1 = array_ring_i[1*RW+:RW];
  wire [RW-1:0] ring2 = array_ring_i[2*RW+:RW];
  wire [RW-1:0] ring3 = array_ring_i[3*RW+:RW];
  assign array_ring_o[0*RW+:RW] = join_all ? ring3 : (join01 ? ring1 : ring0);
  assign array_ring_o[1*RW+:RW] = join01 ? ring0 : ring1;
  assign array_ring_o[2*RW+:RW] = join_all ? ring1 : (join23 ? ring3 : ring2);
  assign array_ring_o[3*RW+:RW] = join23 ? ring2 : ring3;

  // Report idle groups
  wire idle0 = seq_idle[0];
  wire idle1 = join01 ? seq_idle[0] : seq_idle[1];
  wire idle2 = join_all ? seq_idle[0] : seq_idle[2];
  wire idle3 = join_all ? seq_idle[0] : (join23 ? seq_idle[2] : seq_idle[3]);
  assign idle_o = {idle3, idle2, idle1, idle0};
  assign lead_o = lead;

endmodule
