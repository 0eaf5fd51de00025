// Traceback allocation and engines

`include "rds_defs.vh"

module rds_tb (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // Partition in force
    input  wire [                      `RDS_PART_W-1:0] part_i,
    // Read pairs to the stores of the tiles, and their windows
    output wire [                  `RDS_NUM_ARRAYS-1:0] rd_valid_o,
    output wire [   `RDS_NUM_ARRAYS*`RDS_TB_ADDR_W-1:0] rd_addr0_o,
    output wire [   `RDS_NUM_ARRAYS*`RDS_TB_ADDR_W-1:0] rd_addr1_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rd_two_o,
    output wire [               `RDS_NUM_ARRAYS*16-1:0] rd_base_o,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rt_valid_i,
    input  wire [    `RDS_NUM_ARRAYS*`RDS_TB_WIN*8-1:0] rt_bytes0_i,
    input  wire [    `RDS_NUM_ARRAYS*`RDS_TB_WIN*8-1:0] rt_bytes1_i,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] tile_idle_i,
    // Allocation, per group leader
    input  wire [                  `RDS_NUM_ARRAYS-1:0] tbj_start_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] tbj_dir_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] tbj_block_o,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] tbw_req_i,
    input  wire [      `RDS_NUM_ARRAYS*`RDS_DIAG_W-1:0] tbw_d_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] tbw_hold_o,
    // Completions from the feeder, per group leader
    input  wire [                  `RDS_NUM_ARRAYS-1:0] job_valid_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] job_ready_o,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_RES_W-1:0] job_res_i,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_CTX_W-1:0] job_ctx_i,
    // Completions to the result writer
    output wire [                  `RDS_NUM_ARRAYS-1:0] cpl_valid_o,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] cpl_ready_i,
    output wire [       `RDS_NUM_ARRAYS*`RDS_RES_W-1:0] cpl_res_o,
    output wire [       `RDS_NUM_ARRAYS*`RDS_CTX_W-1:0] cpl_ctx_o,
    output wire [               `RDS_NUM_ARRAYS*32-1:0] cpl_op_count_o,
    output wire [               `RDS_NUM_ARRAYS*32-1:0] cpl_first_o,
    output wire [               `RDS_NUM_ARRAYS*16-1:0] cpl_start_i_o,
    output wire [               `RDS_NUM_ARRAYS*16-1:0] cpl_start_j_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] cpl_tb_trap_o,
    // Squashes from the queue manager
    input  wire [                  `RDS_NUM_QUEUES-1:0] squash_i,
    input  wire [       `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    // Trap commits to the queue manager
    output wire [                  `RDS_NUM_ARRAYS-1:0] commit_valid_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] commit_queue_o,
    output wire [       `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] commit_seq_o,
    output wire [       `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] commit_index_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_CAUSE_W-1:0] commit_cause_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] commit_last_ok_o,
    output wire [      `RDS_NUM_ARRAYS*`RDS_DIAG_W-1:0] commit_last_d_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_SCORE_W-1:0] commit_score_o,
    // Record writes to the result writer
    output wire [                  `RDS_NUM_ARRAYS-1:0] rb_valid_o,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rb_ready_i,
    output wire [  `RDS_NUM_ARRAYS*`RDS_AXI_ADDR_W-1:0] rb_addr_o,
    output wire [                `RDS_NUM_ARRAYS*4-1:0] rb_len_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] rb_queue_o,
    output wire [       `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] rb_seq_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rw_valid_o,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rw_ready_i,
    output wire [  `RDS_NUM_ARRAYS*`RDS_AXI_DATA_W-1:0] rw_data_o,
    output wire [`RDS_NUM_ARRAYS*`RDS_AXI_DATA_W/8-1:0] rw_strb_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rw_last_o,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rr_valid_i,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rr_err_i,
    // Each array holds no traceback work
    output wire [                  `RDS_NUM_ARRAYS-1:0] idle_o
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer DW = `RDS_DIAG_W;
  localparam integer WIN_W = `RDS_TB_WIN * 8;
  localparam integer RES_W = `RDS_RES_W;
  localparam integer CTX_W = `RDS_CTX_W;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer CAUSE_W = `RDS_CAUSE_W;
  localparam integer SCORE_W = `RDS_SCORE_W;
  localparam integer ADDR_W = `RDS_AXI_ADDR_W;
  localparam integer DATA_W = `RDS_AXI_DATA_W;
  localparam integer STRB_W = `RDS_AXI_DATA_W / 8;
  localparam integer REQ_W = 2 * AW + 1 + 16;

  // Register the partition in force
  reg [`RDS_PART_W-1:0] part_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_reg <= `RDS_PART_4X64;
    end else begin
      part_reg <= part_i;
    end
  end

  // Find each array's leader
  wire join01 = part_reg[`RDS_PART_JOIN01];
  wire join23 = part_reg[`RDS_PART_JOIN23];
  wire joinall = part_reg[`RDS_PART_JOINALL];
  reg [ARRAYS*2-1:0] leader;
  integer a;
  always @(*) begin
    for (a = 0; a < ARRAYS; a = a + 1) begin
      if (joinall) begin
        leader[a*2+:2] = 2'd0;
      end else if (a < 2 ? join01 : join23) begin
        leader[a*2+:2] = {a[1], 1'b0};
      end else begin
        leader[a*2+:2] = a[1:0];
      end
    end
  end

  // Engine read requests and store returns
  wire [ARRAYS-1:0] eng_rd_valid;
  wire [ARRAYS*REQ_W-1:0] eng_rd_req;
  wire [ARRAYS-1:0] store_rt_valid = rt_valid_i;
  wire [ARRAYS*WIN_W-1:0] store_rt_bytes0 = rt_bytes0_i;
  wire [ARRAYS*WIN_W-1:0] store_rt_bytes1 = rt_bytes1_i;

  // Route each store the requests of its leader
  // Each tile registers its requests at its edge.
  reg [ARRAYS-1:0] req_valid;
  reg [ARRAYS*REQ_W-1:0] req;
  always @(*) begin
    for (a = 0; a < ARRAYS; a = a + 1) begin
      req_valid[a] = eng_rd_valid[leader[a*2+:2]];
      req[a*REQ_W+:REQ_W] = eng_rd_req[leader[a*2+:2]*REQ_W+:REQ_W];
    end
  end

  genvar g;
  generate
    for (g = 0; g < ARRAYS; g = g + 1) begin : g_request
      assign rd_valid_o[g] = req_valid[g];
      assign rd_addr0_o[g*AW+:AW] = req[g*REQ_W+:AW];
      assign rd_addr1_o[g*AW+:AW] = req[g*REQ_W+AW+:AW];
      assign rd_two_o[g] = req[g*REQ_W+2*AW];
      assign rd_base_o[g*16+:16] = req[g*REQ_W+2*AW+1+:16];
    end
  endgenerate

  // Merge the returns of each group for its leader
  reg [ARRAYS-1:0] rt_valid_reg;
  reg [ARRAYS*WIN_W-1:0] rt_bytes0_reg;
  reg [ARRAYS*WIN_W-1:0] rt_bytes1_reg;
  reg [ARRAYS-1:0] rt_valid_next;
  reg [ARRAYS*WIN_W-1:0] rt_bytes0_next;
  reg [ARRAYS*WIN_W-1:0] rt_bytes1_next;
  integer m;
  always @(*) begin
    rt_valid_next  = {ARRAYS{1'b0}};
    rt_bytes0_next = {(ARRAYS * WIN_W) {1'b0}};
    rt_bytes1_next = {(ARRAYS * WIN_W) {1'b0}};
    for (a = 0; a < ARRAYS; a = a + 1) begin
      for (m = 0; m < ARRAYS; m = m + 1) begin
        if (leader[m*2+:2] == a[1:0]) begin
          rt_valid_next[a] = rt_valid_next[a] | store_rt_valid[m];
          rt_bytes0_next[a*WIN_W+:WIN_W] = rt_bytes0_next[a*WIN_W+:WIN_W] |
              store_rt_bytes0[m*WIN_W+:WIN_W];
          rt_bytes1_next[a*WIN_W+:WIN_W] = rt_bytes1_next[a*WIN_W+:WIN_W] |
              store_rt_bytes1[m*WIN_W+:WIN_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_valid_reg  <= {ARRAYS{1'b0}};
      rt_bytes0_reg <= {(ARRAYS * WIN_W) {1'b0}};
      rt_bytes1_reg <= {(ARRAYS * WIN_W) {1'b0}};
    end else begin
      rt_valid_reg  <= rt_valid_next;
      rt_bytes0_reg <= rt_bytes0_next;
      rt_bytes1_reg <= rt_bytes1_next;
    end
  end

  // Build the allocation unit and engine of each array
  wire [ARRAYS-1:0] alloc_idle;
  wire [ARRAYS-1:0] engine_idle;

  generate
    for (g = 0; g < ARRAYS; g = g + 1) begin : g_arrays
      wire walk_dir;
      wire [DW-1:0] walk_front;
      wire walk_active;
      wire retire;
      wire [AW-1:0] rd_addr0;
      wire [AW-1:0] rd_addr1;
      wire rd_two;
      wire [15:0] rd_base;

      assign eng_rd_req[g*REQ_W+:REQ_W] = {rd_base, rd_two, rd_addr1, rd_addr0};

      rds_tballoc u_alloc (
          .clk          (clk),
          .rst_n        (rst_n),
          .tbj_start_i  (tbj_start_i[g]),
          .tbj_dir_o    (tbj_dir_o[g]),
          .tbj_block_o  (tbj_block_o[g]),
          .tbw_req_i    (tbw_req_i[g]),
          .tbw_d_i      (tbw_d_i[g*DW+:DW]),
          .tbw_hold_o   (tbw_hold_o[g]),
          .walk_dir_o   (walk_dir),
          .walk_front_i (walk_front),
          .walk_active_i(walk_active),
          .retire_i     (retire),
          .rd_issue_i   (eng_rd_valid[g]),
          .rd_return_i  (rt_valid_reg[g]),
          .idle_o       (alloc_idle[g])
      );

      rds_tbeng u_engine (
          .clk             (clk),
          .rst_n           (rst_n),
          .job_valid_i     (job_valid_i[g]),
          .job_ready_o     (job_ready_o[g]),
          .job_res_i       (job_res_i[g*RES_W+:RES_W]),
          .job_ctx_i       (job_ctx_i[g*CTX_W+:CTX_W]),
          .cpl_valid_o     (cpl_valid_o[g]),
          .cpl_ready_i     (cpl_ready_i[g]),
          .cpl_res_o       (cpl_res_o[g*RES_W+:RES_W]),
          .cpl_ctx_o       (cpl_ctx_o[g*CTX_W+:CTX_W]),
          .cpl_op_count_o  (cpl_op_count_o[g*32+:32]),
          .cpl_first_o     (cpl_first_o[g*32+:32]),
          .cpl_start_i_o   (cpl_start_i_o[g*16+:16]),
          .cpl_start_j_o   (cpl_start_j_o[g*16+:16]),
          .cpl_tb_trap_o   (cpl_tb_trap_o[g]),
          .squash_i        (squash_i),
          .squash_seq_i    (squash_seq_i),
          .walk_dir_i      (walk_dir),
          .walk_front_o    (walk_front),
          .walk_active_o   (walk_active),
          .retire_o        (retire),
          .commit_valid_o  (commit_valid_o[g]),
          .commit_queue_o  (commit_queue_o[g*QW+:QW]),
          .commit_seq_o    (commit_seq_o[g*IDX_W+:IDX_W]),
          .commit_index_o  (commit_index_o[g*IDX_W+:IDX_W]),
          .commit_cause_o  (commit_cause_o[g*CAUSE_W+:CAUSE_W]),
          .commit_last_ok_o(commit_last_ok_o[g]),
          .commit_last_d_o (commit_last_d_o[g*DW+:DW]),
          .commit_score_o  (commit_score_o[g*SCORE_W+:SCORE_W]),
          .rd_valid_o      (eng_rd_valid[g]),
          .rd_addr0_o      (rd_addr0),
          .rd_addr1_o      (rd_addr1),
          .rd_two_o        (rd_two),
          .rd_base_o       (rd_base),
          .rt_valid_i      (rt_valid_reg[g]),
          .rt_bytes0_i     (rt_bytes0_reg[g*WIN_W+:WIN_W]),
          .rt_bytes1_i     (rt_bytes1_reg[g*WIN_W+:WIN_W]),
          .rb_valid_o      (rb_valid_o[g]),
          .rb_ready_i      (rb_ready_i[g]),
          .rb_addr_o       (rb_addr_o[g*ADDR_W+:ADDR_W]),
          .rb_len_o        (rb_len_o[g*4+:4]),
          .rb_queue_o      (rb_queue_o[g*QW+:QW]),
          .rb_seq_o        (rb_seq_o[g*IDX_W+:IDX_W]),
          .rw_valid_o      (rw_valid_o[g]),
          .rw_ready_i      (rw_ready_i[g]),
          .rw_data_o       (rw_data_o[g*DATA_W+:DATA_W]),
          .rw_strb_o       (rw_strb_o[g*STRB_W+:STRB_W]),
          .rw_last_o       (rw_last_o[g]),
          .rr_valid_i      (rr_valid_i[g]),
          .rr_err_i        (rr_err_i[g]),
          .idle_o          (engine_idle[g])
      );
    end
  endgenerate

  // Report each array idle once its store, region and engine are empty
  // The tile's idle covers its store and its request register.
  assign idle_o = tile_idle_i & alloc_idle & engine_idle & ~rt_valid_reg;

endmodule
