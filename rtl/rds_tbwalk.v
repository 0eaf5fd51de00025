// Traceback walk

`include "rds_defs.vh"

module rds_tbwalk (
    input wire clk,
    input wire rst_n,
    input wire advance_i,

    // Walk start and stop
    input wire                    start_i,
    input wire                    start_slot_i,
    input wire [`RDS_COORD_W-1:0] start_row_i,
    input wire [`RDS_COORD_W-1:0] start_col_i,
    input wire                    local_i,
    input wire                    dir_i,
    input wire                    abort_i,

    // Store reads
    output wire                      rd_valid_o,
    output wire [`RDS_TB_ADDR_W-1:0] rd_addr0_o,
    output wire [`RDS_TB_ADDR_W-1:0] rd_addr1_o,
    output wire                      rd_two_o,
    output wire [              15:0] rd_base_o,
    input  wire                      rt_valid_i,
    input  wire [ `RDS_TB_WIN*8-1:0] rt_bytes0_i,
    input  wire [ `RDS_TB_WIN*8-1:0] rt_bytes1_i,

    // Walk items, in order
    output wire                    item_start_o,
    output wire [             1:0] item_steps_o,
    output wire [             1:0] item_op0_o,
    output wire [             1:0] item_op1_o,
    output wire                    item_gap_o,
    output wire [`RDS_COORD_W-1:0] item_len_o,
    output wire                    item_close_o,
    output wire                    item_end_o,
    output wire                    item_slot_o,

    // Walk state
    output wire                    busy_o,
    output wire                    reading_o,
    output wire [ `RDS_DIAG_W-1:0] front_o,
    output wire                    ended_o,
    output wire [`RDS_COORD_W-1:0] stop_row_o,
    output wire [`RDS_COORD_W-1:0] stop_col_o,
    output wire [             1:0] tag_free_o,
    output wire                    quiet_o
);

  localparam integer WIN = `RDS_TB_WIN;
  localparam integer OFF_W = $clog2(WIN);
  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer CW = `RDS_COORD_W;
  localparam integer DW = `RDS_DIAG_W;
  localparam integer PAIR_W = 2 * WIN * 8;
  localparam integer BUF_DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam integer COUNT_W = PTR_W + 1;
  localparam integer OUT_W = 4;
  localparam [OUT_W-1:0] CREDITS = `RDS_TB_RD_CREDITS;
  localparam [COUNT_W-1:0] BUF_ROOM = BUF_DEPTH[COUNT_W-1:0];

  // A pair is requested at most this many pairs ahead of the walk, so that
  // every row the walk can reach on it lies in its window
  localparam [COUNT_W-1:0] LOOK_AHEAD = WIN[COUNT_W:1];
  localparam [CW-1:0] WIN_TOP = WIN[CW-1:0] - 1'b1;

  // Walk states
  localparam [2:0] WALK_IDLE = 3'd0;
  localparam [2:0] WALK_MARK = 3'd1;
  localparam [2:0] WALK_RUN = 3'd2;
  localparam [2:0] WALK_GAP = 3'd3;
  localparam [2:0] WALK_CLOSE = 3'd4;
  localparam [2:0] WALK_END = 3'd5;

  // Path states, numbered as the origins that enter them
  localparam [2:0] PATH_H = `RDS_ORIGIN_DIAG;
  localparam [2:0] PATH_E1 = `RDS_ORIGIN_E1;
  localparam [2:0] PATH_F1 = `RDS_ORIGIN_F1;
  localparam [2:0] PATH_E2 = `RDS_ORIGIN_E2;
  localparam [2:0] PATH_F2 = `RDS_ORIGIN_F2;

  // Operation codes
  localparam [1:0] OP_M = 2'd0;
  localparam [1:0] OP_I = 2'd1;
  localparam [1:0] OP_D = 2'd2;

  // Step decision: zero stop, operation and next path state
  // Bit 7 of a direction byte is always 0 and is not read.
  localparam integer STEP_W = 6;

  /* verilator lint_off UNUSEDSIGNAL */
  function [STEP_W-1:0] step_of;
    input [2:0] path;
    input [`RDS_DIR_W-1:0] dir;
    reg ext_e;
    reg ext_f;
    begin
      ext_e = (path == PATH_E1 && dir[`RDS_DIR_EXT_X1]) || (path == PATH_E2 && dir[`RDS_DIR_EXT_X2]);
      ext_f = (path == PATH_F1 && dir[`RDS_DIR_EXT_Y1]) || (path == PATH_F2 && dir[`RDS_DIR_EXT_Y2]);
      if (ext_e) begin
        step_of = {1'b0, OP_I, path};
      end else if (ext_f) begin
        step_of = {1'b0, OP_D, path};
      end else begin
        case (dir[`RDS_DIR_ORIGIN])
          `RDS_ORIGIN_DIAG: step_of = {1'b0, OP_M, PATH_H};
          `RDS_ORIGIN_E1: step_of = {1'b0, OP_I, PATH_E1};
          `RDS_ORIGIN_F1: step_of = {1'b0, OP_D, PATH_F1};
          `RDS_ORIGIN_E2: step_of = {1'b0, OP_I, PATH_E2};
          `RDS_ORIGIN_F2: step_of = {1'b0, OP_D, PATH_F2};
          default: step_of = {1'b1, OP_M, PATH_H};
        endcase
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk control
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg tag_reg;
  reg tag_next;
  reg local_reg;
  reg local_next;
  reg aborted_reg;
  reg aborted_next;
  reg ended_reg;
  reg ended_next;

  // Walk position: row, column, window offset of the row, row of the pair
  // (0 the upper anti-diagonal) and path state on arrival
  reg [CW-1:0] row_reg;
  reg [CW-1:0] row_next;
  reg [CW-1:0] col_reg;
  reg [CW-1:0] col_next;
  reg [OFF_W-1:0] off_reg;
  reg [OFF_W-1:0] off_next;
  reg low_reg;
  reg low_next;
  reg [2:0] path_reg;
  reg [2:0] path_next;

  // Read requests
  reg issuing_reg;
  reg issuing_next;
  reg dir_reg;
  reg dir_next;
  reg first_reg;
  reg first_next;
  reg [DW-1:0] front_reg;
  reg [DW-1:0] front_next;
  reg [CW-1:0] base_reg;
  reg [CW-1:0] base_next;
  reg rd_valid_reg;
  reg [AW-1:0] rd_addr0_reg;
  reg [AW-1:0] rd_addr1_reg;
  reg rd_two_reg;
  reg [CW-1:0] rd_base_reg;

  // Request counts: no return yet, and per tag not yet taken by the walk
  reg [OUT_W-1:0] out_count_reg;
  reg [COUNT_W-1:0] tag_count_reg[0:1];

  // Pair buffer pointers and the tag and window shift of each entry
  reg [COUNT_W-1:0] issue_ptr_reg;
  reg [COUNT_W-1:0] ret_ptr_reg;
  reg [COUNT_W-1:0] seen_ptr_reg;
  reg [COUNT_W-1:0] head_ptr_reg;
  reg [BUF_DEPTH-1:0] entry_tag_reg;
  reg [OFF_W-1:0] entry_shift_reg[0:BUF_DEPTH-1];

  // Items
  reg item_start_reg;
  reg item_start_next;
  reg [1:0] item_steps_reg;
  reg [1:0] item_steps_next;
  reg [1:0] item_op0_reg;
  reg [1:0] item_op0_next;
  reg [1:0] item_op1_reg;
  reg [1:0] item_op1_next;
  reg item_gap_reg;
  reg item_gap_next;
  reg [CW-1:0] item_len_reg;
  reg [CW-1:0] item_len_next;
  reg item_close_reg;
  reg item_close_next;
  reg item_end_reg;
  reg item_end_next;
  reg item_slot_reg;
  reg item_slot_next;

  // Head of the pair buffer
  // An entry is read one cycle after it is written at the earliest, and
  // its data shows a cycle later, so it counts as there from then on.
  wire [PTR_W-1:0] head_index = head_ptr_reg[PTR_W-1:0];
  wire head_there = (seen_ptr_reg != head_ptr_reg);
  wire head_tag = entry_tag_reg[head_index];
  wire [OFF_W-1:0] head_shift = entry_shift_reg[head_index];
  wire walking = (state_reg == WALK_MARK) || (state_reg == WALK_RUN);
  wire head_live = walking && (head_tag == tag_reg);
  wire take = head_there && head_live && (state_reg == WALK_RUN) && advance_i && !abort_i;
  wire drop = head_there && !head_live;
  wire pop = take || drop;
  wire [PTR_W-1:0] read_index = head_index + {{(PTR_W - 1) {1'b0}}, pop};
  wire [PAIR_W-1:0] pair_bytes;

  // Bytes of the walk's row and the row above it
  wire [OFF_W-1:0] off_now = off_reg + head_shift;
  wire [OFF_W-1:0] off_up = off_now - 1'b1;
  wire [WIN*8-1:0] upper_bytes = pair_bytes[WIN*8-1:0];
  wire [WIN*8-1:0] lower_bytes = pair_bytes[PAIR_W-1:WIN*8];
  wire [7:0] upper_here = upper_bytes[off_now*8+:8];
  wire [7:0] lower_here = lower_bytes[off_now*8+:8];
  wire [7:0] lower_up = lower_bytes[off_up*8+:8];

  // Rows and columns near the boundary
  wire row_one = (row_reg == 16'd1);
  wire row_two = (row_reg == 16'd2);
  wire col_one = (col_reg == 16'd1);
  wire col_two = (col_reg == 16'd2);

  // First step, on the walk's own cell
  wire [STEP_W-1:0] step1 = step_of(path_reg, low_reg ? lower_here : upper_here);
  wire zero1 = step1[5];
  wire [1:0] op1 = step1[4:3];
  wire [2:0] path1 = step1[2:0];
  wire up1 = (op1 != OP_D);
  wire left1 = (op1 != OP_I);
  wire edge1 = (up1 && row_one) || (left1 && col_one);

  // Second step, when the first one stays on the pair
  wire second = !low_reg && !zero1 && (op1 != OP_M) && !edge1;
  wire [STEP_W-1:0] step2 = step_of(path1, (op1 == OP_I) ? lower_up : lower_here);
  wire zero2 = step2[5];
  wire [1:0] op2 = step2[4:3];
  wire [2:0] path2 = step2[2:0];
  wire moved2 = second && !zero2;
  wire up2 = moved2 && (op2 != OP_D);
  wire left2 = moved2 && (op2 != OP_I);

  // Rows and columns given up in this cycle
  wire up_first = !zero1 && up1;
  wire left_first = !zero1 && left1;
  wire [1:0] rows_gone = {1'b0, up_first} + {1'b0, up2};
  wire [1:0] cols_gone = {1'b0, left_first} + {1'b0, left2};
  wire row_edge = (rows_gone == 2'd1 && row_one) || (rows_gone == 2'd2 && row_two);
  wire col_edge = (cols_gone == 2'd1 && col_one) || (cols_gone == 2'd2 && col_two);
  wire stop = zero1 || (second && zero2) || row_edge || col_edge;

  // The walk leaves the pair two or three anti-diagonals below its upper
  // row, and lands on the lower row of the next pair after an odd count
  wire odd1 = !zero1 && (op1 != OP_M);
  wire odd2 = moved2 && (op2 != OP_M);

  // Window of the next request
  wire [CW-1:0] base_new = (row_reg > WIN_TOP) ? row_reg - WIN_TOP : {CW{1'b0}};
  wire [OFF_W-1:0] base_drop = base_reg[OFF_W-1:0] - base_new[OFF_W-1:0];
  wire [COUNT_W-1:0] all_count = tag_count_reg[0] + tag_count_reg[1];
  wire credit = (out_count_reg < CREDITS) || rt_valid_i;
  wire issue = issuing_reg && credit && (all_count < BUF_ROOM) &&
      (tag_count_reg[tag_reg] < LOOK_AHEAD);
  wire [AW-1:0] front_low = front_reg[AW-1:0] - 1'b1;

  // Gap at the boundary in global and extension modes
  wire gap = !local_reg && !aborted_reg && ((row_reg == {CW{1'b0}}) != (col_reg == {CW{1'b0}}));

  always @* begin
    state_next      = state_reg;
    tag_next        = tag_reg;
    local_next      = local_reg;
    aborted_next    = aborted_reg;
    ended_next      = 1'b0;
    row_next        = row_reg;
    col_next        = col_reg;
    off_next        = off_reg;
    low_next        = low_reg;
    path_next       = path_reg;
    issuing_next    = issuing_reg;
    dir_next        = dir_reg;
    first_next      = first_reg;
    front_next      = front_reg;
    base_next       = base_reg;
    item_start_next = item_start_reg;
    item_steps_next = item_steps_reg;
    item_op0_next   = item_op0_reg;
    item_op1_next   = item_op1_reg;
    item_gap_next   = item_gap_reg;
    item_len_next   = item_len_reg;
    item_close_next = item_close_reg;
    item_end_next   = item_end_reg;
    item_slot_next  = item_slot_reg;

    // Clear the item once it moves on
    if (advance_i) begin
      item_start_next = 1'b0;
      item_steps_next = 2'd0;
      item_gap_next   = 1'b0;
      item_close_next = 1'b0;
      item_end_next   = 1'b0;
    end

    // Start a walk at the end cell in state H
    if (start_i) begin
      state_next   = WALK_MARK;
      tag_next     = start_slot_i;
      local_next   = local_i;
      aborted_next = 1'b0;
      row_next     = start_row_i;
      col_next     = start_col_i;
      off_next     = (start_row_i > WIN_TOP) ? WIN_TOP[OFF_W-1:0] : start_row_i[OFF_W-1:0];
      low_next     = 1'b0;
      path_next    = PATH_H;
      issuing_next = 1'b1;
      dir_next     = dir_i;
      first_next   = 1'b1;
      front_next   = start_row_i + start_col_i - 16'd2;
    end

    // Request the next pair
    if (issue) begin
      first_next = 1'b0;
      base_next  = base_new;
      front_next = front_reg - 16'd2;
      if (front_reg < 16'd2) begin
        issuing_next = 1'b0;
      end
    end

    if (advance_i) begin
      case (state_reg)
        WALK_MARK: begin
          item_start_next = 1'b1;
          item_slot_next = tag_reg;
          state_next = WALK_RUN;
        end

        WALK_RUN: begin
          if (abort_i) begin
            aborted_next = 1'b1;
            issuing_next = 1'b0;
            state_next   = WALK_GAP;
            ended_next   = 1'b1;
          end else if (take) begin
            item_steps_next = {1'b0, !zero1} + {1'b0, moved2};
            item_op0_next = op1;
            item_op1_next = op2;
            row_next = row_reg - {{(CW - 2) {1'b0}}, rows_gone};
            col_next = col_reg - {{(CW - 2) {1'b0}}, cols_gone};
            off_next = off_now - {{(OFF_W - 2) {1'b0}}, rows_gone};
            low_next = low_reg ^ odd1 ^ odd2;
            path_next = second ? path2 : path1;
            if (stop) begin
              issuing_next = 1'b0;
              state_next   = WALK_GAP;
              ended_next   = 1'b1;
            end
          end
        end

        WALK_GAP: begin
          if (gap) begin
            item_gap_next = 1'b1;
            item_op0_next = (col_reg == {CW{1'b0}}) ? OP_I : OP_D;
            item_len_next = (col_reg == {CW{1'b0}}) ? row_reg : col_reg;
          end
          state_next = WALK_CLOSE;
        end

        WALK_CLOSE: begin
          item_close_next = 1'b1;
          state_next = WALK_END;
        end

        WALK_END: begin
          item_end_next = 1'b1;
          state_next = WALK_IDLE;
        end

        default: begin
        end
      endcase
    end
  end

  // Count requests and entries
  wire [OUT_W-1:0] out_count_next = out_count_reg + {{(OUT_W - 1) {1'b0}}, issue} -
      {{(OUT_W - 1) {1'b0}}, rt_valid_i};
  wire [COUNT_W-1:0] tag0_count_next = tag_count_reg[0] +
      {{(COUNT_W - 1) {1'b0}}, issue && !tag_reg} - {{(COUNT_W - 1) {1'b0}}, pop && !head_tag};
  wire [COUNT_W-1:0] tag1_count_next = tag_count_reg[1] +
      {{(COUNT_W - 1) {1'b0}}, issue && tag_reg} - {{(COUNT_W - 1) {1'b0}}, pop && head_tag};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= WALK_IDLE;
      tag_reg          <= 1'b0;
      aborted_reg      <= 1'b0;
      ended_reg        <= 1'b0;
      issuing_reg      <= 1'b0;
      first_reg        <= 1'b0;
      rd_valid_reg     <= 1'b0;
      out_count_reg    <= {OUT_W{1'b0}};
      tag_count_reg[0] <= {COUNT_W{1'b0}};
      tag_count_reg[1] <= {COUNT_W{1'b0}};
      issue_ptr_reg    <= {COUNT_W{1'b0}};
      ret_ptr_reg      <= {COUNT_W{1'b0}};
      seen_ptr_reg     <= {COUNT_W{1'b0}};
      head_ptr_reg     <= {COUNT_W{1'b0}};
      item_start_reg   <= 1'b0;
      item_steps_reg   <= 2'd0;
      item_gap_reg     <= 1'b0;
      item_close_reg   <= 1'b0;
      item_end_reg     <= 1'b0;
    end else begin
      state_reg        <= state_next;
      tag_reg          <= tag_next;
      aborted_reg      <= aborted_next;
      ended_reg        <= ended_next;
      issuing_reg      <= issuing_next;
      first_reg        <= first_next;
      rd_valid_reg     <= issue;
      out_count_reg    <= out_count_next;
      tag_count_reg[0] <= tag0_count_next;
      tag_count_reg[1] <= tag1_count_next;
      issue_ptr_reg    <= issue_ptr_reg + {{(COUNT_W - 1) {1'b0}}, issue};
      ret_ptr_reg      <= ret_ptr_reg + {{(COUNT_W - 1) {1'b0}}, rt_valid_i};
      seen_ptr_reg     <= ret_ptr_reg;
      head_ptr_reg     <= head_ptr_reg + {{(COUNT_W - 1) {1'b0}}, pop};
      item_start_reg   <= item_start_next;
      item_steps_reg   <= item_steps_next;
      item_gap_reg     <= item_gap_next;
      item_close_reg   <= item_close_next;
      item_end_reg     <= item_end_next;
    end
  end

  // Positions, addresses and entry fields need no reset
  always @(posedge clk) begin
    local_reg     <= local_next;
    row_reg       <= row_next;
    col_reg       <= col_next;
    off_reg       <= off_next;
    low_reg       <= low_next;
    path_reg      <= path_next;
    dir_reg       <= dir_next;
    front_reg     <= front_next;
    base_reg      <= base_next;
    item_op0_reg  <= item_op0_next;
    item_op1_reg  <= item_op1_next;
    item_len_reg  <= item_len_next;
    item_slot_reg <= item_slot_next;
    if (issue) begin
      rd_addr0_reg <= dir_reg ? ~front_reg[AW-1:0] : front_reg[AW-1:0];
      rd_addr1_reg <= dir_reg ? ~front_low : front_low;
      rd_two_reg <= (front_reg != {DW{1'b0}});
      rd_base_reg <= base_new;
      entry_tag_reg[issue_ptr_reg[PTR_W-1:0]] <= tag_reg;
      entry_shift_reg[issue_ptr_reg[PTR_W-1:0]] <= first_reg ? {OFF_W{1'b0}} : base_drop;
    end
  end

  // Pair buffer, written in return order
  rds_ram_1r1w #(
      .WIDTH(PAIR_W),
      .DEPTH(BUF_DEPTH)
  ) u_pairs (
      .clk  (clk),
      .we   (rt_valid_i),
      .waddr(ret_ptr_reg[PTR_W-1:0]),
      .wdata({rt_bytes1_i, rt_bytes0_i}),
      .re   (1'b1),
      .raddr(read_index),
      .rdata(pair_bytes)
  );

  assign rd_valid_o = rd_valid_reg;
  assign rd_addr0_o = rd_addr0_reg;
  assign rd_addr1_o = rd_addr1_reg;
  assign rd_two_o = rd_two_reg;
  assign rd_base_o = rd_base_reg;
  assign item_start_o = item_start_reg;
  assign item_steps_o = item_steps_reg;
  assign item_op0_o = item_op0_reg;
  assign item_op1_o = item_op1_reg;
  assign item_gap_o = item_gap_reg;
  assign item_len_o = item_len_reg;
  assign item_close_o = item_close_reg;
  assign item_end_o = item_end_reg;
  assign item_slot_o = item_slot_reg;
  assign busy_o = (state_reg != WALK_IDLE);
  assign reading_o = walking;
  assign front_o = issuing_reg ? front_reg : {DW{1'b0}};
  assign ended_o = ended_reg;
  assign stop_row_o = row_reg;
  assign stop_col_o = col_reg;
  assign tag_free_o = {tag_count_reg[1] == {COUNT_W{1'b0}}, tag_count_reg[0] == {COUNT_W{1'b0}}};
  assign quiet_o = (out_count_reg == {OUT_W{1'b0}}) && (all_count == {COUNT_W{1'b0}});

endmodule
