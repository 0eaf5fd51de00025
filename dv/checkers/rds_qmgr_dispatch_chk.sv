// Dispatch checker of the queue manager

`include "rds_defs.vh"

module rds_qmgr_dispatch_chk #(
    parameter int ARRAYS = `RDS_NUM_ARRAYS,
    parameter int QUEUES = `RDS_NUM_QUEUES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                 ARRAYS-1:0] pick_valid_o,
    input logic [                 ARRAYS-1:0] pick_ready_i,
    input logic [             `RDS_CTX_W-1:0] pick_ctx_o,
    input logic [                 ARRAYS-1:0] disp_valid_i,
    input logic [    ARRAYS*`RDS_DISP_W-1:0] disp_status_i,
    input logic [                 ARRAYS-1:0] start_valid_i,
    input logic [   ARRAYS*`RDS_QUEUE_W-1:0] start_queue_i,
    input logic [     ARRAYS*`RDS_IDX_W-1:0] start_seq_i,
    input logic                               done_valid_i,
    input logic [           `RDS_QUEUE_W-1:0] done_queue_i,
    input logic [             `RDS_IDX_W-1:0] done_seq_i,
    input logic [                 QUEUES-1:0] squash_o,
    input logic [     QUEUES*`RDS_IDX_W-1:0] squash_seq_o,
    input logic [                 QUEUES-1:0] clear_o,
    input logic                               pending
);

  localparam int IDX_W = `RDS_IDX_W;

  // Every job offered since reset, by queue and sequence number
  // A job stays in the table after it leaves, so that an offer of a finished
  // job is caught. A queue reset starts its sequence numbers again and
  // empties its part of the table.
  typedef struct {
    int copies;
    bit started;
    bit squashed;
    bit squashed_held;
    bit parked;
  } job_t;

  job_t jobs[QUEUES][int];
  int leader_job[ARRAYS];
  bit leader_busy[ARRAYS];
  bit owed[QUEUES];
  logic [IDX_W-1:0] owed_seq[QUEUES];

  function automatic bit earlier(logic [IDX_W-1:0] first, logic [IDX_W-1:0] second);
    logic [IDX_W-1:0] gap;
    gap = first - second;
    return gap[IDX_W-1];
  endfunction

  function automatic bit covered(int queue, logic [IDX_W-1:0] seq);
    logic [IDX_W-1:0] gap;
    gap = seq - squash_seq_o[queue*IDX_W+:IDX_W];
    return squash_o[queue] && !gap[IDX_W-1];
  endfunction

  // Verdicts on the offer of each cycle, checked in the next
  logic offer_held_reg;
  logic offer_restarted_reg;
  logic offer_skipped_reg;
  logic offer_again_reg;
  logic offer_after_park_reg;
  logic [`RDS_QUEUE_W-1:0] offer_queue_reg;
  logic [IDX_W-1:0] offer_seq_reg;
  logic [IDX_W-1:0] offer_owed_reg;

  wire [ARRAYS-1:0] offer = pick_valid_o & pick_ready_i;
  wire [`RDS_QUEUE_W-1:0] pick_queue = pick_ctx_o[`RDS_CTX_QUEUE];
  wire [IDX_W-1:0] pick_seq = pick_ctx_o[`RDS_CTX_SEQ];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        jobs[q].delete();
        owed[q] = 1'b0;
        owed_seq[q] = '0;
      end
      for (int a = 0; a < ARRAYS; a++) leader_busy[a] = 1'b0;
      offer_held_reg <= 1'b0;
      offer_restarted_reg <= 1'b0;
      offer_skipped_reg <= 1'b0;
      offer_again_reg <= 1'b0;
      offer_after_park_reg <= 1'b0;
    end else begin
      automatic bit [QUEUES-1:0] owe_now = '0;
      automatic logic [IDX_W-1:0] owe_seq[QUEUES];

      // Mark the jobs that a squash covers
      for (int q = 0; q < QUEUES; q++) begin
        automatic int seq;
        if (squash_o[q] && (jobs[q].first(seq) != 0)) begin
          do begin
            if (covered(q, IDX_W'(seq))) begin
              if (jobs[q][seq].copies != 0) jobs[q][seq].squashed_held = 1'b1;
              jobs[q][seq].squashed = 1'b1;
              if (!owe_now[q] || earlier(IDX_W'(seq), owe_seq[q])) begin
                owe_now[q] = 1'b1;
                owe_seq[q] = IDX_W'(seq);
              end
            end
          end while (jobs[q].next(seq) != 0);
        end
      end

      // Judge the offer against the table, then record it
      offer_held_reg <= 1'b0;
      offer_restarted_reg <= 1'b0;
      offer_skipped_reg <= 1'b0;
      offer_again_reg <= 1'b0;
      offer_after_park_reg <= 1'b0;
      for (int a = 0; a < ARRAYS; a++) begin
        if (offer[a]) begin
          automatic int q = int'(pick_queue);
          automatic int seq = int'(pick_seq);
          offer_queue_reg <= pick_queue;
          offer_seq_reg <= pick_seq;
          offer_owed_reg <= owed_seq[q];
          if (!covered(q, pick_seq)) begin
            offer_skipped_reg <= owed[q] && earlier(owed_seq[q], pick_seq);
            owed[q] = 1'b0;
          end
          if (jobs[q].exists(seq)) begin
            offer_held_reg <= jobs[q][seq].copies != 0;
            offer_restarted_reg <= jobs[q][seq].started && !jobs[q][seq].squashed;
            offer_again_reg <= jobs[q][seq].squashed_held;
            offer_after_park_reg <= jobs[q][seq].parked;
          end else begin
            jobs[q][seq] = '{default: 0};
          end
          jobs[q][seq].copies++;
          jobs[q][seq].started = 1'b0;
          jobs[q][seq].squashed = 1'b0;
          jobs[q][seq].squashed_held = 1'b0;
          jobs[q][seq].parked = 1'b0;
          leader_job[a] = q * (1 << IDX_W) + seq;
          leader_busy[a] = 1'b1;
        end
      end

      // Release a parked job back to its queue
      for (int a = 0; a < ARRAYS; a++) begin
        if (disp_valid_i[a] && leader_busy[a]) begin
          automatic int q = leader_job[a] >> IDX_W;
          automatic int seq = leader_job[a] % (1 << IDX_W);
          leader_busy[a] = 1'b0;
          if (disp_status_i[a*`RDS_DISP_W+:`RDS_DISP_W] == `RDS_DISP_PARKED) begin
            jobs[q][seq].copies--;
            jobs[q][seq].parked = 1'b1;
            if (!owe_now[q] || earlier(IDX_W'(seq), owe_seq[q])) begin
              owe_now[q] = 1'b1;
              owe_seq[q] = IDX_W'(seq);
            end
          end
        end
      end

      // Follow starts and completions
      for (int a = 0; a < ARRAYS; a++) begin
        if (start_valid_i[a]) begin
          automatic int q = int'(start_queue_i[a*`RDS_QUEUE_W+:`RDS_QUEUE_W]);
          automatic int seq = int'(start_seq_i[a*IDX_W+:IDX_W]);
          if (jobs[q].exists(seq)) jobs[q][seq].started = 1'b1;
        end
      end
      if (done_valid_i && jobs[done_queue_i].exists(int'(done_seq_i))) begin
        jobs[done_queue_i][int'(done_seq_i)].copies--;
      end

      // Owe each queue its oldest squashed or parked job until its next offer
      for (int q = 0; q < QUEUES; q++) begin
        if (owe_now[q]) begin
          if (!owed[q] || earlier(owe_seq[q], owed_seq[q])) owed_seq[q] = owe_seq[q];
          owed[q] = 1'b1;
        end
        if (clear_o[q]) begin
          jobs[q].delete();
          owed[q] = 1'b0;
        end
      end
    end
  end

  // Count the cases seen, for the test log
  int offers;
  int offers_after_squash;
  int offers_after_park;
  int changes;

  always_ff @(posedge clk) begin
    if (rst_n && (offer != '0)) offers <= offers + 1;
    if (rst_n && offer_again_reg && $past(offer != '0)) offers_after_squash <= offers_after_squash + 1;
    if (rst_n && offer_after_park_reg && $past(offer != '0)) offers_after_park <= offers_after_park + 1;
    if (rst_n && $past(pending) && !pending) changes <= changes + 1;
  end

  final begin
    $display("rds_qmgr: %0d offers checked, %0d after a squash of the held job, %0d after a park, %0d partition changes",
             offers, offers_after_squash, offers_after_park, changes);
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // No job is offered while a leader holds it
  a_offer_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && offer != '0 |=> !offer_held_reg)
  else
    $error(
        "rds_qmgr: queue %0d job %0d offered while a leader holds it", offer_queue_reg, offer_seq_reg
    );

  // A started job is offered again only after a squash has covered it
  a_offer_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && offer != '0 |=> !offer_restarted_reg)
  else
    $error(
        "rds_qmgr: queue %0d job %0d offered again after it started, with no squash since",
        offer_queue_reg,
        offer_seq_reg
    );

  // After a squash or a park, the next offer of the queue is at or before it
  a_offer_not_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && offer != '0 |=> !offer_skipped_reg)
  else
    $error(
        "rds_qmgr: queue %0d job %0d offered while job %0d, squashed or parked, waits",
        offer_queue_reg,
        offer_seq_reg,
        offer_owed_reg
    );

  // Cases the properties guard
  c_squash_held :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && offer != '0 ##1 offer_again_reg);

  c_park_again :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && offer != '0 ##1 offer_after_park_reg);

  c_change_done :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pending ##1 !pending);

endmodule

bind rds_qmgr rds_qmgr_dispatch_chk u_rds_qmgr_dispatch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pick_valid_o (pick_valid_o),
    .pick_ready_i (pick_ready_i),
    .pick_ctx_o   (pick_ctx_o),
    .disp_valid_i (disp_valid_i),
    .disp_status_i(disp_status_i),
    .start_valid_i(start_valid_i),
    .start_queue_i(start_queue_i),
    .start_seq_i  (start_seq_i),
    .done_valid_i (done_valid_i),
    .done_queue_i (done_queue_i),
    .done_seq_i   (done_seq_i),
    .squash_o     (squash_o),
    .squash_seq_o (squash_seq_o),
    .clear_o      (clear_o),
    .pending      (u_reconf.pending_o)
);
