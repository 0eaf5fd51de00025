// Screening marks of visible records

`include "rds_defs.vh"

module rds_qmgr_marks (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Completions from the result writer
    input  wire                                   done_valid_i,
    input  wire [               `RDS_QUEUE_W-1:0] done_queue_i,
    input  wire [                 `RDS_IDX_W-1:0] done_seq_i,
    input  wire                                   done_err_i,
    input  wire                                   done_trap_i,
    input  wire                                   done_screened_i,
    input  wire                                   done_filtered_i,
    // Queue state
    input  wire [ `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] cpl_prod_i,
    input  wire [            `RDS_NUM_QUEUES-1:0] squash_i,
    input  wire [ `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    input  wire [            `RDS_NUM_QUEUES-1:0] visible_i,
    // Records made visible in the cycle before, with SCREENED and FILTERED set
    output reg  [            `RDS_NUM_QUEUES-1:0] screened_o,
    output reg  [            `RDS_NUM_QUEUES-1:0] filtered_o
);

  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;

  // A queue makes a record visible either as its completion arrives in turn,
  // with the marks on the done port, or later as the queue's early trap
  // record, whose screened mark is kept here. A filtered record never traps,
  // so it is never early.
  //
  // Every event is judged a cycle late. The queue's squash start follows the
  // halting input, which arrives late, so its squash test is repeated here
  // on registered values, off that input's path.
  reg [QUEUES-1:0] visible_reg;
  reg done_valid_reg;
  reg [QW-1:0] done_queue_reg;
  reg [IDX_W-1:0] done_seq_reg;
  reg done_err_reg;
  reg done_trap_reg;
  reg done_screened_reg;
  reg done_filtered_reg;
  reg done_turn_reg;
  reg squash_reg;
  reg [IDX_W-1:0] squash_seq_reg;
  reg [QUEUES-1:0] early_screened_reg;
  reg [QUEUES-1:0] early_screened_next;

  // Find the completions that the queue took
  wire [IDX_W-1:0] from_squash = done_seq_reg - squash_seq_reg;
  wire done_taken = done_valid_reg && !done_err_reg && !(squash_reg && !from_squash[IDX_W-1]);
  wire done_shown = done_taken && done_turn_reg;
  wire done_early = done_taken && !done_turn_reg && done_trap_reg;

  integer q;
  always @* begin
    early_screened_next = early_screened_reg;
    screened_o = {QUEUES{1'b0}};
    filtered_o = {QUEUES{1'b0}};

    // Keep the mark of a new early record
    if (done_early) begin
      early_screened_next[done_queue_reg] = done_screened_reg;
    end

    // Mark each record made visible
    for (q = 0; q < QUEUES; q = q + 1) begin
      if (visible_reg[q]) begin
        if (done_shown && (done_queue_reg == q[QW-1:0])) begin
          screened_o[q] = done_screened_reg;
          filtered_o[q] = done_filtered_reg;
        end else begin
          screened_o[q] = early_screened_reg[q];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      visible_reg <= {QUEUES{1'b0}};
      done_valid_reg <= 1'b0;
      early_screened_reg <= {QUEUES{1'b0}};
    end else begin
      visible_reg <= visible_i;
      done_valid_reg <= done_valid_i;
      early_screened_reg <= early_screened_next;
    end
  end

  // Completion fields need no reset
  always @(posedge clk) begin
    done_queue_reg <= done_queue_i;
    done_seq_reg <= done_seq_i;
    done_err_reg <= done_err_i;
    done_trap_reg <= done_trap_i;
    done_screened_reg <= done_screened_i;
    done_filtered_reg <= done_filtered_i;
    done_turn_reg <= (done_seq_i == cpl_prod_i[done_queue_i*IDX_W+:IDX_W]);
    squash_reg <= squash_i[done_queue_i];
    squash_seq_reg <= squash_seq_i[done_queue_i*IDX_W+:IDX_W];
  end

endmodule
