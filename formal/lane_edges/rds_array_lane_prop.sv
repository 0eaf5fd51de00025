// Boundary lanes of the array

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_array_lane_prop (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] band_i,
    input logic [            1:0] position_i,
    input logic [ `RDS_CMD_W-1:0] cmd_i,
    input logic [`RDS_RING_W-1:0] ring_i,
    input logic [           17:0] l_i
);

  localparam int PES = `RDS_ARRAY_PES;
  localparam int COUNT_MAX = 2 * `RDS_DNA_MAX_LEN + 1;

  logic [`RDS_RING_W-1:0] ring_o;
  logic [`RDS_EDGE_W-1:0] edge_o;
  logic [`RDS_PRT_W-1:0] part_o;
  logic dir_valid_o;
  logic [`RDS_DIAG_W-1:0] dir_d_o;
  logic [511:0] dir_bytes_o;
  logic dir_we_o;
  logic [`RDS_TB_ADDR_W-1:0] dir_addr_o;

  rds_array dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .band_i     (band_i),
      .position_i (position_i),
      .cmd_i      (cmd_i),
      .ring_i     (ring_i),
      .ring_o     (ring_o),
      .edge_o     (edge_o),
      .part_o     (part_o),
      .dir_valid_o(dir_valid_o),
      .dir_d_o    (dir_d_o),
      .dir_bytes_o(dir_bytes_o),
      .dir_we_o   (dir_we_o),
      .dir_addr_o (dir_addr_o)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Gap cost and boundary lane
  `include "rds_lane_fn.svh"

  // Lane of anti-diagonal count - 2 from a mode and four gap costs
  function automatic int fields_lane(int count, logic [4*`RDS_GAP_W+1:0] fields);
    return lane_of(count - 2, fields[4*`RDS_GAP_W+:2], 32'(fields[0+:`RDS_GAP_W]),
                   32'(fields[`RDS_GAP_W+:`RDS_GAP_W]), 32'(fields[2*`RDS_GAP_W+:`RDS_GAP_W]),
                   32'(fields[3*`RDS_GAP_W+:`RDS_GAP_W]));
  endfunction

  function automatic logic [4*`RDS_GAP_W+1:0] command_fields(logic [`RDS_CMD_W-1:1] data);
    return {data[`RDS_CMD_MODE], data[`RDS_CMD_E2], data[`RDS_CMD_Q2], data[`RDS_CMD_E1],
            data[`RDS_CMD_Q1]};
  endfunction

  // Widen the commands
  wire in_valid = cmd_i[`RDS_CMD_VALID];
  wire [`RDS_CMD_W-1:1] in_data = cmd_i[`RDS_CMD_W-1:1];
  wire [`RDS_CMD_W-1:1] stage_data = dut.cmd_reg;
  wire [4*`RDS_GAP_W+1:0] in_fields = command_fields(in_data);
  int in_count;
  int in_lane;
  int stage_lane;

  assign in_count = 32'(l_i);
  assign in_lane = 32'(signed'(cmd_i[`RDS_CMD_BND_LANE]));
  assign stage_lane = 32'(signed'(stage_data[`RDS_CMD_BND_LANE]));

  // Follow the count of the last valid command and of each stage
  int in_last;
  logic in_seen;
  int stage_count;
  int pe_count;

  always_ff @(posedge clk) begin
    if (!rst_n) in_seen <= 1'b0;
    else if (in_valid) begin
      in_seen <= 1'b1;
      in_last <= in_count;
    end
    stage_count <= in_count;
    pe_count <= stage_count;
  end

  // Copy the mode and gaps of the registered command
  // The solver sees the copy as one register, where it sees the command
  // register in pieces. The copy starts equal to the command register.
  logic [4*`RDS_GAP_W+1:0] stage_fields;

  always_ff @(posedge clk) stage_fields <= in_fields;

  always_comb begin
    if (!started) assume (stage_fields == command_fields(stage_data));
  end

  int in_expected;
  int stage_expected;

  assign in_expected = fields_lane(in_count, in_fields);
  assign stage_expected = fields_lane(stage_count, stage_fields);

  // Take the sequencer's proof as the contract on the command
  always_comb begin
    if (in_valid) begin
      assume (in_count <= COUNT_MAX);
      assume (in_lane == in_expected);
      if (in_count < 2) assume (in_data[`RDS_CMD_NHE] <= in_data[`RDS_CMD_NLO]);
      if (!in_seen) assume (in_count == 0);
      else assume (in_count == in_last + 1 || in_count == 0);
    end
  end

  // Registered command
  always_comb begin
    a_stage_copy : assert (stage_fields == command_fields(stage_data));
    if (started && dut.cmd_valid_reg) begin
      a_stage_count : assert (stage_count >= 0 && stage_count <= COUNT_MAX);
      a_stage_lane : assert (stage_lane == stage_expected);
      if (stage_count < 2) begin
        a_stage_no_normal : assert (stage_data[`RDS_CMD_NHE] <= stage_data[`RDS_CMD_NLO]);
      end
    end
  end

  // Copy the command that drove the PE controls
  logic [4*`RDS_GAP_W+1:0] pe_fields;
  logic [`RDS_LANE_W-1:0] pe_lane_field;
  int pe_lane;
  int pe_expected;

  always_ff @(posedge clk) begin
    pe_fields <= stage_fields;
    pe_lane_field <= stage_data[`RDS_CMD_BND_LANE];
  end

  assign pe_lane = 32'(signed'(pe_lane_field));
  assign pe_expected = fields_lane(pe_count, pe_fields);

  // Lane of the command at an advance
  always_comb begin
    if (started && dut.advance_reg[0]) a_pe_lane : assert (pe_lane == pe_expected);
  end

  // Follow the anti-diagonal of the last advance
  // Every PE advances with PE 0, which a_advance_same shows, so one ghost
  // serves them all.
  wire advance = dut.advance_reg[0];
  logic seen;
  int d;
  int last_d;

  assign d = pe_count - 2;

  always_ff @(posedge clk) begin
    if (!rst_n) seen <= 1'b0;
    else if (advance) begin
      seen   <= 1'b1;
      last_d <= d;
    end
  end

  // Tie the stages to the last command taken
  wire prior_seen = advance || seen;
  int prior_count;
  int latest_count;

  assign prior_count = advance ? pe_count : last_d + 2;
  assign latest_count = dut.cmd_valid_reg ? stage_count : prior_count;

  always_comb begin
    if (started) begin
      a_advance_same : assert (dut.advance_reg == '0 || dut.advance_reg == '1);
      a_seen : assert (in_seen == (dut.cmd_valid_reg || prior_seen));
      if (in_seen) a_latest : assert (in_last == latest_count);
      if (dut.cmd_valid_reg) begin
        a_stage_next : assert (stage_count == 0 || (prior_seen && stage_count == prior_count + 1));
      end
    end
  end

  // Every PE
  for (genvar k = 0; k < PES; k++) begin : g_pe
    localparam int GROUP = k / (PES / 8);

    wire [1:0] kind = dut.kind_reg[2*k+:2];
    wire [1:0] mode = dut.mode_copies[GROUP*2+:2];
    wire [4*`RDS_GAP_W-1:0] gaps = dut.gaps_copies[k*4*`RDS_GAP_W+:4*`RDS_GAP_W];
    wire [`RDS_LANE_W-1:0] lane = dut.bnd_lane_copies[k*`RDS_LANE_W+:`RDS_LANE_W];
    int lane_read;
    int lane_expected;

    assign lane_read = 32'(signed'(lane));
    assign lane_expected = fields_lane(pe_count, {mode, gaps});

    // Read the command's own mode, gaps and lane
    always_comb begin
      if (started) a_pe_copy : assert ({mode, gaps} == pe_fields && lane == pe_lane_field);
    end

    // Anti-diagonal, kind and lane at an advance
    always_comb begin
      if (started && dut.advance_reg[k]) begin
        a_d_range : assert (d >= -2 && d <= COUNT_MAX - 2);
        a_d_next : assert (d == -2 || (seen && d == last_d + 1));
        if (kind == `RDS_CELL_NORMAL) a_normal : assert (d >= 0);
        if (kind == `RDS_CELL_BND_ROW || kind == `RDS_CELL_BND_COL) begin
          a_boundary_lane : assert (lane_read == lane_expected);
        end
      end
    end
  end

`ifdef RDS_ARRAY_LANE_COVER
  // Remember an advance in the cycle before
  logic advance_last;

  always_ff @(posedge clk) advance_last <= rst_n && advance;

  wire [1:0] first_kind = g_pe[0].kind;
  wire [1:0] last_kind = g_pe[PES-1].kind;
  wire [1:0] first_mode = g_pe[0].mode;
  int first_lane;
  int last_lane;

  assign first_lane = g_pe[0].lane_read;
  assign last_lane = g_pe[PES-1].lane_read;

  // Reach boundary and computed cells at an advance
  // Row 0 lies at PE 0 of a group, and column 0 can lie at any PE, so the
  // last PE takes the column and computed cells.
  always_comb begin
    if (started && rst_n && advance) begin
      c_row_lane_min : cover (first_kind == `RDS_CELL_BND_ROW && first_lane == -126);
      c_row_later : cover (first_kind == `RDS_CELL_BND_ROW && d >= 2 && first_lane != 0);
      c_row_local : cover (first_kind == `RDS_CELL_BND_ROW && d >= 2
          && first_mode == `RDS_MODE_LOCAL);
      c_column : cover (last_kind == `RDS_CELL_BND_COL && d >= 2 && last_lane != 0);
      c_normal : cover (last_kind == `RDS_CELL_NORMAL && d >= 1);
    end
  end

  // Reach a restart after a computed cell and a step after a stall
  always_comb begin
    if (started && rst_n && advance) begin
      c_restart : cover (d == -2 && seen && last_d >= 0);
      c_stall : cover (!advance_last && seen && d == last_d + 1 && d >= 1);
    end
  end
`endif

endmodule
