// Register block and queue manager

`include "rds_defs.vh"

module rds_qmgr (
    input  wire                                                  clk,
    input  wire                                                  rst_n,
    // AXI4-Lite slave
    input  wire [                          `RDS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                                           2:0] s_axil_awprot,
    input  wire                                                  s_axil_awvalid,
    output wire                                                  s_axil_awready,
    input  wire [                          `RDS_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                                           3:0] s_axil_wstrb,
    input  wire                                                  s_axil_wvalid,
    output wire                                                  s_axil_wready,
    output wire [                                           1:0] s_axil_bresp,
    output wire                                                  s_axil_bvalid,
    input  wire                                                  s_axil_bready,
    input  wire [                          `RDS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                                           2:0] s_axil_arprot,
    input  wire                                                  s_axil_arvalid,
    output wire                                                  s_axil_arready,
    output wire [                          `RDS_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                                           1:0] s_axil_rresp,
    output wire                                                  s_axil_rvalid,
    input  wire                                                  s_axil_rready,
    output wire                                                  irq_o,
    // Profile staging port
    output wire                                                  cfg_wr_valid_o,
    input  wire                                                  cfg_wr_ready_i,
    output wire [                          `RDS_AXIL_ADDR_W-1:0] cfg_addr_o,
    output wire [                          `RDS_AXIL_DATA_W-1:0] cfg_wdata_o,
    output wire                                                  cfg_rd_valid_o,
    output wire [                          `RDS_AXIL_ADDR_W-1:0] cfg_rd_addr_o,
    input  wire                                                  cfg_rd_ready_i,
    input  wire [                          `RDS_AXIL_DATA_W-1:0] cfg_rdata_i,
    input  wire                                                  publish_reject_i,
    // Descriptor reads
    output wire                                                  req_valid_o,
    input  wire                                                  req_ready_i,
    output wire [                           `RDS_AXI_ADDR_W-1:0] req_addr_o,
    output wire [                                          15:0] req_len_o,
    input  wire                                                  rsp_valid_i,
    output wire                                                  rsp_ready_o,
    input  wire [                           `RDS_AXI_DATA_W-1:0] rsp_data_i,
    input  wire                                                  rsp_err_i,
    input  wire                                                  rsp_last_i,
    // Picks and dispatch answers
    output wire [                           `RDS_NUM_ARRAYS-1:0] pick_valid_o,
    input  wire [                           `RDS_NUM_ARRAYS-1:0] pick_ready_i,
    output wire [                               `RDS_DESC_W-1:0] pick_desc_o,
    output wire [                                `RDS_CTX_W-1:0] pick_ctx_o,
    input  wire [                           `RDS_NUM_ARRAYS-1:0] disp_valid_i,
    input  wire [               `RDS_NUM_ARRAYS*`RDS_DISP_W-1:0] disp_status_i,
    input  wire [              `RDS_NUM_ARRAYS*`RDS_CAUSE_W-1:0] disp_cause_i,
    input  wire [                         `RDS_NUM_ARRAYS*2-1:0] disp_band_i,
    // Job starts of the group leaders
    input  wire [                           `RDS_NUM_ARRAYS-1:0] start_valid_i,
    input  wire [              `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] start_queue_i,
    input  wire [                `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] start_seq_i,
    input  wire [                           `RDS_NUM_ARRAYS-1:0] waiting_i,
    // Completions
    input  wire                                                  done_valid_i,
    input  wire [                              `RDS_QUEUE_W-1:0] done_queue_i,
    input  wire [                                `RDS_IDX_W-1:0] done_seq_i,
    input  wire                                                  done_err_i,
    input  wire                                                  done_trap_i,
    input  wire                                                  done_screened_i,
    input  wire                                                  done_filtered_i,
    // Halts and trap registers from the trap unit
    input  wire [                           `RDS_NUM_QUEUES-1:0] halt_i,
    input  wire [                `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_index_i,
    input  wire [                `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_seq_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] halting_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] halting_pick_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] halting_drop_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] halting_squash_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] halting_start_i,
    input  wire [           `RDS_NUM_ARRAYS*`RDS_NUM_QUEUES-1:0] halting_feed_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] halted_i,
    input  wire [                `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_squash_seq_i,
    input  wire [                           `RDS_NUM_QUEUES-1:0] trap_irq_i,
    input  wire [          `RDS_NUM_QUEUES*`RDS_AXIL_DATA_W-1:0] trap_info_i,
    input  wire [          `RDS_NUM_QUEUES*`RDS_AXIL_DATA_W-1:0] trap_pos_i,
    input  wire [          `RDS_NUM_QUEUES*`RDS_AXIL_DATA_W-1:0] trap_score_i,
    input  wire [                          `RDS_AXIL_DATA_W-1:0] stat_traps_i,
    output wire [                           `RDS_NUM_QUEUES-1:0] queue_busy_o,
    output wire [                           `RDS_NUM_QUEUES-1:0] record_wait_o,
    output wire [                           `RDS_NUM_QUEUES-1:0] release_o,
    output wire [                           `RDS_NUM_QUEUES-1:0] clear_o,
    output wire [              `RDS_NUM_QUEUES*`RDS_QBASE_W-1:0] cpl_base_o,
    output wire [         `RDS_NUM_QUEUES*`RDS_QRING_LOG2_W-1:0] cpl_size_o,
    output wire [                `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] cpl_prod_o,
    output wire [                           `RDS_NUM_QUEUES-1:0] squash_o,
    output wire [                `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_o,
    output wire [           `RDS_NUM_ARRAYS*`RDS_NUM_QUEUES-1:0] feed_squash_o,
    output wire [`RDS_NUM_ARRAYS*`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] feed_squash_seq_o,
    // Partition and statistics
    output wire [                               `RDS_PART_W-1:0] part_next_o,
    output wire [                               `RDS_PART_W-1:0] part_pick_o,
    output wire [               `RDS_NUM_ARRAYS*`RDS_PART_W-1:0] part_feed_o,
    input  wire [                           `RDS_NUM_ARRAYS-1:0] array_idle_i,
    input  wire [                           `RDS_NUM_ARRAYS-1:0] busy_cycle_i,
    input  wire [                           `RDS_NUM_ARRAYS-1:0] cells_valid_i,
    input  wire [              `RDS_NUM_ARRAYS*`RDS_SCORE_W-1:0] cells_i
);

  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer BASE_W = `RDS_QBASE_W;
  localparam integer LOG2_W = `RDS_QRING_LOG2_W;
  localparam integer DATA_W = `RDS_AXIL_DATA_W;

  wire queue_wr_en;
  wire [`RDS_QUEUE_W-1:0] queue_wr_sel;
  wire [`RDS_QREG_W-1:0] queue_wr_offset;
  wire [DATA_W-1:0] queue_wr_data;
  wire [`RDS_QUEUE_W-1:0] queue_rd_sel;
  wire [`RDS_QREG_W-1:0] queue_rd_offset;
  wire [QUEUES*DATA_W-1:0] queue_rd_data;
  wire block_enable;
  wire [`RDS_PART_W-1:0] part_current;
  wire [`RDS_PART_W-1:0] part_effective;
  wire [`RDS_PART_W-1:0] part_requested;
  wire part_write;
  wire [`RDS_PART_W-1:0] part_code;
  wire part_rejected_clear;
  wire part_pending;
  wire part_rejected;
  wire part_switch;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ARRAYS-1:0] affected;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ARRAYS-1:0] back;
  wire [ARRAYS-1:0] pick_enable;
  wire steer_write;
  wire [QUEUES*2-1:0] home;
  wire [QUEUES*2-1:0] steer;
  wire [QUEUES-1:0] steer_pending;

  wire [QUEUES-1:0] eligible;
  wire [QUEUES-1:0] pick_back;
  wire [QUEUES*IDX_W-1:0] pick_back_seq;
  wire [QUEUES-1:0] fits;
  wire [QUEUES*2-1:0] queue_leader;
  wire [QUEUES*IDX_W-1:0] fetch_index;
  wire [QUEUES*IDX_W-1:0] fetch_seq;
  wire [QUEUES*BASE_W-1:0] desc_base;
  wire [QUEUES*IDX_W-1:0] desc_slot;
  wire [QUEUES-1:0] queue_busy;
  wire [QUEUES-1:0] visible;
  wire [QUEUES-1:0] irq_set;
  wire [QUEUES-1:0] irq_clear;
  wire [QUEUES-1:0] ignored;
  wire [QUEUES-1:0] pick;
  wire [QUEUES-1:0] disp_valid;
  wire [QUEUES*`RDS_DISP_W-1:0] disp_status;
  wire [QUEUES*`RDS_CAUSE_W-1:0] disp_cause;
  wire [QUEUES*IDX_W-1:0] disp_index;
  wire [QUEUES*IDX_W-1:0] disp_seq;
  wire [QUEUES*2-1:0] disp_band;
  wire [QUEUES-1:0] disp_squashed;
  wire [QUEUES-1:0] desc_drop;

  // Group leaders of a partition
  function [ARRAYS-1:0] leaders;
    input [`RDS_PART_W-1:0] part;
    begin
      leaders = {
        !part[`RDS_PART_JOIN23] && !part[`RDS_PART_JOINALL],
        !part[`RDS_PART_JOINALL],
        !part[`RDS_PART_JOIN01] && !part[`RDS_PART_JOINALL],
        1'b1
      };
    end
  endfunction

  // Groups pick for the partition that will hold
  wire [ARRAYS-1:0] leader_mask = leaders(part_effective);

  // Pass STEER writes to the controller
  assign steer_write = queue_wr_en && (queue_wr_offset == `RDS_QREG_STEER);

  // Partition and steering changes
  // Only the leaders of affected arrays pause, for the cycle after a change is
  // accepted, while the leader of each queue still follows the old partition.
  rds_reconf u_reconf (
      .clk             (clk),
      .rst_n           (rst_n),
      .part_write_i    (part_write),
      .part_code_i     (part_code),
      .rejected_clear_i(part_rejected_clear),
      .array_idle_i    (array_idle_i),
      .waiting_i       (waiting_i),
      .part_o          (part_current),
      .part_next_o     (part_next_o),
      .part_pick_o     (part_effective),
      .part_feed_o     (part_feed_o),
      .requested_o     (part_requested),
      .pending_o       (part_pending),
      .rejected_o      (part_rejected),
      .switch_o        (part_switch),
      .affected_o      (affected),
      .back_o          (back),
      .pick_enable_o   (pick_enable),
      .steer_write_i   (steer_write),
      .steer_queue_i   (queue_wr_sel),
      .steer_home_i    (queue_wr_data[`RDS_STEER_HOME]),
      .queue_busy_i    (queue_busy),
      .queue_pick_i    (pick),
      .home_o          (home),
      .steer_o         (steer),
      .steer_pending_o (steer_pending)
  );

  // Mark the records made visible as screened or filtered
  wire [QUEUES-1:0] visible_screened;
  wire [QUEUES-1:0] visible_filtered;

  rds_qmgr_marks u_marks (
      .clk            (clk),
      .rst_n          (rst_n),
      .done_valid_i   (done_valid_i),
      .done_queue_i   (done_queue_i),
      .done_seq_i     (done_seq_i),
      .done_err_i     (done_err_i),
      .done_trap_i    (done_trap_i),
      .done_screened_i(done_screened_i),
      .done_filtered_i(done_filtered_i),
      .cpl_prod_i     (cpl_prod_o),
      .squash_i       (squash_o),
      .squash_seq_i   (squash_seq_o),
      .visible_i      (visible),
      .screened_o     (visible_screened),
      .filtered_o     (visible_filtered)
  );

  // Route the starts of the leaders to their queues
  // A queue runs on one group, so at most one leader starts a job of it in a
  // cycle.
  reg [QUEUES-1:0] start_valid;
  reg [QUEUES*IDX_W-1:0] start_seq;
  integer k;
  integer r;
  always @* begin
    start_valid = {QUEUES{1'b0}};
    start_seq   = {(QUEUES * IDX_W) {1'b0}};
    for (k = ARRAYS - 1; k >= 0; k = k - 1) begin
      r = {28'd0, start_queue_i[k*`RDS_QUEUE_W+:`RDS_QUEUE_W]};
      if (start_valid_i[k]) begin
        start_valid[r] = 1'b1;
        start_seq[r*IDX_W+:IDX_W] = start_seq_i[k*IDX_W+:IDX_W];
      end
    end
  end

  rds_qmgr_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .queue_wr_en_o     (queue_wr_en),
      .queue_wr_sel_o    (queue_wr_sel),
      .queue_wr_offset_o (queue_wr_offset),
      .queue_wr_data_o   (queue_wr_data),
      .queue_rd_sel_o    (queue_rd_sel),
      .queue_rd_offset_o (queue_rd_offset),
      .queue_rd_data_i   (queue_rd_data[queue_rd_sel*DATA_W+:DATA_W]),
      .cfg_wr_valid_o    (cfg_wr_valid_o),
      .cfg_wr_ready_i    (cfg_wr_ready_i),
      .cfg_addr_o        (cfg_addr_o),
      .cfg_wdata_o       (cfg_wdata_o),
      .cfg_rd_valid_o    (cfg_rd_valid_o),
      .cfg_rd_addr_o     (cfg_rd_addr_o),
      .cfg_rd_ready_i    (cfg_rd_ready_i),
      .cfg_rdata_i       (cfg_rdata_i),
      .irq_set_i         (irq_set | trap_irq_i),
      .irq_clear_i       (irq_clear),
      .visible_i         (visible),
      .visible_screened_i(visible_screened),
      .visible_filtered_i(visible_filtered),
      .ignored_i         (|ignored),
      .busy_cycle_i      (busy_cycle_i),
      .cells_valid_i     (cells_valid_i),
      .cells_i           (cells_i),
      .publish_reject_i  (publish_reject_i),
      .array_idle_i      (array_idle_i),
      .flight_idle_i     (!(|queue_busy)),
      .stat_traps_i      (stat_traps_i),
      .part_write_o      (part_write),
      .part_code_o       (part_code),
      .rejected_clear_o  (part_rejected_clear),
      .part_current_i    (part_current),
      .part_requested_i  (part_requested),
      .part_pending_i    (part_pending),
      .part_rejected_i   (part_rejected),
      .part_switch_i     (part_switch),
      .enable_o          (block_enable),
      .irq_o             (irq_o)
  );

  genvar q;
  genvar f;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      // Take the feeders' halting copies of this queue, and return its
      // feeder squashes, both in feeder order
      wire [ARRAYS-1:0] halting_feed;
      wire [ARRAYS-1:0] feed_squash;
      wire [ARRAYS*IDX_W-1:0] feed_squash_seq;
      for (f = 0; f < ARRAYS; f = f + 1) begin : g_feed
        assign halting_feed[f] = halting_feed_i[f*QUEUES+q];
        assign feed_squash_o[f*QUEUES+q] = feed_squash[f];
        assign feed_squash_seq_o[(f*QUEUES+q)*IDX_W+:IDX_W] = feed_squash_seq[f*IDX_W+:IDX_W];
      end

      rds_qmgr_queue #(
          .QUEUE(q)
      ) u_queue (
          .clk              (clk),
          .rst_n            (rst_n),
          .block_enable_i   (block_enable),
          .part_i           (part_effective),
          .home_i           (home[q*2+:2]),
          .steer_i          (steer[q*2+:2]),
          .steer_pending_i  (steer_pending[q]),
          .wr_en_i          (queue_wr_en && (queue_wr_sel == q)),
          .wr_offset_i      (queue_wr_offset),
          .wr_data_i        (queue_wr_data),
          .rd_offset_i      (queue_rd_offset),
          .rd_data_o        (queue_rd_data[q*DATA_W+:DATA_W]),
          .pick_i           (pick[q]),
          .disp_valid_i     (disp_valid[q]),
          .disp_status_i    (disp_status[q*`RDS_DISP_W+:`RDS_DISP_W]),
          .disp_index_i     (disp_index[q*IDX_W+:IDX_W]),
          .disp_seq_i       (disp_seq[q*IDX_W+:IDX_W]),
          .disp_band_i      (disp_band[q*2+:2]),
          .disp_squashed_i  (disp_squashed[q]),
          .desc_drop_i      (desc_drop[q]),
          .start_valid_i    (start_valid[q]),
          .start_seq_i      (start_seq[q*IDX_W+:IDX_W]),
          .back_i           (back[queue_leader[q*2+:2]]),
          .done_valid_i     (done_valid_i && (done_queue_i == q)),
          .done_seq_i       (done_seq_i),
          .done_err_i       (done_err_i),
          .done_trap_i      (done_trap_i),
          .halt_i           (halt_i[q]),
          .halt_index_i     (halt_index_i[q*IDX_W+:IDX_W]),
          .halt_seq_i       (halt_seq_i[q*IDX_W+:IDX_W]),
          .halting_i        (halting_i[q]),
          .halting_pick_i   (halting_pick_i[q]),
          .halting_squash_i (halting_squash_i[q]),
          .halting_start_i  (halting_start_i[q]),
          .halting_feed_i   (halting_feed),
          .halted_i         (halted_i[q]),
          .halt_squash_seq_i(halt_squash_seq_i[q*IDX_W+:IDX_W]),
          .trap_info_i      (trap_info_i[q*DATA_W+:DATA_W]),
          .trap_pos_i       (trap_pos_i[q*DATA_W+:DATA_W]),
          .trap_score_i     (trap_score_i[q*DATA_W+:DATA_W]),
          .eligible_o       (eligible[q]),
          .fits_o           (fits[q]),
          .leader_o         (queue_leader[q*2+:2]),
          .fetch_index_o    (fetch_index[q*IDX_W+:IDX_W]),
          .fetch_seq_o      (fetch_seq[q*IDX_W+:IDX_W]),
          .desc_base_o      (desc_base[q*BASE_W+:BASE_W]),
          .desc_slot_o      (desc_slot[q*IDX_W+:IDX_W]),
          .cpl_base_o       (cpl_base_o[q*BASE_W+:BASE_W]),
          .cpl_size_o       (cpl_size_o[q*LOG2_W+:LOG2_W]),
          .cpl_prod_o       (cpl_prod_o[q*IDX_W+:IDX_W]),
          .squash_o         (squash_o[q]),
          .squash_seq_o     (squash_seq_o[q*IDX_W+:IDX_W]),
          .pick_back_o      (pick_back[q]),
          .pick_back_seq_o  (pick_back_seq[q*IDX_W+:IDX_W]),
          .feed_squash_o    (feed_squash),
          .feed_squash_seq_o(feed_squash_seq),
          .busy_o           (queue_busy[q]),
          .record_wait_o    (record_wait_o[q]),
          .release_o        (release_o[q]),
          .visible_o        (visible[q]),
          .irq_set_o        (irq_set[q]),
          .irq_clear_o      (irq_clear[q]),
          .ignored_o        (ignored[q])
      );
    end
  endgenerate

  rds_qmgr_pick u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .pick_enable_i    (pick_enable),
      .leader_mask_i    (leader_mask),
      .eligible_i       (eligible),
      .fits_i           (fits),
      .queue_leader_i   (queue_leader),
      .fetch_index_i    (fetch_index),
      .fetch_seq_i      (fetch_seq),
      .desc_base_i      (desc_base),
      .desc_slot_i      (desc_slot),
      .halting_i        (halting_drop_i),
      .halt_squash_seq_i(halt_squash_seq_i),
      .back_i           (pick_back),
      .back_seq_i       (pick_back_seq),
      .pick_o           (pick),
      .req_valid_o      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_addr_o       (req_addr_o),
      .req_len_o        (req_len_o),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_ready_o      (rsp_ready_o),
      .rsp_data_i       (rsp_data_i),
      .rsp_err_i        (rsp_err_i),
      .rsp_last_i       (rsp_last_i),
      .pick_valid_o     (pick_valid_o),
      .pick_ready_i     (pick_ready_i),
      .pick_desc_o      (pick_desc_o),
      .pick_ctx_o       (pick_ctx_o),
      .disp_valid_i     (disp_valid_i),
      .disp_status_i    (disp_status_i),
      .disp_cause_i     (disp_cause_i),
      .disp_band_i      (disp_band_i),
      .disp_valid_o     (disp_valid),
      .disp_status_o    (disp_status),
      .disp_cause_o     (disp_cause),
      .disp_index_o     (disp_index),
      .disp_seq_o       (disp_seq),
      .disp_band_o      (disp_band),
      .disp_squashed_o  (disp_squashed),
      .desc_drop_o      (desc_drop)
  );

  assign part_pick_o = part_effective;
  assign queue_busy_o = queue_busy;
  assign clear_o = irq_clear;

  // The trap unit takes dispatch traps from the feeders themselves
  wire unused_disp_cause = ^disp_cause;

endmodule
