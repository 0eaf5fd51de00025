// Traceback store allocation of one group leader

`include "rds_defs.vh"

module rds_tballoc (
    input  wire                   clk,
    input  wire                   rst_n,
    // Job starts from the sequencer
    input  wire                   tbj_start_i,
    output wire                   tbj_dir_o,
    output wire                   tbj_block_o,
    // Row writes of the running job
    input  wire                   tbw_req_i,
    input  wire [`RDS_DIAG_W-1:0] tbw_d_i,
    output wire                   tbw_hold_o,
    // Walk of the oldest job
    output wire                   walk_dir_o,
    input  wire [`RDS_DIAG_W-1:0] walk_front_i,
    input  wire                   walk_active_i,
    input  wire                   retire_i,
    // Store reads of the engine, issued and returned
    input  wire                   rd_issue_i,
    input  wire                   rd_return_i,
    output wire                   idle_o
);

  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer DW = `RDS_DIAG_W;
  localparam integer SUM_W = AW + 1;
  localparam integer READS_W = $clog2(`RDS_TB_RD_CREDITS + 1);

  localparam [SUM_W-1:0] LAST_ROW = `RDS_TB_DEPTH - 1;
  localparam [SUM_W-1:0] SUM_ONE = 1;
  localparam [AW-1:0] ROW_ZERO = 0;
  localparam [READS_W-1:0] READS_ZERO = 0;
  localparam [READS_W-1:0] READS_ONE = 1;
  localparam [1:0] COUNT_ONE = 2'd1;
  localparam [1:0] COUNT_TWO = 2'd2;

  // Reads may be in flight for up to two anti-diagonals a credit above the
  // walk front, which counts the next anti-diagonal to be asked for.
  localparam [DW:0] READ_MARGIN = 2 * `RDS_TB_RD_CREDITS;

  // Directions of the next job and of the oldest job the engine has not retired
  reg dir_reg;
  reg walk_dir_reg;

  // Regions held, oldest first
  // A region is kept as the highest anti-diagonal that may still be read,
  // which is the highest one its job asked to write until the walk lowers it.
  reg [1:0] count_reg;
  reg [AW-1:0] old_unread_reg;
  reg [AW-1:0] new_unread_reg;

  // Regions at the front that the engine has retired, waiting for the reads
  // issued before the retire to return
  reg [1:0] retired_count_reg;
  reg [READS_W-1:0] reads_reg;
  reg [READS_W-1:0] drain_reg;

  // A job has started and has not yet asked for a row
  reg fresh_reg;

  // A retire in the last cycle
  reg retired_reg;

  reg hold_reg;
  reg block_reg;

  // Requests stay below the depth, so the row bits carry the anti-diagonal
  wire [AW-1:0] req_d = tbw_d_i[AW-1:0];
  wire unused_req = ^tbw_d_i[DW-1:AW];

  // Count the engine's reads and those a retire waits for
  wire [READS_W-1:0] reads_next = reads_reg + {{(READS_W - 1) {1'b0}}, rd_issue_i} -
      {{(READS_W - 1) {1'b0}}, rd_return_i};
  wire release_front = (retired_count_reg != 2'd0) && (drain_reg == READS_ZERO);

  // The walk shows the oldest region the engine has not retired. Its front is
  // taken only while that is the oldest region held, and not in the cycle
  // after a retire, so that a front that still shows the retired job is never
  // applied to the next one.
  wire walk_seen = walk_active_i && !retired_reg && (retired_count_reg == 2'd0) &&
      (count_reg != 2'd0);
  wire [DW:0] walk_limit = {1'b0, walk_front_i} + READ_MARGIN;

  // Raise the newest region to the writer and lower the oldest to the walk
  reg [AW-1:0] old_unread_upd;
  reg [AW-1:0] new_unread_upd;
  always @(*) begin
    old_unread_upd = old_unread_reg;
    new_unread_upd = new_unread_reg;
    if (tbw_req_i && (count_reg == COUNT_ONE) && (req_d > old_unread_reg)) begin
      old_unread_upd = req_d;
    end
    if (tbw_req_i && (count_reg == COUNT_TWO) && (req_d > new_unread_reg)) begin
      new_unread_upd = req_d;
    end
    if (walk_seen && (walk_limit < {{(DW + 1 - AW) {1'b0}}, old_unread_upd})) begin
      old_unread_upd = walk_limit[AW-1:0];
    end
  end

  // Release the oldest region and add the started job's
  wire [1:0] count_kept = count_reg - {1'b0, release_front};
  wire [1:0] count_next = count_kept + {1'b0, tbj_start_i};
  reg [AW-1:0] old_unread_next;
  reg [AW-1:0] new_unread_next;
  always @(*) begin
    old_unread_next = old_unread_upd;
    new_unread_next = new_unread_upd;
    if (release_front) begin
      old_unread_next = new_unread_upd;
    end
    if (tbj_start_i && (count_kept == 2'd0)) begin
      old_unread_next = ROW_ZERO;
    end
    if (tbj_start_i && (count_kept != 2'd0)) begin
      new_unread_next = ROW_ZERO;
    end
  end

  // Hold the writer a cycle ahead
  // The next request is at most one anti-diagonal past this one, and a job
  // that has not asked yet starts at anti-diagonal 0, so probing d + 1
  // covers the next cycle whatever the sequencer does.
  wire expect_first = tbj_start_i || (fresh_reg && !tbw_req_i);
  wire [SUM_W-1:0] probe = expect_first ? SUM_ONE : {1'b0, req_d} + SUM_ONE;
  wire [SUM_W-1:0] reach = probe + {1'b0, old_unread_next};
  wire writing = expect_first || tbw_req_i;
  wire hold_next = (count_next == COUNT_TWO) && writing && (reach >= LAST_ROW);

  // Update the state
  always @(posedge clk) begin
    if (!rst_n) begin
      dir_reg <= 1'b0;
      walk_dir_reg <= 1'b0;
      count_reg <= 2'd0;
      old_unread_reg <= ROW_ZERO;
      new_unread_reg <= ROW_ZERO;
      retired_count_reg <= 2'd0;
      reads_reg <= READS_ZERO;
      drain_reg <= READS_ZERO;
      fresh_reg <= 1'b0;
      retired_reg <= 1'b0;
      hold_reg <= 1'b0;
      block_reg <= 1'b0;
    end else begin
      if (tbj_start_i) dir_reg <= !dir_reg;
      if (retire_i) walk_dir_reg <= !walk_dir_reg;
      count_reg <= count_next;
      old_unread_reg <= old_unread_next;
      new_unread_reg <= new_unread_next;
      retired_count_reg <= retired_count_reg + {1'b0, retire_i} - {1'b0, release_front};
      reads_reg <= reads_next;
      if (retire_i) drain_reg <= reads_next;
      else if (rd_return_i && (drain_reg != READS_ZERO)) drain_reg <= drain_reg - READS_ONE;
      if (tbj_start_i) fresh_reg <= 1'b1;
      else if (tbw_req_i) fresh_reg <= 1'b0;
      retired_reg <= retire_i;
      hold_reg <= hold_next;
      block_reg <= (count_next == COUNT_TWO);
    end
  end

  assign tbj_dir_o = dir_reg;
  assign tbj_block_o = block_reg;
  assign tbw_hold_o = hold_reg;
  assign walk_dir_o = walk_dir_reg;
  assign idle_o = (count_reg == 2'd0);

endmodule
