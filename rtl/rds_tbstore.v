// Traceback store of one array

`include "rds_defs.vh"

module rds_tbstore (
    input  wire                      clk,
    input  wire                      rst_n,
    // Place of the array in its group
    input  wire [               1:0] band_i,
    input  wire [               1:0] pos_i,
    // Row writes from the array
    input  wire                      wr_en_i,
    input  wire [`RDS_TB_ADDR_W-1:0] wr_addr_i,
    input  wire [             511:0] wr_bytes_i,
    // Read pairs from the group leader's engine
    input  wire                      rd_valid_i,
    input  wire [`RDS_TB_ADDR_W-1:0] rd_addr0_i,
    input  wire [`RDS_TB_ADDR_W-1:0] rd_addr1_i,
    input  wire                      rd_two_i,
    input  wire [              15:0] rd_base_i,
    // Windows returned in request order
    output wire                      rt_valid_o,
    output wire [ `RDS_TB_WIN*8-1:0] rt_bytes0_o,
    output wire [ `RDS_TB_WIN*8-1:0] rt_bytes1_o,
    output wire                      idle_o,
    output wire                      idle_next_o
);

  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer ROW_W = 512;
  localparam integer WIN = `RDS_TB_WIN;
  localparam integer WIN_W = WIN * 8;
  localparam integer BASE_W = 8;

  // Banks by address parity, each cut into groups of one macro depth
  localparam integer BANK_DEPTH = `RDS_TB_DEPTH / 2;
  localparam integer MACRO_DEPTH = 256;
  localparam integer GROUP_DEPTH = (BANK_DEPTH < MACRO_DEPTH) ? BANK_DEPTH : MACRO_DEPTH;
  localparam integer WORD_W = $clog2(GROUP_DEPTH);
  localparam integer GROUP_W = AW - 1 - WORD_W;
  localparam integer GROUPS = 1 << GROUP_W;
  localparam integer SEL_W = (GROUP_W > 0) ? GROUP_W : 1;

  // Read queue
  localparam integer QUEUE_DEPTH = `RDS_TB_RD_CREDITS;
  localparam integer SLOT_W = $clog2(QUEUE_DEPTH);
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer ENTRY_W = 2 * AW + 1 + BASE_W;
  localparam integer ENTRY_ADDR0 = 0;
  localparam integer ENTRY_ADDR1 = ENTRY_ADDR0 + AW;
  localparam integer ENTRY_TWO = ENTRY_ADDR1 + AW;
  localparam integer ENTRY_BASE = ENTRY_TWO + 1;

  localparam [PTR_W-1:0] PTR_ZERO = 0;
  localparam [PTR_W-1:0] PTR_ONE = 1;

  // Write register
  reg wr_valid_reg;
  reg [AW-1:0] wr_addr_reg;
  reg [ROW_W-1:0] wr_bytes_reg;

  // Read queue
  reg [ENTRY_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;

  // Issued read
  reg s1_valid_reg;
  reg s1_swap_reg;
  reg s1_two_reg;
  reg [SEL_W-1:0] s1_group0_reg;
  reg [SEL_W-1:0] s1_group1_reg;
  reg [5:0] s1_shift_reg;
  reg [WIN-1:0] s1_keep_reg;

  // Return register
  reg rt_valid_reg;
  reg [WIN_W-1:0] rt_bytes0_reg;
  reg [WIN_W-1:0] rt_bytes1_reg;

  // Register the row write
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= wr_en_i;
    end
  end

  always @(posedge clk) begin
    if (wr_en_i) begin
      wr_addr_reg  <= wr_addr_i;
      wr_bytes_reg <= wr_bytes_i;
    end
  end

  // Pick the oldest read, from the queue or straight from the input
  wire queued = (head_reg != tail_reg);
  wire [ENTRY_W-1:0] incoming = {rd_base_i[BASE_W-1:0], rd_two_i, rd_addr1_i, rd_addr0_i};
  wire [ENTRY_W-1:0] cand = queued ? queue_reg[head_reg[SLOT_W-1:0]] : incoming;
  wire cand_valid = queued || rd_valid_i;
  wire [AW-1:0] cand_addr0 = cand[ENTRY_ADDR0+:AW];
  wire [AW-1:0] cand_addr1 = cand[ENTRY_ADDR1+:AW];
  wire cand_two = cand[ENTRY_TWO];
  wire [BASE_W-1:0] cand_base = cand[ENTRY_BASE+:BASE_W];

  // Sort the pair into the two banks
  wire cand_swap = cand_addr0[0];
  wire [AW-1:0] bank0_addr = cand_swap ? cand_addr1 : cand_addr0;
  wire [AW-1:0] bank1_addr = cand_swap ? cand_addr0 : cand_addr1;
  wire bank0_need = !cand_swap || cand_two;
  wire bank1_need = cand_swap || cand_two;

  // Split the addresses into macro group and word
  wire [SEL_W-1:0] bank0_group;
  wire [SEL_W-1:0] bank1_group;
  wire [SEL_W-1:0] wr_group;
  wire [WORD_W-1:0] bank0_word = bank0_addr[WORD_W:1];
  wire [WORD_W-1:0] bank1_word = bank1_addr[WORD_W:1];
  wire [WORD_W-1:0] wr_word = wr_addr_reg[WORD_W:1];

  generate
    if (GROUP_W > 0) begin : g_grouped
      assign bank0_group = bank0_addr[AW-1:WORD_W+1];
      assign bank1_group = bank1_addr[AW-1:WORD_W+1];
      assign wr_group = wr_addr_reg[AW-1:WORD_W+1];
    end else begin : g_single
      assign bank0_group = 1'b0;
      assign bank1_group = 1'b0;
      assign wr_group = 1'b0;
    end
  endgenerate

  // When a write and a read need one macro group, the write goes first and
  // the whole pair waits a cycle, so that both banks stay in step.
  wire meet = wr_valid_reg && (wr_addr_reg[0] ?
      (bank1_need && (bank1_group == wr_group)) :
      (bank0_need && (bank0_group == wr_group)));
  wire issue = cand_valid && !meet;
  wire push = rd_valid_i && (queued || meet);
  wire pop = queued && issue;

  // Keep the queue
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= PTR_ZERO;
      tail_reg <= PTR_ZERO;
    end else begin
      if (push) tail_reg <= tail_reg + PTR_ONE;
      if (pop) head_reg <= head_reg + PTR_ONE;
    end
  end

  always @(posedge clk) begin
    if (push) queue_reg[tail_reg[SLOT_W-1:0]] <= incoming;
  end

  // Select the window bytes that live in this array
  // Byte k is query row base + k, which lies in the 64-row block after the
  // base's own once base + k passes a multiple of 64.
  wire [1:0] block_here = cand_base[7:6];
  wire [1:0] block_next = cand_base[7:6] + 2'd1;
  reg here_ours;
  reg next_ours;
  always @(*) begin
    case (band_i)
      `RDS_BAND_128: begin
        here_ours = (block_here[0] == pos_i[0]);
        next_ours = (block_next[0] == pos_i[0]);
      end
      `RDS_BAND_256: begin
        here_ours = (block_here == pos_i);
        next_ours = (block_next == pos_i);
      end
      default: begin
        here_ours = 1'b1;
        next_ours = 1'b1;
      end
    endcase
  end

  wire [6:0] wrap_from = 7'd64 - {1'b0, cand_base[5:0]};
  reg [WIN-1:0] keep;
  integer k;
  always @(*) begin
    for (k = 0; k < WIN; k = k + 1) begin
      keep[k] = (k >= wrap_from) ? next_ours : here_ours;
    end
  end

  // Drive the macro groups, quiet in reset
  wire [GROUPS*ROW_W-1:0] bank0_rdata;
  wire [GROUPS*ROW_W-1:0] bank1_rdata;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_groups
      localparam [SEL_W-1:0] GROUP_INDEX = g;

      wire wr0 = rst_n && wr_valid_reg && !wr_addr_reg[0] && (wr_group == GROUP_INDEX);
      wire wr1 = rst_n && wr_valid_reg && wr_addr_reg[0] && (wr_group == GROUP_INDEX);
      wire rd0 = rst_n && issue && bank0_need && (bank0_group == GROUP_INDEX);
      wire rd1 = rst_n && issue && bank1_need && (bank1_group == GROUP_INDEX);

      rds_ram_sp #(
          .WIDTH (ROW_W),
          .DEPTH (GROUP_DEPTH),
          .ADDR_W(WORD_W)
      ) u_even (
          .clk  (clk),
          .en   (wr0 || rd0),
          .we   (wr0),
          .addr (wr0 ? wr_word : bank0_word),
          .wdata(wr_bytes_reg),
          .rdata(bank0_rdata[g*ROW_W+:ROW_W])
      );

      rds_ram_sp #(
          .WIDTH (ROW_W),
          .DEPTH (GROUP_DEPTH),
          .ADDR_W(WORD_W)
      ) u_odd (
          .clk  (clk),
          .en   (wr1 || rd1),
          .we   (wr1),
          .addr (wr1 ? wr_word : bank1_word),
          .wdata(wr_bytes_reg),
          .rdata(bank1_rdata[g*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // Follow the issued read to its data
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_swap_reg   <= cand_swap;
      s1_two_reg    <= cand_two;
      s1_group0_reg <= bank0_group;
      s1_group1_reg <= bank1_group;
      s1_shift_reg  <= cand_base[5:0];
      s1_keep_reg   <= keep;
    end
  end

  // Take the read rows from their groups
  wire [  ROW_W-1:0] bank0_row = bank0_rdata[s1_group0_reg*ROW_W+:ROW_W];
  wire [  ROW_W-1:0] bank1_row = bank1_rdata[s1_group1_reg*ROW_W+:ROW_W];
  wire [  ROW_W-1:0] row0 = s1_swap_reg ? bank1_row : bank0_row;
  wire [  ROW_W-1:0] row1 = s1_swap_reg ? bank0_row : bank1_row;

  // Rotate each row to the window base and clear the bytes of other arrays
  wire [2*ROW_W-1:0] row0_twice = {row0, row0};
  wire [2*ROW_W-1:0] row1_twice = {row1, row1};
  wire [  WIN_W-1:0] turned0 = row0_twice[{1'b0, s1_shift_reg, 3'b000}+:WIN_W];
  wire [  WIN_W-1:0] turned1 = row1_twice[{1'b0, s1_shift_reg, 3'b000}+:WIN_W];
  reg  [  WIN_W-1:0] window0;
  reg  [  WIN_W-1:0] window1;
  always @(*) begin
    for (k = 0; k < WIN; k = k + 1) begin
      window0[k*8+:8] = s1_keep_reg[k] ? turned0[k*8+:8] : 8'd0;
      window1[k*8+:8] = (s1_keep_reg[k] && s1_two_reg) ? turned1[k*8+:8] : 8'd0;
    end
  end

  // Return the window, zero between returns
  always @(posedge clk) begin
    if (!rst_n) begin
      rt_valid_reg  <= 1'b0;
      rt_bytes0_reg <= {WIN_W{1'b0}};
      rt_bytes1_reg <= {WIN_W{1'b0}};
    end else begin
      rt_valid_reg  <= s1_valid_reg;
      rt_bytes0_reg <= s1_valid_reg ? window0 : {WIN_W{1'b0}};
      rt_bytes1_reg <= s1_valid_reg ? window1 : {WIN_W{1'b0}};
    end
  end

  assign rt_valid_o = rt_valid_reg;
  assign rt_bytes0_o = rt_bytes0_reg;
  assign rt_bytes1_o = rt_bytes1_reg;
  assign idle_o = !queued && !s1_valid_reg && !rt_valid_reg;

  // Find idle of the next cycle, for a register at the tile edge
  wire [PTR_W-1:0] head_next = pop ? head_reg + PTR_ONE : head_reg;
  wire [PTR_W-1:0] tail_next = push ? tail_reg + PTR_ONE : tail_reg;
  assign idle_next_o = (head_next == tail_next) && !issue && !s1_valid_reg;

  // The window pattern repeats every 256 query rows, and each bank holds
  // rows of one parity only
  wire unused_bits = ^{rd_base_i[15:BASE_W], bank0_addr[0], bank1_addr[0]};

endmodule
