// Trap and error unit

`include "rds_defs.vh"

module rds_trap (
    input wire clk,
    input wire rst_n,

    // Dispatch faults of the group leaders
    input wire [             `RDS_NUM_ARRAYS-1:0] disp_valid_i,
    input wire [`RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] disp_queue_i,
    input wire [  `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] disp_seq_i,
    input wire [  `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] disp_index_i,
    input wire [`RDS_NUM_ARRAYS*`RDS_CAUSE_W-1:0] disp_cause_i,

    // Faults of running jobs at their commit points, from the feeders (0 to 3)
    // and the traceback engines (4 to 7)
    input wire [             `RDS_NUM_ARRAYS*2-1:0] commit_valid_i,
    input wire [`RDS_NUM_ARRAYS*2*`RDS_QUEUE_W-1:0] commit_queue_i,
    input wire [  `RDS_NUM_ARRAYS*2*`RDS_IDX_W-1:0] commit_seq_i,
    input wire [  `RDS_NUM_ARRAYS*2*`RDS_IDX_W-1:0] commit_index_i,
    input wire [`RDS_NUM_ARRAYS*2*`RDS_CAUSE_W-1:0] commit_cause_i,
    input wire [             `RDS_NUM_ARRAYS*2-1:0] commit_last_ok_i,
    input wire [ `RDS_NUM_ARRAYS*2*`RDS_DIAG_W-1:0] commit_last_d_i,
    input wire [`RDS_NUM_ARRAYS*2*`RDS_SCORE_W-1:0] commit_score_i,

    // Completion records returned
    input wire                    done_valid_i,
    input wire [`RDS_QUEUE_W-1:0] done_queue_i,
    input wire [  `RDS_IDX_W-1:0] done_seq_i,
    input wire                    done_err_i,
    input wire [`RDS_CAUSE_W-1:0] done_cause_i,
    input wire                    done_last_ok_i,
    input wire [ `RDS_DIAG_W-1:0] done_last_d_i,
    input wire [`RDS_SCORE_W-1:0] done_score_i,
    input wire [  `RDS_IDX_W-1:0] done_index_i,

    // Queue state
    input wire [           `RDS_NUM_QUEUES-1:0] squash_i,
    input wire [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    input wire [           `RDS_NUM_QUEUES-1:0] busy_i,
    input wire [           `RDS_NUM_QUEUES-1:0] record_wait_i,
    input wire [           `RDS_NUM_QUEUES-1:0] release_i,
    input wire [           `RDS_NUM_QUEUES-1:0] clear_i,

    // Halts, to the queues
    output wire [                 `RDS_NUM_QUEUES-1:0] halt_o,
    output wire [      `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_index_o,
    output wire [      `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_seq_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] halting_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] halting_pick_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] halting_drop_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] halting_squash_o,
    output wire [ `RDS_NUM_ARRAYS*`RDS_NUM_QUEUES-1:0] halting_feed_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] halting_start_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] halted_o,
    output wire [      `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_squash_seq_o,
    output wire [                 `RDS_NUM_QUEUES-1:0] irq_o,
    output wire [`RDS_NUM_QUEUES*`RDS_AXIL_DATA_W-1:0] trap_info_o,
    output wire [`RDS_NUM_QUEUES*`RDS_AXIL_DATA_W-1:0] trap_pos_o,
    output wire [`RDS_NUM_QUEUES*`RDS_AXIL_DATA_W-1:0] trap_score_o,

    // Trap count, to the register slave
    output wire [`RDS_AXIL_DATA_W-1:0] stat_traps_o
);

  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer LEADERS = `RDS_NUM_ARRAYS;
  localparam integer COMMITS = 2 * `RDS_NUM_ARRAYS;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer CAUSE_W = `RDS_CAUSE_W;
  localparam integer DIAG_W = `RDS_DIAG_W;
  localparam integer SCORE_W = `RDS_SCORE_W;
  localparam integer DATA_W = `RDS_AXIL_DATA_W;
  localparam integer COUNT_W = QW + 1;

  // A job is squashed while its queue squashes from its sequence number on
  function squashed;
    input squash;
    input [IDX_W-1:0] squash_seq;
    input [IDX_W-1:0] seq;
    reg [IDX_W-1:0] from_squash;
    begin
      from_squash = seq - squash_seq;
      squashed = squash && !from_squash[IDX_W-1];
    end
  endfunction

  // Halt state and trap registers of each queue
  reg [QUEUES-1:0] halting_reg;
  reg [QUEUES-1:0] halting_next;
  (* keep *) reg [QUEUES-1:0] halting_pick_reg;
  (* keep *) reg [QUEUES-1:0] halting_drop_reg;
  (* keep *) reg [QUEUES-1:0] halting_squash_reg;
  (* keep *) reg [QUEUES-1:0] halting_start_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] halting_feed_reg;
  reg [QUEUES-1:0] halted_reg;
  reg [QUEUES-1:0] halted_next;
  reg [QUEUES*IDX_W-1:0] squash_from_reg;
  reg [QUEUES*IDX_W-1:0] squash_from_next;
  reg [QUEUES*CAUSE_W-1:0] cause_reg;
  reg [QUEUES*CAUSE_W-1:0] cause_next;
  reg [QUEUES-1:0] last_ok_reg;
  reg [QUEUES-1:0] last_ok_next;
  reg [QUEUES-1:0] failed_reg;
  reg [QUEUES-1:0] failed_next;
  reg [QUEUES*IDX_W-1:0] index_reg;
  reg [QUEUES*IDX_W-1:0] index_next;
  reg [QUEUES*DIAG_W-1:0] last_d_reg;
  reg [QUEUES*DIAG_W-1:0] last_d_next;
  reg [QUEUES*IDX_W-1:0] seq_reg;
  reg [QUEUES*IDX_W-1:0] seq_next;
  reg [QUEUES*SCORE_W-1:0] score_reg;
  reg [QUEUES*SCORE_W-1:0] score_next;
  reg [QUEUES-1:0] halt_reg;
  reg [DATA_W-1:0] stat_traps_reg;
  reg [DATA_W-1:0] stat_traps_next;

  // Route the dispatch faults to their queues
  // A queue runs on one group, so at most one leader dispatches a job of it
  // in a cycle.
  reg [QUEUES-1:0] disp_hit;
  reg [QUEUES*IDX_W-1:0] disp_seq;
  reg [QUEUES*IDX_W-1:0] disp_index;
  reg [QUEUES*CAUSE_W-1:0] disp_cause;
  integer a;
  integer r;
  always @* begin
    disp_hit   = {QUEUES{1'b0}};
    disp_seq   = {(QUEUES * IDX_W) {1'b0}};
    disp_index = {(QUEUES * IDX_W) {1'b0}};
    disp_cause = {(QUEUES * CAUSE_W) {1'b0}};
    for (a = 0; a < LEADERS; a = a + 1) begin
      r = {28'd0, disp_queue_i[a*QW+:QW]};
      if (disp_valid_i[a]) begin
        disp_hit[r] = 1'b1;
        disp_seq[r*IDX_W+:IDX_W] = disp_seq_i[a*IDX_W+:IDX_W];
        disp_index[r*IDX_W+:IDX_W] = disp_index_i[a*IDX_W+:IDX_W];
        disp_cause[r*CAUSE_W+:CAUSE_W] = disp_cause_i[a*CAUSE_W+:CAUSE_W];
      end
    end
  end

  // Keep the oldest of the commits made for one queue in one cycle
  // A feeder and an engine can both commit for one queue, the engine for the
  // older job still walking. Equal sequence numbers go to the lower source.
  reg [COMMITS-1:0] commit_wins;
  reg [IDX_W-1:0] seq_gap;
  integer i;
  integer j;
  always @* begin
    seq_gap = {IDX_W{1'b0}};
    for (i = 0; i < COMMITS; i = i + 1) begin
      commit_wins[i] = commit_valid_i[i];
      for (j = 0; j < COMMITS; j = j + 1) begin
        seq_gap = commit_seq_i[j*IDX_W+:IDX_W] - commit_seq_i[i*IDX_W+:IDX_W];
        if ((j != i) && commit_valid_i[j] &&
            (commit_queue_i[j*QW+:QW] == commit_queue_i[i*QW+:QW]) &&
            (seq_gap[IDX_W-1] || ((seq_gap == {IDX_W{1'b0}}) && (j < i)))) begin
          commit_wins[i] = 1'b0;
        end
      end
    end
  end

  // Judge each commit against its queue's squash beside the oldest-first
  // compare, so that the two subtractions run side by side
  // The compare is written out rather than calling squashed, whose local
  // variable is static and would then be written by two processes, which
  // the formal front end reads as two drivers.
  reg [COMMITS-1:0] commit_live;
  reg [IDX_W-1:0] commit_from_squash;
  integer v;
  integer u;
  always @* begin
    commit_from_squash = {IDX_W{1'b0}};
    for (v = 0; v < COMMITS; v = v + 1) begin
      u = {28'd0, commit_queue_i[v*QW+:QW]};
      commit_from_squash = commit_seq_i[v*IDX_W+:IDX_W] - squash_seq_i[u*IDX_W+:IDX_W];
      commit_live[v] = !(squash_i[u] && !commit_from_squash[IDX_W-1]);
    end
  end

  // Route the winning commits to their queues
  reg [QUEUES-1:0] commit_hit;
  reg [QUEUES-1:0] commit_kept;
  reg [QUEUES*IDX_W-1:0] commit_seq;
  reg [QUEUES*IDX_W-1:0] commit_index;
  reg [QUEUES*CAUSE_W-1:0] commit_cause;
  reg [QUEUES-1:0] commit_last_ok;
  reg [QUEUES*DIAG_W-1:0] commit_last_d;
  reg [QUEUES*SCORE_W-1:0] commit_score;
  integer c;
  integer t;
  always @* begin
    commit_hit     = {QUEUES{1'b0}};
    commit_kept    = {QUEUES{1'b0}};
    commit_seq     = {(QUEUES * IDX_W) {1'b0}};
    commit_index   = {(QUEUES * IDX_W) {1'b0}};
    commit_cause   = {(QUEUES * CAUSE_W) {1'b0}};
    commit_last_ok = {QUEUES{1'b0}};
    commit_last_d  = {(QUEUES * DIAG_W) {1'b0}};
    commit_score   = {(QUEUES * SCORE_W) {1'b0}};
    for (c = 0; c < COMMITS; c = c + 1) begin
      t = {28'd0, commit_queue_i[c*QW+:QW]};
      if (commit_wins[c]) begin
        commit_hit[t] = 1'b1;
        commit_kept[t] = commit_live[c];
        commit_seq[t*IDX_W+:IDX_W] = commit_seq_i[c*IDX_W+:IDX_W];
        commit_index[t*IDX_W+:IDX_W] = commit_index_i[c*IDX_W+:IDX_W];
        commit_cause[t*CAUSE_W+:CAUSE_W] = commit_cause_i[c*CAUSE_W+:CAUSE_W];
        commit_last_ok[t] = commit_last_ok_i[c];
        commit_last_d[t*DIAG_W+:DIAG_W] = commit_last_d_i[c*DIAG_W+:DIAG_W];
        commit_score[t*SCORE_W+:SCORE_W] = commit_score_i[c*SCORE_W+:SCORE_W];
      end
    end
  end

  // Decide each queue's halt
  // The queues see a halt one cycle later, from halt_reg, index_reg and
  // squash_from_reg, to keep the commit compare off their FETCH registers.
  reg [QUEUES-1:0] halt;
  reg [QUEUES*IDX_W-1:0] halt_seq;
  reg [QUEUES-1:0] leave;
  reg [QUEUES-1:0] record_failed;
  reg disp_take;
  reg commit_take;
  reg fail_take;
  reg [IDX_W-1:0] queue_squash_seq;
  integer q;
  always @* begin
    halting_next     = halting_reg;
    halted_next      = halted_reg;
    squash_from_next = squash_from_reg;
    cause_next       = cause_reg;
    last_ok_next     = last_ok_reg;
    failed_next      = failed_reg;
    index_next       = index_reg;
    last_d_next      = last_d_reg;
    seq_next         = seq_reg;
    score_next       = score_reg;
    halt             = {QUEUES{1'b0}};
    halt_seq         = {(QUEUES * IDX_W) {1'b0}};
    leave            = {QUEUES{1'b0}};
    record_failed    = {QUEUES{1'b0}};
    disp_take        = 1'b0;
    commit_take      = 1'b0;
    fail_take        = 1'b0;
    queue_squash_seq = {IDX_W{1'b0}};

    for (q = 0; q < QUEUES; q = q + 1) begin
      queue_squash_seq = squash_seq_i[q*IDX_W+:IDX_W];
      record_failed[q] = done_valid_i && done_err_i && (done_queue_i == q[QW-1:0]);
      disp_take = disp_hit[q] && !squashed(squash_i[q], queue_squash_seq, disp_seq[q*IDX_W+:IDX_W]);
      commit_take = commit_hit[q] && commit_kept[q];
      fail_take = record_failed[q] && !squashed(squash_i[q], queue_squash_seq, done_seq_i);

      // Halt on a dispatch fault, before anti-diagonal 0
      if (disp_take) begin
        halt_seq[q*IDX_W+:IDX_W] = disp_seq[q*IDX_W+:IDX_W] + 1'b1;
        cause_next[q*CAUSE_W+:CAUSE_W] = disp_cause[q*CAUSE_W+:CAUSE_W];
        last_ok_next[q] = 1'b0;
        index_next[q*IDX_W+:IDX_W] = disp_index[q*IDX_W+:IDX_W];
        last_d_next[q*DIAG_W+:DIAG_W] = {DIAG_W{1'b0}};
        seq_next[q*IDX_W+:IDX_W] = disp_seq[q*IDX_W+:IDX_W];
        score_next[q*SCORE_W+:SCORE_W] = {SCORE_W{1'b0}};
      end

      // Halt on a commit, which wins because a started job is older than one
      // in dispatch
      if (commit_take) begin
        halt_seq[q*IDX_W+:IDX_W] = commit_seq[q*IDX_W+:IDX_W] + 1'b1;
        cause_next[q*CAUSE_W+:CAUSE_W] = commit_cause[q*CAUSE_W+:CAUSE_W];
        last_ok_next[q] = commit_last_ok[q];
        index_next[q*IDX_W+:IDX_W] = commit_index[q*IDX_W+:IDX_W];
        last_d_next[q*DIAG_W+:DIAG_W] = commit_last_d[q*DIAG_W+:DIAG_W];
        seq_next[q*IDX_W+:IDX_W] = commit_seq[q*IDX_W+:IDX_W];
        score_next[q*SCORE_W+:SCORE_W] = commit_score[q*SCORE_W+:SCORE_W];
      end

      // Halt on a failed completion record, whose job is always the oldest
      // The record keeps its slot, so the squash starts at it.
      if (fail_take) begin
        halt_seq[q*IDX_W+:IDX_W] = done_seq_i;
        cause_next[q*CAUSE_W+:CAUSE_W] =
            (done_cause_i == `RDS_CAUSE_NONE) ? `RDS_CAUSE_AXI_WRITE : done_cause_i;
        last_ok_next[q] = done_last_ok_i;
        index_next[q*IDX_W+:IDX_W] = done_index_i;
        last_d_next[q*DIAG_W+:DIAG_W] = done_last_d_i;
        seq_next[q*IDX_W+:IDX_W] = done_seq_i;
        score_next[q*SCORE_W+:SCORE_W] = done_score_i;
      end

      // Enter halting and squash from one past the job, or from a failed slot
      if (disp_take || commit_take || fail_take) begin
        halt[q] = 1'b1;
        halting_next[q] = 1'b1;
        halted_next[q] = 1'b0;
        failed_next[q] = fail_take;
        squash_from_next[q*IDX_W+:IDX_W] = halt_seq[q*IDX_W+:IDX_W];
      end

      // Enter halted once the trap record is visible and the squashed jobs
      // have left
      if (halting_reg[q] && !halt[q] && !busy_i[q] && !record_wait_i[q]) begin
        leave[q] = 1'b1;
        halting_next[q] = 1'b0;
        halted_next[q] = 1'b1;
      end

      // Leave halted on resume, skip or reset
      if (release_i[q] || clear_i[q]) begin
        halted_next[q] = 1'b0;
      end

      // Clear the trap registers on a queue reset
      if (clear_i[q]) begin
        cause_next[q*CAUSE_W+:CAUSE_W] = {CAUSE_W{1'b0}};
        last_ok_next[q] = 1'b0;
        failed_next[q] = 1'b0;
        index_next[q*IDX_W+:IDX_W] = {IDX_W{1'b0}};
        last_d_next[q*DIAG_W+:DIAG_W] = {DIAG_W{1'b0}};
        seq_next[q*IDX_W+:IDX_W] = {IDX_W{1'b0}};
        score_next[q*SCORE_W+:SCORE_W] = {SCORE_W{1'b0}};
      end
    end
  end

  // Count the halts
  reg [COUNT_W-1:0] halt_count;
  integer h;
  always @* begin
    halt_count = {COUNT_W{1'b0}};
    for (h = 0; h < QUEUES; h = h + 1) begin
      halt_count = halt_count + {{(COUNT_W - 1) {1'b0}}, halt_reg[h]};
    end
    stat_traps_next = stat_traps_reg + {{(DATA_W - COUNT_W) {1'b0}}, halt_count};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_reg           <= {QUEUES{1'b0}};
      stat_traps_reg     <= {DATA_W{1'b0}};
      halting_reg        <= {QUEUES{1'b0}};
      halting_pick_reg   <= {QUEUES{1'b0}};
      halting_drop_reg   <= {QUEUES{1'b0}};
      halting_squash_reg <= {QUEUES{1'b0}};
      halting_start_reg  <= {QUEUES{1'b0}};
      halting_feed_reg   <= {(LEADERS * QUEUES) {1'b0}};
      halted_reg         <= {QUEUES{1'b0}};
      squash_from_reg    <= {(QUEUES * IDX_W) {1'b0}};
      cause_reg          <= {(QUEUES * CAUSE_W) {1'b0}};
      last_ok_reg        <= {QUEUES{1'b0}};
      failed_reg         <= {QUEUES{1'b0}};
      index_reg          <= {(QUEUES * IDX_W) {1'b0}};
      last_d_reg         <= {(QUEUES * DIAG_W) {1'b0}};
      seq_reg            <= {(QUEUES * IDX_W) {1'b0}};
      score_reg          <= {(QUEUES * SCORE_W) {1'b0}};
    end else begin
      halt_reg           <= halt;
      stat_traps_reg     <= stat_traps_next;
      halting_reg        <= halting_next;
      halting_pick_reg   <= halting_next;
      halting_drop_reg   <= halting_next;
      halting_squash_reg <= halting_next;
      halting_start_reg  <= halting_next;
      halting_feed_reg   <= {LEADERS{halting_next}};
      halted_reg         <= halted_next;
      squash_from_reg    <= squash_from_next;
      cause_reg          <= cause_next;
      last_ok_reg        <= last_ok_next;
      failed_reg         <= failed_next;
      index_reg          <= index_next;
      last_d_reg         <= last_d_next;
      seq_reg            <= seq_next;
      score_reg          <= score_next;
    end
  end

  // Build the register words
  genvar g;
  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_word
      reg [DATA_W-1:0] info;
      always @* begin
        info = {DATA_W{1'b0}};
        info[`RDS_TRAP_INFO_CAUSE] = cause_reg[g*CAUSE_W+:CAUSE_W];
        info[`RDS_TRAP_INFO_LAST_OK] = last_ok_reg[g];
        info[`RDS_TRAP_INFO_RECORD_FAILED] = failed_reg[g];
        info[`RDS_TRAP_INFO_INDEX] = index_reg[g*IDX_W+:IDX_W];
      end
      assign trap_info_o[g*DATA_W+:DATA_W] = info;
      assign trap_pos_o[g*DATA_W+:DATA_W] = {seq_reg[g*IDX_W+:IDX_W], last_d_reg[g*DIAG_W+:DIAG_W]};
      assign trap_score_o[g*DATA_W+:DATA_W] = score_reg[g*SCORE_W+:SCORE_W];
    end
  endgenerate

  // Outputs
  // A halt always loads index_reg and squash_from_reg with its index and
  // squash start, so they serve as the halt's index and sequence number.
  // Each queue reads its halting bit from nine registers loaded alike, one
  // each for its state and commands, its pick eligibility, the squash that the
  // pick unit reads, the squash that the trap unit, the engines, the writer and
  // the marks read, the squash of each feeder, and its start compare and
  // squash verdicts. That keeps the load small at the head of the paths through
  // the pick and the squash. The copies carry keep, so that synthesis does not
  // join them.
  assign halt_o = halt_reg;
  assign halt_index_o = index_reg;
  assign halt_seq_o = squash_from_reg;
  assign halting_o = halting_reg;
  assign halting_pick_o = halting_pick_reg;
  assign halting_drop_o = halting_drop_reg;
  assign halting_squash_o = halting_squash_reg;
  assign halting_start_o = halting_start_reg;
  assign halting_feed_o = halting_feed_reg;
  assign halted_o = halted_reg;
  assign halt_squash_seq_o = squash_from_reg;
  assign irq_o = leave | record_failed;
  assign stat_traps_o = stat_traps_reg;

endmodule
