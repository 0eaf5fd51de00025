// Traceback record packer checker

`include "rds_defs.vh"

module rds_tbpack_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       step,
    input logic                       p_start_reg,
    input logic                       p_end_reg,
    input logic [                1:0] p_count_reg,
    input logic [               31:0] p_rec0_reg,
    input logic [               31:0] p_rec1_reg,
    input logic                       kill_now,
    input logic [                1:0] stop,
    input logic                       header_valid,
    input logic                       send_slot,
    input logic                       rb_ready_i,
    input logic [`RDS_AXI_ADDR_W-1:0] rb_addr_o,
    input logic [                3:0] rb_len_o,
    input logic [   `RDS_QUEUE_W-1:0] rb_queue_o,
    input logic [     `RDS_IDX_W-1:0] rb_seq_o,
    input logic                       write_beat,
    input logic [                1:0] fill_state,
    input logic                       rr_valid_i,
    input logic                       own_head_valid,
    input logic                       advance_reg
);

  localparam logic [1:0] BUF_FREE = 2'd0;
  localparam logic [1:0] BUF_FILL = 2'd1;

  // Operation of the last record of the job being packed
  logic last_valid;
  logic [3:0] last_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_op <= 4'd0;
    end else if (step) begin
      if (p_start_reg) begin
        last_valid <= 1'b0;
      end else if (p_count_reg == 2'd1) begin
        last_valid <= 1'b1;
        last_op <= p_rec0_reg[`RDS_OPREC_OP];
      end else if (p_count_reg == 2'd2) begin
        last_valid <= 1'b1;
        last_op <= p_rec1_reg[`RDS_OPREC_OP];
      end
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Records are merged runs: a length of one or more and a new operation each
  a_record_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && step && p_count_reg != 2'd0 |-> p_rec0_reg[`RDS_OPREC_LEN] != '0 &&
      (p_count_reg == 2'd1 || p_rec1_reg[`RDS_OPREC_LEN] != '0))
  else $error("rds_tbpack: record of length 0");

  a_record_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && step && p_count_reg != 2'd0 |-> p_rec0_reg[`RDS_OPREC_OP] <= `RDS_OP_D &&
      (p_count_reg == 2'd1 || p_rec1_reg[`RDS_OPREC_OP] <= `RDS_OP_D))
  else $error("rds_tbpack: record with an unknown operation");

  a_record_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && step && p_count_reg != 2'd0 && !p_start_reg |->
      (!last_valid || p_rec0_reg[`RDS_OPREC_OP] != last_op) &&
      (p_count_reg == 2'd1 || p_rec1_reg[`RDS_OPREC_OP] != p_rec0_reg[`RDS_OPREC_OP]))
  else $error("rds_tbpack: two adjacent records with one operation");

  a_record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> p_count_reg != 2'd3 && !(p_start_reg && (p_end_reg || p_count_reg != 2'd0)) &&
      !(p_end_reg && p_count_reg != 2'd0))
  else $error("rds_tbpack: records mixed with a job start or end");

  // A header holds until taken, unless its job has stopped
  a_header_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_valid && !rb_ready_i |=>
      (header_valid && $stable(rb_addr_o) && $stable(rb_len_o) && $stable(rb_queue_o) && $stable(rb_seq_o)) ||
      stop[$past(send_slot)])
  else $error("rds_tbpack: header withdrawn while its job goes on");

  // Beats go only into a buffer being filled
  a_write_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && write_beat |-> fill_state == BUF_FREE || fill_state == BUF_FILL)
  else $error("rds_tbpack: beat written into a burst that is sealed or sent");

  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && write_beat |-> step && !kill_now)
  else $error("rds_tbpack: beat written outside a step or for a killed job");

  // The pipeline steps only with a buffer to fill
  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && advance_reg |-> fill_state == BUF_FREE || fill_state == BUF_FILL)
  else $error("rds_tbpack: pipeline stepped with no buffer to fill");

  // Responses only for bursts issued
  a_response :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rr_valid_i |-> own_head_valid)
  else $error("rds_tbpack: write response with no burst outstanding");

  c_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_valid && !rb_ready_i ##1 !header_valid);

endmodule

bind rds_tbpack rds_tbpack_chk u_rds_tbpack_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .step          (step),
    .p_start_reg   (p_start_reg),
    .p_end_reg     (p_end_reg),
    .p_count_reg   (p_count_reg),
    .p_rec0_reg    (p_rec0_reg),
    .p_rec1_reg    (p_rec1_reg),
    .kill_now      (kill_now),
    .stop          (stop),
    .header_valid  (header_valid),
    .send_slot     (send_slot),
    .rb_ready_i    (rb_ready_i),
    .rb_addr_o     (rb_addr_o),
    .rb_len_o      (rb_len_o),
    .rb_queue_o    (rb_queue_o),
    .rb_seq_o      (rb_seq_o),
    .write_beat    (write_beat),
    .fill_state    (buf_state_reg[fill_ptr_reg]),
    .rr_valid_i    (rr_valid_i),
    .own_head_valid(own_valid_reg[own_head_reg]),
    .advance_reg   (advance_reg)
);
