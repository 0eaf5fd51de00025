// Feeder verdict list and completion order

`include "rds_defs.vh"

module rds_feeder_verdicts #(
    parameter ENTRIES = 8,
    parameter ENTRY_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Squashes of the queues
    input wire [           `RDS_NUM_QUEUES-1:0] squash_i,
    input wire [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,

    // Starts in pick order: a job on the core, or a filtered job into the list
    input  wire                           core_start_i,
    input  wire                           push_i,
    input  wire [         `RDS_CTX_W-1:0] push_ctx_i,
    input  wire [`RDS_SCREEN_BOUND_W-1:0] push_bound_i,
    input  wire                           push_unreported_i,
    input  wire                           report_i,
    output wire                           room_o,
    output wire                           reported_o,

    // Oldest completion: a core result, or the filtered job at the head
    output wire                           core_turn_o,
    input  wire                           core_done_i,
    output wire                           head_valid_o,
    output wire [         `RDS_CTX_W-1:0] head_ctx_o,
    output wire [`RDS_SCREEN_BOUND_W-1:0] head_bound_o,
    input  wire                           head_take_i,

    // Squashed entry, which leaves at once without a record
    output wire                  drop_valid_o,
    output wire [`RDS_CTX_W-1:0] drop_ctx_o,
    input  wire                  drop_take_i
);

  localparam QUEUES = `RDS_NUM_QUEUES;
  localparam IDX_W = `RDS_IDX_W;
  localparam TOKEN_W = ENTRY_W + 1;
  localparam ORDER_DEPTH = 16;
  localparam ORDER_COUNT_W = 5;

  integer e;

  // Entries stay allocated until their turn in the order passes, and live
  // until they leave, in order or as a squashed drop
  reg [ENTRIES-1:0] alloc_reg;
  reg [ENTRIES-1:0] live_reg;
  reg [ENTRIES-1:0] squash_reg;
  reg [`RDS_CTX_W-1:0] ctx_reg[0:ENTRIES-1];
  reg [`RDS_SCREEN_BOUND_W-1:0] bound_reg[0:ENTRIES-1];

  // Entries whose start is not yet reported, and the entry taken last
  // Only the youngest entry can wait for its report, because no job enters
  // or starts behind it, so a report always names the entry taken last.
  reg [ENTRIES-1:0] unreported_reg;
  reg [ENTRY_W-1:0] last_entry_reg;

  // Order of starts, a core job or a list entry each
  wire order_valid;
  wire [TOKEN_W-1:0] order_head;
  wire unused_order_full;
  wire [ORDER_COUNT_W-1:0] unused_order_count;
  wire head_is_entry = order_valid && order_head[ENTRY_W];
  wire [ENTRY_W-1:0] head_entry = order_head[ENTRY_W-1:0];
  wire head_live = live_reg[head_entry];

  // Free entry for the next filtered job
  reg free_found;
  reg [ENTRY_W-1:0] free_entry;
  always @(*) begin
    free_found = 1'b0;
    free_entry = {ENTRY_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!alloc_reg[e]) begin
        free_found = 1'b1;
        free_entry = e[ENTRY_W-1:0];
      end
    end
  end

  // Squashed live entry, lowest first
  reg drop_found;
  reg [ENTRY_W-1:0] drop_entry;
  always @(*) begin
    drop_found = 1'b0;
    drop_entry = {ENTRY_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (live_reg[e] && squash_reg[e]) begin
        drop_found = 1'b1;
        drop_entry = e[ENTRY_W-1:0];
      end
    end
  end

  // Pass an entry that already left, once its turn comes
  wire head_gone = head_is_entry && !head_live;
  wire head_leave = head_valid_o && head_take_i;
  wire order_pop = head_gone || head_leave || (core_done_i && order_valid && !order_head[ENTRY_W]);

  // Judge each entry a cycle ahead, like the slots
  function squashed;
    input [`RDS_QUEUE_W-1:0] queue;
    input [IDX_W-1:0] seq;
    input [QUEUES-1:0] squash;
    input [QUEUES*IDX_W-1:0] squash_seq;
    reg [IDX_W-1:0] from_squash;
    begin
      from_squash = seq - squash_seq[queue*IDX_W+:IDX_W];
      squashed = squash[queue] && !from_squash[IDX_W-1];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg  <= {ENTRIES{1'b0}};
      live_reg   <= {ENTRIES{1'b0}};
      squash_reg <= {ENTRIES{1'b0}};
      unreported_reg <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        squash_reg[e] <= live_reg[e] &&
            squashed(ctx_reg[e][`RDS_CTX_QUEUE], ctx_reg[e][`RDS_CTX_SEQ], squash_i, squash_seq_i);
      end

      // Leave in order, or at once when squashed
      if (head_leave) begin
        live_reg[head_entry] <= 1'b0;
      end
      if (drop_valid_o && drop_take_i) begin
        live_reg[drop_entry] <= 1'b0;
      end
      if (order_pop && head_is_entry) begin
        alloc_reg[head_entry] <= 1'b0;
      end

      // Note the report of the youngest entry's start
      if (report_i) begin
        unreported_reg[last_entry_reg] <= 1'b0;
      end

      // Take a filtered job
      if (push_i) begin
        alloc_reg[free_entry] <= 1'b1;
        live_reg[free_entry] <= 1'b1;
        squash_reg[free_entry] <= 1'b0;
        unreported_reg[free_entry] <= push_unreported_i;
      end
    end
  end

  // Entry payloads need no reset
  always @(posedge clk) begin
    if (push_i) begin
      ctx_reg[free_entry]   <= push_ctx_i;
      bound_reg[free_entry] <= push_bound_i;
      last_entry_reg        <= free_entry;
    end
  end

  rds_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (core_start_i || push_i),
      .push_data_i({push_i, push_i ? free_entry : {ENTRY_W{1'b0}}}),
      .pop_i      (order_pop),
      .valid_o    (order_valid),
      .head_o     (order_head),
      .full_o     (unused_order_full),
      .count_o    (unused_order_count),
      .drop_i     (2'b00)
  );

  assign room_o = free_found;
  assign reported_o = (live_reg & ~unreported_reg) != {ENTRIES{1'b0}};
  assign core_turn_o = order_valid && !order_head[ENTRY_W];

  // An entry leaves in order only once its start is reported
  assign head_valid_o = head_is_entry && head_live && !squash_reg[head_entry] &&
      !unreported_reg[head_entry];
  assign head_ctx_o = ctx_reg[head_entry];
  assign head_bound_o = bound_reg[head_entry];
  assign drop_valid_o = drop_found;
  assign drop_ctx_o = ctx_reg[drop_entry];

endmodule
