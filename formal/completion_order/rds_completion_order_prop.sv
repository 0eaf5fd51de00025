// Completion order proof

`include "rds_defs.vh"

module rds_completion_order_prop (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      block_enable_i,
    input logic [                   `RDS_PART_W-1:0] part_i,
    input logic                                      wr_en_i,
    input logic [                   `RDS_QREG_W-1:0] wr_offset_i,
    input logic [              `RDS_AXIL_DATA_W-1:0] wr_data_i,
    input logic                                      pick_i,
    input logic                                      disp_valid_i,
    input logic [                   `RDS_DISP_W-1:0] disp_status_i,
    input logic [                    `RDS_IDX_W-1:0] disp_index_i,
    input logic [                    `RDS_IDX_W-1:0] disp_seq_i,
    input logic [                               1:0] disp_band_i,
    input logic                                      desc_drop_i,
    input logic                                      start_valid_i,
    input logic [                    `RDS_IDX_W-1:0] start_seq_i,
    input logic                                      back_i,
    // Dispatch faults and trap commits, for the trap unit
    input logic [               `RDS_NUM_ARRAYS-1:0] fault_valid_i,
    input logic [  `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] fault_queue_i,
    input logic [    `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] fault_seq_i,
    input logic [    `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] fault_index_i,
    input logic [  `RDS_NUM_ARRAYS*`RDS_CAUSE_W-1:0] fault_cause_i,
    input logic [             `RDS_NUM_ARRAYS*2-1:0] commit_valid_i,
    input logic [`RDS_NUM_ARRAYS*2*`RDS_QUEUE_W-1:0] commit_queue_i,
    input logic [  `RDS_NUM_ARRAYS*2*`RDS_IDX_W-1:0] commit_seq_i,
    input logic [  `RDS_NUM_ARRAYS*2*`RDS_IDX_W-1:0] commit_index_i,
    input logic [`RDS_NUM_ARRAYS*2*`RDS_CAUSE_W-1:0] commit_cause_i,
    input logic [             `RDS_NUM_ARRAYS*2-1:0] commit_last_ok_i,
    input logic [ `RDS_NUM_ARRAYS*2*`RDS_DIAG_W-1:0] commit_last_d_i,
    input logic [`RDS_NUM_ARRAYS*2*`RDS_SCORE_W-1:0] commit_score_i,
    // Completions of the queue from the result writer
    input logic                                      done_valid_i,
    input logic [                    `RDS_IDX_W-1:0] done_seq_i,
    input logic                                      done_err_i,
    input logic                                      done_trap_i,
    input logic [                  `RDS_CAUSE_W-1:0] done_cause_i,
    input logic                                      done_last_ok_i,
    input logic [                   `RDS_DIAG_W-1:0] done_last_d_i,
    input logic [                  `RDS_SCORE_W-1:0] done_score_i,
    input logic [                    `RDS_IDX_W-1:0] done_index_i,
    input logic                                      done_screened_i,
    input logic                                      done_filtered_i
);

  localparam int IDX_W = `RDS_IDX_W;
  localparam int QUEUES = `RDS_NUM_QUEUES;
  localparam int DATA_W = `RDS_AXIL_DATA_W;

  logic [`RDS_AXIL_DATA_W-1:0] rd_data_o;
  logic eligible_o;
  logic [1:0] leader_o;
  logic [IDX_W-1:0] fetch_index_o;
  logic [IDX_W-1:0] fetch_seq_o;
  logic [`RDS_QBASE_W-1:0] desc_base_o;
  logic [IDX_W-1:0] desc_slot_o;
  logic [`RDS_QBASE_W-1:0] cpl_base_o;
  logic [`RDS_QRING_LOG2_W-1:0] cpl_size_o;
  logic [IDX_W-1:0] cpl_prod_o;
  logic squash_o;
  logic [IDX_W-1:0] squash_seq_o;
  logic pick_back_o;
  logic [IDX_W-1:0] pick_back_seq_o;
  // The feeders' squashes equal squash_o
  logic [`RDS_NUM_ARRAYS-1:0] unused_feed_squash;
  logic [`RDS_NUM_ARRAYS*IDX_W-1:0] unused_feed_squash_seq;
  logic busy_o;
  logic record_wait_o;
  logic release_o;
  logic visible_o;
  logic irq_set_o;
  logic irq_clear_o;
  logic ignored_o;

  // Halts of queue 0 from the trap unit
  logic [QUEUES-1:0] halt;
  logic [QUEUES*IDX_W-1:0] halt_index;
  logic [QUEUES*IDX_W-1:0] halt_seq;
  logic [QUEUES-1:0] halting;
  logic [QUEUES-1:0] halting_pick;
  logic [QUEUES-1:0] halting_drop;
  logic [QUEUES-1:0] halting_squash;
  logic [QUEUES-1:0] halting_start;
  logic [`RDS_NUM_ARRAYS*QUEUES-1:0] halting_feed;
  logic [QUEUES-1:0] halted;
  logic [QUEUES*IDX_W-1:0] halt_squash_seq;
  logic [QUEUES-1:0] trap_irq;
  logic [QUEUES*DATA_W-1:0] trap_info;
  logic [QUEUES*DATA_W-1:0] trap_pos;
  logic [QUEUES*DATA_W-1:0] trap_score;

  // Judge the answer against the squash as the pick unit does
  logic [IDX_W-1:0] disp_from_halt;
  logic [IDX_W-1:0] disp_from_back;
  logic disp_squashed;
  assign disp_from_halt = disp_seq_i - halt_squash_seq[IDX_W-1:0];
  assign disp_from_back = disp_seq_i - pick_back_seq_o;
  assign disp_squashed = halting_drop[0] ? !disp_from_halt[IDX_W-1] :
      pick_back_o && !disp_from_back[IDX_W-1];

  rds_qmgr_queue #(
      .QUEUE(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .block_enable_i   (block_enable_i),
      .part_i           (part_i),
      .home_i           (2'd0),
      .steer_i          (2'd0),
      .steer_pending_i  (1'b0),
      .wr_en_i          (wr_en_i),
      .wr_offset_i      (wr_offset_i),
      .wr_data_i        (wr_data_i),
      .rd_offset_i      (`RDS_QREG_CPL_PROD),
      .rd_data_o        (rd_data_o),
      .pick_i           (pick_i),
      .disp_valid_i     (disp_valid_i),
      .disp_status_i    (disp_status_i),
      .disp_index_i     (disp_index_i),
      .disp_seq_i       (disp_seq_i),
      .disp_band_i      (disp_band_i),
      .disp_squashed_i  (disp_squashed),
      .desc_drop_i      (desc_drop_i),
      .start_valid_i    (start_valid_i),
      .start_seq_i      (start_seq_i),
      .back_i           (back_i),
      .done_valid_i     (done_valid_i),
      .done_seq_i       (done_seq_i),
      .done_err_i       (done_err_i),
      .done_trap_i      (done_trap_i),
      .halt_i           (halt[0]),
      .halt_index_i     (halt_index[IDX_W-1:0]),
      .halt_seq_i       (halt_seq[IDX_W-1:0]),
      .halting_i        (halting[0]),
      .halting_pick_i   (halting_pick[0]),
      .halting_squash_i (halting_squash[0]),
      .halting_start_i  (halting_start[0]),
      .halting_feed_i   ({
        halting_feed[3*QUEUES], halting_feed[2*QUEUES], halting_feed[QUEUES], halting_feed[0]
      }),
      .halted_i         (halted[0]),
      .halt_squash_seq_i(halt_squash_seq[IDX_W-1:0]),
      .trap_info_i      (trap_info[DATA_W-1:0]),
      .trap_pos_i       (trap_pos[DATA_W-1:0]),
      .trap_score_i     (trap_score[DATA_W-1:0]),
      .eligible_o       (eligible_o),
      .leader_o         (leader_o),
      .fetch_index_o    (fetch_index_o),
      .fetch_seq_o      (fetch_seq_o),
      .desc_base_o      (desc_base_o),
      .desc_slot_o      (desc_slot_o),
      .cpl_base_o       (cpl_base_o),
      .cpl_size_o       (cpl_size_o),
      .cpl_prod_o       (cpl_prod_o),
      .squash_o         (squash_o),
      .squash_seq_o     (squash_seq_o),
      .pick_back_o      (pick_back_o),
      .pick_back_seq_o  (pick_back_seq_o),
      .feed_squash_o    (unused_feed_squash),
      .feed_squash_seq_o(unused_feed_squash_seq),
      .busy_o           (busy_o),
      .record_wait_o    (record_wait_o),
      .release_o        (release_o),
      .visible_o        (visible_o),
      .irq_set_o        (irq_set_o),
      .irq_clear_o      (irq_clear_o),
      .ignored_o        (ignored_o)
  );

  // Screening marks of the records made visible, with queue 0 alone
  logic [QUEUES-1:0] marks_screened;
  logic [QUEUES-1:0] marks_filtered;

  rds_qmgr_marks u_marks (
      .clk            (clk),
      .rst_n          (rst_n),
      .done_valid_i   (done_valid_i),
      .done_queue_i   ({`RDS_QUEUE_W{1'b0}}),
      .done_seq_i     (done_seq_i),
      .done_err_i     (done_err_i),
      .done_trap_i    (done_trap_i),
      .done_screened_i(done_screened_i),
      .done_filtered_i(done_filtered_i),
      .cpl_prod_i     ({{((QUEUES - 1) * IDX_W) {1'b0}}, cpl_prod_o}),
      .squash_i       ({{(QUEUES - 1) {1'b0}}, squash_o}),
      .squash_seq_i   ({{((QUEUES - 1) * IDX_W) {1'b0}}, squash_seq_o}),
      .visible_i      ({{(QUEUES - 1) {1'b0}}, visible_o}),
      .screened_o     (marks_screened),
      .filtered_o     (marks_filtered)
  );

  // The other queues of the trap unit stay idle
  rds_trap u_trap (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_valid_i     (fault_valid_i),
      .disp_queue_i     (fault_queue_i),
      .disp_seq_i       (fault_seq_i),
      .disp_index_i     (fault_index_i),
      .disp_cause_i     (fault_cause_i),
      .commit_valid_i   (commit_valid_i),
      .commit_queue_i   (commit_queue_i),
      .commit_seq_i     (commit_seq_i),
      .commit_index_i   (commit_index_i),
      .commit_cause_i   (commit_cause_i),
      .commit_last_ok_i (commit_last_ok_i),
      .commit_last_d_i  (commit_last_d_i),
      .commit_score_i   (commit_score_i),
      .done_valid_i     (done_valid_i),
      .done_queue_i     ({`RDS_QUEUE_W{1'b0}}),
      .done_seq_i       (done_seq_i),
      .done_err_i       (done_err_i),
      .done_cause_i     (done_cause_i),
      .done_last_ok_i   (done_last_ok_i),
      .done_last_d_i    (done_last_d_i),
      .done_score_i     (done_score_i),
      .done_index_i     (done_index_i),
      .squash_i         ({{(QUEUES - 1) {1'b0}}, squash_o}),
      .squash_seq_i     ({{((QUEUES - 1) * IDX_W) {1'b0}}, squash_seq_o}),
      .busy_i           ({{(QUEUES - 1) {1'b0}}, busy_o}),
      .record_wait_i    ({{(QUEUES - 1) {1'b0}}, record_wait_o}),
      .release_i        ({{(QUEUES - 1) {1'b0}}, release_o}),
      .clear_i          ({{(QUEUES - 1) {1'b0}}, irq_clear_o}),
      .halt_o           (halt),
      .halt_index_o     (halt_index),
      .halt_seq_o       (halt_seq),
      .halting_o        (halting),
      .halting_pick_o   (halting_pick),
      .halting_drop_o   (halting_drop),
      .halting_squash_o (halting_squash),
      .halting_start_o  (halting_start),
      .halting_feed_o   (halting_feed),
      .halted_o         (halted),
      .halt_squash_seq_o(halt_squash_seq),
      .irq_o            (trap_irq),
      .trap_info_o      (trap_info),
      .trap_pos_o       (trap_pos),
      .trap_score_o     (trap_score),
      .stat_traps_o     ()
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // A filtered record is screened and never traps
  always_comb begin
    if (done_valid_i && done_filtered_i) assume (done_screened_i && !done_trap_i);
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

  // The watched record is marked as the completion that made it visible
  // That is the completion that arrives in its turn, or the trap completion
  // that the queue kept as its early record. The marks follow a cycle later.
  wire watched_now = watched_ok && (done_seq_i == cpl_prod);
  logic kept_screened;
  logic filtered_seen;
  logic marks_due;
  logic marks_screened_due;
  logic marks_filtered_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_screened <= 1'b0;
      filtered_seen <= 1'b0;
      marks_due <= 1'b0;
    end else begin
      if (watched_ok && done_trap_i && !watched_now) begin
        kept_screened <= done_screened_i;
      end
      filtered_seen <= filtered_seen || (watched_now && visible_o && done_filtered_i);
      marks_due <= (cpl_prod == watched) && visible_o && !irq_clear_o;
    end
    marks_screened_due <= watched_now ? done_screened_i : kept_screened;
    marks_filtered_due <= watched_now && done_filtered_i;
  end

  always_comb begin
    if (rst_n && marks_due) begin
      assert (marks_screened[0] == marks_screened_due);
      assert (marks_filtered[0] == marks_filtered_due);
    end
    if (rst_n) begin
      assert (marks_screened[QUEUES-1:1] == '0 && marks_filtered[QUEUES-1:1] == '0);
    end
  end

  // Halts on a trap, on a failed record, and squash-backs reach the watched record
  // The queue takes a halt one cycle after the trap unit, together with the
  // halting state, so the failed flag and the squash of the cycle before tell
  // the kinds of halt apart.
  wire  halt_on_trap = halt[0] && !u_trap.failed_reg[0];
  wire  record_failed = halt[0] && u_trap.failed_reg[0];
  logic squash_past;
  logic trap_seen;
  logic back_seen;
  logic failed_seen;
  logic squash_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      squash_past <= 1'b0;
      trap_seen   <= 1'b0;
      back_seen   <= 1'b0;
      failed_seen <= 1'b0;
      squash_seen <= 1'b0;
    end else begin
      squash_past <= squash_o;
      trap_seen   <= trap_seen || halt_on_trap;
      back_seen   <= back_seen || (back_i && !squash_o);
      failed_seen <= failed_seen || record_failed;
      squash_seen <= squash_seen || watched_squashed;
    end
  end

  wire watched_visible = rst_n && (cpl_prod == watched) && visible_o;

  always_comb begin
    if (started && rst_n) begin
      cover (halt_on_trap && !squash_past);
      cover (watched_squashed && trap_seen && !back_seen && !failed_seen);
      cover (watched_squashed && back_seen && !trap_seen && !failed_seen);
      cover (watched_squashed && failed_seen && !trap_seen && !back_seen);
      cover (watched_visible && squash_seen && trap_seen);
      cover (watched_visible && squash_seen && back_seen);
      cover (watched_visible && squash_seen && failed_seen);
      cover (watched_visible && dut.early_valid_reg && (dut.early_seq_reg == watched));
      cover (watched_visible && done_filtered_i && watched_now);
      cover (watched_visible && marks_screened[0] && !watched_now);
      cover (filtered_seen && squash_seen);
      cover (watched_visible && watched_now && done_filtered_i && irq_set_o);
    end
  end

  // Strengthen the induction: an early trap record stands for an OKAY, and
  // its screened mark is kept
  always_comb begin
    if (started && rst_n && dut.early_valid_reg && (dut.early_seq_reg == watched)) begin
      assert (ok_seen);
      assert (u_marks.early_screened_next[0] == kept_screened);
    end
  end

endmodule
