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
    input logic                  head_squash_reg
);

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
    .head_squash_reg(head_squash_reg)
);
