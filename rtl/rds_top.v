// Roadstead-SWA top level

`include "rds_defs.vh"

module rds_top (
    input  wire                         clk,
    input  wire                         rst_n,
    // AXI4-Lite register slave
    input  wire [ `RDS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                  2:0] s_axil_awprot,
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [ `RDS_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                  3:0] s_axil_wstrb,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    output wire [                  1:0] s_axil_bresp,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    input  wire [ `RDS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                  2:0] s_axil_arprot,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    output wire [ `RDS_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                  1:0] s_axil_rresp,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    // AXI4 memory master, read
    output wire [    `RDS_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `RDS_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire [                  3:0] m_axi_arcache,
    output wire [                  2:0] m_axi_arprot,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [    `RDS_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `RDS_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    // AXI4 memory master, write
    output wire [    `RDS_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `RDS_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [  `RDS_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`RDS_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [    `RDS_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    // Interrupt
    output wire                         irq
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer SCREEN_FIRST = 2 * ARRAYS + 1;
  localparam integer REQUESTERS = SCREEN_FIRST + ARRAYS;
  localparam integer COMMITS = 2 * ARRAYS;
  localparam integer TB_COMMIT = ARRAYS;
  localparam integer ADDR_W = `RDS_AXI_ADDR_W;
  localparam integer DATA_W = `RDS_AXI_DATA_W;
  localparam integer LEN_W = 16;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer SCORE_W = `RDS_SCORE_W;
  localparam integer GAPS_W = 4 * `RDS_GAP_W;

  // Read requesters: 0 descriptors, 1 + 2a and 2 + 2a the two job slots of array a,
  // 9 + a the screening reads of feeder a
  wire [REQUESTERS-1:0] req_valid;
  wire [REQUESTERS-1:0] req_ready;
  wire [REQUESTERS*ADDR_W-1:0] req_addr;
  wire [REQUESTERS*LEN_W-1:0] req_len;
  wire [REQUESTERS-1:0] rsp_valid;
  wire [REQUESTERS-1:0] rsp_ready;
  wire [REQUESTERS*DATA_W-1:0] rsp_data;
  wire [REQUESTERS-1:0] rsp_err;
  wire [REQUESTERS-1:0] rsp_last;

  // Register port of the profile unit
  wire cfg_wr_valid;
  wire cfg_wr_ready;
  wire [`RDS_AXIL_ADDR_W-1:0] cfg_addr;
  wire [`RDS_AXIL_DATA_W-1:0] cfg_wdata;
  wire cfg_rd_valid;
  wire [`RDS_AXIL_ADDR_W-1:0] cfg_rd_addr;
  wire cfg_rd_ready;
  wire [`RDS_AXIL_DATA_W-1:0] cfg_rdata;
  wire publish_reject;

  // Picks and dispatch answers
  wire [ARRAYS-1:0] pick_valid;
  wire [ARRAYS-1:0] pick_ready;
  wire [`RDS_DESC_W-1:0] pick_desc;
  wire [`RDS_CTX_W-1:0] pick_ctx;
  wire [ARRAYS-1:0] disp_valid;
  wire [ARRAYS*`RDS_DISP_W-1:0] disp_status;
  wire [ARRAYS*`RDS_CAUSE_W-1:0] disp_cause;
  wire [ARRAYS*2-1:0] disp_band;

  // Parameter sets
  wire [ARRAYS-1:0] acq_valid;
  wire [ARRAYS*`RDS_SET_W-1:0] acq_set;
  wire [ARRAYS-1:0] acq_grant;
  wire [ARRAYS-1:0] acq_unpub;
  wire [ARRAYS*GAPS_W-1:0] acq_gaps;
  wire [ARRAYS-1:0] row_en;
  wire [ARRAYS*`RDS_SET_W-1:0] row_set;
  wire [ARRAYS*`RDS_SYM_W-1:0] row_sym;
  wire [ARRAYS*`RDS_PROF_ROW_W-1:0] row_data;
  wire rel_valid;
  wire [`RDS_SET_W-1:0] rel_set;

  // Alignment core
  wire [`RDS_PART_W-1:0] part_next;
  wire [`RDS_PART_W-1:0] part_pick;
  wire [ARRAYS*`RDS_PART_W-1:0] part_feed;
  wire [ARRAYS-1:0] core_idle;
  wire [ARRAYS-1:0] array_idle;
  wire [ARRAYS-1:0] job_valid;
  wire [ARRAYS-1:0] job_ready;
  wire [ARRAYS*`RDS_JOB_W-1:0] job;
  wire [ARRAYS-1:0] q_valid;
  wire [ARRAYS-1:0] q_ready;
  wire [ARRAYS*`RDS_SYM_W-1:0] q_sym;
  wire [ARRAYS*`RDS_PROF_ROW_W-1:0] q_prow;
  wire [ARRAYS-1:0] q_bad;
  wire [ARRAYS-1:0] t_valid;
  wire [ARRAYS-1:0] t_ready;
  wire [ARRAYS*`RDS_SYM_W-1:0] t_sym;
  wire [ARRAYS-1:0] t_bad;
  wire [ARRAYS-1:0] abort;
  wire [ARRAYS-1:0] res_valid;
  wire [ARRAYS-1:0] res_ready;
  wire [ARRAYS*`RDS_RES_W-1:0] res;
  wire [ARRAYS-1:0] flush;

  // Anti-diagonals computed, and the stores of the tiles
  // A row's address stands for its anti-diagonal, so the engines need no
  // anti-diagonal number from the tiles.
  wire [ARRAYS-1:0] dir_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ARRAYS*`RDS_DIAG_W-1:0] dir_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ARRAYS-1:0] tb_rd_valid;
  wire [ARRAYS*`RDS_TB_ADDR_W-1:0] tb_rd_addr0;
  wire [ARRAYS*`RDS_TB_ADDR_W-1:0] tb_rd_addr1;
  wire [ARRAYS-1:0] tb_rd_two;
  wire [ARRAYS*16-1:0] tb_rd_base;
  wire [ARRAYS-1:0] tb_rt_valid;
  wire [ARRAYS*`RDS_TB_WIN*8-1:0] tb_rt_bytes0;
  wire [ARRAYS*`RDS_TB_WIN*8-1:0] tb_rt_bytes1;
  wire [ARRAYS-1:0] tile_idle;
  wire [ARRAYS-1:0] tbj_start;
  wire [ARRAYS-1:0] tbj_dir;
  wire [ARRAYS-1:0] tbj_block;
  wire [ARRAYS-1:0] tbw_req;
  wire [ARRAYS*`RDS_DIAG_W-1:0] tbw_d;
  wire [ARRAYS-1:0] tbw_hold;
  wire [ARRAYS-1:0] tb_idle;

  // Completions of the feeders, to the traceback engines
  wire [ARRAYS-1:0] cmp_valid;
  wire [ARRAYS-1:0] cmp_ready;
  wire [ARRAYS*`RDS_RES_W-1:0] cmp_res;
  wire [ARRAYS*`RDS_CTX_W-1:0] cmp_ctx;

  // Completions of the traceback engines, to the result writer
  wire [ARRAYS-1:0] cpl_valid;
  wire [ARRAYS-1:0] cpl_ready;
  wire [ARRAYS*`RDS_RES_W-1:0] cpl_res;
  wire [ARRAYS*`RDS_CTX_W-1:0] cpl_ctx;
  wire [ARRAYS*32-1:0] cpl_op_count;
  wire [ARRAYS*32-1:0] cpl_first;
  wire [ARRAYS*`RDS_COORD_W-1:0] cpl_start_i;
  wire [ARRAYS*`RDS_COORD_W-1:0] cpl_start_j;
  wire [ARRAYS-1:0] cpl_tb_trap;

  // Operation record bursts
  wire [ARRAYS-1:0] rb_valid;
  wire [ARRAYS-1:0] rb_ready;
  wire [ARRAYS*ADDR_W-1:0] rb_addr;
  wire [ARRAYS*4-1:0] rb_len;
  wire [ARRAYS*`RDS_QUEUE_W-1:0] rb_queue;
  wire [ARRAYS*IDX_W-1:0] rb_seq;
  wire [ARRAYS-1:0] rw_valid;
  wire [ARRAYS-1:0] rw_ready;
  wire [ARRAYS*DATA_W-1:0] rw_data;
  wire [ARRAYS*DATA_W/8-1:0] rw_strb;
  wire [ARRAYS-1:0] rw_last;
  wire [ARRAYS-1:0] rr_valid;
  wire [ARRAYS-1:0] rr_err;

  // Completion records returned, and queue state for the writer
  wire done_valid;
  wire [`RDS_QUEUE_W-1:0] done_queue;
  wire [IDX_W-1:0] done_seq;
  wire done_err;
  wire done_trap;
  wire [`RDS_CAUSE_W-1:0] done_cause;
  wire done_last_ok;
  wire [`RDS_DIAG_W-1:0] done_last_d;
  wire [SCORE_W-1:0] done_score;
  wire [IDX_W-1:0] done_index;
  wire done_screened;
  wire done_filtered;
  wire [QUEUES*`RDS_QBASE_W-1:0] cpl_base;
  wire [QUEUES*`RDS_QRING_LOG2_W-1:0] cpl_size;
  wire [QUEUES*IDX_W-1:0] cpl_prod;
  wire [QUEUES-1:0] squash;
  wire [QUEUES*IDX_W-1:0] squash_seq;
  wire [ARRAYS*QUEUES-1:0] feed_squash;
  wire [ARRAYS*QUEUES*IDX_W-1:0] feed_squash_seq;
  wire [ARRAYS-1:0] cells_valid;
  wire [ARRAYS*SCORE_W-1:0] cells;

  // Job starts, trap commits and jobs that hold a partition change
  // Commit sources 0 to 3 are the feeders, 4 to 7 the traceback engines.
  wire [ARRAYS-1:0] start_valid;
  wire [ARRAYS*`RDS_QUEUE_W-1:0] start_queue;
  wire [ARRAYS*IDX_W-1:0] start_seq;
  wire [COMMITS-1:0] commit_valid;
  wire [COMMITS*`RDS_QUEUE_W-1:0] commit_queue;
  wire [COMMITS*IDX_W-1:0] commit_seq;
  wire [COMMITS*IDX_W-1:0] commit_index;
  wire [COMMITS*`RDS_CAUSE_W-1:0] commit_cause;
  wire [COMMITS-1:0] commit_last_ok;
  wire [COMMITS*`RDS_DIAG_W-1:0] commit_last_d;
  wire [COMMITS*SCORE_W-1:0] commit_score;
  wire [ARRAYS-1:0] waiting;

  // Dispatch faults, halts and trap registers
  wire [ARRAYS-1:0] fault_valid;
  wire [ARRAYS*`RDS_QUEUE_W-1:0] fault_queue;
  wire [ARRAYS*IDX_W-1:0] fault_seq;
  wire [ARRAYS*IDX_W-1:0] fault_index;
  wire [ARRAYS*`RDS_CAUSE_W-1:0] fault_cause;
  wire [QUEUES-1:0] halt;
  wire [QUEUES*IDX_W-1:0] halt_index;
  wire [QUEUES*IDX_W-1:0] halt_seq;
  wire [QUEUES-1:0] halting;
  wire [QUEUES-1:0] halting_pick;
  wire [QUEUES-1:0] halting_drop;
  wire [QUEUES-1:0] halting_squash;
  wire [QUEUES-1:0] halting_start;
  wire [ARRAYS*QUEUES-1:0] halting_feed;
  wire [QUEUES-1:0] halted;
  wire [QUEUES*IDX_W-1:0] halt_squash_seq;
  wire [QUEUES-1:0] trap_irq;
  wire [QUEUES*`RDS_AXIL_DATA_W-1:0] trap_info;
  wire [QUEUES*`RDS_AXIL_DATA_W-1:0] trap_pos;
  wire [QUEUES*`RDS_AXIL_DATA_W-1:0] trap_score;
  wire [`RDS_AXIL_DATA_W-1:0] stat_traps;
  wire [QUEUES-1:0] queue_busy;
  wire [QUEUES-1:0] record_wait;
  wire [QUEUES-1:0] queue_release;
  wire [QUEUES-1:0] queue_clear;

  genvar a;

  rds_qmgr u_qmgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq_o            (irq),
      .cfg_wr_valid_o   (cfg_wr_valid),
      .cfg_wr_ready_i   (cfg_wr_ready),
      .cfg_addr_o       (cfg_addr),
      .cfg_wdata_o      (cfg_wdata),
      .cfg_rd_valid_o   (cfg_rd_valid),
      .cfg_rd_addr_o    (cfg_rd_addr),
      .cfg_rd_ready_i   (cfg_rd_ready),
      .cfg_rdata_i      (cfg_rdata),
      .publish_reject_i (publish_reject),
      .req_valid_o      (req_valid[0]),
      .req_ready_i      (req_ready[0]),
      .req_addr_o       (req_addr[0+:ADDR_W]),
      .req_len_o        (req_len[0+:LEN_W]),
      .rsp_valid_i      (rsp_valid[0]),
      .rsp_ready_o      (rsp_ready[0]),
      .rsp_data_i       (rsp_data[0+:DATA_W]),
      .rsp_err_i        (rsp_err[0]),
      .rsp_last_i       (rsp_last[0]),
      .pick_valid_o     (pick_valid),
      .pick_ready_i     (pick_ready),
      .pick_desc_o      (pick_desc),
      .pick_ctx_o       (pick_ctx),
      .disp_valid_i     (disp_valid),
      .disp_status_i    (disp_status),
      .disp_cause_i     (disp_cause),
      .disp_band_i      (disp_band),
      .done_valid_i     (done_valid),
      .done_queue_i     (done_queue),
      .done_seq_i       (done_seq),
      .done_err_i       (done_err),
      .done_trap_i      (done_trap),
      .done_screened_i  (done_screened),
      .done_filtered_i  (done_filtered),
      .halt_i           (halt),
      .halt_index_i     (halt_index),
      .halt_seq_i       (halt_seq),
      .halting_i        (halting),
      .halting_pick_i   (halting_pick),
      .halting_drop_i   (halting_drop),
      .halting_squash_i (halting_squash),
      .halting_start_i  (halting_start),
      .halting_feed_i   (halting_feed),
      .halted_i         (halted),
      .halt_squash_seq_i(halt_squash_seq),
      .trap_irq_i       (trap_irq),
      .trap_info_i      (trap_info),
      .trap_pos_i       (trap_pos),
      .trap_score_i     (trap_score),
      .stat_traps_i     (stat_traps),
      .queue_busy_o     (queue_busy),
      .record_wait_o    (record_wait),
      .release_o        (queue_release),
      .clear_o          (queue_clear),
      .start_valid_i    (start_valid),
      .start_queue_i    (start_queue),
      .start_seq_i      (start_seq),
      .waiting_i        (waiting),
      .cpl_base_o       (cpl_base),
      .cpl_size_o       (cpl_size),
      .cpl_prod_o       (cpl_prod),
      .squash_o         (squash),
      .squash_seq_o     (squash_seq),
      .feed_squash_o    (feed_squash),
      .feed_squash_seq_o(feed_squash_seq),
      .part_next_o      (part_next),
      .part_pick_o      (part_pick),
      .part_feed_o      (part_feed),
      .array_idle_i     (array_idle),
      .busy_cycle_i     (dir_valid),
      .cells_valid_i    (cells_valid),
      .cells_i          (cells)
  );

  rds_trap u_trap (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_valid_i     (fault_valid),
      .disp_queue_i     (fault_queue),
      .disp_seq_i       (fault_seq),
      .disp_index_i     (fault_index),
      .disp_cause_i     (fault_cause),
      .commit_valid_i   (commit_valid),
      .commit_queue_i   (commit_queue),
      .commit_seq_i     (commit_seq),
      .commit_index_i   (commit_index),
      .commit_cause_i   (commit_cause),
      .commit_last_ok_i (commit_last_ok),
      .commit_last_d_i  (commit_last_d),
      .commit_score_i   (commit_score),
      .done_valid_i     (done_valid),
      .done_queue_i     (done_queue),
      .done_seq_i       (done_seq),
      .done_err_i       (done_err),
      .done_cause_i     (done_cause),
      .done_last_ok_i   (done_last_ok),
      .done_last_d_i    (done_last_d),
      .done_score_i     (done_score),
      .done_index_i     (done_index),
      .squash_i         (squash),
      .squash_seq_i     (squash_seq),
      .busy_i           (queue_busy),
      .record_wait_i    (record_wait),
      .release_i        (queue_release),
      .clear_i          (queue_clear),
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
      .stat_traps_o     (stat_traps)
  );

  rds_rdma #(
      .REQUESTERS  (REQUESTERS),
      .LEN_W       (LEN_W),
      .SCREEN_FIRST(SCREEN_FIRST),
      .SCREENERS   (ARRAYS)
  ) u_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_addr_i   (req_addr),
      .req_len_i    (req_len),
      .rsp_valid_o  (rsp_valid),
      .rsp_ready_i  (rsp_ready),
      .rsp_data_o   (rsp_data),
      .rsp_err_o    (rsp_err),
      .rsp_last_o   (rsp_last),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  generate
    for (a = 0; a < ARRAYS; a = a + 1) begin : g_feeder
      localparam integer SREQ = 1 + 2 * a;
      localparam integer PREQ = SCREEN_FIRST + a;

      rds_feeder #(
          .ARRAY(a)
      ) u_feeder (
          .clk               (clk),
          .rst_n             (rst_n),
          .part_i            (part_feed[a*`RDS_PART_W+:`RDS_PART_W]),
          .part_pick_i       (part_pick),
          .squash_i          (feed_squash[a*QUEUES+:QUEUES]),
          .squash_seq_i      (feed_squash_seq[a*QUEUES*IDX_W+:QUEUES*IDX_W]),
          .pick_valid_i      (pick_valid[a]),
          .pick_ready_o      (pick_ready[a]),
          .pick_desc_i       (pick_desc),
          .pick_ctx_i        (pick_ctx),
          .disp_valid_o      (disp_valid[a]),
          .disp_status_o     (disp_status[a*`RDS_DISP_W+:`RDS_DISP_W]),
          .disp_cause_o      (disp_cause[a*`RDS_CAUSE_W+:`RDS_CAUSE_W]),
          .disp_band_o       (disp_band[a*2+:2]),
          .fault_valid_o     (fault_valid[a]),
          .fault_queue_o     (fault_queue[a*`RDS_QUEUE_W+:`RDS_QUEUE_W]),
          .fault_seq_o       (fault_seq[a*IDX_W+:IDX_W]),
          .fault_index_o     (fault_index[a*IDX_W+:IDX_W]),
          .fault_cause_o     (fault_cause[a*`RDS_CAUSE_W+:`RDS_CAUSE_W]),
          .acq_valid_o       (acq_valid[a]),
          .acq_set_o         (acq_set[a*`RDS_SET_W+:`RDS_SET_W]),
          .acq_grant_i       (acq_grant[a]),
          .acq_unpub_i       (acq_unpub[a]),
          .acq_gaps_i        (acq_gaps[a*GAPS_W+:GAPS_W]),
          .rd_en_o           (row_en[a]),
          .rd_set_o          (row_set[a*`RDS_SET_W+:`RDS_SET_W]),
          .rd_sym_o          (row_sym[a*`RDS_SYM_W+:`RDS_SYM_W]),
          .rd_row_i          (row_data[a*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W]),
          .req_valid_o       (req_valid[SREQ+:2]),
          .req_ready_i       (req_ready[SREQ+:2]),
          .req_addr_o        (req_addr[SREQ*ADDR_W+:2*ADDR_W]),
          .req_len_o         (req_len[SREQ*LEN_W+:2*LEN_W]),
          .rsp_valid_i       (rsp_valid[SREQ+:2]),
          .rsp_ready_o       (rsp_ready[SREQ+:2]),
          .rsp_data_i        (rsp_data[SREQ*DATA_W+:2*DATA_W]),
          .rsp_err_i         (rsp_err[SREQ+:2]),
          .rsp_last_i        (rsp_last[SREQ+:2]),
          .screen_req_valid_o(req_valid[PREQ]),
          .screen_req_ready_i(req_ready[PREQ]),
          .screen_req_addr_o (req_addr[PREQ*ADDR_W+:ADDR_W]),
          .screen_req_len_o  (req_len[PREQ*LEN_W+:LEN_W]),
          .screen_rsp_valid_i(rsp_valid[PREQ]),
          .screen_rsp_ready_o(rsp_ready[PREQ]),
          .screen_rsp_data_i (rsp_data[PREQ*DATA_W+:DATA_W]),
          .screen_rsp_err_i  (rsp_err[PREQ]),
          .screen_rsp_last_i (rsp_last[PREQ]),
          .job_valid_o       (job_valid[a]),
          .job_ready_i       (job_ready[a]),
          .job_o             (job[a*`RDS_JOB_W+:`RDS_JOB_W]),
          .q_valid_o         (q_valid[a]),
          .q_ready_i         (q_ready[a]),
          .q_sym_o           (q_sym[a*`RDS_SYM_W+:`RDS_SYM_W]),
          .q_prow_o          (q_prow[a*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W]),
          .q_bad_o           (q_bad[a]),
          .t_valid_o         (t_valid[a]),
          .t_ready_i         (t_ready[a]),
          .t_sym_o           (t_sym[a*`RDS_SYM_W+:`RDS_SYM_W]),
          .t_bad_o           (t_bad[a]),
          .abort_o           (abort[a]),
          .flush_i           (flush[a]),
          .res_valid_i       (res_valid[a]),
          .res_ready_o       (res_ready[a]),
          .res_i             (res[a*`RDS_RES_W+:`RDS_RES_W]),
          .cmp_valid_o       (cmp_valid[a]),
          .cmp_ready_i       (cmp_ready[a]),
          .cmp_res_o         (cmp_res[a*`RDS_RES_W+:`RDS_RES_W]),
          .cmp_ctx_o         (cmp_ctx[a*`RDS_CTX_W+:`RDS_CTX_W]),
          .start_valid_o     (start_valid[a]),
          .start_queue_o     (start_queue[a*`RDS_QUEUE_W+:`RDS_QUEUE_W]),
          .start_seq_o       (start_seq[a*IDX_W+:IDX_W]),
          .commit_valid_o    (commit_valid[a]),
          .commit_queue_o    (commit_queue[a*`RDS_QUEUE_W+:`RDS_QUEUE_W]),
          .commit_seq_o      (commit_seq[a*IDX_W+:IDX_W]),
          .commit_index_o    (commit_index[a*IDX_W+:IDX_W]),
          .commit_cause_o    (commit_cause[a*`RDS_CAUSE_W+:`RDS_CAUSE_W]),
          .commit_last_ok_o  (commit_last_ok[a]),
          .commit_last_d_o   (commit_last_d[a*`RDS_DIAG_W+:`RDS_DIAG_W]),
          .commit_score_o    (commit_score[a*SCORE_W+:SCORE_W]),
          .waiting_o         (waiting[a])
      );
    end
  endgenerate

  rds_profile #(
      .RELEASES(1)
  ) u_profile (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_wr_valid_i(cfg_wr_valid),
      .cfg_wr_ready_o(cfg_wr_ready),
      .cfg_addr_i    (cfg_addr),
      .cfg_wdata_i   (cfg_wdata),
      .cfg_rd_valid_i(cfg_rd_valid),
      .cfg_rd_addr_i (cfg_rd_addr),
      .cfg_rd_ready_o(cfg_rd_ready),
      .cfg_rdata_o   (cfg_rdata),
      .pub_reject_o  (publish_reject),
      .acq_valid_i   (acq_valid),
      .acq_set_i     (acq_set),
      .acq_grant_o   (acq_grant),
      .acq_unpub_o   (acq_unpub),
      .acq_gaps_o    (acq_gaps),
      .rel_valid_i   (rel_valid),
      .rel_set_i     (rel_set),
      .rd_en_i       (row_en),
      .rd_set_i      (row_set),
      .rd_sym_i      (row_sym),
      .rd_row_o      (row_data)
  );

  rds_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .part_i     (part_next),
      .idle_o     (core_idle),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i      (job),
      .q_valid_i  (q_valid),
      .q_ready_o  (q_ready),
      .q_sym_i    (q_sym),
      .q_prow_i   (q_prow),
      .q_bad_i    (q_bad),
      .t_valid_i  (t_valid),
      .t_ready_o  (t_ready),
      .t_sym_i    (t_sym),
      .t_bad_i    (t_bad),
      .abort_i    (abort),
      .flush_o    (flush),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o      (res),
      .dir_valid_o(dir_valid),
      .dir_d_o    (dir_d),
      .rd_valid_i (tb_rd_valid),
      .rd_addr0_i (tb_rd_addr0),
      .rd_addr1_i (tb_rd_addr1),
      .rd_two_i   (tb_rd_two),
      .rd_base_i  (tb_rd_base),
      .rt_valid_o (tb_rt_valid),
      .rt_bytes0_o(tb_rt_bytes0),
      .rt_bytes1_o(tb_rt_bytes1),
      .tile_idle_o(tile_idle),
      .tbj_start_o(tbj_start),
      .tbj_dir_i  (tbj_dir),
      .tbj_block_i(tbj_block),
      .tbw_req_o  (tbw_req),
      .tbw_d_o    (tbw_d),
      .tbw_hold_i (tbw_hold)
  );

  // An array stays busy while its engine holds a job or walks, because the
  // job's rows live in the stores of the group that ran it
  assign array_idle = core_idle & tb_idle;

  rds_tb u_tb (
      .clk             (clk),
      .rst_n           (rst_n),
      .part_i          (part_next),
      .rd_valid_o      (tb_rd_valid),
      .rd_addr0_o      (tb_rd_addr0),
      .rd_addr1_o      (tb_rd_addr1),
      .rd_two_o        (tb_rd_two),
      .rd_base_o       (tb_rd_base),
      .rt_valid_i      (tb_rt_valid),
      .rt_bytes0_i     (tb_rt_bytes0),
      .rt_bytes1_i     (tb_rt_bytes1),
      .tile_idle_i     (tile_idle),
      .tbj_start_i     (tbj_start),
      .tbj_dir_o       (tbj_dir),
      .tbj_block_o     (tbj_block),
      .tbw_req_i       (tbw_req),
      .tbw_d_i         (tbw_d),
      .tbw_hold_o      (tbw_hold),
      .job_valid_i     (cmp_valid),
      .job_ready_o     (cmp_ready),
      .job_res_i       (cmp_res),
      .job_ctx_i       (cmp_ctx),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_res_o       (cpl_res),
      .cpl_ctx_o       (cpl_ctx),
      .cpl_op_count_o  (cpl_op_count),
      .cpl_first_o     (cpl_first),
      .cpl_start_i_o   (cpl_start_i),
      .cpl_start_j_o   (cpl_start_j),
      .cpl_tb_trap_o   (cpl_tb_trap),
      .squash_i        (squash),
      .squash_seq_i    (squash_seq),
      .commit_valid_o  (commit_valid[TB_COMMIT+:ARRAYS]),
      .commit_queue_o  (commit_queue[TB_COMMIT*`RDS_QUEUE_W+:ARRAYS*`RDS_QUEUE_W]),
      .commit_seq_o    (commit_seq[TB_COMMIT*IDX_W+:ARRAYS*IDX_W]),
      .commit_index_o  (commit_index[TB_COMMIT*IDX_W+:ARRAYS*IDX_W]),
      .commit_cause_o  (commit_cause[TB_COMMIT*`RDS_CAUSE_W+:ARRAYS*`RDS_CAUSE_W]),
      .commit_last_ok_o(commit_last_ok[TB_COMMIT+:ARRAYS]),
      .commit_last_d_o (commit_last_d[TB_COMMIT*`RDS_DIAG_W+:ARRAYS*`RDS_DIAG_W]),
      .commit_score_o  (commit_score[TB_COMMIT*SCORE_W+:ARRAYS*SCORE_W]),
      .rb_valid_o      (rb_valid),
      .rb_ready_i      (rb_ready),
      .rb_addr_o       (rb_addr),
      .rb_len_o        (rb_len),
      .rb_queue_o      (rb_queue),
      .rb_seq_o        (rb_seq),
      .rw_valid_o      (rw_valid),
      .rw_ready_i      (rw_ready),
      .rw_data_o       (rw_data),
      .rw_strb_o       (rw_strb),
      .rw_last_o       (rw_last),
      .rr_valid_i      (rr_valid),
      .rr_err_i        (rr_err),
      .idle_o          (tb_idle)
  );

  rds_wrback u_wrback (
      .clk            (clk),
      .rst_n          (rst_n),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_o    (cpl_ready),
      .cpl_res_i      (cpl_res),
      .cpl_ctx_i      (cpl_ctx),
      .cpl_op_count_i (cpl_op_count),
      .cpl_first_i    (cpl_first),
      .cpl_start_i_i  (cpl_start_i),
      .cpl_start_j_i  (cpl_start_j),
      .cpl_tb_trap_i  (cpl_tb_trap),
      .rb_valid_i     (rb_valid),
      .rb_ready_o     (rb_ready),
      .rb_addr_i      (rb_addr),
      .rb_len_i       (rb_len),
      .rb_queue_i     (rb_queue),
      .rb_seq_i       (rb_seq),
      .rw_valid_i     (rw_valid),
      .rw_ready_o     (rw_ready),
      .rw_data_i      (rw_data),
      .rw_strb_i      (rw_strb),
      .rw_last_i      (rw_last),
      .rr_valid_o     (rr_valid),
      .rr_err_o       (rr_err),
      .cpl_base_i     (cpl_base),
      .cpl_size_i     (cpl_size),
      .cpl_prod_i     (cpl_prod),
      .squash_i       (squash),
      .squash_seq_i   (squash_seq),
      .done_valid_o   (done_valid),
      .done_queue_o   (done_queue),
      .done_seq_o     (done_seq),
      .done_err_o     (done_err),
      .done_trap_o    (done_trap),
      .done_cause_o   (done_cause),
      .done_last_ok_o (done_last_ok),
      .done_last_d_o  (done_last_d),
      .done_score_o   (done_score),
      .done_index_o   (done_index),
      .done_screened_o(done_screened),
      .done_filtered_o(done_filtered),
      .rel_valid_o    (rel_valid),
      .rel_set_o      (rel_set),
      .cells_valid_o  (cells_valid),
      .cells_o        (cells),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready)
  );

endmodule
