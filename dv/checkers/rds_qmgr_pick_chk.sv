// Pick unit checker

`include "rds_defs.vh"

module rds_qmgr_pick_chk #(
    parameter int ORDER_DEPTH = 8,
    parameter int ORDER_W = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [           `RDS_NUM_QUEUES-1:0] pick_o,
    input logic [           `RDS_NUM_QUEUES-1:0] fits_i,
    input logic [           `RDS_NUM_QUEUES-1:0] halting_i,
    input logic [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_squash_seq_i,
    input logic [           `RDS_NUM_QUEUES-1:0] back_i,
    input logic [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] back_seq_i,
    input logic [           `RDS_NUM_QUEUES-1:0] disp_valid_o,
    input logic [           `RDS_NUM_QUEUES-1:0] desc_drop_o,
    input logic [           `RDS_NUM_ARRAYS-1:0] pick_valid_o,
    input logic [           `RDS_NUM_ARRAYS-1:0] pick_ready_i,
    input logic [                `RDS_CTX_W-1:0] pick_ctx_o,
    input logic                                  rsp_valid_i,
    input logic                                  rsp_ready_o,
    input logic [           `RDS_NUM_ARRAYS-1:0] leader_busy,
    input logic [           `RDS_NUM_ARRAYS-1:0] leader_answer,
    input logic [           `RDS_NUM_ARRAYS-1:0] leader_offer,
    input logic [         4*`RDS_NUM_ARRAYS-1:0] answer_copies,
    input logic [         4*`RDS_NUM_ARRAYS-1:0] offer_copies,
    input logic [`RDS_NUM_ARRAYS*`RDS_NUM_QUEUES-1:0] queue_decode,
    input logic [8*`RDS_NUM_ARRAYS*`RDS_NUM_QUEUES-1:0] queue_hots,
    input logic [                   ORDER_W-1:0] order_count_reg,
    input logic                                  order_push,
    input logic                                  order_pop,
    input logic                                  head_dead,
    input logic                                  rsp_done
);

  localparam int QUEUES = `RDS_NUM_QUEUES;
  localparam int IDX_W = `RDS_IDX_W;

  // Squash of each queue, from its halt or else its squash-back
  logic [QUEUES-1:0] squash_i;
  logic [QUEUES*IDX_W-1:0] squash_seq_i;
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      squash_i[q] = halting_i[q] || back_i[q];
      squash_seq_i[q*IDX_W+:IDX_W] = halting_i[q] ? halt_squash_seq_i[q*IDX_W+:IDX_W] :
          back_seq_i[q*IDX_W+:IDX_W];
    end
  end

  // Count the picks of each queue that have not ended
  logic [2:0] held_reg[QUEUES];
  logic [QUEUES-1:0] squash_past_reg;
  logic [QUEUES*IDX_W-1:0] squash_seq_past_reg;
  logic offer_past_reg;
  logic taken_past_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) held_reg[q] <= '0;
      squash_past_reg <= '0;
      offer_past_reg  <= 1'b0;
      taken_past_reg  <= 1'b0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        held_reg[q] <= held_reg[q] + 3'(pick_o[q]) - 3'(disp_valid_o[q]) - 3'(desc_drop_o[q]);
      end
      squash_past_reg <= squash_i;
      offer_past_reg  <= pick_valid_o != '0;
      taken_past_reg  <= (pick_valid_o & pick_ready_i) != '0;
    end
    squash_seq_past_reg <= squash_seq_i;
  end

  int held_total;
  always_comb begin
    held_total = 0;
    for (int q = 0; q < QUEUES; q++) held_total += int'(held_reg[q]);
  end

  // Test the offered job against the squash of the cycle before
  logic [`RDS_QUEUE_W-1:0] offer_queue;
  logic [IDX_W-1:0] offer_seq;
  logic [IDX_W-1:0] offer_from_squash;
  logic offer_new;
  logic offer_covered_before;
  assign offer_queue = pick_ctx_o[`RDS_CTX_QUEUE];
  assign offer_seq = pick_ctx_o[`RDS_CTX_SEQ];
  assign offer_from_squash = offer_seq - squash_seq_past_reg[offer_queue*IDX_W+:IDX_W];
  assign offer_new = (pick_valid_o != '0) && (!offer_past_reg || taken_past_reg);
  assign offer_covered_before = squash_past_reg[offer_queue] && !offer_from_squash[IDX_W-1];

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Every pick ends in one dispatch answer or one dropped descriptor
  genvar g;
  generate
    for (g = 0; g < QUEUES; g++) begin : g_queue
      a_end_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n |-> !(disp_valid_o[g] && desc_drop_o[g]))
      else $error("rds_qmgr_pick: queue %0d answered and dropped in one cycle", g);

      a_end_after_pick :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && (disp_valid_o[g] || desc_drop_o[g]) |-> held_reg[g] != '0)
      else $error("rds_qmgr_pick: queue %0d ended a pick it did not have", g);

      // One drop bit a queue is enough, because a queue has one pick at a time here
      a_one_pick :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && pick_o[g] |-> held_reg[g] == '0)
      else $error("rds_qmgr_pick: queue %0d picked again before its pick ended", g);

      a_drop_squashed :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && desc_drop_o[g] |-> squash_i[g])
      else $error("rds_qmgr_pick: queue %0d dropped a descriptor without a squash", g);
    end
  endgenerate

  // A leader is busy exactly while it holds a pick, so no pick is lost
  a_picks_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> held_total == $countones(leader_busy))
  else $error("rds_qmgr_pick: %0d picks held by %0d busy leaders", held_total,
              $countones(leader_busy));

  // Return order
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> order_count_reg <= ORDER_W'(ORDER_DEPTH))
  else $error("rds_qmgr_pick: %0d entries in the return order", order_count_reg);

  a_order_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && order_push |-> order_count_reg < ORDER_W'(ORDER_DEPTH))
  else $error("rds_qmgr_pick: request pushed into a full return order");

  a_order_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (order_pop || (rsp_valid_i && rsp_ready_o)) |-> order_count_reg != '0)
  else $error("rds_qmgr_pick: return taken with an empty return order");

  // A dead entry never reaches a leader
  a_dead_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pick_valid_o != '0 |-> !head_dead)
  else $error("rds_qmgr_pick: dead return order entry offered");

  a_dead_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rsp_done && head_dead |-> order_pop)
  else $error("rds_qmgr_pick: dead return order entry kept after its last beat");

  // A job is first offered only if its queue's squash did not cover it in the cycle before.
  // A squash that first shows in the cycle of the offer, or later, does not withdraw it.
  a_offer_unsquashed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && offer_new |-> !offer_covered_before)
  else $error("rds_qmgr_pick: queue %0d job %0d offered after its squash", offer_queue, offer_seq);

  // Every copy of the answer and offer states agrees with the state
  a_state_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> answer_copies == {4{leader_answer}} && offer_copies == {4{leader_offer}})
  else $error("rds_qmgr_pick: the copies of the answer and offer states differ");

  // Every one-hot copy of the leaders' queues is the decode of the queue
  a_queue_hots :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_hots == {8{queue_decode}})
  else $error("rds_qmgr_pick: a one-hot copy of a leader's queue differs from its decode");

  // Cover the new paths
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && desc_drop_o != '0);

  c_dead_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && rsp_done && head_dead);

  c_fit_pick :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (pick_o & fits_i) != '0);

  c_order_deep :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && order_count_reg > ORDER_W'(`RDS_NUM_ARRAYS));

endmodule

bind rds_qmgr_pick rds_qmgr_pick_chk #(
    .ORDER_DEPTH(ORDER_DEPTH),
    .ORDER_W    (ORDER_W)
) u_rds_qmgr_pick_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick_o         (pick_o),
    .fits_i         (fits_i),
    .halting_i        (halting_i),
    .halt_squash_seq_i(halt_squash_seq_i),
    .back_i           (back_i),
    .back_seq_i       (back_seq_i),
    .disp_valid_o   (disp_valid_o),
    .desc_drop_o    (desc_drop_o),
    .pick_valid_o   (pick_valid_o),
    .pick_ready_i   (pick_ready_i),
    .pick_ctx_o     (pick_ctx_o),
    .rsp_valid_i    (rsp_valid_i),
    .rsp_ready_o    (rsp_ready_o),
    .leader_busy    ({
      state_reg[3] != LEADER_IDLE,
      state_reg[2] != LEADER_IDLE,
      state_reg[1] != LEADER_IDLE,
      state_reg[0] != LEADER_IDLE
    }),
    .leader_answer  ({
      state_reg[3] == LEADER_ANSWER,
      state_reg[2] == LEADER_ANSWER,
      state_reg[1] == LEADER_ANSWER,
      state_reg[0] == LEADER_ANSWER
    }),
    .leader_offer   ({
      state_reg[3] == LEADER_OFFER,
      state_reg[2] == LEADER_OFFER,
      state_reg[1] == LEADER_OFFER,
      state_reg[0] == LEADER_OFFER
    }),
    .answer_copies  ({answer_verdict_reg, answer_index_reg, answer_seq_reg, answer_band_reg}),
    .offer_copies   ({offer_verdict_reg, offer_index_reg, offer_seq_reg, offer_band_reg}),
    .queue_decode   ({
      16'd1 << queue_reg[3], 16'd1 << queue_reg[2], 16'd1 << queue_reg[1], 16'd1 << queue_reg[0]
    }),
    .queue_hots     ({
      hot_flag_reg,
      hot_halt_reg,
      hot_back_reg,
      hot_job_reg,
      hot_fetch_reg,
      hot_base_reg,
      hot_slot_reg,
      hot_route_reg
    }),
    .order_count_reg(order_count_reg),
    .order_push     (order_push),
    .order_pop      (order_pop),
    .head_dead      (head_dead),
    .rsp_done       (rsp_done)
);
