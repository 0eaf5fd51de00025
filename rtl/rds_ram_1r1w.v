// One-read one-write RAM

module rds_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  // Arrays from this size on are built from macros
  localparam MACRO_MIN_BITS = 4096;
  localparam BITS = WIDTH * DEPTH;

  // Macro shapes and areas in square microns
  localparam SMALL_W = 46;
  localparam SMALL_D = 32;
  localparam SMALL_A = 5;
  localparam SMALL_AREA = 83;
  localparam MID_W = 64;
  localparam MID_D = 64;
  localparam MID_A = 6;
  localparam MID_AREA = 230;
  localparam LARGE_W = 64;
  localparam LARGE_D = 128;
  localparam LARGE_A = 7;
  localparam LARGE_AREA = 276;

  // Pick the shape that needs the least area
  localparam SMALL_TOTAL = ((WIDTH + SMALL_W - 1) / SMALL_W) * ((DEPTH + SMALL_D - 1) / SMALL_D) * SMALL_AREA;
  localparam MID_TOTAL = ((WIDTH + MID_W - 1) / MID_W) * ((DEPTH + MID_D - 1) / MID_D) * MID_AREA;
  localparam LARGE_TOTAL = ((WIDTH + LARGE_W - 1) / LARGE_W) * ((DEPTH + LARGE_D - 1) / LARGE_D) * LARGE_AREA;
  localparam SHAPE_SMALL = 0;
  localparam SHAPE_MID = 1;
  localparam SHAPE_LARGE = 2;
  localparam SHAPE = (SMALL_TOTAL <= MID_TOTAL && SMALL_TOTAL <= LARGE_TOTAL) ? SHAPE_SMALL :
      (MID_TOTAL <= LARGE_TOTAL) ? SHAPE_MID : SHAPE_LARGE;

  generate
    if (BITS < MACRO_MIN_BITS) begin : g_flops

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write one word
      always @(posedge clk) begin
        if (we) begin
          mem_reg[waddr] <= wdata;
        end
      end

      // Read one word
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      localparam MACRO_W = (SHAPE == SHAPE_SMALL) ? SMALL_W : (SHAPE == SHAPE_MID) ? MID_W : LARGE_W;
      localparam MACRO_D = (SHAPE == SHAPE_SMALL) ? SMALL_D : (SHAPE == SHAPE_MID) ? MID_D : LARGE_D;
      localparam MACRO_A = (SHAPE == SHAPE_SMALL) ? SMALL_A : (SHAPE == SHAPE_MID) ? MID_A : LARGE_A;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam LINE_W = COLS * MACRO_W;
      localparam [ROW_W-1:0] ROW_ZERO = 0;

      // Split the addresses into macro row and word
      wire [MACRO_A+ADDR_W-1:0] waddr_wide = {{MACRO_A{1'b0}}, waddr};
      wire [MACRO_A+ADDR_W-1:0] raddr_wide = {{MACRO_A{1'b0}}, raddr};
      wire [MACRO_A-1:0] write_word = waddr_wide[MACRO_A-1:0];
      wire [MACRO_A-1:0] read_word = raddr_wide[MACRO_A-1:0];
      wire [ROW_W-1:0] write_row;
      wire [ROW_W-1:0] read_row;
      if (ROWS > 1) begin : g_row
        assign write_row = waddr[MACRO_A+ROW_W-1:MACRO_A];
        assign read_row  = raddr[MACRO_A+ROW_W-1:MACRO_A];
      end else begin : g_one_row
        assign write_row = ROW_ZERO;
        assign read_row  = ROW_ZERO;
      end
      wire [LINE_W+WIDTH-1:0] wdata_wide = {{LINE_W{1'b0}}, wdata};
      wire [LINE_W-1:0] line_wdata = wdata_wide[LINE_W-1:0];
      wire [LINE_W-1:0] line_mask = {LINE_W{1'b1}};
      localparam ROW_SLOTS = 1 << ROW_W;
      wire [ROW_SLOTS*LINE_W-1:0] line_rdata;

      // Remember which row was read
      reg [ROW_W-1:0] read_row_reg;

      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_rows
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire row_we = we && (write_row == ROW_INDEX);
        wire row_re = re && (read_row == ROW_INDEX);
        for (c = 0; c < COLS; c = c + 1) begin : g_cols
          if (SHAPE == SHAPE_SMALL) begin : g_small
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .waddr_in (write_word),
                .wdata_in (line_wdata[c*MACRO_W+:MACRO_W]),
                .wmask_in (line_mask[c*MACRO_W+:MACRO_W]),
                .ren_in   (row_re),
                .raddr_in (read_word),
                .rdata_out(line_rdata[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end else if (SHAPE == SHAPE_MID) begin : g_mid
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .waddr_in (write_word),
                .wdata_in (line_wdata[c*MACRO_W+:MACRO_W]),
                .wmask_in (line_mask[c*MACRO_W+:MACRO_W]),
                .ren_in   (row_re),
                .raddr_in (read_word),
                .rdata_out(line_rdata[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end else begin : g_large
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .waddr_in (write_word),
                .wdata_in (line_wdata[c*MACRO_W+:MACRO_W]),
                .wmask_in (line_mask[c*MACRO_W+:MACRO_W]),
                .ren_in   (row_re),
                .raddr_in (read_word),
                .rdata_out(line_rdata[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Fill the rows past the last one so that every select is in range
      for (r = ROWS; r < ROW_SLOTS; r = r + 1) begin : g_spare_rows
        assign line_rdata[r*LINE_W+:LINE_W] = {LINE_W{1'b0}};
      end

      // Select the row that was read
      wire [LINE_W-1:0] read_line = line_rdata[read_row_reg*LINE_W+:LINE_W];
      assign rdata = read_line[WIDTH-1:0];

      // Padding columns and high address bits are never read
      wire unused_pad = ^{read_line, waddr_wide, raddr_wide, wdata_wide};

    end
  endgenerate

endmodule
