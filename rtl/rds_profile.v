// Scoring profile unit

`include "rds_defs.vh"

module rds_profile #(
    parameter RELEASES = 1
) (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire                        cfg_wr_valid_i,
    output wire                        cfg_wr_ready_o,
    input  wire [`RDS_AXIL_ADDR_W-1:0] cfg_addr_i,
    input  wire [`RDS_AXIL_DATA_W-1:0] cfg_wdata_i,
    input  wire                        cfg_rd_valid_i,
    input  wire [`RDS_AXIL_ADDR_W-1:0] cfg_rd_addr_i,
    output wire                        cfg_rd_ready_o,
    output wire [`RDS_AXIL_DATA_W-1:0] cfg_rdata_o,
    output wire                        pub_reject_o,

    // Acquire at dispatch
    input  wire [             `RDS_NUM_ARRAYS-1:0] acq_valid_i,
    input  wire [  `RDS_NUM_ARRAYS*`RDS_SET_W-1:0] acq_set_i,
    output wire [             `RDS_NUM_ARRAYS-1:0] acq_grant_o,
    output wire [             `RDS_NUM_ARRAYS-1:0] acq_unpub_o,
    output wire [`RDS_NUM_ARRAYS*4*`RDS_GAP_W-1:0] acq_gaps_o,

    // Release at completion or squash
    input wire [           RELEASES-1:0] rel_valid_i,
    input wire [RELEASES*`RDS_SET_W-1:0] rel_set_i,

    // Row reads, one port a leader
    input  wire [                `RDS_NUM_ARRAYS-1:0] rd_en_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_SET_W-1:0] rd_set_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_SYM_W-1:0] rd_sym_i,
    output wire [`RDS_NUM_ARRAYS*`RDS_PROF_ROW_W-1:0] rd_row_o
);

  localparam SETS = `RDS_NUM_SETS;
  localparam SET_W = `RDS_SET_W;
  localparam LEADERS = `RDS_NUM_ARRAYS;
  localparam COUNT_W = `RDS_SET_COUNT_W;
  localparam GAPS_W = 4 * `RDS_GAP_W;
  localparam ROWS = `RDS_ALPHA;
  localparam ROW_W = `RDS_SYM_W;
  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam ENTRY_W = `RDS_SUB_W;
  localparam WORD_W = 4 * ENTRY_W;
  localparam STORE_DEPTH = SETS * ROWS;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam DELTA_W = 5;
  localparam [DELTA_W-1:0] DELTA_ONE = 1;

  // Register decode
  localparam [5:0] MATRIX_PAGE = 6'b010000;
  localparam [13:0] GAPS_WORD = 14'h1100;
  localparam [13:0] PUBLISH_WORD = 14'h1101;
  localparam [10:0] STATUS_BLOCK = 11'h221;

  // Read data source
  localparam [1:0] READ_ZERO = 2'd0;
  localparam [1:0] READ_HELD = 2'd1;
  localparam [1:0] READ_MATRIX = 2'd2;
  localparam [1:0] READ_BYPASS = 2'd3;

  integer a;
  integer s;
  integer j;
  genvar g;
  genvar b;

  // Set state
  reg [SETS-1:0] valid_reg;
  reg [SETS-1:0] valid_next;
  reg [SETS*COUNT_W-1:0] count_reg;
  reg [SETS*COUNT_W-1:0] count_next;
  reg [SETS*GAPS_W-1:0] gaps_reg;
  reg [SETS*GAPS_W-1:0] gaps_next;

  // Staging gaps and publish state
  reg [GAPS_W-1:0] stage_gaps_reg;
  reg [GAPS_W-1:0] stage_gaps_next;
  reg [SET_W-1:0] pub_set_reg;
  reg [SET_W-1:0] pub_set_next;
  reg pub_rejected_reg;
  reg pub_rejected_next;
  reg pub_reject;

  // Copy engine
  reg busy_reg;
  reg busy_next;
  reg [SETS-1:0] copying_reg;
  reg [SETS-1:0] copying_next;
  reg [SET_W-1:0] copy_set_reg;
  reg [SET_W-1:0] copy_set_next;
  reg [ROW_W-1:0] copy_row_reg;
  reg [ROW_W-1:0] copy_row_next;
  reg copy_reading_reg;
  reg copy_reading_next;
  reg copy_write_reg;
  reg copy_write_next;
  reg [ROW_W-1:0] copy_wrow_reg;
  reg [ROW_W-1:0] copy_wrow_next;

  // Staging matrix write, one cycle after acceptance
  reg stage_we_reg;
  reg stage_we_next;
  reg [BANK_W-1:0] stage_bank_reg;
  reg [BANK_W-1:0] stage_bank_next;
  reg [ROW_W-1:0] stage_row_reg;
  reg [ROW_W-1:0] stage_row_next;
  reg [WORD_W-1:0] stage_word_reg;
  reg [WORD_W-1:0] stage_word_next;

  // Register read
  reg [1:0] read_src_reg;
  reg [1:0] read_src_next;
  reg [`RDS_AXIL_DATA_W-1:0] read_held_reg;
  reg [`RDS_AXIL_DATA_W-1:0] read_held_next;
  reg [BANK_W-1:0] read_bank_reg;
  reg [BANK_W-1:0] read_bank_next;

  // Work signals
  reg wr_stage_range;
  reg wr_accept;
  reg wr_matrix;
  reg wr_gaps;
  reg wr_publish;
  reg [SET_W-1:0] wr_set;
  reg pub_conflict;
  reg [WORD_W-1:0] wr_word;
  reg rd_matrix;
  reg rd_gaps;
  reg rd_publish;
  reg rd_status;
  reg [SET_W-1:0] rd_status_set;
  reg [LEADERS-1:0] grant;
  reg [LEADERS-1:0] unpub;
  reg [LEADERS*GAPS_W-1:0] grant_gaps;
  reg [SET_W-1:0] acq_set;
  reg [SET_W-1:0] rel_set;
  reg [SETS-1:0] grantable;
  reg [DELTA_W-1:0] delta;
  reg [BANKS-1:0] read_a_en;
  reg copy_read;

  wire [BANKS*WORD_W-1:0] bank_a_rdata;
  wire [BANKS*WORD_W-1:0] bank_b_rdata;
  wire [`RDS_PROF_ROW_W-1:0] copy_row_data = bank_b_rdata;
  wire [WORD_W-1:0] read_word = bank_a_rdata[read_bank_reg*WORD_W+:WORD_W];
  reg [WORD_W-1:0] read_word_sel;
  reg [`RDS_AXIL_DATA_W-1:0] rdata;

  always @(*) begin
    valid_next = valid_reg;
    count_next = count_reg;
    gaps_next = gaps_reg;
    stage_gaps_next = stage_gaps_reg;
    pub_set_next = pub_set_reg;
    pub_rejected_next = pub_rejected_reg;
    pub_reject = 1'b0;
    busy_next = busy_reg;
    copying_next = copying_reg;
    copy_set_next = copy_set_reg;
    copy_row_next = copy_row_reg;
    copy_reading_next = copy_reading_reg;
    copy_write_next = 1'b0;
    copy_wrow_next = copy_wrow_reg;
    stage_we_next = 1'b0;
    stage_bank_next = stage_bank_reg;
    stage_row_next = stage_row_reg;
    stage_word_next = stage_word_reg;
    read_src_next = read_src_reg;
    read_held_next = read_held_reg;
    read_bank_next = read_bank_reg;
    grant = {LEADERS{1'b0}};
    unpub = {LEADERS{1'b0}};
    grant_gaps = {(LEADERS * GAPS_W) {1'b0}};
    read_a_en = {BANKS{1'b0}};
    copy_read = 1'b0;
    pub_conflict = 1'b0;

    // Decode the write
    wr_stage_range = (cfg_addr_i[15:10] == MATRIX_PAGE) || (cfg_addr_i[15:2] == GAPS_WORD);
    wr_accept = cfg_wr_valid_i && !(busy_reg && wr_stage_range);
    wr_matrix = wr_accept && (cfg_addr_i[15:10] == MATRIX_PAGE);
    wr_gaps = wr_accept && (cfg_addr_i[15:2] == GAPS_WORD);
    wr_publish = wr_accept && (cfg_addr_i[15:2] == PUBLISH_WORD);
    wr_set = cfg_wdata_i[`RDS_PUBLISH_SET];
    for (j = 0; j < 4; j = j + 1) begin
      wr_word[j*ENTRY_W+:ENTRY_W] = cfg_wdata_i[j*8+:ENTRY_W];
    end

    // Find the sets that can be granted
    // A set stops granting four short of the top of its count, so that four
    // acquires in one cycle cannot wrap it.
    for (s = 0; s < SETS; s = s + 1) begin
      grantable[s] = valid_reg[s] && !copying_reg[s] && !(&count_reg[s*COUNT_W+2+:COUNT_W-2]);
    end

    // Acquire, all leaders in the same cycle
    for (a = 0; a < LEADERS; a = a + 1) begin
      acq_set = acq_set_i[a*SET_W+:SET_W];
      unpub[a] = acq_valid_i[a] && !valid_reg[acq_set];
      grant[a] = acq_valid_i[a] && grantable[acq_set];
      grant_gaps[a*GAPS_W+:GAPS_W] = gaps_reg[acq_set*GAPS_W+:GAPS_W];
      if (grant[a] && acq_set == wr_set) begin
        pub_conflict = 1'b1;
      end
    end

    // Count acquires up and releases down
    for (s = 0; s < SETS; s = s + 1) begin
      delta = {DELTA_W{1'b0}};
      for (a = 0; a < LEADERS; a = a + 1) begin
        if (grant[a] && acq_set_i[a*SET_W+:SET_W] == s[SET_W-1:0]) begin
          delta = delta + DELTA_ONE;
        end
      end
      for (a = 0; a < RELEASES; a = a + 1) begin
        rel_set = rel_set_i[a*SET_W+:SET_W];
        if (rel_valid_i[a] && rel_set == s[SET_W-1:0]) begin
          delta = delta - DELTA_ONE;
        end
      end
      count_next[s*COUNT_W+:COUNT_W] = count_reg[s*COUNT_W+:COUNT_W] +
          {{(COUNT_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
    end

    // Stage the matrix word and the gaps
    // The matrix word is written a cycle late. A read in the same cycle then
    // returns the old word, and a read in the next cycle takes the new one
    // from the bypass, because the RAM gives no data on a read of the word
    // being written.
    if (wr_matrix) begin
      stage_we_next   = 1'b1;
      stage_bank_next = cfg_addr_i[4:2];
      stage_row_next  = cfg_addr_i[9:5];
      stage_word_next = wr_word;
    end
    if (wr_gaps) begin
      stage_gaps_next = {
        cfg_wdata_i[`RDS_GAPS_E2],
        cfg_wdata_i[`RDS_GAPS_Q2],
        cfg_wdata_i[`RDS_GAPS_E1],
        cfg_wdata_i[`RDS_GAPS_Q1]
      };
    end

    // Accept or reject a publish
    // The count seen is the one before this cycle's release.
    if (wr_publish) begin
      pub_set_next = wr_set;
      if (!busy_reg && count_reg[wr_set*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}} && !pub_conflict) begin
        pub_rejected_next = 1'b0;
        valid_next[wr_set] = 1'b1;
        gaps_next[wr_set*GAPS_W+:GAPS_W] = stage_gaps_reg;
        busy_next = 1'b1;
        copy_set_next = wr_set;
        copying_next[wr_set] = 1'b1;
        copy_row_next = {ROW_W{1'b0}};
        copy_reading_next = 1'b1;
      end else begin
        pub_rejected_next = 1'b1;
        pub_reject = 1'b1;
      end
    end

    // Copy one row a cycle from the staging
    if (busy_reg && copy_reading_reg) begin
      copy_read = 1'b1;
      copy_write_next = 1'b1;
      copy_wrow_next = copy_row_reg;
      copy_row_next = copy_row_reg + 5'd1;
      if (copy_row_reg == LAST_ROW) begin
        copy_reading_next = 1'b0;
      end
    end
    if (copy_write_reg && copy_wrow_reg == LAST_ROW) begin
      busy_next = 1'b0;
      copying_next = {SETS{1'b0}};
    end

    // Decode the read and hold what it returns
    rd_matrix = cfg_rd_addr_i[15:10] == MATRIX_PAGE;
    rd_gaps = cfg_rd_addr_i[15:2] == GAPS_WORD;
    rd_publish = cfg_rd_addr_i[15:2] == PUBLISH_WORD;
    rd_status = cfg_rd_addr_i[15:5] == STATUS_BLOCK;
    rd_status_set = cfg_rd_addr_i[4:2];
    if (cfg_rd_valid_i) begin
      read_src_next  = READ_HELD;
      read_held_next = {`RDS_AXIL_DATA_W{1'b0}};
      read_bank_next = cfg_rd_addr_i[4:2];
      if (rd_matrix) begin
        read_src_next = READ_MATRIX;
        read_a_en[cfg_rd_addr_i[4:2]] = 1'b1;
        if (stage_we_reg && stage_bank_reg == cfg_rd_addr_i[4:2] && stage_row_reg == cfg_rd_addr_i[9:5]) begin
          read_src_next = READ_BYPASS;
        end
      end else if (rd_gaps) begin
        read_held_next[`RDS_GAPS_Q1] = stage_gaps_reg[0*`RDS_GAP_W+:`RDS_GAP_W];
        read_held_next[`RDS_GAPS_E1] = stage_gaps_reg[1*`RDS_GAP_W+:`RDS_GAP_W];
        read_held_next[`RDS_GAPS_Q2] = stage_gaps_reg[2*`RDS_GAP_W+:`RDS_GAP_W];
        read_held_next[`RDS_GAPS_E2] = stage_gaps_reg[3*`RDS_GAP_W+:`RDS_GAP_W];
      end else if (rd_publish) begin
        read_held_next[`RDS_PUBLISH_SET] = pub_set_reg;
        read_held_next[`RDS_PUBLISH_REJECTED] = pub_rejected_reg;
        read_held_next[`RDS_PUBLISH_BUSY] = busy_reg;
      end else if (rd_status) begin
        read_held_next[`RDS_SET_STATUS_COUNT] = count_reg[rd_status_set*COUNT_W+:COUNT_W];
        read_held_next[`RDS_SET_STATUS_VALID] = valid_reg[rd_status_set];
        read_held_next[`RDS_SET_STATUS_BUSY]  = copying_reg[rd_status_set];
      end
    end
    if (read_src_next == READ_BYPASS) begin
      read_held_next[WORD_W-1:0] = stage_word_reg;
    end

    // Sign-extend each entry into its byte
    read_word_sel = (read_src_reg == READ_BYPASS) ? read_held_reg[WORD_W-1:0] : read_word;
    for (j = 0; j < 4; j = j + 1) begin
      rdata[j*8+:8] = {read_word_sel[j*ENTRY_W+ENTRY_W-1], read_word_sel[j*ENTRY_W+:ENTRY_W]};
    end
    if (read_src_reg == READ_HELD) begin
      rdata = read_held_reg;
    end else if (read_src_reg == READ_ZERO) begin
      rdata = {`RDS_AXIL_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SETS{1'b0}};
      count_reg <= {(SETS * COUNT_W) {1'b0}};
      gaps_reg <= {(SETS * GAPS_W) {1'b0}};
      stage_gaps_reg <= {GAPS_W{1'b0}};
      pub_set_reg <= {SET_W{1'b0}};
      pub_rejected_reg <= 1'b0;
      busy_reg <= 1'b0;
      copying_reg <= {SETS{1'b0}};
      copy_set_reg <= {SET_W{1'b0}};
      copy_row_reg <= {ROW_W{1'b0}};
      copy_reading_reg <= 1'b0;
      copy_write_reg <= 1'b0;
      copy_wrow_reg <= {ROW_W{1'b0}};
      stage_we_reg <= 1'b0;
      stage_bank_reg <= {BANK_W{1'b0}};
      stage_row_reg <= {ROW_W{1'b0}};
      read_src_reg <= READ_ZERO;
      read_bank_reg <= {BANK_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      count_reg <= count_next;
      gaps_reg <= gaps_next;
      stage_gaps_reg <= stage_gaps_next;
      pub_set_reg <= pub_set_next;
      pub_rejected_reg <= pub_rejected_next;
      busy_reg <= busy_next;
      copying_reg <= copying_next;
      copy_set_reg <= copy_set_next;
      copy_row_reg <= copy_row_next;
      copy_reading_reg <= copy_reading_next;
      copy_write_reg <= copy_write_next;
      copy_wrow_reg <= copy_wrow_next;
      stage_we_reg <= stage_we_next;
      stage_bank_reg <= stage_bank_next;
      stage_row_reg <= stage_row_next;
      read_src_reg <= read_src_next;
      read_bank_reg <= read_bank_next;
    end
  end

  // Data registers need no reset
  always @(posedge clk) begin
    stage_word_reg <= stage_word_next;
    read_held_reg  <= read_held_next;
  end

  // Staging matrix, one bank for each group of four entries
  // Bank copy A serves register reads and copy B serves the publish copy, so
  // that a register read never stalls a copy.
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      rds_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(ROWS)
      ) u_stage_a (
          .clk  (clk),
          .we   (stage_we_reg && stage_bank_reg == b),
          .waddr(stage_row_reg),
          .wdata(stage_word_reg),
          .re   (read_a_en[b]),
          .raddr(cfg_rd_addr_i[9:5]),
          .rdata(bank_a_rdata[b*WORD_W+:WORD_W])
      );
      rds_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(ROWS)
      ) u_stage_b (
          .clk  (clk),
          .we   (stage_we_reg && stage_bank_reg == b),
          .waddr(stage_row_reg),
          .wdata(stage_word_reg),
          .re   (copy_read),
          .raddr(copy_row_reg),
          .rdata(bank_b_rdata[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Parameter sets, one copy a leader so that a publish never blocks a read
  generate
    for (g = 0; g < LEADERS; g = g + 1) begin : g_leader
      rds_ram_1r1w #(
          .WIDTH(`RDS_PROF_ROW_W),
          .DEPTH(STORE_DEPTH)
      ) u_store (
          .clk  (clk),
          .we   (copy_write_reg),
          .waddr({copy_set_reg, copy_wrow_reg}),
          .wdata(copy_row_data),
          .re   (rd_en_i[g]),
          .raddr({rd_set_i[g*SET_W+:SET_W], rd_sym_i[g*ROW_W+:ROW_W]}),
          .rdata(rd_row_o[g*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W])
      );
    end
  endgenerate

  assign cfg_wr_ready_o = !(busy_reg && wr_stage_range);
  assign cfg_rd_ready_o = 1'b1;
  assign cfg_rdata_o = rdata;
  assign pub_reject_o = pub_reject;
  assign acq_grant_o = grant;
  assign acq_unpub_o = unpub;
  assign acq_gaps_o = grant_gaps;

  // The low address bits select bytes, which the register port ignores
  wire unused_addr = ^{cfg_addr_i[1:0], cfg_rd_addr_i[1:0]};

endmodule
