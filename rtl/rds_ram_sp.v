// Single-port RAM

module rds_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Arrays from this size on are built from macros
  localparam MACRO_MIN_BITS = 4096;
  localparam BITS = WIDTH * DEPTH;

  // Macro shapes and areas in square microns
  localparam WIDE_W = 256;
  localparam WIDE_D = 256;
  localparam WIDE_A = 8;
  localparam WIDE_AREA = 2752;
  localparam DEEP_W = 39;
  localparam DEEP_D = 2048;
  localparam DEEP_A = 11;
  localparam DEEP_AREA = 3354;

  // Pick the shape that needs less area
  localparam WIDE_TOTAL = ((WIDTH + WIDE_W - 1) / WIDE_W) * ((DEPTH + WIDE_D - 1) / WIDE_D) * WIDE_AREA;
  localparam DEEP_TOTAL = ((WIDTH + DEEP_W - 1) / DEEP_W) * ((DEPTH + DEEP_D - 1) / DEEP_D) * DEEP_AREA;
  localparam USE_DEEP = (DEEP_TOTAL < WIDE_TOTAL);

  generate
    if (BITS < MACRO_MIN_BITS) begin : g_flops

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write or read one word
      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      localparam MACRO_W = USE_DEEP ? DEEP_W : WIDE_W;
      localparam MACRO_D = USE_DEEP ? DEEP_D : WIDE_D;
      localparam MACRO_A = USE_DEEP ? DEEP_A : WIDE_A;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam LINE_W = COLS * MACRO_W;
      localparam [ROW_W-1:0] ROW_ZERO = 0;

      // Split the address into macro row and word
      wire [MACRO_A+ADDR_W-1:0] addr_wide = {{MACRO_A{1'b0}}, addr};
      wire [MACRO_A-1:0] word_addr = addr_wide[MACRO_A-1:0];
      wire [ROW_W-1:0] row;
      if (ROWS > 1) begin : g_row
        assign row = addr[MACRO_A+ROW_W-1:MACRO_A];
      end else begin : g_one_row
        assign row = ROW_ZERO;
      end
      wire [LINE_W+WIDTH-1:0] wdata_wide = {{LINE_W{1'b0}}, wdata};
      wire [LINE_W-1:0] line_wdata = wdata_wide[LINE_W-1:0];
      localparam ROW_SLOTS = 1 << ROW_W;
      wire [ROW_SLOTS*LINE_W-1:0] line_rdata;

      // Remember which row was read
      reg [ROW_W-1:0] read_row_reg;

      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_rows
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire row_en = en && (row == ROW_INDEX);
        for (c = 0; c < COLS; c = c + 1) begin : g_cols
          if (USE_DEEP) begin : g_deep
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (line_wdata[c*MACRO_W+:MACRO_W]),
                .rd_out (line_rdata[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end else begin : g_wide
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (line_wdata[c*MACRO_W+:MACRO_W]),
                .rd_out (line_rdata[(r*COLS+c)*MACRO_W+:MACRO_W])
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
      wire unused_pad = ^{read_line, addr_wide, wdata_wide};

    end
  endgenerate

endmodule
