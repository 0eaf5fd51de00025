// Array tile with its traceback store

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_tile (
    input  wire                      clk,
    input  wire                      rst_n,
    // Place of the array in its group
    input  wire [               1:0] band_i,
    input  wire [               1:0] position_i,
    // Command broadcast of the group leader
    input  wire [    `RDS_CMD_W-1:0] cmd_i,
    // Ring links
    input  wire [   `RDS_RING_W-1:0] ring_i,
    output wire [   `RDS_RING_W-1:0] ring_o,
    // Edge scores and partial summaries
    output wire [   `RDS_EDGE_W-1:0] edge_o,
    output wire [    `RDS_PRT_W-1:0] part_o,
    // Anti-diagonals computed
    output wire                      dir_valid_o,
    output wire [   `RDS_DIAG_W-1:0] dir_d_o,
    // Read pairs from the group leader's engine
    input  wire                      rd_valid_i,
    input  wire [`RDS_TB_ADDR_W-1:0] rd_addr0_i,
    input  wire [`RDS_TB_ADDR_W-1:0] rd_addr1_i,
    input  wire                      rd_two_i,
    input  wire [              15:0] rd_base_i,
    // Read windows
    output wire                      rt_valid_o,
    output wire [ `RDS_TB_WIN*8-1:0] rt_bytes0_o,
    output wire [ `RDS_TB_WIN*8-1:0] rt_bytes1_o,
    output wire                      idle_o
);

  localparam integer AW = `RDS_TB_ADDR_W;

  // Register the place of the array
  // The partition changes only while the group is idle, so this register
  // costs no cycle of work.
  reg [1:0] band_reg;
  reg [1:0] position_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      band_reg <= `RDS_BAND_64;
      position_reg <= 2'd0;
    end else begin
      band_reg <= band_i;
      position_reg <= position_i;
    end
  end

  // Register the read requests
  reg rd_valid_reg;
  reg [AW-1:0] rd_addr0_reg;
  reg [AW-1:0] rd_addr1_reg;
  reg rd_two_reg;
  reg [15:0] rd_base_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_valid_i;
    end
  end

  always @(posedge clk) begin
    rd_addr0_reg <= rd_addr0_i;
    rd_addr1_reg <= rd_addr1_i;
    rd_two_reg   <= rd_two_i;
    rd_base_reg  <= rd_base_i;
  end

  // Array
  wire [511:0] dir_bytes;
  wire dir_we;
  wire [AW-1:0] dir_addr;

  rds_array u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .band_i     (band_reg),
      .position_i (position_reg),
      .cmd_i      (cmd_i),
      .ring_i     (ring_i),
      .ring_o     (ring_o),
      .edge_o     (edge_o),
      .part_o     (part_o),
      .dir_valid_o(dir_valid_o),
      .dir_d_o    (dir_d_o),
      .dir_bytes_o(dir_bytes),
      .dir_we_o   (dir_we),
      .dir_addr_o (dir_addr)
  );

  // Traceback store
  // The tile reports idle from its own register, so the store's own idle
  // output serves its checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire store_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire store_idle_next;

  rds_tbstore u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .band_i     (band_reg),
      .pos_i      (position_reg),
      .wr_en_i    (dir_we),
      .wr_addr_i  (dir_addr),
      .wr_bytes_i (dir_bytes),
      .rd_valid_i (rd_valid_reg),
      .rd_addr0_i (rd_addr0_reg),
      .rd_addr1_i (rd_addr1_reg),
      .rd_two_i   (rd_two_reg),
      .rd_base_i  (rd_base_reg),
      .rt_valid_o (rt_valid_o),
      .rt_bytes0_o(rt_bytes0_o),
      .rt_bytes1_o(rt_bytes1_o),
      .idle_o     (store_idle),
      .idle_next_o(store_idle_next)
  );

  // Register idle from its next value, so that it reads as the store and
  // its request register do in the same cycle
  reg idle_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= store_idle_next && !rd_valid_i;
    end
  end

  assign idle_o = idle_reg;

endmodule
