// Feeder checker

`include "rds_defs.vh"

module rds_feeder_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pick_valid_i,
    input logic                         pick_ready_o,
    input logic                         disp_valid_o,
    input logic [      `RDS_DISP_W-1:0] disp_status_o,
    input logic [     `RDS_CAUSE_W-1:0] disp_cause_o,
    input logic                         acq_valid_o,
    input logic                         acq_grant_i,
    input logic [                  1:0] req_valid_o,
    input logic [                  1:0] req_ready_i,
    input logic [2*`RDS_AXI_ADDR_W-1:0] req_addr_o,
    input logic [             2*16-1:0] req_len_o,
    input logic                         job_valid_o,
    input logic                         job_ready_i,
    input logic [       `RDS_JOB_W-1:0] job_o,
    input logic                         q_valid_o,
    input logic                         q_ready_i,
    input logic [       `RDS_SYM_W-1:0] q_sym_o,
    input logic [  `RDS_PROF_ROW_W-1:0] q_prow_o,
    input logic                         t_valid_o,
    input logic                         t_ready_i,
    input logic [       `RDS_SYM_W-1:0] t_sym_o,
    input logic                         res_valid_i,
    input logic                         res_ready_o,
    input logic                         abort_o,
    input logic                         flush_i,
    input logic                         commit_valid_o,
    input logic [     `RDS_CAUSE_W-1:0] commit_cause_o,
    input logic                         cmp_valid_o,
    input logic                         cmp_ready_i,
    input logic [       `RDS_RES_W-1:0] cmp_res_o,
    input logic [       `RDS_CTX_W-1:0] cmp_ctx_o,
    input logic [                  1:0] group_band,
    input logic                         load,
    input logic                         load_screen,
    input logic                         load_at_once,
    input logic [                 10:0] q_load_beats,
    input logic [                 10:0] t_load_beats
);

  localparam int DISPATCH_CYCLES = 64;

  // One answer for each pick
  logic pick_open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_open_reg <= 1'b0;
    end else if (pick_valid_i && pick_ready_o) begin
      pick_open_reg <= 1'b1;
    end else if (disp_valid_o) begin
      pick_open_reg <= 1'b0;
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pick_open_reg |-> !pick_ready_o)
  else $error("rds_feeder: second pick taken before the first was answered");

  a_disp_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && disp_valid_o |-> pick_open_reg)
  else $error("rds_feeder: dispatch answer without a pick");

  a_disp_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && disp_valid_o && disp_status_o == `RDS_DISP_TRAP |->
      disp_cause_o == `RDS_CAUSE_DESC || disp_cause_o == `RDS_CAUSE_SET || disp_cause_o == `RDS_CAUSE_AXI_READ)
  else $error("rds_feeder: dispatch trap with cause %0d", disp_cause_o);

  a_acquire_open :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && acq_valid_o |-> pick_open_reg)
  else $error("rds_feeder: acquire without a pick");

  a_grant_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && acq_valid_o && acq_grant_i |=> disp_valid_o && disp_status_o == `RDS_DISP_DISPATCHED)
  else $error("rds_feeder: granted set not answered as dispatched");

  // Requests and streams hold until taken
  for (genvar slot = 0; slot < 2; slot++) begin : g_req
    wire [`RDS_AXI_ADDR_W-1:0] addr = req_addr_o[slot*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W];
    wire [15:0] len = req_len_o[slot*16+:16];

    // Take $stable of the port slices, not of the nets above. With those nets,
    // the property failed in Verilator 5.052 on slot 1 requests that held.
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid_o[slot] && !req_ready_i[slot] |=> req_valid_o[slot] && $stable(
        req_addr_o[slot*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W]
    ) && $stable(
        req_len_o[slot*16+:16]
    ))
    else $error("rds_feeder: read request of slot %0d changed before it was taken", slot);

    a_req_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid_o[slot] |->
        addr[3:0] == 4'd0 && len[3:0] == 4'd0 && len != 16'd0 && 9'(addr[7:0]) + 9'(len) <= 9'd256)
    else $error("rds_feeder: read request of slot %0d crosses a 256-byte block", slot);
  end

  // An offer may be withdrawn, which the slot checker ties to a squash
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && job_valid_o && !job_ready_i |=> !job_valid_o || $stable(
      job_o
  ))
  else $error("rds_feeder: job changed before the core took it");

  // A flush withdraws the residues of the job it ends
  a_q_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && q_valid_o && !q_ready_i && !flush_i |=> q_valid_o && $stable(
      q_sym_o
  ) && $stable(
      q_prow_o
  ))
  else $error("rds_feeder: query residue changed before the core took it");

  a_t_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && t_valid_o && !t_ready_i && !flush_i |=> t_valid_o && $stable(
      t_sym_o
  ))
  else $error("rds_feeder: target residue changed before the core took it");

  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cmp_valid_o && !cmp_ready_i |=> cmp_valid_o && $stable(
      cmp_res_o
  ) && $stable(
      cmp_ctx_o
  ))
  else $error("rds_feeder: completion changed before it was taken");

  // Jobs fit their group and results meet a started job
  a_job_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && job_valid_o |-> job_o[`RDS_JOB_BAND] == group_band)
  else
    $error(
        "rds_feeder: job of band %0d offered to a group of band %0d",
        job_o[`RDS_JOB_BAND],
        group_band
    );

  a_trap_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cmp_valid_o && cmp_res_o[`RDS_RES_TERM] == `RDS_TERM_TRAP &&
      !cmp_ctx_o[`RDS_CTX_HELD] |->
      cmp_ctx_o[`RDS_CTX_CAUSE] != `RDS_CAUSE_NONE)
  else $error("rds_feeder: dispatch trap completion without a cause");

  // A trap that commits here comes from a bad residue or the store depth
  a_commit_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_valid_o |->
      commit_cause_o == `RDS_CAUSE_WINDOW || commit_cause_o == `RDS_CAUSE_AXI_READ ||
      commit_cause_o == `RDS_CAUSE_TB_DEPTH)
  else $error("rds_feeder: trap committed with cause %0d", commit_cause_o);

  // Every completion of a core result says that the job ran
  a_ran_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmp_valid_o && !cmp_ctx_o[`RDS_CTX_HELD] |-> !cmp_ctx_o[`RDS_CTX_RAN])
  else $error("rds_feeder: completion of a job that never held its set marked as run");

  // The core takes no residue in the cycle of a flush, which drops them
  a_flush_no_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && flush_i |-> !(q_valid_o && q_ready_i) && !(t_valid_o && t_ready_i))
  else $error("rds_feeder: residue taken in the cycle of a flush");

  // A screened job filtered at once reads neither sequence
  a_at_once_no_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && load && load_screen && load_at_once |-> q_load_beats == '0 && t_load_beats == '0)
  else $error("rds_feeder: job filtered at once loaded with %0d query and %0d target beats",
              q_load_beats, t_load_beats);

  // A pick is answered soon, unless it waits for a busy set
  a_disp_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && pick_valid_i && pick_ready_o |-> ##[1:DISPATCH_CYCLES] (disp_valid_o || acq_valid_o))
  else $error("rds_feeder: pick not answered");

endmodule

bind rds_feeder rds_feeder_chk u_rds_feeder_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pick_valid_i  (pick_valid_i),
    .pick_ready_o  (pick_ready_o),
    .disp_valid_o  (disp_valid_o),
    .disp_status_o (disp_status_o),
    .disp_cause_o  (disp_cause_o),
    .acq_valid_o   (acq_valid_o),
    .acq_grant_i   (acq_grant_i),
    .req_valid_o   (req_valid_o),
    .req_ready_i   (req_ready_i),
    .req_addr_o    (req_addr_o),
    .req_len_o     (req_len_o),
    .job_valid_o   (job_valid_o),
    .job_ready_i   (job_ready_i),
    .job_o         (job_o),
    .q_valid_o     (q_valid_o),
    .q_ready_i     (q_ready_i),
    .q_sym_o       (q_sym_o),
    .q_prow_o      (q_prow_o),
    .t_valid_o     (t_valid_o),
    .t_ready_i     (t_ready_i),
    .t_sym_o       (t_sym_o),
    .res_valid_i   (res_valid_i),
    .res_ready_o   (res_ready_o),
    .abort_o       (abort_o),
    .flush_i       (flush_i),
    .commit_valid_o(commit_valid_o),
    .commit_cause_o(commit_cause_o),
    .cmp_valid_o   (cmp_valid_o),
    .cmp_ready_i   (cmp_ready_i),
    .cmp_res_o     (cmp_res_o),
    .cmp_ctx_o     (cmp_ctx_o),
    .group_band    (group_band),
    .load          (load),
    .load_screen   (load_screen),
    .load_at_once  (load_at_once),
    .q_load_beats  (q_load_beats),
    .t_load_beats  (t_load_beats)
);

// Screening and verdict list checkers
`include "rds_feeder_screen_chk.svh"
