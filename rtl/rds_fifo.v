// Register FIFO

module rds_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter DROP    = 0,
    parameter MARK_W  = 1,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // Write side
    input wire             push_i,
    input wire [WIDTH-1:0] push_data_i,

    // Read side
    input  wire               pop_i,
    output wire               valid_o,
    output wire [  WIDTH-1:0] head_o,
    output wire               full_o,
    output wire [COUNT_W-1:0] count_o,

    // Marks whose entries leave at once, read only with DROP set
    input wire [(1 << MARK_W)-1:0] drop_i
);

  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_ZERO = 0;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  wire write;
  wire [COUNT_W-1:0] dropped;
  wire [COUNT_W-1:0] dropped_behind;

  generate
    if (DROP != 0) begin : g_drop
      integer k;
      reg [COUNT_W-1:0] behind_count;
      reg run;
      reg [PTR_W-1:0] slot;
      reg [MARK_W-1:0] mark;

      // Count the entries with a dropped mark behind the head
      // Marks are pushed one job after another, so the dropped entries form a
      // run. The run leaves with the head whether a drop or a pop takes it.
      // The pop selects the count afterwards to keep it off this chain.
      always @(*) begin
        behind_count = COUNT_ZERO;
        run = 1'b1;
        slot = head_reg;
        mark = {MARK_W{1'b0}};
        for (k = 1; k < DEPTH; k = k + 1) begin
          slot = head_reg + k[PTR_W-1:0];
          mark = mem_reg[slot][MARK_W-1:0];
          run  = run && (k[COUNT_W-1:0] < count_reg) && drop_i[mark];
          if (run) begin
            behind_count = k[COUNT_W-1:0];
          end
        end
      end

      wire head_dropped = (count_reg != COUNT_ZERO) && drop_i[head_o[MARK_W-1:0]];

      // Turn away an entry pushed with a dropped mark
      assign write = push_i && !drop_i[push_data_i[MARK_W-1:0]];
      assign dropped = head_dropped ? behind_count + COUNT_ONE : COUNT_ZERO;
      assign dropped_behind = behind_count;
    end else begin : g_plain
      assign write = push_i;
      assign dropped = COUNT_ZERO;
      assign dropped_behind = COUNT_ZERO;

      wire unused_drop = ^drop_i;
    end
  endgenerate

  // A pop takes the head, which is never a dropped entry, and the dropped run behind it
  wire [COUNT_W-1:0] leave = pop_i ? dropped_behind + COUNT_ONE : dropped;
  wire [COUNT_W-1:0] enter = write ? COUNT_ONE : COUNT_ZERO;

  // Pointers wrap with DEPTH a power of two
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= PTR_ZERO;
      tail_reg  <= PTR_ZERO;
      count_reg <= COUNT_ZERO;
    end else begin
      head_reg  <= head_reg + leave[PTR_W-1:0];
      tail_reg  <= tail_reg + (write ? PTR_ONE : PTR_ZERO);
      count_reg <= count_reg + enter - leave;
    end
  end

  // Entries need no reset
  always @(posedge clk) begin
    if (write) begin
      mem_reg[tail_reg] <= push_data_i;
    end
  end

  assign valid_o = count_reg != COUNT_ZERO;
  assign head_o  = mem_reg[head_reg];
  assign full_o  = count_reg == FULL;
  assign count_o = count_reg;

endmodule
