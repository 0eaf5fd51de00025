// Completion order proof

`include "rds_defs.vh"

module rds_completion_order_prop (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        block_enable_i,
    input logic [     `RDS_PART_W-1:0] part_i,
    input logic                        wr_en_i,
    input logic [     `RDS_QREG_W-1:0] wr_offset_i,
    input logic [`RDS_AXIL_DATA_W-1:0] wr_data_i,
    input logic                        pick_i,
    input logic                        disp_valid_i,
    input logic [     `RDS_DISP_W-1:0] disp_status_i,
    input logic [    `RDS_CAUSE_W-1:0] disp_cause_i,
    input logic [      `RDS_IDX_W-1:0] disp_index_i,
    input logic [      `RDS_IDX_W-1:0] disp_seq_i,
    input logic [                 1:0] disp_band_i,
    input logic                        desc_drop_i,
    input logic                        done_valid_i,
    input logic [      `RDS_IDX_W-1:0] done_seq_i,
    input logic                        done_err_i,
    input logic                        done_trap_i,
    input logic [    `RDS_CAUSE_W-1:0] done_cause_i,
    input logic                        done_last_ok_i,
    input logic [     `RDS_DIAG_W-1:0] done_last_d_i,
    input logic [    `RDS_SCORE_W-1:0] done_score_i,
    input logic [      `RDS_IDX_W-1:0] done_index_i
);

  localparam int IDX_W = `RDS_IDX_W;

  logic [`RDS_AXIL_DATA_W-1:0] rd_data_o;
  logic eligible_o;
  logic [1:0] leader_o;
  logic [IDX_W-1:0] fetch_index_o;
  logic [IDX_W-1:0] fetch_seq_o;
  logic [`RDS_QBASE_W-1:0] desc_base_o;
  logic [IDX_W-1:0] desc_slot_o;
  logic [`RDS_QBASE_W-1:0] cpl_base_o;
  logic [`RDS_QRING_LOG2_W-1:0] cpl_size_o;
  logic squash_o;
  logic [IDX_W-1:0] squash_seq_o;
  logic busy_o;
  logic visible_o;
  logic irq_set_o;
  logic irq_clear_o;
  logic ignored_o;

  rds_qmgr_queue #(
      .QUEUE(0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .block_enable_i(block_enable_i),
      .part_i        (part_i),
      .wr_en_i       (wr_en_i),
      .wr_offset_i   (wr_offset_i),
      .wr_data_i     (wr_data_i),
      .rd_offset_i   (`RDS_QREG_CPL_PROD),
      .rd_data_o     (rd_data_o),
      .pick_i        (pick_i),
      .disp_valid_i  (disp_valid_i),
      .disp_status_i (disp_status_i),
      .disp_cause_i  (disp_cause_i),
      .disp_index_i  (disp_index_i),
      .disp_seq_i    (disp_seq_i),
      .disp_band_i   (disp_band_i),
      .desc_drop_i   (desc_drop_i),
      .done_valid_i  (done_valid_i),
      .done_seq_i    (done_seq_i),
      .done_err_i    (done_err_i),
      .done_trap_i   (done_trap_i),
      .done_cause_i  (done_cause_i),
      .done_last_ok_i(done_last_ok_i),
      .done_last_d_i (done_last_d_i),
      .done_score_i  (done_score_i),
      .done_index_i  (done_index_i),
      .eligible_o    (eligible_o),
      .leader_o      (leader_o),
      .fetch_index_o (fetch_index_o),
      .fetch_seq_o   (fetch_seq_o),
      .desc_base_o   (desc_base_o),
      .desc_slot_o   (desc_slot_o),
      .cpl_base_o    (cpl_base_o),
      .cpl_size_o    (cpl_size_o),
      .squash_o      (squash_o),
      .squash_seq_o  (squash_seq_o),
      .busy_o        (busy_o),
      .visible_o     (visible_o),
      .irq_set_o     (irq_set_o),
      .irq_clear_o   (irq_clear_o),
      .ignored_o     (ignored_o)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // One sequence number, chosen freely at the start and then held
  logic [IDX_W-1:0] watched;

  always_ff @(posedge clk) watched <= watched;

  // Producer index, read through the register port
  logic [IDX_W-1:0] cpl_prod;
  assign cpl_prod = rd_data_o[IDX_W-1:0];

  wire [IDX_W-1:0] watched_from_squash = watched - squash_seq_o;
  wire watched_squashed = squash_o && !watched_from_squash[IDX_W-1];
  wire watched_ok = done_valid_i && !done_err_i && (done_seq_i == watched) && !watched_squashed;

  // Remember an OKAY completion of the watched record until it becomes visible
  logic ok_seen;
  logic [IDX_W-1:0] prod_past;
  logic reset_past;
  logic valid_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ok_seen    <= 1'b0;
      prod_past  <= '0;
      reset_past <= 1'b0;
      valid_past <= 1'b0;
    end else begin
      if (watched_ok) begin
        ok_seen <= 1'b1;
      end else if ((done_valid_i && done_err_i && (done_seq_i == watched)) || watched_squashed ||
                   irq_clear_o || (cpl_prod == watched && visible_o)) begin
        ok_seen <= 1'b0;
      end
      prod_past  <= cpl_prod;
      reset_past <= irq_clear_o;
      valid_past <= 1'b1;
    end
  end

  // The producer index moves by one, and passes a record only after its OKAY
  logic [IDX_W-1:0] prod_step;
  assign prod_step = cpl_prod - prod_past;

  always_ff @(posedge clk) begin
    if (rst_n && valid_past && !reset_past) begin
      assert (prod_step == '0 || prod_step == 1);
    end
  end

  always_comb begin
    if (rst_n && (cpl_prod == watched) && visible_o && !irq_clear_o) begin
      assert (ok_seen || watched_ok);
    end
  end

  // Strengthen the induction: an early trap record stands for an OKAY
  always_comb begin
    if (started && rst_n && dut.early_valid_reg && (dut.early_seq_reg == watched)) begin
      assert (ok_seen);
    end
  end

endmodule
