// Traceback engine checker

`include "rds_defs.vh"

module rds_tbeng_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         job_valid_i,
    input logic                         job_ready_o,
    input logic [       `RDS_RES_W-1:0] job_res_i,
    input logic [       `RDS_CTX_W-1:0] job_ctx_i,
    input logic                         cpl_valid_o,
    input logic                         cpl_ready_i,
    input logic [       `RDS_RES_W-1:0] cpl_res_o,
    input logic [       `RDS_CTX_W-1:0] cpl_ctx_o,
    input logic [                 31:0] cpl_op_count_o,
    input logic [                 31:0] cpl_first_o,
    input logic [                 15:0] cpl_start_i_o,
    input logic [                 15:0] cpl_start_j_o,
    input logic                         cpl_tb_trap_o,
    input logic [      `RDS_DIAG_W-1:0] walk_front_o,
    input logic                         walk_active_o,
    input logic                         retire_o,
    input logic                         commit_valid_o,
    input logic [     `RDS_CAUSE_W-1:0] commit_cause_o,
    input logic                         idle_o,
    input logic                         rd_valid_o,
    input logic                         rd_two_o,
    input logic                         rt_valid_i,
    input logic                         rb_valid_o,
    input logic                         rb_ready_i,
    input logic [  `RDS_AXI_ADDR_W-1:0] rb_addr_o,
    input logic [                  3:0] rb_len_o,
    input logic [     `RDS_QUEUE_W-1:0] rb_queue_o,
    input logic [       `RDS_IDX_W-1:0] rb_seq_o,
    input logic                         rw_valid_o,
    input logic                         rw_ready_i,
    input logic [  `RDS_AXI_DATA_W-1:0] rw_data_o,
    input logic [`RDS_AXI_DATA_W/8-1:0] rw_strb_o,
    input logic                         rw_last_o,
    input logic                         rr_valid_i,
    input logic                         rr_err_i,
    input logic                         commit_send,
    input logic                         commit_pick,
    input logic                         accept_walk,
    input logic                         new_slot
);

  localparam int QW = `RDS_QUEUE_W;
  localparam int IDX_W = `RDS_IDX_W;

  typedef struct packed {
    logic [QW-1:0] queue;
    logic [IDX_W-1:0] seq;
    logic tb_ran;
    logic read;
  } job_t;

  wire job_take = job_valid_i && job_ready_o;
  wire cpl_take = cpl_valid_o && cpl_ready_i;
  wire header_take = rb_valid_o && rb_ready_i;
  wire beat_take = rw_valid_o && rw_ready_i;

  // Track jobs, traceback jobs not yet retired, reads, bursts and error responses
  job_t jobs[$];
  job_t unretired[$];
  job_t burst_jobs[$];
  job_t failed[$];
  int reads;
  int beats_due;
  int bursts_open;
  logic [`RDS_DIAG_W-1:0] last_front;
  logic cpl_ahead;
  logic cpl_trap_ahead;

  function automatic bit has_failed(logic [QW-1:0] queue, logic [IDX_W-1:0] seq);
    foreach (failed[k]) begin
      if (failed[k].queue == queue && failed[k].seq == seq) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find_job(logic [QW-1:0] queue, logic [IDX_W-1:0] seq);
    foreach (jobs[k]) begin
      if (jobs[k].queue == queue && jobs[k].seq == seq) return k;
    end
    return -1;
  endfunction

  function automatic int find_unretired(logic [QW-1:0] queue, logic [IDX_W-1:0] seq);
    foreach (unretired[k]) begin
      if (unretired[k].queue == queue && unretired[k].seq == seq) return k;
    end
    return -1;
  endfunction

  // Place of the offered completion among the held jobs, and how many older jobs of its queue
  // are held
  wire [QW-1:0] cpl_queue = cpl_ctx_o[`RDS_CTX_QUEUE];
  wire [IDX_W-1:0] cpl_seq = cpl_ctx_o[`RDS_CTX_SEQ];
  wire cpl_trap_record = (cpl_res_o[`RDS_RES_TERM] == `RDS_TERM_TRAP);
  int cpl_at;
  int cpl_older_same;
  int cpl_unretired_at;
  always_comb begin
    cpl_at = find_job(cpl_queue, cpl_seq);
    cpl_unretired_at = find_unretired(cpl_queue, cpl_seq);
    cpl_older_same = 0;
    for (int k = 0; k < cpl_at; k++) begin
      if (jobs[k].queue == cpl_queue) cpl_older_same++;
    end
  end

  // Check the order of completions, retires and headers before the lists move on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs.delete();
      unretired.delete();
      burst_jobs.delete();
      failed.delete();
      reads <= 0;
      beats_due <= 0;
      bursts_open <= 0;
      last_front <= '0;
      cpl_ahead <= 1'b0;
      cpl_trap_ahead <= 1'b0;
    end else begin
      // Completions of one queue leave in job order, and a trap record may go ahead of them
      cpl_ahead <= 1'b0;
      cpl_trap_ahead <= 1'b0;
      if (cpl_take) begin
        a_cpl_held :
        assert (cpl_at >= 0)
        else $error("rds_tbeng: completion of queue %0d seq %0d that is not held", cpl_queue, cpl_seq);
        a_cpl_order :
        assert (cpl_at < 0 || cpl_trap_record || cpl_older_same == 0)
        else $error("rds_tbeng: completion of queue %0d seq %0d ahead of %0d older jobs of its queue",
                    cpl_queue, cpl_seq, cpl_older_same);
        cpl_ahead <= cpl_at > 0;
        cpl_trap_ahead <= cpl_at > 0 && cpl_older_same > 0;

        // A job whose walk has read the store leaves after its retire
        if (cpl_unretired_at >= 0) begin
          a_retire_before_cpl :
          assert (!unretired[cpl_unretired_at].read)
          else $error("rds_tbeng: completion of queue %0d seq %0d after its walk began but before its retire",
                      cpl_queue, cpl_seq);
        end
      end
      if (header_take) begin
        a_no_header_after_error :
        assert (!has_failed(rb_queue_o, rb_seq_o))
        else $error("rds_tbeng: header of queue %0d seq %0d after its error response", rb_queue_o, rb_seq_o);
      end

      reads <= reads + int'(rd_valid_o) - int'(rt_valid_i);
      if (header_take) begin
        job_t b;
        b.queue = rb_queue_o;
        b.seq = rb_seq_o;
        b.tb_ran = 1'b0;
        burst_jobs.push_back(b);
      end
      beats_due <= beats_due + (header_take ? int'(rb_len_o) + 1 : 0) - int'(beat_take);
      bursts_open <= bursts_open + int'(header_take) - int'(beat_take && rw_last_o);
      if (rr_valid_i && burst_jobs.size() > 0) begin
        job_t b;
        b = burst_jobs.pop_front();
        if (rr_err_i && !has_failed(b.queue, b.seq)) failed.push_back(b);
      end
      // Reads belong to the oldest traceback job not yet retired
      if (rd_valid_o && unretired.size() > 0) unretired[0].read = 1'b1;
      if (retire_o && unretired.size() > 0) void'(unretired.pop_front());
      if (job_take) begin
        job_t j;
        j.queue = job_ctx_i[`RDS_CTX_QUEUE];
        j.seq = job_ctx_i[`RDS_CTX_SEQ];
        j.tb_ran = job_ctx_i[`RDS_CTX_RAN] && job_ctx_i[`RDS_CTX_TB_EN];
        j.read = 1'b0;
        jobs.push_back(j);
        if (j.tb_ran) unretired.push_back(j);
      end
      if (cpl_take && cpl_at >= 0) begin
        jobs.delete(cpl_at);
        foreach (failed[k]) begin
          if (failed[k].queue == cpl_queue && failed[k].seq == cpl_seq) begin
            failed.delete(k);
            break;
          end
        end
      end
      if (walk_active_o) last_front <= walk_front_o;
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Handshakes hold until taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_res_i) && $stable(job_ctx_i))
  else $error("rds_tbeng: job offer changed before it was taken");

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_res_o) && $stable(cpl_ctx_o) &&
      $stable(cpl_op_count_o) && $stable(cpl_first_o) && $stable(cpl_start_i_o) &&
      $stable(cpl_start_j_o) && $stable(cpl_tb_trap_o))
  else $error("rds_tbeng: completion changed before it was taken");

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rw_valid_o && !rw_ready_i |=> rw_valid_o && $stable(rw_data_o) && $stable(rw_strb_o) &&
      $stable(rw_last_o))
  else $error("rds_tbeng: beat changed before it was taken");

  // Retires only for traceback jobs that ran and are held
  a_retire_due :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && retire_o |-> unretired.size() > 0)
  else $error("rds_tbeng: retire with no traceback job held");

  // Read credits
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> reads <= `RDS_TB_RD_CREDITS)
  else $error("rds_tbeng: %0d reads without a return", reads);

  a_return_due :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rt_valid_i |-> reads > 0)
  else $error("rds_tbeng: store return with no read outstanding");

  // The walk reads downward and only while it runs
  a_read_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_valid_o |-> walk_active_o || $past(walk_active_o))
  else $error("rds_tbeng: read outside a walk");

  a_front_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && walk_active_o && $past(walk_active_o) |-> walk_front_o <= last_front)
  else $error("rds_tbeng: walk front rose from %0d to %0d", last_front, walk_front_o);

  // Bursts: aligned, inside 4 KiB, only whole records strobed
  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rb_valid_o |-> rb_addr_o[3:0] == 4'd0 && ({1'b0, rb_addr_o[11:4]} + {5'd0, rb_len_o}) < 9'd256)
  else $error("rds_tbeng: bad burst at %h, %0d beats", rb_addr_o, rb_len_o + 1);

  a_beat_due :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rw_valid_o |-> beats_due > 0)
  else $error("rds_tbeng: beat with no burst taken");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rw_valid_o && rw_last_o |-> bursts_open > 0)
  else $error("rds_tbeng: last beat with no burst open");

  a_beat_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rw_valid_o |-> rw_strb_o != '0 &&
      (rw_strb_o[3:0] == 4'h0 || rw_strb_o[3:0] == 4'hf) && (rw_strb_o[7:4] == 4'h0 || rw_strb_o[7:4] == 4'hf) &&
      (rw_strb_o[11:8] == 4'h0 || rw_strb_o[11:8] == 4'hf) &&
      (rw_strb_o[15:12] == 4'h0 || rw_strb_o[15:12] == 4'hf))
  else $error("rds_tbeng: beat strobe %h splits a record", rw_strb_o);

  a_response_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rr_valid_i |-> burst_jobs.size() > 0)
  else $error("rds_tbeng: write response with no burst outstanding");

  // Commits name an engine cause, and a traceback trap carries its cause
  a_commit_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_valid_o |-> commit_cause_o == `RDS_CAUSE_RESULT_OVF ||
      commit_cause_o == `RDS_CAUSE_AXI_WRITE)
  else $error("rds_tbeng: commit with cause %0d", commit_cause_o);

  a_trap_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_valid_o && cpl_tb_trap_o |-> cpl_ctx_o[`RDS_CTX_CAUSE] == `RDS_CAUSE_RESULT_OVF ||
      cpl_ctx_o[`RDS_CTX_CAUSE] == `RDS_CAUSE_AXI_WRITE)
  else $error("rds_tbeng: traceback trap without its cause");

  a_trap_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_valid_o && cpl_tb_trap_o |->
      cpl_first_o == 32'd0 && cpl_start_i_o == 16'd0 && cpl_start_j_o == 16'd0)
  else $error("rds_tbeng: traceback trap with FIRST or a start cell");

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_valid_o && !cpl_tb_trap_o && cpl_op_count_o != 32'd0 |->
      cpl_first_o == cpl_ctx_o[`RDS_CTX_RBUF_SIZE] - {cpl_op_count_o[29:0], 2'b00})
  else $error("rds_tbeng: FIRST %0d does not match OP_COUNT %0d", cpl_first_o, cpl_op_count_o);

  // Idle means nothing offered and nothing in flight
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && idle_o |-> !cpl_valid_o && !rb_valid_o && !rw_valid_o && !rd_valid_o && !walk_active_o &&
      reads == 0 && bursts_open == 0)
  else $error("rds_tbeng: idle with work in flight");

  // A slot that sends its commit keeps its fields into the next cycle, which
  // the engine's commit registers rely on
  a_commit_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_send |-> !(accept_walk && new_slot == commit_pick))
  else $error("rds_tbeng: a new walk takes slot %0d as it sends its commit", commit_pick);

  c_trap_ovf :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_take && cpl_tb_trap_o && cpl_ctx_o[`RDS_CTX_CAUSE] == `RDS_CAUSE_RESULT_OVF);

  c_trap_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_take && cpl_tb_trap_o && cpl_ctx_o[`RDS_CTX_CAUSE] == `RDS_CAUSE_AXI_WRITE);

  c_cpl_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && cpl_ahead);

  c_trap_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && cpl_trap_ahead);

  c_full_credits :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && reads == `RDS_TB_RD_CREDITS);

  c_single_row :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && rd_valid_o && !rd_two_o);

endmodule

bind rds_tbeng rds_tbeng_chk u_rds_tbeng_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid_i   (job_valid_i),
    .job_ready_o   (job_ready_o),
    .job_res_i     (job_res_i),
    .job_ctx_i     (job_ctx_i),
    .cpl_valid_o   (cpl_valid_o),
    .cpl_ready_i   (cpl_ready_i),
    .cpl_res_o     (cpl_res_o),
    .cpl_ctx_o     (cpl_ctx_o),
    .cpl_op_count_o(cpl_op_count_o),
    .cpl_first_o   (cpl_first_o),
    .cpl_start_i_o (cpl_start_i_o),
    .cpl_start_j_o (cpl_start_j_o),
    .cpl_tb_trap_o (cpl_tb_trap_o),
    .walk_front_o  (walk_front_o),
    .walk_active_o (walk_active_o),
    .retire_o      (retire_o),
    .commit_valid_o(commit_valid_o),
    .commit_cause_o(commit_cause_o),
    .idle_o        (idle_o),
    .rd_valid_o    (rd_valid_o),
    .rd_two_o      (rd_two_o),
    .rt_valid_i    (rt_valid_i),
    .rb_valid_o    (rb_valid_o),
    .rb_ready_i    (rb_ready_i),
    .rb_addr_o     (rb_addr_o),
    .rb_len_o      (rb_len_o),
    .rb_queue_o    (rb_queue_o),
    .rb_seq_o      (rb_seq_o),
    .rw_valid_o    (rw_valid_o),
    .rw_ready_i    (rw_ready_i),
    .rw_data_o     (rw_data_o),
    .rw_strb_o     (rw_strb_o),
    .rw_last_o     (rw_last_o),
    .rr_valid_i    (rr_valid_i),
    .rr_err_i      (rr_err_i),
    .commit_send   (commit_send),
    .commit_pick   (commit_pick),
    .accept_walk   (accept_walk),
    .new_slot      (new_slot)
);
