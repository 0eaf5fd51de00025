// Maximum unit checker

`include "rds_defs.vh"

module rds_maxz_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_start_i,
    input logic                   abort_i,
    input logic                   ads_valid_i,
    input logic [ `RDS_ADS_W-1:0] ads_i,
    input logic                   term_o,
    input logic [`RDS_DIAG_W-1:0] term_d_o,
    input logic [`RDS_TERM_W-1:0] term_reason_o,
    input logic [`RDS_DIAG_W-1:0] commit_d_o,
    input logic                   commit_ok_o,
    input logic                   res_valid_o,
    input logic                   res_ready_i,
    input logic [ `RDS_RES_W-1:0] res_o,
    input logic                   activate,
    input logic                   terminate,
    input logic                   fin_valid_reg,
    input logic                   fin_move,
    input logic [            2:0] write_ptr_reg,
    input logic [            2:0] context_ptr_reg,
    input logic                   s5_trap,
    input logic [`RDS_DIAG_W-1:0] s5_d,
    input logic                   abort_res,
    input logic                   abort_fin,
    input logic                   abort_end,
    input logic                   abort_run
);

  localparam int SLOT_COUNT = 4;

  // Track the summary stream
  logic                   seen_reg;
  logic                   last_epoch_reg;
  logic [`RDS_DIAG_W-1:0] last_d_reg;
  wire  [`RDS_DIAG_W-1:0] ads_d = ads_i[`RDS_ADS_D];
  wire                    ads_epoch = ads_i[`RDS_ADS_EPOCH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg       <= 1'b0;
      last_epoch_reg <= 1'b0;
      last_d_reg     <= '0;
    end else if (ads_valid_i) begin
      seen_reg       <= 1'b1;
      last_epoch_reg <= ads_epoch;
      last_d_reg     <= ads_d;
    end
  end

  // Track the job in the commit stage
  logic                   ended_reg;
  logic [`RDS_DIAG_W-1:0] ended_d_reg;
  logic                   activated_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      activated_reg <= 1'b0;
      ended_reg     <= 1'b0;
      ended_d_reg   <= '0;
    end else begin
      activated_reg <= activate;
      if (term_o) begin
        ended_reg   <= 1'b1;
        ended_d_reg <= term_d_o;
      end else if (activated_reg) begin
        ended_reg <= 1'b0;
      end
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Summaries arrive in anti-diagonal order
  a_ads_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ads_valid_i && !seen_reg |-> ads_d == '0)
  else $error("rds_maxz: first summary after reset is anti-diagonal %0d", ads_d);

  a_ads_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ads_valid_i && seen_reg |->
      (ads_d == '0) || (ads_epoch == last_epoch_reg && ads_d == last_d_reg + 1'b1))
  else $error("rds_maxz: summary %0d follows %0d out of order", ads_d, last_d_reg);

  // At most one termination per job
  a_one_term :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && term_o |-> !ended_reg || activated_reg)
  else $error("rds_maxz: second termination for one job");

  // Commit point moves forward and stops at termination
  a_commit_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && commit_ok_o && $past(commit_ok_o) && !activated_reg |->
      commit_d_o >= $past(commit_d_o))
  else $error("rds_maxz: commit point moved back to %0d", commit_d_o);

  // A trap on anti-diagonal 0 commits nothing
  a_commit_at_term :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && term_o |-> commit_ok_o ? commit_d_o == term_d_o :
      term_reason_o == `RDS_TERM_TRAP && term_d_o == '0)
  else $error("rds_maxz: commit point %0d differs from termination %0d", commit_d_o, term_d_o);

  // A trap ends the job on the anti-diagonal before it
  a_trap_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && terminate && s5_trap |=> term_o && term_reason_o == `RDS_TERM_TRAP &&
      term_d_o == ($past(s5_d) == '0 ? '0 : $past(s5_d) - 1'b1))
  else $error("rds_maxz: trap on %0d ended at %0d", $past(s5_d), term_d_o);

  a_commit_after_term :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ended_reg && !activated_reg && commit_ok_o |-> commit_d_o == ended_d_reg)
  else $error("rds_maxz: commit point %0d passed termination %0d", commit_d_o, ended_d_reg);

  // Result handshake
  a_start_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && job_start_i |-> !res_valid_o || res_ready_i)
  else $error("rds_maxz: job started while a result waits");

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && res_valid_o && !res_ready_i && !abort_i |=> res_valid_o && $stable(res_o))
  else $error("rds_maxz: result changed while waiting");

  // An abort turns a waiting result into a trap and changes nothing else
  a_abort_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && res_valid_o && !res_ready_i && abort_i |=>
      res_valid_o && res_o[`RDS_RES_TERM] == `RDS_TERM_TRAP &&
      res_o[`RDS_RES_TAG] == $past(res_o[`RDS_RES_TAG]) &&
      res_o[`RDS_RES_LAST_D] == $past(res_o[`RDS_RES_LAST_D]))
  else $error("rds_maxz: aborted result not marked as a trap");

  a_abort_one_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> $onehot0({abort_res, abort_fin, abort_end, abort_run}) &&
      ({abort_res, abort_fin, abort_end, abort_run} != '0) == abort_i)
  else $error("rds_maxz: abort has no single target");

  // The depth cause is a trap on the first anti-diagonal past the store
  a_depth_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && res_valid_o && res_o[`RDS_RES_DEPTH] |->
      res_o[`RDS_RES_TERM] == `RDS_TERM_TRAP && res_o[`RDS_RES_LAST_D_OK] &&
      res_o[`RDS_RES_LAST_D] == `RDS_DIAG_W'(`RDS_TB_DEPTH - 1))
  else $error("rds_maxz: depth cause with last anti-diagonal %0d", res_o[`RDS_RES_LAST_D]);

  a_result_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && term_o && (!res_valid_o || res_ready_i) |=>
      res_valid_o && res_o[`RDS_RES_LAST_D] == $past(term_d_o) &&
      (res_o[`RDS_RES_TERM] == $past(term_reason_o) ||
       $past(abort_i) && res_o[`RDS_RES_TERM] == `RDS_TERM_TRAP))
  else $error("rds_maxz: result not presented the cycle after termination");

  // Buffers never overflow
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && job_start_i |-> 3'(write_ptr_reg - context_ptr_reg) != 3'(SLOT_COUNT))
  else $error("rds_maxz: job started with every job slot in use");

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && terminate |-> !fin_valid_reg || fin_move)
  else $error("rds_maxz: job ended while two results wait");

  // Coverage of traps and abort targets
  c_trap_first :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && terminate && s5_trap && activate);
  c_trap_later :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && terminate && s5_trap && !activate);
  c_abort_result :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && abort_res);
  c_abort_finished :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && abort_fin);
  c_abort_ending :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && abort_end);
  c_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && abort_run);
  c_depth :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && res_valid_o && res_o[`RDS_RES_DEPTH]);

endmodule

bind rds_maxz rds_maxz_chk u_rds_maxz_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start_i    (job_start_i),
    .abort_i        (abort_i),
    .ads_valid_i    (ads_valid_i),
    .ads_i          (ads_i),
    .term_o         (term_o),
    .term_d_o       (term_d_o),
    .term_reason_o  (term_reason_o),
    .commit_d_o     (commit_d_o),
    .commit_ok_o    (commit_ok_o),
    .res_valid_o    (res_valid_o),
    .res_ready_i    (res_ready_i),
    .res_o          (res_o),
    .activate       (activate),
    .terminate      (terminate),
    .fin_valid_reg  (fin_valid_reg),
    .fin_move       (fin_move),
    .write_ptr_reg  (write_ptr_reg),
    .context_ptr_reg(context_ptr_reg),
    .s5_trap        (s5_trap),
    .s5_d           (s5_d),
    .abort_res      (abort_res),
    .abort_fin      (abort_fin),
    .abort_end      (abort_end),
    .abort_run      (abort_run)
);
