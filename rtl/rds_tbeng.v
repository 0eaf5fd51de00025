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
  localparam integer JOB_DEPTH = 4;
  localparam integer JOB_PTR_W = 2;
  localparam integer JOB_COUNT_W = 3;
  localparam [JOB_COUNT_W-1:0] JOB_FULL = 3'd4;

  // Job states at the head of the queue
  localparam [2:0] HEAD_IDLE = 3'd0;
  localparam [2:0] HEAD_LOW = 3'd1;
  localparam [2:0] HEAD_HIGH = 3'd2;
  localparam [2:0] HEAD_WALK = 3'd3;
  localparam [2:0] HEAD_MOVE = 3'd4;

  // Completion states
  localparam [2:0] DONE_EMPTY = 3'd0;
  localparam [2:0] DONE_WAIT = 3'd1;
  localparam [2:0] DONE_COMMIT = 3'd2;
  localparam [2:0] DONE_FINAL = 3'd3;
  localparam [2:0] DONE_OFFER = 3'd4;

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

  // Job queue
  reg [RES_W-1:0] job_res_reg[0:JOB_DEPTH-1];
  reg [CTX_W-1:0] job_ctx_reg[0:JOB_DEPTH-1];
  reg [JOB_PTR_W-1:0] job_head_reg;
  reg [JOB_PTR_W-1:0] job_tail_reg;
  reg [JOB_COUNT_W-1:0] job_count_reg;
  reg [JOB_DEPTH-1:0] job_squash_reg;
  reg head_judged_reg;

  // Head job control
  reg [2:0] head_state_reg;
  reg [2:0] head_state_next;
  reg head_walks_reg;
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

  // Completion stage
  reg [2:0] done_state_reg;
  reg [2:0] done_state_next;
  reg [RES_W-1:0] done_res_reg;
  reg [CTX_W-1:0] done_ctx_reg;
  reg done_walker_reg;
  reg done_slot_reg;
  reg [CTX_W-1:0] cpl_ctx_reg;
  reg [31:0] cpl_op_count_reg;
  reg [31:0] cpl_first_reg;
  reg [15:0] cpl_start_i_reg;
  reg [15:0] cpl_start_j_reg;
  reg cpl_tb_trap_reg;

  // Trap commit
  reg commit_valid_reg;
  reg commit_slot_reg;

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

  // Head job
  wire [RES_W-1:0] head_res = job_res_reg[job_head_reg];
  wire [CTX_W-1:0] head_ctx = job_ctx_reg[job_head_reg];
  wire head_there = (job_count_reg != {JOB_COUNT_W{1'b0}}) && head_judged_reg;
  wire head_tb_ran = head_ctx[`RDS_CTX_RAN] && head_ctx[`RDS_CTX_TB_EN];
  wire head_walks = head_tb_ran && (head_res[`RDS_RES_TERM] != `RDS_TERM_TRAP) && !job_squash_reg[job_head_reg] &&
      (head_res[`RDS_RES_END_I] != {CW{1'b0}}) && (head_res[`RDS_RES_END_J] != {CW{1'b0}});
  wire new_slot = !walk_slot_reg;
  wire slot_ready = !walk_busy && !start_reg && tag_free[new_slot] && !slot_live_reg[new_slot];
  wire [31:0] head_size = head_ctx[`RDS_CTX_RBUF_SIZE];
  wire [63:0] head_base = head_ctx[`RDS_CTX_RBUF_ADDR];
  wire job_take = job_valid_i && (job_count_reg != JOB_FULL);
  wire job_pop = (head_state_reg == HEAD_MOVE) && (done_state_reg == DONE_EMPTY);
  wire accept_walk = (head_state_reg == HEAD_IDLE) && head_there && head_walks && slot_ready;

  // Slot state seen by the units
  wire [1:0] kill = slot_live_reg & (slot_err_reg | slot_squash_reg);
  wire walk_abort = kill[walk_slot_reg] || slot_ovf_reg[walk_slot_reg];
  wire done_slot = done_slot_reg;
  wire [CNT_W-1:0] done_count = pack_count[done_slot*CNT_W+:CNT_W];
  wire done_killed = kill[done_slot];
  wire done_ready = !done_walker_reg ||
      (pack_done[done_slot] && !buf_pend[done_slot] && !slot_pend_reg[done_slot] &&
      (done_killed || !rsp_pend[done_slot]));
  wire done_overflowed = slot_ovf_reg[done_slot] && !done_killed;
  wire leave = (done_state_reg == DONE_OFFER) && cpl_ready_i;

  // Pick the commit to send, the older job first
  wire [1:0] commit_want = slot_pend_reg & ~slot_squash_reg;
  wire commit_send = (commit_want != 2'b00);
  wire commit_older = done_walker_reg && (done_state_reg != DONE_EMPTY) && commit_want[done_slot];
  wire commit_pick = commit_older ? done_slot : commit_want[1];

  always @* begin
    head_state_next = head_state_reg;
    walk_slot_next  = walk_slot_reg;
    start_next      = 1'b0;
    retire_next     = walk_ended;

    case (head_state_reg)
      HEAD_IDLE: begin
        if (accept_walk) begin
          walk_slot_next  = new_slot;
          head_state_next = HEAD_LOW;
        end else if (head_there && !head_walks) begin
          head_state_next = HEAD_MOVE;
        end
      end

      HEAD_LOW: begin
        head_state_next = HEAD_HIGH;
      end

      HEAD_HIGH: begin
        start_next = 1'b1;
        head_state_next = HEAD_WALK;
      end

      HEAD_WALK: begin
        if (!start_reg && !walk_busy) begin
          head_state_next = HEAD_MOVE;
        end
      end

      HEAD_MOVE: begin
        if (job_pop) begin
          head_state_next = HEAD_IDLE;
          if (!head_walks_reg && head_tb_ran) begin
            retire_next = 1'b1;
          end
        end
      end

      default: begin
        head_state_next = HEAD_IDLE;
      end
    endcase
  end

  // The head's walk decision is kept while it moves on
  always @(posedge clk) begin
    if (!rst_n) begin
      head_walks_reg <= 1'b0;
    end else if (head_state_reg == HEAD_IDLE) begin
      head_walks_reg <= accept_walk;
    end
  end

  // Slot state
  integer s;
  integer q;
  always @* begin
    slot_live_next = slot_live_reg;
    slot_err_next  = slot_err_reg;
    slot_ovf_next  = slot_ovf_reg;
    slot_pend_next = slot_pend_reg;
    for (s = 0; s < 2; s = s + 1) begin
      slot_cause_next[s] = slot_cause_reg[s];
    end

    // Take a new walk into its slot
    if (accept_walk) begin
      slot_live_next[new_slot]  = 1'b1;
      slot_err_next[new_slot]   = 1'b0;
      slot_ovf_next[new_slot]   = 1'b0;
      slot_pend_next[new_slot]  = 1'b0;
      slot_cause_next[new_slot] = `RDS_CAUSE_NONE;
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
    if ((done_state_reg == DONE_WAIT) && done_walker_reg && done_ready && done_overflowed &&
        !slot_err_reg[done_slot]) begin
      slot_pend_next[done_slot]  = 1'b1;
      slot_cause_next[done_slot] = `RDS_CAUSE_RESULT_OVF;
    end

    // Send one commit, and drop those of squashed jobs
    if (commit_send) begin
      slot_pend_next[commit_pick] = 1'b0;
    end
    slot_pend_next = slot_pend_next & ~slot_squash_reg;

    // Free the slot as the completion leaves
    if (leave && done_walker_reg) begin
      slot_live_next[done_slot] = 1'b0;
    end
  end

  // Completion stage
  always @* begin
    done_state_next = done_state_reg;
    case (done_state_reg)
      DONE_EMPTY: begin
        if (job_pop) begin
          done_state_next = DONE_WAIT;
        end
      end

      DONE_WAIT: begin
        if (done_ready) begin
          done_state_next = (done_walker_reg && done_overflowed && !slot_err_reg[done_slot]) ?
              DONE_COMMIT : DONE_FINAL;
        end
      end

      DONE_COMMIT: begin
        if (!slot_pend_reg[done_slot]) begin
          done_state_next = DONE_FINAL;
        end
      end

      DONE_FINAL: begin
        done_state_next = DONE_OFFER;
      end

      DONE_OFFER: begin
        if (cpl_ready_i) begin
          done_state_next = DONE_EMPTY;
        end
      end

      default: begin
        done_state_next = DONE_EMPTY;
      end
    endcase
  end

  // Completion fields
  wire done_plain = done_walker_reg && !done_killed;
  wire [`RDS_CAUSE_W-1:0] done_cause = !done_walker_reg || slot_squash_reg[done_slot] ? `RDS_CAUSE_NONE :
      slot_err_reg[done_slot] ? `RDS_CAUSE_AXI_WRITE :
      slot_ovf_reg[done_slot] ? `RDS_CAUSE_RESULT_OVF : `RDS_CAUSE_NONE;
  wire done_trap = (done_cause != `RDS_CAUSE_NONE);
  wire [31:0] done_ops = done_plain ? {{(32 - CNT_W) {1'b0}}, done_count} : 32'd0;
  wire done_local = (done_ctx_reg[`RDS_CTX_MODE] == `RDS_MODE_LOCAL);
  wire done_start = done_plain && !done_trap && done_local;
  reg [CTX_W-1:0] done_ctx_out;
  always @* begin
    done_ctx_out = done_ctx_reg;
    if (done_trap) begin
      done_ctx_out[`RDS_CTX_CAUSE] = done_cause;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_head_reg      <= {JOB_PTR_W{1'b0}};
      job_tail_reg      <= {JOB_PTR_W{1'b0}};
      job_count_reg     <= {JOB_COUNT_W{1'b0}};
      job_squash_reg    <= {JOB_DEPTH{1'b0}};
      head_judged_reg   <= 1'b0;
      head_state_reg    <= HEAD_IDLE;
      walk_slot_reg     <= 1'b0;
      start_reg         <= 1'b0;
      retire_reg        <= 1'b0;
      slot_live_reg     <= 2'b00;
      slot_squash_reg   <= 2'b00;
      slot_err_reg      <= 2'b00;
      slot_ovf_reg      <= 2'b00;
      slot_pend_reg     <= 2'b00;
      slot_cause_reg[0] <= `RDS_CAUSE_NONE;
      slot_cause_reg[1] <= `RDS_CAUSE_NONE;
      done_state_reg    <= DONE_EMPTY;
      done_walker_reg   <= 1'b0;
      done_slot_reg     <= 1'b0;
      commit_valid_reg  <= 1'b0;
    end else begin
      job_head_reg <= job_head_reg + {{(JOB_PTR_W - 1) {1'b0}}, job_pop};
      job_tail_reg <= job_tail_reg + {{(JOB_PTR_W - 1) {1'b0}}, job_take};
      job_count_reg    <= job_count_reg + {{(JOB_COUNT_W - 1) {1'b0}}, job_take} -
          {{(JOB_COUNT_W - 1) {1'b0}}, job_pop};
      head_judged_reg <= (job_count_reg != {JOB_COUNT_W{1'b0}}) && !job_pop;

      // Judge every queued job in every cycle, so that a short squash is not missed
      for (q = 0; q < JOB_DEPTH; q = q + 1) begin
        job_squash_reg[q] <= job_squash_reg[q] || squashed(
            job_ctx_reg[q][`RDS_CTX_QUEUE], job_ctx_reg[q][`RDS_CTX_SEQ], squash_i, squash_seq_i);
      end
      if (job_take) begin
        job_squash_reg[job_tail_reg] <=
            squashed(job_ctx_i[`RDS_CTX_QUEUE], job_ctx_i[`RDS_CTX_SEQ], squash_i, squash_seq_i);
      end

      head_state_reg <= head_state_next;
      walk_slot_reg <= walk_slot_next;
      start_reg <= start_next;
      retire_reg <= retire_next;
      slot_live_reg <= slot_live_next;
      slot_err_reg <= slot_err_next;
      slot_ovf_reg <= slot_ovf_next;
      slot_pend_reg <= slot_pend_next;
      slot_cause_reg[0] <= slot_cause_next[0];
      slot_cause_reg[1] <= slot_cause_next[1];
      done_state_reg <= done_state_next;
      commit_valid_reg <= commit_send;
      if (job_pop) begin
        done_walker_reg <= head_walks_reg;
        done_slot_reg   <= walk_slot_reg;
      end

      // A squash seen once holds for the rest of the job
      for (s = 0; s < 2; s = s + 1) begin
        slot_squash_reg[s] <= slot_live_next[s] &&
            (slot_squash_reg[s] ||
             squashed(slot_queue_reg[s], slot_seq_reg[s], squash_i, squash_seq_i));
      end
      if (accept_walk) begin
        slot_squash_reg[new_slot] <=
            squashed(head_ctx[`RDS_CTX_QUEUE], head_ctx[`RDS_CTX_SEQ], squash_i, squash_seq_i);
      end
    end
  end

  // Job payloads, slot fields and completion fields need no reset
  always @(posedge clk) begin
    if (job_take) begin
      job_res_reg[job_tail_reg] <= job_res_i;
      job_ctx_reg[job_tail_reg] <= job_ctx_i;
    end

    // Prepare the walk: cap, top of the buffer less one record, fill direction
    // The 64-bit add is split over two cycles to fit the clock.
    if (accept_walk) begin
      size_less_reg <= head_size - 32'd4;
      cap_reg <= (head_size[31:CNT_W+2] != {(32 - CNT_W - 2) {1'b0}}) ? {CNT_W{1'b1}} :
          head_size[CNT_W+1:2];
      slot_queue_reg[new_slot] <= head_ctx[`RDS_CTX_QUEUE];
      slot_seq_reg[new_slot] <= head_ctx[`RDS_CTX_SEQ];
      slot_index_reg[new_slot] <= head_ctx[`RDS_CTX_DIDX];
      slot_last_ok_reg[new_slot] <= head_res[`RDS_RES_LAST_D_OK];
      slot_last_d_reg[new_slot] <= head_res[`RDS_RES_LAST_D];
      slot_score_reg[new_slot] <= head_res[`RDS_RES_SCORE];
    end
    if (head_state_reg == HEAD_LOW) begin
      walk_dir_reg <= walk_dir_i;
      {top_carry_reg, top_low_reg} <= {1'b0, head_base[31:0]} + {1'b0, size_less_reg};
    end
    if (head_state_reg == HEAD_HIGH) begin
      top_high_reg <= head_base[63:32] + {31'd0, top_carry_reg};
    end

    // Keep where the walk stopped
    if ((head_state_reg == HEAD_WALK) && (head_state_next == HEAD_MOVE)) begin
      slot_row_reg[walk_slot_reg] <= stop_row;
      slot_col_reg[walk_slot_reg] <= stop_col;
    end

    // Take the job into the completion stage
    if (job_pop) begin
      done_res_reg <= head_res;
      done_ctx_reg <= head_ctx;
    end

    // Form the completion
    if (done_state_reg == DONE_FINAL) begin
      cpl_ctx_reg <= done_ctx_out;
      cpl_op_count_reg <= done_ops;
      cpl_first_reg <= (done_ops == 32'd0) ? 32'd0 :
          done_ctx_reg[`RDS_CTX_RBUF_SIZE] - {done_ops[29:0], 2'b00};
      cpl_start_i_reg <= done_start ? slot_row_reg[done_slot] : 16'd0;
      cpl_start_j_reg <= done_start ? slot_col_reg[done_slot] : 16'd0;
      cpl_tb_trap_reg <= done_trap;
    end

    // Commit fields
    if (commit_send) begin
      commit_slot_reg <= commit_pick;
    end
  end

  rds_tbwalk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance_i   (advance),
      .start_i     (start_reg),
      .start_slot_i(walk_slot_reg),
      .start_row_i (head_res[`RDS_RES_END_I]),
      .start_col_i (head_res[`RDS_RES_END_J]),
      .local_i     (head_ctx[`RDS_CTX_MODE] == `RDS_MODE_LOCAL),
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
      .leave_i     (leave && done_walker_reg),
      .leave_slot_i(done_slot),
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

  assign job_ready_o = (job_count_reg != JOB_FULL) && rst_n;
  assign cpl_valid_o = (done_state_reg == DONE_OFFER);
  assign cpl_res_o = done_res_reg;
  assign cpl_ctx_o = cpl_ctx_reg;
  assign cpl_op_count_o = cpl_op_count_reg;
  assign cpl_first_o = cpl_first_reg;
  assign cpl_start_i_o = cpl_start_i_reg;
  assign cpl_start_j_o = cpl_start_j_reg;
  assign cpl_tb_trap_o = cpl_tb_trap_reg;
  assign walk_active_o = walk_reading;
  assign retire_o = retire_reg;
  assign commit_valid_o = commit_valid_reg;
  assign commit_queue_o = slot_queue_reg[commit_slot_reg];
  assign commit_seq_o = slot_seq_reg[commit_slot_reg];
  assign commit_index_o = slot_index_reg[commit_slot_reg];
  assign commit_cause_o = slot_cause_reg[commit_slot_reg];
  assign commit_last_ok_o = slot_last_ok_reg[commit_slot_reg];
  assign commit_last_d_o = slot_last_ok_reg[commit_slot_reg] ? slot_last_d_reg[commit_slot_reg] : 16'd0;
  assign commit_score_o = slot_score_reg[commit_slot_reg];
  assign idle_o = (job_count_reg == {JOB_COUNT_W{1'b0}}) && (head_state_reg == HEAD_IDLE) &&
      (done_state_reg == DONE_EMPTY) && !walk_busy && walk_quiet && pack_idle && !start_reg;

endmodule
