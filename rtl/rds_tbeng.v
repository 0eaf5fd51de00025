// Traceback engine

`include "rds_defs.vh"

module rds_tbeng (
    input wire clk,
    input wire rst_n,

    // Jobs from the feeder
    input  wire                  job_valid_i,
    output wire                  job_ready_o,
    input  wire [`RDS_RES_W-1:0] job_res_i,
    input  wire [`RDS_CTX_W-1:0] job_ctx_i,

    // Completions to the result writer
    output wire                  cpl_valid_o,
    input  wire                  cpl_ready_i,
    output wire [`RDS_RES_W-1:0] cpl_res_o,
    output wire [`RDS_CTX_W-1:0] cpl_ctx_o,
    output wire [          31:0] cpl_op_count_o,
    output wire [          31:0] cpl_first_o,
    output wire [          15:0] cpl_start_i_o,
    output wire [          15:0] cpl_start_j_o,
    output wire                  cpl_tb_trap_o,

    // Squashes of the queues
    input wire [           `RDS_NUM_QUEUES-1:0] squash_i,
    input wire [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,

    // Walk state for the allocation unit
    input  wire                   walk_dir_i,
    output wire [`RDS_DIAG_W-1:0] walk_front_o,
    output wire                   walk_active_o,
    output wire                   retire_o,

    // Trap commits
    output wire                    commit_valid_o,
    output wire [`RDS_QUEUE_W-1:0] commit_queue_o,
    output wire [  `RDS_IDX_W-1:0] commit_seq_o,
    output wire [  `RDS_IDX_W-1:0] commit_index_o,
    output wire [`RDS_CAUSE_W-1:0] commit_cause_o,
    output wire                    commit_last_ok_o,
    output wire [ `RDS_DIAG_W-1:0] commit_last_d_o,
    output wire [`RDS_SCORE_W-1:0] commit_score_o,

    output wire idle_o,

    // Store reads
    output wire                      rd_valid_o,
    output wire [`RDS_TB_ADDR_W-1:0] rd_addr0_o,
    output wire [`RDS_TB_ADDR_W-1:0] rd_addr1_o,
    output wire                      rd_two_o,
    output wire [              15:0] rd_base_o,
    input  wire                      rt_valid_i,
    input  wire [ `RDS_TB_WIN*8-1:0] rt_bytes0_i,
    input  wire [ `RDS_TB_WIN*8-1:0] rt_bytes1_i,

    // Record writes
    output wire                         rb_valid_o,
    input  wire                         rb_ready_i,
    output wire [  `RDS_AXI_ADDR_W-1:0] rb_addr_o,
    output wire [                  3:0] rb_len_o,
    output wire [     `RDS_QUEUE_W-1:0] rb_queue_o,
    output wire [       `RDS_IDX_W-1:0] rb_seq_o,
    output wire                         rw_valid_o,
    input  wire                         rw_ready_i,
    output wire [  `RDS_AXI_DATA_W-1:0] rw_data_o,
    output wire [`RDS_AXI_DATA_W/8-1:0] rw_strb_o,
    output wire                         rw_last_o,
    input  wire                         rr_valid_i,
    input  wire                         rr_err_i
);

  localparam integer RES_W = `RDS_RES_W;
  localparam integer CTX_W = `RDS_CTX_W;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer CW = `RDS_COORD_W;
  localparam integer CNT_W = 17;

  // Table size
  localparam integer JOBS = 8;
  localparam integer JOB_W = 3;

  // Retire order size
  localparam integer ORDER_DEPTH = 4;
  localparam integer ORDER_PTR_W = 2;
  localparam integer ORDER_COUNT_W = 3;
  localparam [ORDER_COUNT_W-1:0] ORDER_FULL = 3'd4;

  // Walk control states
  localparam [1:0] HEAD_IDLE = 2'd0;
  localparam [1:0] HEAD_LOW = 2'd1;
  localparam [1:0] HEAD_HIGH = 2'd2;
  localparam [1:0] HEAD_WALK = 2'd3;

  // Completion output states
  localparam [1:0] OUT_IDLE = 2'd0;
  localparam [1:0] OUT_FINAL = 2'd1;
  localparam [1:0] OUT_OFFER = 2'd2;

  // A job is squashed while its queue squashes from its sequence number on
  function squashed;
    input [QW-1:0] queue;
    input [IDX_W-1:0] seq;
    input [`RDS_NUM_QUEUES-1:0] squash;
    input [`RDS_NUM_QUEUES*IDX_W-1:0] squash_seq;
    reg [IDX_W-1:0] from_squash;
    begin
      from_squash = seq - squash_seq[queue*IDX_W+:IDX_W];
      squashed = squash[queue] && !from_squash[IDX_W-1];
    end
  endfunction

  // Job table
  // A job stays in its entry until its completion leaves. Older and behind
  // hold one bit per other entry: older for every job that came earlier, and
  // behind for those of them that are of the same queue.
  reg [RES_W-1:0] job_res_reg[0:JOBS-1];
  reg [CTX_W-1:0] job_ctx_reg[0:JOBS-1];
  reg [JOBS-1:0] job_valid_reg;
  reg [JOBS-1:0] job_squash_reg;
  reg [JOBS-1:0] job_pass_reg;
  reg [JOBS-1:0] job_pass_next;
  reg [JOBS-1:0] job_walker_reg;
  reg [JOBS-1:0] job_walker_next;
  reg [JOBS-1:0] job_slot_reg;
  reg [JOBS-1:0] job_slot_next;
  reg [JOBS-1:0] job_older_reg[0:JOBS-1];
  reg [JOBS-1:0] job_older_next[0:JOBS-1];
  reg [JOBS-1:0] job_behind_reg[0:JOBS-1];
  reg [JOBS-1:0] job_behind_next[0:JOBS-1];

  // Retire order: one entry for each traceback job that ran
  reg [ORDER_DEPTH-1:0] order_walks_reg;
  reg [JOB_W-1:0] order_job_reg[0:ORDER_DEPTH-1];
  reg [ORDER_PTR_W-1:0] order_head_reg;
  reg [ORDER_PTR_W-1:0] order_tail_reg;
  reg [ORDER_COUNT_W-1:0] order_count_reg;

  // Walk control
  reg [1:0] head_state_reg;
  reg [1:0] head_state_next;
  reg [JOB_W-1:0] walk_job_reg;
  reg walk_slot_reg;
  reg walk_slot_next;
  reg start_reg;
  reg start_next;
  reg retire_reg;
  reg retire_next;
  reg walk_dir_reg;
  reg [31:0] size_less_reg;
  reg [31:0] top_low_reg;
  reg [31:0] top_high_reg;
  reg top_carry_reg;
  reg [CNT_W-1:0] cap_reg;

  // Jobs of the two walk slots
  reg [1:0] slot_live_reg;
  reg [1:0] slot_live_next;
  reg [1:0] slot_walked_reg;
  reg [1:0] slot_walked_next;
  reg [1:0] slot_squash_reg;
  reg [1:0] slot_err_reg;
  reg [1:0] slot_err_next;
  reg [1:0] slot_ovf_reg;
  reg [1:0] slot_ovf_next;
  reg [1:0] slot_pend_reg;
  reg [1:0] slot_pend_next;
  reg [`RDS_CAUSE_W-1:0] slot_cause_reg[0:1];
  reg [`RDS_CAUSE_W-1:0] slot_cause_next[0:1];
  reg [QW-1:0] slot_queue_reg[0:1];
  reg [IDX_W-1:0] slot_seq_reg[0:1];
  reg [IDX_W-1:0] slot_index_reg[0:1];
  reg [1:0] slot_last_ok_reg;
  reg [`RDS_DIAG_W-1:0] slot_last_d_reg[0:1];
  reg [`RDS_SCORE_W-1:0] slot_score_reg[0:1];
  reg [CW-1:0] slot_row_reg[0:1];
  reg [CW-1:0] slot_col_reg[0:1];

  // Completion output
  reg [1:0] out_state_reg;
  reg [1:0] out_state_next;
  reg [JOB_W-1:0] out_job_reg;
  reg out_walker_reg;
  reg out_slot_reg;
  reg [CTX_W-1:0] cpl_ctx_reg;
  reg [31:0] cpl_op_count_reg;
  reg [31:0] cpl_first_reg;
  reg [15:0] cpl_start_i_reg;
  reg [15:0] cpl_start_j_reg;
  reg cpl_tb_trap_reg;

  // Trap commit
  reg commit_valid_reg;
  reg [QW-1:0] commit_queue_reg;
  reg [IDX_W-1:0] commit_seq_reg;
  reg [IDX_W-1:0] commit_index_reg;
  reg [`RDS_CAUSE_W-1:0] commit_cause_reg;
  reg commit_last_ok_reg;
  reg [`RDS_DIAG_W-1:0] commit_last_d_reg;
  reg [`RDS_SCORE_W-1:0] commit_score_reg;

  // Walk and record units
  wire advance;
  wire walk_busy;
  wire walk_reading;
  wire walk_ended;
  wire walk_quiet;
  wire [1:0] tag_free;
  wire [CW-1:0] stop_row;
  wire [CW-1:0] stop_col;
  wire item_start;
  wire [1:0] item_steps;
  wire [1:0] item_op0;
  wire [1:0] item_op1;
  wire item_gap;
  wire [CW-1:0] item_len;
  wire item_close;
  wire item_end;
  wire item_slot;
  wire [1:0] pack_done;
  wire [2*CNT_W-1:0] pack_count;
  wire [1:0] buf_pend;
  wire [1:0] rsp_pend;
  wire ovf_event;
  wire ovf_slot;
  wire err_event;
  wire err_slot;
  wire pack_idle;

  // Find the lowest free entry
  reg [JOB_W-1:0] free_job;
  reg free_found;
  integer e;
  always @* begin
    free_found = 1'b0;
    free_job   = {JOB_W{1'b0}};
    for (e = JOBS - 1; e >= 0; e = e - 1) begin
      if (!job_valid_reg[e]) begin
        free_found = 1'b1;
        free_job   = e[JOB_W-1:0];
      end
    end
  end

  // Judge the offered job
  // A traceback job that ran has a walk unless it trapped, was squashed or
  // ended at (0, 0). Every traceback job that ran takes a place in the retire
  // order.
  wire order_full = (order_count_reg == ORDER_FULL);
  wire job_take = job_valid_i && free_found && !order_full;
  wire in_tb_ran = job_ctx_i[`RDS_CTX_RAN] && job_ctx_i[`RDS_CTX_TB_EN];
  wire in_squash = squashed(
      job_ctx_i[`RDS_CTX_QUEUE], job_ctx_i[`RDS_CTX_SEQ], squash_i, squash_seq_i
  );
  wire in_walks = in_tb_ran && (job_res_i[`RDS_RES_TERM] != `RDS_TERM_TRAP) && !in_squash &&
      (job_res_i[`RDS_RES_END_I] != {CW{1'b0}}) && (job_res_i[`RDS_RES_END_J] != {CW{1'b0}});

  // Oldest traceback job not yet retired
  wire order_there = (order_count_reg != {ORDER_COUNT_W{1'b0}});
  wire order_walks = order_walks_reg[order_head_reg];
  wire [JOB_W-1:0] order_job = order_job_reg[order_head_reg];
  wire order_squashed = job_squash_reg[order_job];
  wire new_slot = !walk_slot_reg;
  wire slot_ready = !walk_busy && !start_reg && tag_free[new_slot] && !slot_live_reg[new_slot];
  wire head_idle = (head_state_reg == HEAD_IDLE);

  // Retire a job without a walk once every older traceback job has retired
  wire retire_now = head_idle && order_there && (!order_walks || order_squashed);

  // Start a walk no earlier than the cycle after a retire, so that the
  // allocation unit already shows the new job's direction
  wire accept_walk = head_idle && order_there && order_walks && !order_squashed && slot_ready &&
      !retire_reg;
  wire order_pop = retire_now || walk_ended;
  wire [31:0] order_size = job_ctx_reg[order_job][`RDS_CTX_RBUF_SIZE];
  wire [63:0] walk_base = job_ctx_reg[walk_job_reg][`RDS_CTX_RBUF_ADDR];

  // Slot state seen by the units
  wire [1:0] kill = slot_live_reg & (slot_err_reg | slot_squash_reg);
  wire walk_abort = kill[walk_slot_reg] || slot_ovf_reg[walk_slot_reg];
  wire leave = (out_state_reg == OUT_OFFER) && cpl_ready_i;

  // Settle each walked job
  // Its records are packed, sent and answered (a killed job waits for no
  // answer), and no commit is pending. An overflow still has to commit then.
  reg [1:0] slot_settled;
  reg [1:0] slot_ovf_due;
  reg [1:0] slot_finished;
  integer s;
  always @* begin
    for (s = 0; s < 2; s = s + 1) begin
      slot_ovf_due[s] = slot_ovf_reg[s] && !kill[s] && (slot_cause_reg[s] == `RDS_CAUSE_NONE);
      slot_settled[s] = slot_live_reg[s] && slot_walked_reg[s] && pack_done[s] && !buf_pend[s] &&
          !slot_pend_reg[s] && (kill[s] || !rsp_pend[s]);
      slot_finished[s] = slot_settled[s] && !slot_ovf_due[s];
    end
  end

  // Pick the oldest job whose completion may leave
  // A job leaves after every older job of its queue, except a trap record,
  // which the interface lets go ahead of them.
  reg [ JOBS-1:0] job_done;
  reg [ JOBS-1:0] job_trap;
  reg [ JOBS-1:0] offer_want;
  reg [ JOBS-1:0] offer_pick;
  reg [JOB_W-1:0] pick_job;
  always @* begin
    pick_job = {JOB_W{1'b0}};
    for (e = 0; e < JOBS; e = e + 1) begin
      job_done[e] = job_pass_reg[e] || (job_walker_reg[e] && slot_finished[job_slot_reg[e]]);
      job_trap[e] = (job_res_reg[e][`RDS_RES_TERM] == `RDS_TERM_TRAP);
      offer_want[e] = job_valid_reg[e] && job_done[e] &&
          (job_trap[e] || (job_behind_reg[e] == {JOBS{1'b0}}));
    end
    for (e = 0; e < JOBS; e = e + 1) begin
      offer_pick[e] = offer_want[e] && ((offer_want & job_older_reg[e]) == {JOBS{1'b0}});
      if (offer_pick[e]) begin
        pick_job = pick_job | e[JOB_W-1:0];
      end
    end
  end

  // Pick the commit to send, the older job first
  // With both slots live the older job is in the slot the last walk did not take.
  wire [1:0] commit_want = slot_pend_reg & ~slot_squash_reg;
  wire commit_send = (commit_want != 2'b00);
  wire commit_pick = (commit_want == 2'b11) ? !walk_slot_reg : commit_want[1];

  always @* begin
    head_state_next = head_state_reg;
    walk_slot_next  = walk_slot_reg;
    start_next      = 1'b0;
    retire_next     = walk_ended || retire_now;

    case (head_state_reg)
      HEAD_IDLE: begin
        if (accept_walk) begin
          walk_slot_next  = new_slot;
          head_state_next = HEAD_LOW;
        end
      end

      HEAD_LOW: begin
        head_state_next = HEAD_HIGH;
      end

      HEAD_HIGH: begin
        start_next = 1'b1;
        head_state_next = HEAD_WALK;
      end

      default: begin
        if (!start_reg && !walk_busy) begin
          head_state_next = HEAD_IDLE;
        end
      end
    endcase
  end

  // Table entries
  reg [JOBS-1:0] job_valid_next;
  reg [JOBS-1:0] take_mask;
  reg [JOBS-1:0] leave_mask;
  reg [JOBS-1:0] same_queue;
  always @* begin
    take_mask  = {JOBS{1'b0}};
    leave_mask = {JOBS{1'b0}};
    if (job_take) begin
      take_mask[free_job] = 1'b1;
    end
    if (leave) begin
      leave_mask[out_job_reg] = 1'b1;
    end
    for (e = 0; e < JOBS; e = e + 1) begin
      same_queue[e] = (job_ctx_reg[e][`RDS_CTX_QUEUE] == job_ctx_i[`RDS_CTX_QUEUE]);
    end
    job_valid_next  = (job_valid_reg | take_mask) & ~leave_mask;
    job_pass_next   = job_pass_reg;
    job_walker_next = job_walker_reg;
    job_slot_next   = job_slot_reg;

    // A new job passes at once when it has no walk
    if (job_take) begin
      job_pass_next[free_job]   = !in_walks;
      job_walker_next[free_job] = 1'b0;
    end

    // A job squashed before its walk passes at its retire
    if (retire_now && order_walks) begin
      job_pass_next[order_job] = 1'b1;
    end
    if (accept_walk) begin
      job_walker_next[order_job] = 1'b1;
      job_slot_next[order_job]   = new_slot;
    end

    // Age and queue order, with the leaving job's column cleared
    for (e = 0; e < JOBS; e = e + 1) begin
      job_older_next[e]  = job_older_reg[e];
      job_behind_next[e] = job_behind_reg[e];
      if (take_mask[e]) begin
        job_older_next[e]  = job_valid_reg;
        job_behind_next[e] = job_valid_reg & same_queue;
      end
      job_older_next[e]  = job_older_next[e] & ~leave_mask;
      job_behind_next[e] = job_behind_next[e] & ~leave_mask;
    end
  end

  // Slot state
  always @* begin
    slot_live_next   = slot_live_reg;
    slot_walked_next = slot_walked_reg;
    slot_err_next    = slot_err_reg;
    slot_ovf_next    = slot_ovf_reg;
    slot_pend_next   = slot_pend_reg;
    for (s = 0; s < 2; s = s + 1) begin
      slot_cause_next[s] = slot_cause_reg[s];
    end

    // Take a new walk into its slot
    if (accept_walk) begin
      slot_live_next[new_slot]   = 1'b1;
      slot_walked_next[new_slot] = 1'b0;
      slot_err_next[new_slot]    = 1'b0;
      slot_ovf_next[new_slot]    = 1'b0;
      slot_pend_next[new_slot]   = 1'b0;
      slot_cause_next[new_slot]  = `RDS_CAUSE_NONE;
    end

    // Mark the walk over once the walk unit is idle
    if ((head_state_reg == HEAD_WALK) && (head_state_next == HEAD_IDLE)) begin
      slot_walked_next[walk_slot_reg] = 1'b1;
    end

    // An error response stops the job's writes and commits at once
    if (err_event && slot_live_reg[err_slot] && !slot_err_reg[err_slot]) begin
      slot_err_next[err_slot] = 1'b1;
      if (slot_cause_reg[err_slot] == `RDS_CAUSE_NONE) begin
        slot_pend_next[err_slot]  = 1'b1;
        slot_cause_next[err_slot] = `RDS_CAUSE_AXI_WRITE;
      end
    end

    // An overflow stops the walk and commits once its records are written
    if (ovf_event && slot_live_reg[ovf_slot]) begin
      slot_ovf_next[ovf_slot] = 1'b1;
    end
    for (s = 0; s < 2; s = s + 1) begin
      if (slot_settled[s] && slot_ovf_due[s]) begin
        slot_pend_next[s]  = 1'b1;
        slot_cause_next[s] = `RDS_CAUSE_RESULT_OVF;
      end
    end

    // Send one commit, and drop those of squashed jobs
    if (commit_send) begin
      slot_pend_next[commit_pick] = 1'b0;
    end
    slot_pend_next = slot_pend_next & ~slot_squash_reg;

    // Free the slot as the completion leaves
    if (leave && out_walker_reg) begin
      slot_live_next[out_slot_reg] = 1'b0;
    end
  end

  // Completion output
  always @* begin
    out_state_next = out_state_reg;
    case (out_state_reg)
      OUT_IDLE: begin
        if (offer_want != {JOBS{1'b0}}) begin
          out_state_next = OUT_FINAL;
        end
      end

      OUT_FINAL: begin
        out_state_next = OUT_OFFER;
      end

      default: begin
        if (cpl_ready_i) begin
          out_state_next = OUT_IDLE;
        end
      end
    endcase
  end

  // Completion fields
  wire [CTX_W-1:0] out_ctx = job_ctx_reg[out_job_reg];
  wire [CNT_W-1:0] out_count = pack_count[out_slot_reg*CNT_W+:CNT_W];
  wire out_killed = kill[out_slot_reg];
  wire out_plain = out_walker_reg && !out_killed;
  wire [`RDS_CAUSE_W-1:0] out_cause = !out_walker_reg || slot_squash_reg[out_slot_reg] ? `RDS_CAUSE_NONE :
      slot_err_reg[out_slot_reg] ? `RDS_CAUSE_AXI_WRITE :
      slot_ovf_reg[out_slot_reg] ? `RDS_CAUSE_RESULT_OVF : `RDS_CAUSE_NONE;
  wire out_trap = (out_cause != `RDS_CAUSE_NONE);
  wire [31:0] out_ops = out_plain ? {{(32 - CNT_W) {1'b0}}, out_count} : 32'd0;
  wire out_local = (out_ctx[`RDS_CTX_MODE] == `RDS_MODE_LOCAL);
  wire out_start = out_plain && !out_trap && out_local;
  reg [CTX_W-1:0] out_ctx_trap;
  always @* begin
    out_ctx_trap = out_ctx;
    if (out_trap) begin
      out_ctx_trap[`RDS_CTX_CAUSE] = out_cause;
    end
  end

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg     <= {JOBS{1'b0}};
      job_squash_reg    <= {JOBS{1'b0}};
      job_pass_reg      <= {JOBS{1'b0}};
      job_walker_reg    <= {JOBS{1'b0}};
      job_slot_reg      <= {JOBS{1'b0}};
      order_walks_reg   <= {ORDER_DEPTH{1'b0}};
      order_head_reg    <= {ORDER_PTR_W{1'b0}};
      order_tail_reg    <= {ORDER_PTR_W{1'b0}};
      order_count_reg   <= {ORDER_COUNT_W{1'b0}};
      head_state_reg    <= HEAD_IDLE;
      walk_job_reg      <= {JOB_W{1'b0}};
      walk_slot_reg     <= 1'b0;
      start_reg         <= 1'b0;
      retire_reg        <= 1'b0;
      slot_live_reg     <= 2'b00;
      slot_walked_reg   <= 2'b00;
      slot_squash_reg   <= 2'b00;
      slot_err_reg      <= 2'b00;
      slot_ovf_reg      <= 2'b00;
      slot_pend_reg     <= 2'b00;
      slot_cause_reg[0] <= `RDS_CAUSE_NONE;
      slot_cause_reg[1] <= `RDS_CAUSE_NONE;
      out_state_reg     <= OUT_IDLE;
      out_job_reg       <= {JOB_W{1'b0}};
      out_walker_reg    <= 1'b0;
      out_slot_reg      <= 1'b0;
      commit_valid_reg  <= 1'b0;
      for (k = 0; k < JOBS; k = k + 1) begin
        job_older_reg[k]  <= {JOBS{1'b0}};
        job_behind_reg[k] <= {JOBS{1'b0}};
      end
    end else begin
      job_valid_reg  <= job_valid_next;
      job_pass_reg   <= job_pass_next;
      job_walker_reg <= job_walker_next;
      job_slot_reg   <= job_slot_next;
      for (k = 0; k < JOBS; k = k + 1) begin
        job_older_reg[k]  <= job_older_next[k];
        job_behind_reg[k] <= job_behind_next[k];
      end

      // Judge every held job in every cycle, so that a short squash is not missed
      for (k = 0; k < JOBS; k = k + 1) begin
        job_squash_reg[k] <= job_squash_reg[k] || squashed(
            job_ctx_reg[k][`RDS_CTX_QUEUE], job_ctx_reg[k][`RDS_CTX_SEQ], squash_i, squash_seq_i);
      end
      if (job_take) begin
        job_squash_reg[free_job] <= in_squash;
      end

      // Retire order
      if (job_take && in_tb_ran) begin
        order_walks_reg[order_tail_reg] <= in_walks;
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      if (order_pop) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
      order_count_reg <= order_count_reg + {{(ORDER_COUNT_W - 1) {1'b0}}, job_take && in_tb_ran} -
          {{(ORDER_COUNT_W - 1) {1'b0}}, order_pop};

      head_state_reg <= head_state_next;
      if (accept_walk) begin
        walk_job_reg <= order_job;
      end
      walk_slot_reg <= walk_slot_next;
      start_reg <= start_next;
      retire_reg <= retire_next;
      slot_live_reg <= slot_live_next;
      slot_walked_reg <= slot_walked_next;
      slot_err_reg <= slot_err_next;
      slot_ovf_reg <= slot_ovf_next;
      slot_pend_reg <= slot_pend_next;
      slot_cause_reg[0] <= slot_cause_next[0];
      slot_cause_reg[1] <= slot_cause_next[1];
      out_state_reg <= out_state_next;
      if ((out_state_reg == OUT_IDLE) && (out_state_next == OUT_FINAL)) begin
        out_job_reg    <= pick_job;
        out_walker_reg <= job_walker_reg[pick_job];
        out_slot_reg   <= job_slot_reg[pick_job];
      end
      commit_valid_reg <= commit_send;

      // A squash seen once holds for the rest of the job
      for (s = 0; s < 2; s = s + 1) begin
        slot_squash_reg[s] <= slot_live_next[s] &&
            (slot_squash_reg[s] ||
             squashed(slot_queue_reg[s], slot_seq_reg[s], squash_i, squash_seq_i));
      end
      if (accept_walk) begin
        slot_squash_reg[new_slot] <= squashed(
            job_ctx_reg[order_job][`RDS_CTX_QUEUE],
            job_ctx_reg[order_job][`RDS_CTX_SEQ],
            squash_i,
            squash_seq_i
        );
      end
    end
  end

  // Job payloads, slot fields and completion fields need no reset
  always @(posedge clk) begin
    if (job_take) begin
      job_res_reg[free_job] <= job_res_i;
      job_ctx_reg[free_job] <= job_ctx_i;
    end
    if (job_take && in_tb_ran) begin
      order_job_reg[order_tail_reg] <= free_job;
    end

    // Prepare the walk: cap, top of the buffer less one record, fill direction
    // The 64-bit add is split over two cycles to fit the clock.
    if (accept_walk) begin
      size_less_reg <= order_size - 32'd4;
      cap_reg <= (order_size[31:CNT_W+2] != {(32 - CNT_W - 2) {1'b0}}) ? {CNT_W{1'b1}} :
          order_size[CNT_W+1:2];
      slot_queue_reg[new_slot] <= job_ctx_reg[order_job][`RDS_CTX_QUEUE];
      slot_seq_reg[new_slot] <= job_ctx_reg[order_job][`RDS_CTX_SEQ];
      slot_index_reg[new_slot] <= job_ctx_reg[order_job][`RDS_CTX_DIDX];
      slot_last_ok_reg[new_slot] <= job_res_reg[order_job][`RDS_RES_LAST_D_OK];
      slot_last_d_reg[new_slot] <= job_res_reg[order_job][`RDS_RES_LAST_D];
      slot_score_reg[new_slot] <= job_res_reg[order_job][`RDS_RES_SCORE];
    end
    if (head_state_reg == HEAD_LOW) begin
      walk_dir_reg <= walk_dir_i;
      {top_carry_reg, top_low_reg} <= {1'b0, walk_base[31:0]} + {1'b0, size_less_reg};
    end
    if (head_state_reg == HEAD_HIGH) begin
      top_high_reg <= walk_base[63:32] + {31'd0, top_carry_reg};
    end

    // Keep where the walk stopped
    if ((head_state_reg == HEAD_WALK) && (head_state_next == HEAD_IDLE)) begin
      slot_row_reg[walk_slot_reg] <= stop_row;
      slot_col_reg[walk_slot_reg] <= stop_col;
    end

    // Form the completion
    if (out_state_reg == OUT_FINAL) begin
      cpl_ctx_reg <= out_ctx_trap;
      cpl_op_count_reg <= out_ops;
      cpl_first_reg <= (out_ops == 32'd0) ? 32'd0 :
          out_ctx[`RDS_CTX_RBUF_SIZE] - {out_ops[29:0], 2'b00};
      cpl_start_i_reg <= out_start ? slot_row_reg[out_slot_reg] : 16'd0;
      cpl_start_j_reg <= out_start ? slot_col_reg[out_slot_reg] : 16'd0;
      cpl_tb_trap_reg <= out_trap;
    end

    // Copy the commit fields from the slot as the commit is sent
    // The trap unit then reads registers rather than a slot select. A slot
    // with a commit pending is live, so no new walk takes it in that cycle,
    // and its cause is taken as it will stand in the next cycle.
    if (commit_send) begin
      commit_queue_reg <= slot_queue_reg[commit_pick];
      commit_seq_reg <= slot_seq_reg[commit_pick];
      commit_index_reg <= slot_index_reg[commit_pick];
      commit_cause_reg <= slot_cause_next[commit_pick];
      commit_last_ok_reg <= slot_last_ok_reg[commit_pick];
      commit_last_d_reg <= slot_last_ok_reg[commit_pick] ? slot_last_d_reg[commit_pick] : 16'd0;
      commit_score_reg <= slot_score_reg[commit_pick];
    end
  end

  rds_tbwalk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance_i   (advance),
      .start_i     (start_reg),
      .start_slot_i(walk_slot_reg),
      .start_row_i (job_res_reg[walk_job_reg][`RDS_RES_END_I]),
      .start_col_i (job_res_reg[walk_job_reg][`RDS_RES_END_J]),
      .local_i     (job_ctx_reg[walk_job_reg][`RDS_CTX_MODE] == `RDS_MODE_LOCAL),
      .dir_i       (walk_dir_reg),
      .abort_i     (walk_abort),
      .rd_valid_o  (rd_valid_o),
      .rd_addr0_o  (rd_addr0_o),
      .rd_addr1_o  (rd_addr1_o),
      .rd_two_o    (rd_two_o),
      .rd_base_o   (rd_base_o),
      .rt_valid_i  (rt_valid_i),
      .rt_bytes0_i (rt_bytes0_i),
      .rt_bytes1_i (rt_bytes1_i),
      .item_start_o(item_start),
      .item_steps_o(item_steps),
      .item_op0_o  (item_op0),
      .item_op1_o  (item_op1),
      .item_gap_o  (item_gap),
      .item_len_o  (item_len),
      .item_close_o(item_close),
      .item_end_o  (item_end),
      .item_slot_o (item_slot),
      .busy_o      (walk_busy),
      .reading_o   (walk_reading),
      .front_o     (walk_front_o),
      .ended_o     (walk_ended),
      .stop_row_o  (stop_row),
      .stop_col_o  (stop_col),
      .tag_free_o  (tag_free),
      .quiet_o     (walk_quiet)
  );

  rds_tbpack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance_o   (advance),
      .item_start_i(item_start),
      .item_steps_i(item_steps),
      .item_op0_i  (item_op0),
      .item_op1_i  (item_op1),
      .item_gap_i  (item_gap),
      .item_len_i  (item_len),
      .item_close_i(item_close),
      .item_end_i  (item_end),
      .item_slot_i (item_slot),
      .top_i       ({top_high_reg, top_low_reg}),
      .cap_i       (cap_reg),
      .kill_i      (kill),
      .slot_queue_i({slot_queue_reg[1], slot_queue_reg[0]}),
      .slot_seq_i  ({slot_seq_reg[1], slot_seq_reg[0]}),
      .leave_i     (leave && out_walker_reg),
      .leave_slot_i(out_slot_reg),
      .done_o      (pack_done),
      .count_o     (pack_count),
      .buf_pend_o  (buf_pend),
      .rsp_pend_o  (rsp_pend),
      .ovf_o       (ovf_event),
      .ovf_slot_o  (ovf_slot),
      .err_o       (err_event),
      .err_slot_o  (err_slot),
      .idle_o      (pack_idle),
      .rb_valid_o  (rb_valid_o),
      .rb_ready_i  (rb_ready_i),
      .rb_addr_o   (rb_addr_o),
      .rb_len_o    (rb_len_o),
      .rb_queue_o  (rb_queue_o),
      .rb_seq_o    (rb_seq_o),
      .rw_valid_o  (rw_valid_o),
      .rw_ready_i  (rw_ready_i),
      .rw_data_o   (rw_data_o),
      .rw_strb_o   (rw_strb_o),
      .rw_last_o   (rw_last_o),
      .rr_valid_i  (rr_valid_i),
      .rr_err_i    (rr_err_i)
  );

  // Leave reset out of the job handshake
  // The feeder resets on the same edges, and reset through its buffer tree
  // was the latest input of the feeder's completion register.
  assign job_ready_o = free_found && !order_full;
  assign cpl_valid_o = (out_state_reg == OUT_OFFER);
  assign cpl_res_o = job_res_reg[out_job_reg];
  assign cpl_ctx_o = cpl_ctx_reg;
  assign cpl_op_count_o = cpl_op_count_reg;
  assign cpl_first_o = cpl_first_reg;
  assign cpl_start_i_o = cpl_start_i_reg;
  assign cpl_start_j_o = cpl_start_j_reg;
  assign cpl_tb_trap_o = cpl_tb_trap_reg;
  assign walk_active_o = walk_reading;
  assign retire_o = retire_reg;
  assign commit_valid_o = commit_valid_reg;
  assign commit_queue_o = commit_queue_reg;
  assign commit_seq_o = commit_seq_reg;
  assign commit_index_o = commit_index_reg;
  assign commit_cause_o = commit_cause_reg;
  assign commit_last_ok_o = commit_last_ok_reg;
  assign commit_last_d_o = commit_last_d_reg;
  assign commit_score_o = commit_score_reg;
  assign idle_o = (job_valid_reg == {JOBS{1'b0}}) && !order_there && head_idle &&
      (out_state_reg == OUT_IDLE) && !walk_busy && walk_quiet && pack_idle && !start_reg;

endmodule
