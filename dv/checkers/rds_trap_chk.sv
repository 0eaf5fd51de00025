// Trap unit checkers

`include "rds_defs.vh"

module rds_trap_chk (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [               `RDS_NUM_ARRAYS-1:0] disp_valid_i,
    input logic [  `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] disp_queue_i,
    input logic [  `RDS_NUM_ARRAYS*`RDS_CAUSE_W-1:0] disp_cause_i,
    input logic [             `RDS_NUM_ARRAYS*2-1:0] commit_valid_i,
    input logic [`RDS_NUM_ARRAYS*2*`RDS_QUEUE_W-1:0] commit_queue_i,
    input logic [  `RDS_NUM_ARRAYS*2*`RDS_IDX_W-1:0] commit_seq_i,
    input logic [               `RDS_NUM_QUEUES-1:0] commit_hit,
    input logic [    `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] commit_seq,
    input logic [               `RDS_NUM_QUEUES-1:0] busy_i,
    input logic [               `RDS_NUM_QUEUES-1:0] record_wait_i,
    input logic [               `RDS_NUM_QUEUES-1:0] release_i,
    input logic [               `RDS_NUM_QUEUES-1:0] clear_i,
    input logic [               `RDS_NUM_QUEUES-1:0] halt,
    input logic [    `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_seq,
    input logic [               `RDS_NUM_QUEUES-1:0] halt_o,
    input logic [    `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_seq_o,
    input logic [               `RDS_NUM_QUEUES-1:0] irq_o,
    input logic [               `RDS_NUM_QUEUES-1:0] leave,
    input logic [               `RDS_NUM_QUEUES-1:0] halting_reg,
    input logic [               `RDS_NUM_QUEUES-1:0] halted_reg,
    input logic [    `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_from_reg,
    input logic [  `RDS_NUM_QUEUES*`RDS_CAUSE_W-1:0] cause_reg,
    input logic [               `RDS_NUM_QUEUES-1:0] last_ok_reg,
    input logic [               `RDS_NUM_QUEUES-1:0] failed_reg,
    input logic [    `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] index_reg,
    input logic [   `RDS_NUM_QUEUES*`RDS_DIAG_W-1:0] last_d_reg,
    input logic [    `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] seq_reg,
    input logic [  `RDS_NUM_QUEUES*`RDS_SCORE_W-1:0] score_reg,
    input logic [              `RDS_AXIL_DATA_W-1:0] stat_traps_reg
);

  localparam int QUEUES = `RDS_NUM_QUEUES;
  localparam int LEADERS = `RDS_NUM_ARRAYS;
  localparam int COMMITS = 2 * `RDS_NUM_ARRAYS;
  localparam int QW = `RDS_QUEUE_W;
  localparam int IDX_W = `RDS_IDX_W;
  localparam int CAUSE_W = `RDS_CAUSE_W;

  function automatic logic not_younger(input logic [IDX_W-1:0] seq, input logic [IDX_W-1:0] than);
    logic [IDX_W-1:0] gap;
    gap = than - seq;
    return !gap[IDX_W-1];
  endfunction

  // Dispatch faults: one leader at most dispatches a job of a queue in a cycle
  for (genvar a = 0; a < LEADERS; a++) begin : g_disp
    for (genvar b = a + 1; b < LEADERS; b++) begin : g_other
      a_disp_one_per_queue :
      assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && disp_valid_i[a] && disp_valid_i[b] |->
          disp_queue_i[a*QW+:QW] != disp_queue_i[b*QW+:QW])
      else
        $error("rds_trap: leaders %0d and %0d both fault queue %0d", a, b, disp_queue_i[a*QW+:QW]);
    end

    // Only the causes found before anti-diagonal 0 come with the dispatch
    a_disp_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && disp_valid_i[a] |-> disp_cause_i[a*CAUSE_W+:CAUSE_W] inside
        {`RDS_CAUSE_DESC, `RDS_CAUSE_SET, `RDS_CAUSE_AXI_READ})
    else
      $error(
          "rds_trap: dispatch fault of leader %0d with cause %0d",
          a,
          disp_cause_i[a*CAUSE_W+:CAUSE_W]
      );
  end

  // Commits: each queue takes the oldest of the commits made for it, and only
  // a commit that one of the sources made
  logic [QUEUES-1:0] commit_made;
  logic [QUEUES-1:0] commit_found;
  always_comb begin
    commit_made  = '0;
    commit_found = '0;
    for (int i = 0; i < COMMITS; i++) begin
      if (commit_valid_i[i]) begin
        automatic int q = int'(commit_queue_i[i*QW+:QW]);
        commit_made[q] = 1'b1;
        if (commit_seq_i[i*IDX_W+:IDX_W] == commit_seq[q*IDX_W+:IDX_W]) commit_found[q] = 1'b1;
      end
    end
  end

  for (genvar i = 0; i < COMMITS; i++) begin : g_commit
    wire [QW-1:0] commit_queue_of = commit_queue_i[i*QW+:QW];
    a_commit_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && commit_valid_i[i] |-> commit_hit[commit_queue_of] &&
        not_younger(
        commit_seq[commit_queue_of*IDX_W+:IDX_W], commit_seq_i[i*IDX_W+:IDX_W]
    ))
    else $error("rds_trap: commit %0d of queue %0d lost to a younger one", i, commit_queue_of);
  end

  a_commit_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> (commit_hit & ~(commit_made & commit_found)) == '0)
  else $error("rds_trap: queue commit that no source made");

  // Halt state and trap registers of each queue
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    wire [IDX_W-1:0] squash_from = squash_from_reg[q*IDX_W+:IDX_W];
    wire [IDX_W-1:0] trap_seq = seq_reg[q*IDX_W+:IDX_W];
    wire [CAUSE_W-1:0] cause = cause_reg[q*CAUSE_W+:CAUSE_W];
    wire held = halting_reg[q] || halted_reg[q];

    a_state_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(halting_reg[q] && halted_reg[q]))
    else $error("rds_trap: queue %0d halting and halted at once", q);

    // Faults come only for jobs in flight
    a_halt_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && halt[q] |-> busy_i[q])
    else $error("rds_trap: queue %0d halts with no job in flight", q);

    // One trap per queue until resume, skip or reset
    a_one_trap :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && halted_reg[q] |-> !halt[q])
    else $error("rds_trap: queue %0d traps again while halted", q);

    a_halted_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && halted_reg[q] && !release_i[q] && !clear_i[q] |=> halted_reg[q])
    else $error("rds_trap: queue %0d left halted without a command", q);

    // Commands come only in the states that accept them
    a_release_halted :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && release_i[q] |-> halted_reg[q])
    else $error("rds_trap: queue %0d resumed outside halted", q);

    a_clear_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && clear_i[q] |-> !halting_reg[q] && !busy_i[q])
    else $error("rds_trap: queue %0d reset while halting or busy", q);

    // No squash of an older job: a second halt moves the squash start back only
    a_no_squash_older :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && halting_reg[q] && halt[q] |->
        not_younger(
        halt_seq[q*IDX_W+:IDX_W], squash_from
    ))
    else
      $error(
          "rds_trap: queue %0d moves its squash from %0d to the younger %0d",
          q,
          squash_from,
          halt_seq[q*IDX_W+:IDX_W]
      );

    // The squash starts one past the trapped job, or at a failed record
    a_squash_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && held |-> squash_from == trap_seq + {{(IDX_W - 1) {1'b0}}, !failed_reg[q]})
    else
      $error("rds_trap: queue %0d squashes from %0d for trapped job %0d", q, squash_from, trap_seq);

    a_cause_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && held |-> cause >= `RDS_CAUSE_TB_DEPTH && cause <= `RDS_CAUSE_AXI_WRITE)
    else $error("rds_trap: queue %0d holds cause %0d", q, cause);

    // Halted only once the trap record is visible and the queue is empty
    a_leave_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && leave[q] |-> halting_reg[q] && !busy_i[q] && !record_wait_i[q])
    else $error("rds_trap: queue %0d halted with jobs or its record waiting", q);

    a_halted_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && halted_reg[q] |-> !busy_i[q])
    else $error("rds_trap: queue %0d halted with a job in flight", q);

    a_irq_on_halt :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && leave[q] |-> irq_o[q])
    else $error("rds_trap: queue %0d halted without its interrupt", q);

    // Trap registers change only on a halt or a queue reset
    // Take $stable of the port slices, because Verilator evaluates it wrongly
    // on a net declared inside a generate loop
    a_registers_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !halt[q] && !clear_i[q] |=>
        $stable(
        cause_reg[q*CAUSE_W+:CAUSE_W]
    ) && $stable(
        seq_reg[q*IDX_W+:IDX_W]
    ) && $stable(
        last_ok_reg[q]
    ) && $stable(
        failed_reg[q]
    ) && $stable(
        index_reg[q*IDX_W+:IDX_W]
    ) && $stable(
        last_d_reg[q*`RDS_DIAG_W+:`RDS_DIAG_W]
    ) && $stable(
        score_reg[q*`RDS_SCORE_W+:`RDS_SCORE_W]
    ))
    else $error("rds_trap: trap registers of queue %0d changed without a trap", q);

    a_registers_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && clear_i[q] |=> cause == '0 && trap_seq == '0 && !failed_reg[q] && !last_ok_reg[q] &&
        score_reg[q*`RDS_SCORE_W+:`RDS_SCORE_W] == '0)
    else $error("rds_trap: trap registers of queue %0d not cleared by a reset", q);

    // The queue sees each halt one cycle late, from the trap registers, which
    // no queue reset may clear in the cycle of the halt
    a_halt_delayed :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && halt[q] |=> halt_o[q] && !$past(
        clear_i[q]
    ) && halt_seq_o[q*IDX_W+:IDX_W] == $past(
        halt_seq[q*IDX_W+:IDX_W]
    ))
    else $error("rds_trap: halt of queue %0d not passed on a cycle later", q);

    a_halt_only_delayed :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !halt[q] |=> !halt_o[q])
    else $error("rds_trap: queue %0d sees a halt that was not decided", q);

    // The queue sees the halt together with the halting state and its squash
    a_halt_with_squash :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && halt_o[q] |-> halting_reg[q])
    else $error("rds_trap: queue %0d sees a halt outside halting", q);
  end

  // Trap count: cleared by reset, then moved by exactly the halts of each
  // cycle, which it counts one cycle later
  a_traps_reset :
  assert property (@(posedge clk) !rst_n |=> stat_traps_reg == '0)
  else $error("rds_trap: STAT_TRAPS is %0d after reset", stat_traps_reg);

  a_traps_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n ##1 rst_n |=> stat_traps_reg == $past(stat_traps_reg) + $past($countones(halt), 2))
  else
    $error(
        "rds_trap: STAT_TRAPS moved from %0d to %0d for %0d halts",
        $past(stat_traps_reg),
        stat_traps_reg,
        $past($countones(halt), 2)
    );

  c_traps_together :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && $countones(halt) > 1);

  // Cover the main events
  c_two_commits :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && commit_hit != '0 && $countones(
      commit_valid_i
  ) > $countones(
      commit_hit
  ));

  c_halt_while_halting :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (halt & halting_reg) != '0);

  c_record_failed :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (halting_reg & failed_reg) != '0);

  c_halted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && leave != '0);

endmodule

bind rds_trap rds_trap_chk u_rds_trap_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .disp_valid_i   (disp_valid_i),
    .disp_queue_i   (disp_queue_i),
    .disp_cause_i   (disp_cause_i),
    .commit_valid_i (commit_valid_i),
    .commit_queue_i (commit_queue_i),
    .commit_seq_i   (commit_seq_i),
    .commit_hit     (commit_hit),
    .commit_seq     (commit_seq),
    .busy_i         (busy_i),
    .record_wait_i  (record_wait_i),
    .release_i      (release_i),
    .clear_i        (clear_i),
    .halt           (halt),
    .halt_seq       (halt_seq),
    .halt_o         (halt_o),
    .halt_seq_o     (halt_seq_o),
    .irq_o          (irq_o),
    .leave          (leave),
    .halting_reg    (halting_reg),
    .halted_reg     (halted_reg),
    .squash_from_reg(squash_from_reg),
    .cause_reg      (cause_reg),
    .last_ok_reg    (last_ok_reg),
    .failed_reg     (failed_reg),
    .index_reg      (index_reg),
    .last_d_reg     (last_d_reg),
    .seq_reg        (seq_reg),
    .score_reg      (score_reg),
    .stat_traps_reg (stat_traps_reg)
);
