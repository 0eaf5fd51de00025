// Prefilter match bits and runs

`include "rds_defs.vh"

module rds_prefilter_runs #(
    parameter integer WINDOW = 259,
    parameter integer LANES  = 275
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush_i,
    input  wire                         alpha_i,
    // one pass of a group, issued
    input  wire                         issue_i,
    input  wire [                  1:0] pass_i,
    input  wire                         first_i,
    input  wire                         last_i,
    input  wire                         final_i,
    input  wire [     4*`RDS_SYM_W-1:0] col_sym_i,
    input  wire [                  3:0] col_valid_i,
    // per column: window shift, lane shift into the oldest group, c(j)
    input  wire [                  7:0] skew_i,
    input  wire [                 19:0] lift_i,
    input  wire [                  2:0] realign_i,
    input  wire [   4*`RDS_COORD_W-1:0] col_c_i,
    input  wire [WINDOW*`RDS_SYM_W-1:0] win_sym_i,
    input  wire [           WINDOW-1:0] win_valid_i,
    // leading ones of the oldest group, one thermometer per column
    output wire                         runs_valid_o,
    output wire [                 63:0] runs_o,
    output wire [   4*`RDS_COORD_W-1:0] run_c_o
);

  localparam integer SW = `RDS_SYM_W;
  localparam integer XW = `RDS_COORD_W;
  localparam integer PASS = 64;
  localparam integer SPAN = PASS + 3;
  localparam integer WIDE = PASS + 19;
  localparam integer SLOTS = 5;
  localparam integer COLUMNS = SLOTS * 4;

  // Select the rows of this pass
  reg [SW-1:0] slice_sym[0:SPAN-1];
  reg [SPAN-1:0] slice_valid;
  integer x;
  always @(*) begin
    for (x = 0; x < SPAN; x = x + 1) begin
      case (pass_i)
        2'd0: begin
          slice_sym[x]   = win_sym_i[x*SW+:SW];
          slice_valid[x] = win_valid_i[x];
        end
        2'd1: begin
          slice_sym[x]   = win_sym_i[(x+PASS)*SW+:SW];
          slice_valid[x] = win_valid_i[x+PASS];
        end
        2'd2: begin
          slice_sym[x]   = win_sym_i[(x+2*PASS)*SW+:SW];
          slice_valid[x] = win_valid_i[x+2*PASS];
        end
        default: begin
          if (x + 3 * PASS < WINDOW) begin
            slice_sym[x]   = win_sym_i[(x+3*PASS)*SW+:SW];
            slice_valid[x] = win_valid_i[x+3*PASS];
          end else begin
            slice_sym[x]   = {SW{1'b0}};
            slice_valid[x] = 1'b0;
          end
        end
      endcase
    end
  end

  // Compare each column with its diagonals
  // DNA compares the low two bits only, because the upper bits of a DNA
  // residue are not defined.
  wire [SW-1:0] sym_mask = alpha_i ? {SW{1'b1}} : {{(SW - 2) {1'b0}}, 2'b11};
  reg [PASS-1:0] match[0:3];
  integer t;
  integer m;
  integer k;
  reg [SW-1:0] row_sym;
  reg row_valid;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      for (m = 0; m < PASS; m = m + 1) begin
        row_sym   = slice_sym[m];
        row_valid = slice_valid[m];
        for (k = 1; k < 4; k = k + 1) begin
          if (skew_i[t*2+:2] == k[1:0]) begin
            row_sym   = slice_sym[m+k];
            row_valid = slice_valid[m+k];
          end
        end
        match[t][m] = col_valid_i[t] && row_valid &&
            (((row_sym ^ col_sym_i[t*SW+:SW]) & sym_mask) == {SW{1'b0}});
      end
    end
  end

  // Issue stage
  reg a_valid_reg;
  reg a_first_reg;
  reg a_last_reg;
  reg a_final_reg;
  reg [1:0] a_pass_reg;
  reg [PASS-1:0] a_match_reg[0:3];
  reg [19:0] a_lift_reg;
  reg [2:0] a_realign_reg;
  reg [4*XW-1:0] a_col_c_reg;
  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue_i;
    end
    a_first_reg <= first_i;
    a_last_reg  <= last_i;
    a_final_reg <= final_i;
    a_pass_reg  <= pass_i;
    for (t = 0; t < 4; t = t + 1) begin
      a_match_reg[t] <= match[t];
    end
    a_lift_reg <= lift_i;
    a_realign_reg <= realign_i;
    a_col_c_reg <= col_c_i;
  end

  // Lift each column onto the diagonals of the oldest group
  reg [WIDE-1:0] lifted[0:3];
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      lifted[t] = {{(WIDE - PASS) {1'b0}}, a_match_reg[t]} << a_lift_reg[t*5+:5];
    end
  end

  // Store five groups, slot 0 the oldest, on the diagonals of slot 0
  // A new group moves every slot down and drops the diagonals that fall
  // below the band of the new oldest group, which ends their runs.
  reg [LANES-1:0] store_reg[0:COLUMNS-1];
  reg [LANES-1:0] moved[0:COLUMNS-1];
  reg [LANES-1:0] written[0:3];
  integer s;
  integer l;
  integer p;
  always @(*) begin
    for (s = 0; s < COLUMNS - 4; s = s + 1) begin
      case (a_realign_reg)
        3'd0: moved[s] = store_reg[s+4];
        3'd1: moved[s] = store_reg[s+4] >> 1;
        3'd2: moved[s] = store_reg[s+4] >> 2;
        3'd3: moved[s] = store_reg[s+4] >> 3;
        default: moved[s] = store_reg[s+4] >> 4;
      endcase
    end
    for (s = COLUMNS - 4; s < COLUMNS; s = s + 1) begin
      moved[s] = {LANES{1'b0}};
    end
    for (t = 0; t < 4; t = t + 1) begin
      written[t] = {LANES{1'b0}};
      for (l = 0; l < LANES; l = l + 1) begin
        for (p = 0; p < 4; p = p + 1) begin
          if (l >= p * PASS && l < p * PASS + WIDE && a_pass_reg == p[1:0]) begin
            written[t][l] = lifted[t][l-p*PASS];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      for (s = 0; s < COLUMNS - 4; s = s + 1) begin
        if (a_first_reg) begin
          store_reg[s] <= moved[s];
        end
      end
      for (t = 0; t < 4; t = t + 1) begin
        if (a_first_reg) begin
          store_reg[COLUMNS-4+t] <= written[t];
        end else begin
          store_reg[COLUMNS-4+t] <= store_reg[COLUMNS-4+t] | written[t];
        end
      end
    end
  end

  // Keep c(j) of the stored columns
  reg [XW-1:0] c_reg[0:COLUMNS-1];
  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      for (s = 0; s < COLUMNS; s = s + 1) begin
        c_reg[s] <= {XW{1'b0}};
      end
    end else if (a_valid_reg && a_first_reg) begin
      for (s = 0; s < COLUMNS - 4; s = s + 1) begin
        c_reg[s] <= c_reg[s+4];
      end
      for (t = 0; t < 4; t = t + 1) begin
        c_reg[COLUMNS-4+t] <= a_col_c_reg[t*XW+:XW];
      end
    end
  end

  // Write stage
  reg b_valid_reg;
  reg b_first_reg;
  reg b_last_reg;
  reg [1:0] b_pass_reg;
  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg && a_final_reg;
    end
    b_first_reg <= a_first_reg;
    b_last_reg  <= a_last_reg;
    b_pass_reg  <= a_pass_reg;
  end

  // Read the lanes of this pass for the oldest group
  reg [SPAN-1:0] bits[0:COLUMNS-2];
  always @(*) begin
    for (s = 0; s < COLUMNS - 1; s = s + 1) begin
      for (m = 0; m < SPAN; m = m + 1) begin
        case (b_pass_reg)
          2'd0: bits[s][m] = store_reg[s][m];
          2'd1: bits[s][m] = store_reg[s][m+PASS];
          2'd2: bits[s][m] = store_reg[s][m+2*PASS];
          default: bits[s][m] = store_reg[s][m+3*PASS];
        endcase
      end
    end
  end

  // Leading ones of 16 columns from each column, as a thermometer over the lanes
  reg [15:0] thermo[0:3];
  reg prefix;
  integer u;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      thermo[t] = 16'd0;
      for (m = 0; m < SPAN; m = m + 1) begin
        prefix = 1'b1;
        for (u = 0; u < 16; u = u + 1) begin
          prefix = prefix && bits[t+u][m];
          thermo[t][u] = thermo[t][u] || prefix;
        end
      end
    end
  end

  // Combine the passes
  reg [15:0] runs_reg[0:3];
  reg runs_valid_reg;
  reg [4*XW-1:0] run_c_reg;
  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      runs_valid_reg <= 1'b0;
    end else begin
      runs_valid_reg <= b_valid_reg && b_last_reg;
    end
    if (b_valid_reg) begin
      for (t = 0; t < 4; t = t + 1) begin
        runs_reg[t] <= b_first_reg ? thermo[t] : (runs_reg[t] | thermo[t]);
      end
    end
    for (t = 0; t < 4; t = t + 1) begin
      run_c_reg[t*XW+:XW] <= c_reg[t+15];
    end
  end

  assign runs_valid_o = runs_valid_reg && rst_n;
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_runs
      assign runs_o[g*16+:16] = runs_reg[g];
    end
  endgenerate
  assign run_c_o = run_c_reg;

endmodule
