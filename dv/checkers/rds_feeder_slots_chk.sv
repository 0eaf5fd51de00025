// Feeder slot checker

`include "rds_defs.vh"

module rds_feeder_slots_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  res_valid_i,
    input logic                  res_ready_o,
    input logic [`RDS_RES_W-1:0] res_i,
    input logic                  abort_o,
    input logic                  cmp_valid_o,
    input logic [`RDS_CTX_W-1:0] cmp_ctx_o,
    input logic                  commit_valid_o,
    input logic                  cmp_ready_i,
    input logic                  trap_valid_i,
    input logic [`RDS_CTX_W-1:0] trap_ctx_i,
    input logic                  trap_take_o,
    input logic                  head_valid,
    input logic                  head_squash_reg,

    // Offers and their squashes
    input logic [           `RDS_NUM_QUEUES-1:0] squash_i,
    input logic [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    input logic                                  job_valid_o,
    input logic                                  job_ready_i,
    input logic                                  load_i,
    input logic                                  load_slot_o,
    input logic [                           1:0] cut_o,
    input logic                                  id_start_o,
    input logic                                  start_reg,
    input logic [              2*`RDS_CTX_W-1:0] ctx_reg,

    // Screening and the verdict list
    input logic [1:0] hold_i,
    input logic [1:0] filt_reg,
    input logic [1:0] filt_live,
    input logic [1:0] busy_reg,
    input logic [1:0] started_reg,
    input logic       list_room,
    input logic       slot_free_o,
    input logic       enlist,
    input logic       unreported_reg,
    input logic       report,
    input logic       list_take,
    input logic [`RDS_CTX_W-1:0] list_head_ctx,
    input logic [`RDS_CTX_W-1:0] unreported_ctx_reg
);

  localparam int SLOTS = 2;

  // Squash of the offered job, judged from the squash ports
  wire [`RDS_CTX_W-1:0] offer_ctx = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
  wire [`RDS_QUEUE_W-1:0] offer_queue = offer_ctx[`RDS_CTX_QUEUE];
  wire [`RDS_IDX_W-1:0] offer_from_squash =
      offer_ctx[`RDS_CTX_SEQ] - squash_seq_i[offer_queue*`RDS_IDX_W+:`RDS_IDX_W];
  wire offer_squashed = squash_i[offer_queue] && !offer_from_squash[`RDS_IDX_W-1];
  wire offer_waits = job_valid_o && !job_ready_i;

  // Note the slots whose offer was withdrawn, until they load a new job
  logic offer_waited_reg;
  logic offer_slot_reg;
  logic [SLOTS-1:0] withdrawn_reg;
  wire withdraw_seen = offer_waited_reg && !job_valid_o;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_waited_reg <= 1'b0;
      offer_slot_reg <= 1'b0;
      withdrawn_reg <= {SLOTS{1'b0}};
    end else begin
      offer_waited_reg <= offer_waits;
      offer_slot_reg   <= start_reg;
      if (withdraw_seen) withdrawn_reg[offer_slot_reg] <= 1'b1;
      if (load_i) withdrawn_reg[load_slot_o] <= 1'b0;
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.
  a_result_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && res_valid_i |-> head_valid)
  else $error("rds_feeder_slots: result with no started job");

  // An abort and a taken result never meet, so the abort hits the oldest job
  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && abort_o |-> !res_valid_i && !res_ready_o && head_valid)
  else $error("rds_feeder_slots: abort beside a result, or with no job started");

  // A dispatch trap waits until the completion register takes it
  a_trap_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trap_take_o |-> trap_valid_i && (!cmp_valid_o || cmp_ready_i))
  else $error("rds_feeder_slots: dispatch trap taken while the completion register is full");

  a_trap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trap_valid_i && !trap_take_o |=> trap_valid_i && $stable(trap_ctx_i))
  else $error("rds_feeder_slots: dispatch trap changed before it was taken");

  a_trap_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trap_take_o |=> cmp_valid_o && cmp_ctx_o == $past(trap_ctx_i))
  else $error("rds_feeder_slots: dispatch trap lost on its way to the completion register");

  // A taken result leaves as a completion of a job that ran
  a_result_ran :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && res_ready_o |=> cmp_valid_o && cmp_ctx_o[`RDS_CTX_RAN])
  else $error("rds_feeder_slots: completion of a core result without the run mark");

  // The store depth names the cause of a trap that commits here
  a_depth_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && res_ready_o && res_i[`RDS_RES_TERM] == `RDS_TERM_TRAP && res_i[`RDS_RES_DEPTH] &&
      !head_squash_reg |=> commit_valid_o && cmp_ctx_o[`RDS_CTX_CAUSE] == `RDS_CAUSE_TB_DEPTH)
  else $error("rds_feeder_slots: depth trap committed with cause %0d", cmp_ctx_o[`RDS_CTX_CAUSE]);

  // An offer falls without a take exactly when a squash covered it a cycle before
  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && offer_waits && !offer_squashed |=> job_valid_o)
  else $error("rds_feeder_slots: offer withdrawn without a squash");

  a_offer_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && offer_waits && offer_squashed |=> !job_valid_o)
  else $error("rds_feeder_slots: squashed offer still standing");

  // A withdrawn job is cut at once and never started
  a_withdraw_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && withdraw_seen |-> cut_o[offer_slot_reg])
  else $error("rds_feeder_slots: withdrawn job not cut");

  a_withdrawn_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && id_start_o |-> !withdrawn_reg[start_reg])
  else $error("rds_feeder_slots: withdrawn job started");

  c_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && withdraw_seen);

  // A screened job is offered only once it has passed, and a filtered one never
  a_offer_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && job_valid_o |-> !hold_i[start_reg] && !filt_reg[start_reg])
  else $error("rds_feeder_slots: job offered before it passed screening");

  // A filtered job waiting for a full list keeps the group from picking
  wire filt_waits = (filt_live & busy_reg & ~started_reg) != 2'b00;

  a_full_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && filt_waits && !list_room |-> !slot_free_o)
  else $error("rds_feeder_slots: slot offered for a pick while a verdict waits for the full list");

  a_enlist_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enlist |-> filt_live[start_reg] && busy_reg[start_reg] && !started_reg[start_reg] &&
        list_room && !id_start_o)
  else $error("rds_feeder_slots: filtered job entered the list out of turn");

  // Starts reach the queues in pick order, so no job starts while a listed
  // job's start is still to be reported
  a_report_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && unreported_reg |-> !id_start_o && !enlist)
  else $error("rds_feeder_slots: job started ahead of the reported start of a listed job");

  // A listed job leaves only once its start is reported
  wire head_unreported = unreported_reg &&
      list_head_ctx[`RDS_CTX_QUEUE] == unreported_ctx_reg[`RDS_CTX_QUEUE] &&
      list_head_ctx[`RDS_CTX_SEQ] == unreported_ctx_reg[`RDS_CTX_SEQ];

  a_report_before_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && list_take |-> !head_unreported)
  else $error("rds_feeder_slots: listed job left before its start was reported");

  c_report_late :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && report);

  // A load lands in a free slot, which keeps it
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && load_i |-> !busy_reg[load_slot_o])
  else $error("rds_feeder_slots: job loaded into busy slot %0d", load_slot_o);

  a_load_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && load_i |=> busy_reg[$past(load_slot_o)] && !started_reg[$past(load_slot_o)])
  else $error("rds_feeder_slots: loaded job lost from its slot");

  // The start slot is empty only while the other slot holds no job to start
  a_start_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !busy_reg[start_reg] |-> !busy_reg[!start_reg] || started_reg[!start_reg])
  else $error("rds_feeder_slots: start slot %0d empty behind a job waiting to start", start_reg);

  c_full_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && filt_waits && !list_room);

endmodule

bind rds_feeder_slots rds_feeder_slots_chk u_rds_feeder_slots_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .res_valid_i    (res_valid_i),
    .res_ready_o    (res_ready_o),
    .res_i          (res_i),
    .abort_o        (abort_o),
    .cmp_valid_o    (cmp_valid_o),
    .cmp_ctx_o      (cmp_ctx_o),
    .commit_valid_o (commit_valid_o),
    .cmp_ready_i    (cmp_ready_i),
    .trap_valid_i   (trap_valid_i),
    .trap_ctx_i     (trap_ctx_i),
    .trap_take_o    (trap_take_o),
    .head_valid     (head_valid),
    .head_squash_reg(head_squash_reg),
    .squash_i       (squash_i),
    .squash_seq_i   (squash_seq_i),
    .job_valid_o    (job_valid_o),
    .job_ready_i    (job_ready_i),
    .load_i         (load_i),
    .load_slot_o    (load_slot_o),
    .cut_o          (cut_o),
    .id_start_o     (id_start_o),
    .start_reg      (start_reg),
    .ctx_reg        (ctx_reg),
    .hold_i         (hold_i),
    .filt_reg       (filt_reg),
    .filt_live      (filt_live),
    .busy_reg       (busy_reg),
    .started_reg    (started_reg),
    .list_room      (list_room),
    .slot_free_o    (slot_free_o),
    .enlist         (enlist),
    .unreported_reg (unreported_reg),
    .report         (report),
    .list_take      (list_take),
    .list_head_ctx  (list_head_ctx),
    .unreported_ctx_reg(unreported_ctx_reg)
);
