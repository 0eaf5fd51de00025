// Dispatch across a partition change

`include "rds_defs.vh"

module rds_reconf_dispatch_prop #(
    parameter int PASS_CYCLES = 4,
    parameter int DRAIN_END = PASS_CYCLES + 2,
    parameter int SWITCH_WAIT = 3,
    parameter bit SCRIPT = 1'b0,
    parameter bit TRAPS = 1'b0,
    parameter bit STEER = 1'b0,
    parameter bit CHECK_DISPATCH = 1'b1,
    parameter bit CHECK_DRAIN = 1'b1,
    parameter bit CHECK_SWITCH = 1'b1,
    parameter bit CHECK_RETURN = 1'b1,
    parameter bit CHECK_STATS = 1'b1
) (
    input logic                        clk,
    input logic                        rst_n,
    // Register writes
    input logic                        write_valid,
    input logic [                 2:0] write_register,
    input logic                        write_queue,
    input logic [`RDS_AXIL_DATA_W-1:0] write_data,
    // Descriptor data and group leader choices
    input logic [ `RDS_AXI_DATA_W-1:0] rsp_data,
    input logic [ `RDS_NUM_ARRAYS-1:0] take_ready,
    input logic [ `RDS_NUM_ARRAYS-1:0] answer_go,
    input logic [ `RDS_NUM_ARRAYS-1:0] start_go,
    input logic [ `RDS_NUM_ARRAYS-1:0] end_go,
    // Screening of the slot's job: filtered instead of run, or screened and run
    input logic [ `RDS_NUM_ARRAYS-1:0] filter_go,
    input logic [ `RDS_NUM_ARRAYS-1:0] screen_go,
    // Traps of running jobs and failed completion records
    input logic [ `RDS_NUM_ARRAYS-1:0] trap_go,
    input logic                        record_fail
);

  localparam int ARRAYS = `RDS_NUM_ARRAYS;
  localparam int QUEUES = `RDS_NUM_QUEUES;
  localparam int QW = `RDS_QUEUE_W;
  localparam int IDX_W = `RDS_IDX_W;
  localparam int PART_W = `RDS_PART_W;
  localparam int AGE_W = 6;
  localparam int SOURCES = 2 * ARRAYS;

  // Register address and descriptor returns
  logic [`RDS_AXIL_ADDR_W-1:0] write_addr;
  logic rsp_valid;

  // Queue manager outputs
  logic awready;
  logic bvalid;
  logic [ARRAYS-1:0] pick_valid;
  logic [`RDS_DESC_W-1:0] pick_desc;
  logic [`RDS_CTX_W-1:0] pick_ctx;
  logic req_valid;
  logic rsp_ready;
  logic [QUEUES-1:0] squash;
  logic [QUEUES*IDX_W-1:0] squash_seq;
  logic [PART_W-1:0] part_next;
  logic [PART_W-1:0] part_pick;
  logic [ARRAYS*PART_W-1:0] part_feed;

  // Group leader model outputs
  logic [ARRAYS-1:0] pick_ready;
  logic [ARRAYS-1:0] disp_valid;
  logic [ARRAYS*`RDS_DISP_W-1:0] disp_status;
  logic [ARRAYS*2-1:0] disp_band;
  logic [ARRAYS-1:0] start_valid;
  logic [ARRAYS*QW-1:0] start_queue;
  logic [ARRAYS*IDX_W-1:0] start_seq;
  logic [ARRAYS-1:0] waiting;
  logic [ARRAYS-1:0] array_idle;
  logic done_valid;
  logic [QW-1:0] done_queue;
  logic [IDX_W-1:0] done_seq;
  logic [IDX_W-1:0] done_index;
  logic done_trap;
  logic done_err;
  logic done_screened;
  logic done_filtered;
  logic [2*ARRAYS-1:0] commit_valid;
  logic [2*ARRAYS*QW-1:0] commit_queue;
  logic [2*ARRAYS*IDX_W-1:0] commit_seq;
  logic [2*ARRAYS*IDX_W-1:0] commit_index;

  // Trap unit outputs
  logic [QUEUES-1:0] halt;
  logic [QUEUES*IDX_W-1:0] halt_index;
  logic [QUEUES*IDX_W-1:0] halt_seq;
  logic [QUEUES-1:0] halting;
  logic [QUEUES-1:0] halting_pick;
  logic [QUEUES-1:0] halting_drop;
  logic [QUEUES-1:0] halting_squash;
  logic [QUEUES-1:0] halting_start;
  logic [ARRAYS*QUEUES-1:0] halting_feed;
  logic [QUEUES-1:0] halted;
  logic [QUEUES*IDX_W-1:0] halt_squash_seq;
  logic [QUEUES-1:0] queue_busy;
  logic [QUEUES-1:0] record_wait;
  logic [QUEUES-1:0] queue_release;
  logic [QUEUES-1:0] queue_clear;

  // Unused outputs of the queue manager
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wready;
  logic [1:0] unused_bresp;
  logic unused_arready;
  logic [`RDS_AXIL_DATA_W-1:0] unused_rdata;
  logic [1:0] unused_rresp;
  logic unused_rvalid;
  logic unused_irq;
  logic unused_cfg_wr_valid;
  logic [`RDS_AXIL_ADDR_W-1:0] unused_cfg_addr;
  logic [`RDS_AXIL_DATA_W-1:0] unused_cfg_wdata;
  logic unused_cfg_rd_valid;
  logic [`RDS_AXIL_ADDR_W-1:0] unused_cfg_rd_addr;
  logic [`RDS_AXI_ADDR_W-1:0] unused_req_addr;
  logic [15:0] unused_req_len;
  logic [QUEUES-1:0] unused_trap_irq;
  logic [QUEUES*`RDS_AXIL_DATA_W-1:0] unused_trap_info;
  logic [QUEUES*`RDS_AXIL_DATA_W-1:0] unused_trap_pos;
  logic [QUEUES*`RDS_AXIL_DATA_W-1:0] unused_trap_score;
  logic [`RDS_AXIL_DATA_W-1:0] unused_stat_traps;
  logic [QUEUES*`RDS_QBASE_W-1:0] unused_cpl_base;
  // The feeders' squashes equal squash, which the feeder model reads
  logic [ARRAYS*QUEUES-1:0] unused_feed_squash;
  logic [ARRAYS*QUEUES*IDX_W-1:0] unused_feed_squash_seq;
  logic [QUEUES*`RDS_QRING_LOG2_W-1:0] unused_cpl_size;
  logic [QUEUES*IDX_W-1:0] cpl_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  rds_qmgr u_qmgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (write_addr),
      .s_axil_awprot    (3'd0),
      .s_axil_awvalid   (write_valid),
      .s_axil_awready   (awready),
      .s_axil_wdata     (write_data),
      .s_axil_wstrb     (4'hF),
      .s_axil_wvalid    (write_valid),
      .s_axil_wready    (unused_wready),
      .s_axil_bresp     (unused_bresp),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_araddr    ({`RDS_AXIL_ADDR_W{1'b0}}),
      .s_axil_arprot    (3'd0),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (unused_arready),
      .s_axil_rdata     (unused_rdata),
      .s_axil_rresp     (unused_rresp),
      .s_axil_rvalid    (unused_rvalid),
      .s_axil_rready    (1'b1),
      .irq_o            (unused_irq),
      .cfg_wr_valid_o   (unused_cfg_wr_valid),
      .cfg_wr_ready_i   (1'b1),
      .cfg_addr_o       (unused_cfg_addr),
      .cfg_wdata_o      (unused_cfg_wdata),
      .cfg_rd_valid_o   (unused_cfg_rd_valid),
      .cfg_rd_addr_o    (unused_cfg_rd_addr),
      .cfg_rd_ready_i   (1'b1),
      .cfg_rdata_i      ({`RDS_AXIL_DATA_W{1'b0}}),
      .publish_reject_i (1'b0),
      .req_valid_o      (req_valid),
      .req_ready_i      (1'b1),
      .req_addr_o       (unused_req_addr),
      .req_len_o        (unused_req_len),
      .rsp_valid_i      (rsp_valid),
      .rsp_ready_o      (rsp_ready),
      .rsp_data_i       (rsp_data),
      .rsp_err_i        (1'b0),
      .rsp_last_i       (1'b0),
      .pick_valid_o     (pick_valid),
      .pick_ready_i     (pick_ready),
      .pick_desc_o      (pick_desc),
      .pick_ctx_o       (pick_ctx),
      .disp_valid_i     (disp_valid),
      .disp_status_i    (disp_status),
      .disp_cause_i     ({(ARRAYS * `RDS_CAUSE_W) {1'b0}}),
      .disp_band_i      (disp_band),
      .start_valid_i    (start_valid),
      .start_queue_i    (start_queue),
      .start_seq_i      (start_seq),
      .waiting_i        (waiting),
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
      .trap_irq_i       ({QUEUES{1'b0}}),
      .trap_info_i      ({(QUEUES * `RDS_AXIL_DATA_W) {1'b0}}),
      .trap_pos_i       ({(QUEUES * `RDS_AXIL_DATA_W) {1'b0}}),
      .trap_score_i     ({(QUEUES * `RDS_AXIL_DATA_W) {1'b0}}),
      .stat_traps_i     ({`RDS_AXIL_DATA_W{1'b0}}),
      .queue_busy_o     (queue_busy),
      .record_wait_o    (record_wait),
      .release_o        (queue_release),
      .clear_o          (queue_clear),
      .cpl_base_o       (unused_cpl_base),
      .cpl_size_o       (unused_cpl_size),
      .cpl_prod_o       (cpl_prod),
      .squash_o         (squash),
      .squash_seq_o     (squash_seq),
      .feed_squash_o    (unused_feed_squash),
      .feed_squash_seq_o(unused_feed_squash_seq),
      .part_next_o      (part_next),
      .part_pick_o      (part_pick),
      .part_feed_o      (part_feed),
      .array_idle_i     (array_idle),
      .busy_cycle_i     ({ARRAYS{1'b0}}),
      .cells_valid_i    ({ARRAYS{1'b0}}),
      .cells_i          ({(ARRAYS * `RDS_SCORE_W) {1'b0}})
  );

  // Trap unit, fed by traps of running jobs and failed completion records
  // Without traps its halts stay low and it is left out.
  if (TRAPS) begin : g_trap
    rds_trap u_trap (
        .clk              (clk),
        .rst_n            (rst_n),
        .disp_valid_i     ({ARRAYS{1'b0}}),
        .disp_queue_i     ({(ARRAYS * QW) {1'b0}}),
        .disp_seq_i       ({(ARRAYS * IDX_W) {1'b0}}),
        .disp_index_i     ({(ARRAYS * IDX_W) {1'b0}}),
        .disp_cause_i     ({(ARRAYS * `RDS_CAUSE_W) {1'b0}}),
        .commit_valid_i   (commit_valid),
        .commit_queue_i   (commit_queue),
        .commit_seq_i     (commit_seq),
        .commit_index_i   (commit_index),
        .commit_cause_i   ({(2 * ARRAYS) {`RDS_CAUSE_WINDOW}}),
        .commit_last_ok_i ({(2 * ARRAYS) {1'b0}}),
        .commit_last_d_i  ({(2 * ARRAYS * `RDS_DIAG_W) {1'b0}}),
        .commit_score_i   ({(2 * ARRAYS * `RDS_SCORE_W) {1'b0}}),
        .done_valid_i     (done_valid),
        .done_queue_i     (done_queue),
        .done_seq_i       (done_seq),
        .done_err_i       (done_err),
        .done_cause_i     (`RDS_CAUSE_AXI_WRITE),
        .done_last_ok_i   (1'b0),
        .done_last_d_i    ({`RDS_DIAG_W{1'b0}}),
        .done_score_i     ({`RDS_SCORE_W{1'b0}}),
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
        .irq_o            (unused_trap_irq),
        .trap_info_o      (unused_trap_info),
        .trap_pos_o       (unused_trap_pos),
        .trap_score_o     (unused_trap_score),
        .stat_traps_o     (unused_stat_traps)
    );
  end else begin : g_no_trap
    assign halt = '0;
    assign halt_index = '0;
    assign halt_seq = '0;
    assign halting = '0;
    assign halting_pick = '0;
    assign halting_drop = '0;
    assign halting_squash = '0;
    assign halting_start = '0;
    assign halting_feed = '0;
    assign halted = '0;
    assign halt_squash_seq = '0;
  end

  // PENDING of PART_STATUS, the one internal signal the proof reads
  wire  pending = u_qmgr.u_reconf.pending_o;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (SCRIPT && started) assume (rst_n);
  end

  // Partition table: leader and band width of the group of each array
  function automatic logic [1:0] group_leader(input logic [PART_W-1:0] part, input int array);
    logic [1:0] leader;
    leader = 2'(array);
    if (part[`RDS_PART_JOINALL] || ((array < 2) && part[`RDS_PART_JOIN01])) leader = 2'd0;
    else if ((array >= 2) && part[`RDS_PART_JOIN23]) leader = 2'd2;
    return leader;
  endfunction

  function automatic logic [1:0] group_band(input logic [PART_W-1:0] part, input int array);
    logic [1:0] band;
    band = `RDS_BAND_64;
    if (part[`RDS_PART_JOINALL]) band = `RDS_BAND_256;
    else if ((array < 2) ? part[`RDS_PART_JOIN01] : part[`RDS_PART_JOIN23]) band = `RDS_BAND_128;
    return band;
  endfunction

  function automatic logic [ARRAYS-1:0] group_arrays(input logic [PART_W-1:0] part,
                                                     input int array);
    logic [ARRAYS-1:0] members;
    for (int b = 0; b < ARRAYS; b++) members[b] = (group_leader(part, b) == 2'(array));
    return members;
  endfunction

  // A queue squashes a job from its squash sequence number on
  function automatic logic covers(input logic [QW-1:0] queue, input logic [IDX_W-1:0] seq);
    logic [IDX_W-1:0] gap;
    gap = seq - squash_seq[queue*IDX_W+:IDX_W];
    return squash[queue] && !gap[IDX_W-1];
  endfunction

  // Register writes: block enable, PARTITION, the rings and enables of
  // queues 0 and 1 and, when chosen, STEER and the commands RESUME and SKIP
  wire [`RDS_AXIL_ADDR_W-1:0] queue_base =
      `RDS_REG_QUEUE + (write_queue ? `RDS_REG_QUEUE_STRIDE : 16'd0);

  always_comb begin
    case (write_register)
      3'd0: write_addr = `RDS_REG_CTRL;
      3'd1: write_addr = `RDS_REG_PARTITION;
      3'd2: write_addr = queue_base + 16'(`RDS_QREG_RING_SIZE);
      3'd3: write_addr = queue_base + 16'(`RDS_QREG_DESC_PROD);
      3'd4: write_addr = queue_base + 16'(`RDS_QREG_CPL_CONS);
      3'd6: write_addr = queue_base + 16'(STEER ? `RDS_QREG_STEER : `RDS_QREG_CTRL);
      default: write_addr = queue_base + 16'(`RDS_QREG_CTRL);
    endcase
  end

  always_comb begin
    if (started && write_valid && (write_register >= 3'd5) && !(STEER && (write_register == 3'd6))) begin
      assume (TRAPS ? !write_data[`RDS_QCTRL_RESET] : (write_data[3:1] == 3'd0));
    end
  end

  // Scripted run, when chosen
  // Queue 0 gets up to three descriptors and is enabled, then the block,
  // then queue 1. Later writes are PARTITION, and DESC_PROD and CPL_CONS
  // below 4.
  // With steering and traps, STEER and the commands RESUME and SKIP with
  // ENABLE kept may follow as well.
  // The rings keep one entry, so each queue has at most one job in flight
  // until CPL_CONS moves. The leaders take, answer and start at once, and
  // every pass runs PASS_CYCLES cycles.
  logic [3:0] script_step;

  always_ff @(posedge clk) begin
    if (!rst_n) script_step <= 4'd0;
    else if (script_step != 4'd15) script_step <= script_step + 4'd1;
  end

  always_comb begin
    if (SCRIPT && started) begin
      assume (take_ready == '1);
      assume (answer_go == '1);
      assume (start_go == '1);
      assume (end_go == '0);
    end
    if (SCRIPT && started && rst_n) begin
      case (script_step)
        4'd0: assume (write_valid && (write_register == 3'd3) && !write_queue &&
                      (write_data[15:2] == 14'd0) && (write_data[1:0] != 2'd0));
        4'd2: assume (write_valid && (write_register == 3'd5) && !write_queue &&
                      (write_data[0] == 1'b1));
        4'd4: assume (write_valid && (write_register == 3'd0) && (write_data[0] == 1'b1));
        4'd6: assume (write_valid && (write_register == 3'd3) && write_queue &&
                      (write_data[15:2] == 14'd0));
        4'd8: assume (write_valid && (write_register == 3'd5) && write_queue &&
                      (write_data[0] == 1'b1));
        4'd1, 4'd3, 4'd5, 4'd7, 4'd9: assume (!write_valid);
        default:
        if (write_valid) begin
          assume ((write_register == 3'd1) || (write_register == 3'd3) || (write_register == 3'd4) ||
                  (STEER && (write_register == 3'd6)) ||
                  (TRAPS && (write_register == 3'd5) && write_data[0]));
          assume ((write_register == 3'd1) || (write_register >= 3'd5) ||
                  (write_data[15:2] == 14'd0));
        end
      endcase
    end
  end

  // Descriptor reads return in order, four beats each, from the cycle after
  // the request
  logic [3:0] reads_open;
  logic [1:0] beat;
  wire req_take = req_valid;
  wire rsp_take = rsp_valid && rsp_ready;

  assign rsp_valid = (reads_open != 4'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 4'd0;
      beat <= 2'd0;
    end else begin
      reads_open <= reads_open + 4'(req_take) - 4'(rsp_take && (beat == 2'd3));
      if (rsp_take) beat <= beat + 2'd1;
    end
  end

  // Group leader model
  // Each leader takes one offered job at a time, answers its dispatch from the
  // band width of its group in the partition that picks, holds a dispatched
  // job in one slot and runs one job at a time, as the feeders do. A job runs
  // only on the partition in force for its feeder, with the band width of its
  // group. A squash seen in a cycle stops a job in the slot from starting from
  // the next one, and aborts a running job. Jobs leave through the done port.
  logic [ARRAYS-1:0] disp_reg;
  logic [QW-1:0] disp_queue_reg[ARRAYS];
  logic [IDX_W-1:0] disp_seq_reg[ARRAYS];
  logic [IDX_W-1:0] disp_index_reg[ARRAYS];
  logic [1:0] disp_band_reg[ARRAYS];
  logic [ARRAYS-1:0] slot_reg;
  logic [ARRAYS-1:0] slot_squash_reg;
  logic [QW-1:0] slot_queue_reg[ARRAYS];
  logic [IDX_W-1:0] slot_seq_reg[ARRAYS];
  logic [IDX_W-1:0] slot_index_reg[ARRAYS];
  logic [1:0] slot_band_reg[ARRAYS];
  logic [ARRAYS-1:0] run_reg;
  logic [ARRAYS-1:0] run_squash_reg;
  logic [QW-1:0] run_queue_reg[ARRAYS];
  logic [IDX_W-1:0] run_seq_reg[ARRAYS];
  logic [IDX_W-1:0] run_index_reg[ARRAYS];
  logic [ARRAYS-1:0] run_arrays_reg[ARRAYS];
  logic [AGE_W-1:0] run_age_reg[ARRAYS];
  logic [SOURCES-1:0] leave_reg;
  logic [QW-1:0] leave_queue_reg[SOURCES];
  logic [IDX_W-1:0] leave_seq_reg[SOURCES];
  logic [IDX_W-1:0] leave_index_reg[SOURCES];
  logic [SOURCES-1:0] leave_trap_reg;
  logic [SOURCES-1:0] leave_screened_reg;
  logic [SOURCES-1:0] leave_filtered_reg;
  logic [ARRAYS-1:0] run_screened_reg;
  logic [ARRAYS-1:0] start_reg;
  logic [QW-1:0] start_queue_reg[ARRAYS];
  logic [IDX_W-1:0] start_seq_reg[ARRAYS];

  logic [ARRAYS-1:0] take;
  wire [QW-1:0] pick_queue = QW'(pick_ctx[`RDS_CTX_QUEUE]);
  wire [IDX_W-1:0] pick_seq = IDX_W'(pick_ctx[`RDS_CTX_SEQ]);
  wire [IDX_W-1:0] pick_index = IDX_W'(pick_ctx[`RDS_CTX_DIDX]);
  logic [ARRAYS-1:0] trap;
  logic [ARRAYS-1:0] answer;
  logic [ARRAYS-1:0] park;
  logic [ARRAYS-1:0] fits;
  logic [ARRAYS-1:0] leads;
  logic [ARRAYS-1:0] start;
  logic [ARRAYS-1:0] filter;
  logic [ARRAYS-1:0] cut;
  logic [ARRAYS-1:0] finish;
  logic [SOURCES-1:0] serve;

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      automatic logic [PART_W-1:0] feed = part_feed[a*PART_W+:PART_W];
      pick_ready[a] = take_ready[a] && !disp_reg[a] && !slot_reg[a];
      take[a] = pick_valid[a] && pick_ready[a];
      answer[a] = disp_reg[a] && answer_go[a];
      park[a] = disp_band_reg[a] != group_band(part_pick, a);
      disp_valid[a] = answer[a];
      disp_status[a*`RDS_DISP_W+:`RDS_DISP_W] = park[a] ? `RDS_DISP_PARKED : `RDS_DISP_DISPATCHED;
      disp_band[a*2+:2] = disp_band_reg[a];
      leads[a] = group_leader(feed, a) == 2'(a);
      fits[a] = leads[a] && (slot_band_reg[a] == group_band(feed, a));
      start[a] = slot_reg[a] && !slot_squash_reg[a] && fits[a] && !run_reg[a] && start_go[a];

      // A filtered job starts and completes at once, behind the job before it
      filter[a] = start[a] && filter_go[a] && !leave_reg[a];
      cut[a] = slot_reg[a] && slot_squash_reg[a] && !leave_reg[ARRAYS+a];
      trap[a] = TRAPS && trap_go[a] && !run_squash_reg[a];
      finish[a] = run_reg[a] && !leave_reg[a] &&
          (end_go[a] || trap[a] || run_squash_reg[a] ||
           (run_age_reg[a] >= AGE_W'(PASS_CYCLES - 1)));

      // A pass that ends on a trap commits it as its result is taken
      commit_valid[2*a] = finish[a] && trap[a];
      commit_valid[2*a+1] = 1'b0;
      commit_queue[2*a*QW+:2*QW] = {QW'(0), run_queue_reg[a]};
      commit_seq[2*a*IDX_W+:2*IDX_W] = {IDX_W'(0), run_seq_reg[a]};
      commit_index[2*a*IDX_W+:2*IDX_W] = {IDX_W'(0), run_index_reg[a]};
      waiting[a] = slot_reg[a] && !slot_squash_reg[a] && fits[a];
      start_valid[a] = start_reg[a];
      start_queue[a*QW+:QW] = start_queue_reg[a];
      start_seq[a*IDX_W+:IDX_W] = start_seq_reg[a];
    end

    // A group's arrays stay busy while its job runs
    array_idle = {ARRAYS{1'b1}};
    for (int a = 0; a < ARRAYS; a++) begin
      if (run_reg[a]) array_idle = array_idle & ~run_arrays_reg[a];
    end

    // One job leaves through the done port each cycle, ended passes first
    // A completion record of a pass may fail to write
    serve = '0;
    done_valid = 1'b0;
    done_queue = '0;
    done_seq = '0;
    done_index = '0;
    done_trap = 1'b0;
    done_err = 1'b0;
    done_screened = 1'b0;
    done_filtered = 1'b0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (leave_reg[s]) begin
        serve = SOURCES'(1) << s;
        done_valid = 1'b1;
        done_queue = leave_queue_reg[s];
        done_seq = leave_seq_reg[s];
        done_index = leave_index_reg[s];
        done_trap = leave_trap_reg[s];
        done_screened = leave_screened_reg[s];
        done_filtered = leave_filtered_reg[s];
        done_err = TRAPS && record_fail && (s < ARRAYS);
      end
    end
  end

  // Descriptors carry a legal band width, as an illegal one traps
  always_comb begin
    if (started && rst_n && (pick_valid != '0)) assume (pick_desc[`RDS_DESC_BAND] != 2'd3);
  end

  // Every pass ends in time, also when the done port is busy
  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      if (started && rst_n && run_reg[a]) assume (run_age_reg[a] < AGE_W'(PASS_CYCLES));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disp_reg  <= '0;
      slot_reg  <= '0;
      run_reg   <= '0;
      leave_reg <= '0;
      start_reg <= '0;
    end else begin
      leave_reg <= leave_reg & ~serve;
      start_reg <= start;
      for (int a = 0; a < ARRAYS; a++) begin
        automatic logic [PART_W-1:0] feed = part_feed[a*PART_W+:PART_W];

        // Take an offered job
        if (take[a]) begin
          disp_reg[a] <= 1'b1;
          disp_queue_reg[a] <= pick_queue;
          disp_seq_reg[a] <= pick_seq;
          disp_index_reg[a] <= pick_index;
          disp_band_reg[a] <= pick_desc[`RDS_DESC_BAND];
        end

        // Answer its dispatch, into the slot or back to its queue
        if (answer[a]) begin
          disp_reg[a] <= 1'b0;
          if (!park[a]) begin
            slot_reg[a] <= 1'b1;
            slot_queue_reg[a] <= disp_queue_reg[a];
            slot_seq_reg[a] <= disp_seq_reg[a];
            slot_index_reg[a] <= disp_index_reg[a];
            slot_band_reg[a] <= disp_band_reg[a];
          end
        end
        slot_squash_reg[a] <= slot_reg[a] && covers(slot_queue_reg[a], slot_seq_reg[a]);

        // Start the slot's job, or drop it once squashed
        if (filter[a]) begin
          slot_reg[a] <= 1'b0;
          leave_reg[a] <= 1'b1;
          leave_queue_reg[a] <= slot_queue_reg[a];
          leave_seq_reg[a] <= slot_seq_reg[a];
          leave_index_reg[a] <= slot_index_reg[a];
          leave_trap_reg[a] <= 1'b0;
          leave_screened_reg[a] <= 1'b1;
          leave_filtered_reg[a] <= 1'b1;
          start_queue_reg[a] <= slot_queue_reg[a];
          start_seq_reg[a] <= slot_seq_reg[a];
        end else if (start[a]) begin
          slot_reg[a] <= 1'b0;
          run_reg[a] <= 1'b1;
          run_queue_reg[a] <= slot_queue_reg[a];
          run_seq_reg[a] <= slot_seq_reg[a];
          run_index_reg[a] <= slot_index_reg[a];
          run_arrays_reg[a] <= group_arrays(feed, a);
          run_age_reg[a] <= '0;
          run_screened_reg[a] <= screen_go[a];
          start_queue_reg[a] <= slot_queue_reg[a];
          start_seq_reg[a] <= slot_seq_reg[a];
        end else if (cut[a]) begin
          slot_reg[a] <= 1'b0;
          leave_reg[ARRAYS+a] <= 1'b1;
          leave_queue_reg[ARRAYS+a] <= slot_queue_reg[a];
          leave_seq_reg[ARRAYS+a] <= slot_seq_reg[a];
          leave_index_reg[ARRAYS+a] <= slot_index_reg[a];
          leave_trap_reg[ARRAYS+a] <= 1'b0;
          leave_screened_reg[ARRAYS+a] <= 1'b0;
          leave_filtered_reg[ARRAYS+a] <= 1'b0;
        end

        // Run the pass and walk, aborted by a squash
        if (run_reg[a]) run_age_reg[a] <= run_age_reg[a] + AGE_W'(1);
        run_squash_reg[a] <= run_reg[a] && !finish[a] && covers(run_queue_reg[a], run_seq_reg[a]);
        if (finish[a]) begin
          run_reg[a] <= 1'b0;
          leave_reg[a] <= 1'b1;
          leave_queue_reg[a] <= run_queue_reg[a];
          leave_seq_reg[a] <= run_seq_reg[a];
          leave_index_reg[a] <= run_index_reg[a];
          leave_trap_reg[a] <= trap[a];
          leave_screened_reg[a] <= run_screened_reg[a];
          leave_filtered_reg[a] <= 1'b0;
        end
      end
    end
  end

  // One job chosen freely at the start and then held
  logic [QW-1:0] watched_queue;
  logic [IDX_W-1:0] watched_seq;

  always_ff @(posedge clk) begin
    watched_queue <= watched_queue;
    watched_seq   <= watched_seq;
  end

  // A scripted run watches one of the first four jobs of its queue
  always_comb begin
    if (SCRIPT) assume (watched_seq[IDX_W-1:2] == '0);
  end

  function automatic logic is_watched(input logic [QW-1:0] queue, input logic [IDX_W-1:0] seq);
    return (queue == watched_queue) && (seq == watched_seq);
  endfunction

  function automatic logic [2:0] count(input logic [ARRAYS-1:0] bits);
    logic [2:0] total;
    total = 3'd0;
    for (int a = 0; a < ARRAYS; a++) total = total + 3'(bits[a]);
    return total;
  endfunction

  // Copies of the watched job held by the leaders, from the offer taken to
  // the done port or the answer that parks it
  logic [3:0] copies;
  logic [ARRAYS-1:0] watched_take;
  logic [ARRAYS-1:0] watched_park;
  logic watched_done;
  logic watched_start;

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      watched_take[a] = take[a] && is_watched(pick_queue, pick_seq);
      watched_park[a] = answer[a] && park[a] && is_watched(disp_queue_reg[a], disp_seq_reg[a]);
    end
    watched_done  = done_valid && is_watched(done_queue, done_seq);
    watched_start = 1'b0;
    for (int a = 0; a < ARRAYS; a++) begin
      if (start[a] && is_watched(slot_queue_reg[a], slot_seq_reg[a])) watched_start = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copies <= '0;
    end else begin
      copies <= copies + 4'(count(watched_take)) - 4'(count(watched_park)) - 4'(watched_done);
    end
  end

  // Follow the watched job between its offers
  // A start counts until the next offer, and a squash that covers the job
  // since that offer allows it to be offered again.
  logic squash_since_take;
  logic started_since_take;
  logic back_due;
  logic squashed_held;
  logic parked_once;

  wire watched_covered = covers(watched_queue, watched_seq);

  // Offer of a job of the watched queue that no squash covers
  wire queue_take = (take != '0) && (pick_queue == watched_queue) && !covers(pick_queue, pick_seq);
  wire [IDX_W-1:0] next_gap = watched_seq - pick_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      squash_since_take <= 1'b0;
      started_since_take <= 1'b0;
      back_due <= 1'b0;
      squashed_held <= 1'b0;
      parked_once <= 1'b0;
    end else begin
      if (|watched_take) begin
        squash_since_take  <= 1'b0;
        started_since_take <= 1'b0;
      end else begin
        if (watched_covered) squash_since_take <= 1'b1;
        if (watched_start) started_since_take <= 1'b1;
      end
      if ((|watched_park) || watched_covered) back_due <= 1'b1;
      else if (queue_take) back_due <= 1'b0;
      if (watched_covered && (copies != 4'd0)) squashed_held <= 1'b1;
      if (|watched_park) parked_once <= 1'b1;
    end
  end

  // Partition in force and arrays the pending change affects
  logic [PART_W-1:0] part_current;

  always_ff @(posedge clk) begin
    if (!rst_n) part_current <= `RDS_PART_4X64;
    else part_current <= part_next;
  end

  logic [ARRAYS-1:0] affected;
  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      affected[a] = pending && ((group_leader(part_current, a) != group_leader(part_pick, a)) ||
                                (group_band(part_current, a) != group_band(part_pick, a)));
    end
  end

  // Drain: every affected array idle with no job waiting for the old partition
  wire drained = pending && (((~array_idle | waiting) & affected) == '0);

  // Cycles since PENDING was set, and since the drain ended
  logic [AGE_W-1:0] pending_cycles;
  logic [AGE_W-1:0] drained_cycles;
  logic pending_past;
  logic pass_in_drain;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) pass_in_drain <= 1'b0;
    else if ((~array_idle & affected) != '0) pass_in_drain <= 1'b1;
    if (!rst_n || !pending) pending_cycles <= '0;
    else if (pending_cycles != '1) pending_cycles <= pending_cycles + 1'b1;
    if (!rst_n || !drained) drained_cycles <= '0;
    else if (drained_cycles != '1) drained_cycles <= drained_cycles + 1'b1;
    pending_past <= rst_n && pending;
  end

  // A halt of either queue has been seen
  logic halt_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) halt_seen <= 1'b0;
    else if (halt != '0) halt_seen <= 1'b1;
  end

  // Affected arrays found drained for two cycles in a row from the third
  // cycle of PENDING, and the drain end seen twice, as the checkers note them
  wire [ARRAYS-1:0] busy = ~array_idle | waiting;
  logic [ARRAYS-1:0] quiet_reg;
  logic [ARRAYS-1:0] drained_seen;
  logic drain_before;
  logic drain_seen;

  always_ff @(posedge clk) begin
    quiet_reg <= ~busy;
    drain_before <= rst_n && drained;
    if (!rst_n || !pending) begin
      drained_seen <= '0;
      drain_seen   <= 1'b0;
    end else begin
      if (pending_cycles >= AGE_W'(2)) begin
        drained_seen <= drained_seen | (affected & ~busy & quiet_reg);
      end
      if (drained && drain_before) drain_seen <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      if (CHECK_DISPATCH) begin
        // No job is duplicated: a job is offered only when no leader holds it
        if (|watched_take) assert (copies == 4'd0);
        assert (count(watched_take) <= 3'd1);

        // A job that started is not offered again unless a squash covered it
        // since
        if (|watched_take) assert (!started_since_take || squash_since_take);

        // No job is lost: after a squash or a park of the job, the next offer
        // of its queue is at or before it
        if (back_due && queue_take) assert (!next_gap[IDX_W-1]);
      end

      // The drain ends in time and, once it has, PENDING clears in time
      if (CHECK_DRAIN && pending && !drained) assert (pending_cycles < AGE_W'(DRAIN_END));
      if (CHECK_SWITCH && pending) assert (drained_cycles < AGE_W'(SWITCH_WAIT));

      // No job starts on an affected array found drained, and once the drain
      // end is seen no affected array is busy again until the switch
      if (CHECK_RETURN && pending) begin
        assert ((start & drained_seen) == '0);
        if (drain_seen) assert ((busy & affected) == '0);
      end
    end
  end

  // A filtered record made visible adds one to STAT_FILTERED, two cycles on
  // It is visible when its OKAY completion arrives in its turn and no squash
  // covers it, and the marks and the counter each take a cycle.
  wire filtered_shown = done_valid && done_filtered && !done_err && !covers(done_queue, done_seq) &&
      (done_seq == cpl_prod[done_queue*IDX_W+:IDX_W]);
  logic [1:0] filtered_shown_past;
  logic [31:0] stat_filtered_past;
  logic [1:0] stat_valid_past;
  logic filtered_visible_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filtered_shown_past <= '0;
      stat_valid_past <= '0;
      filtered_visible_seen <= 1'b0;
    end else begin
      filtered_shown_past <= {filtered_shown_past[0], filtered_shown};
      stat_valid_past <= {stat_valid_past[0], 1'b1};
      if (filtered_shown) filtered_visible_seen <= 1'b1;
    end
    stat_filtered_past <= u_qmgr.u_regs.stat_filtered_reg;
  end

  always_comb begin
    if (CHECK_STATS && started && rst_n && (stat_valid_past == 2'b11)) begin
      assert (u_qmgr.u_regs.stat_filtered_reg ==
              stat_filtered_past + 32'(filtered_shown_past[1]));
    end
  end

  // A halt that meets the count-out of a squash-back still sets the fetch
  // pointer, although the count-out rolls it back in the same cycle
  logic [QUEUES-1:0] back_out;
  logic [QUEUES-1:0] back_out_reg;
  logic [QUEUES*IDX_W-1:0] halt_seq_reg;
  logic [QUEUES*IDX_W-1:0] fetch_seq_now;
  for (genvar h = 0; h < QUEUES; h++) begin : g_halt_fetch
    assign back_out[h] = u_qmgr.g_queue[h].u_queue.back_reg &&
        (u_qmgr.g_queue[h].u_queue.back_count_next == '0);
    assign fetch_seq_now[h*IDX_W+:IDX_W] = u_qmgr.g_queue[h].u_queue.fetch_seq_reg;
  end

  always_ff @(posedge clk) begin
    back_out_reg <= rst_n ? (back_out & halt) : '0;
    halt_seq_reg <= halt_seq;
  end

  always_comb begin
    if (TRAPS && started && rst_n) begin
      for (int h = 0; h < QUEUES; h++) begin
        if (back_out_reg[h]) assert (fetch_seq_now[h*IDX_W+:IDX_W] == halt_seq_reg[h*IDX_W+:IDX_W]);
      end
    end
  end

  // Cases the properties guard
  always_comb begin
    if (started && rst_n) begin
      cover (pending && watched_covered && (copies != 4'd0));
      cover (squashed_held && (|watched_take));
      cover (parked_once && (|watched_take));
      cover (pending && ((~array_idle & affected) != '0));
      cover (pending_past && !pending);
      cover (pending_past && !pending && pass_in_drain);
      cover (filtered_shown);
      cover (filtered_visible_seen && (u_qmgr.u_regs.stat_filtered_reg != '0) && pending);
      if (TRAPS) begin
        cover (pending && (halt != '0));
        cover (halt_seen && back_due && queue_take);
        cover ((back_out & halt) != '0);
      end
      if (STEER) cover (pending && (u_qmgr.u_reconf.steer_pending_o != '0));
    end
  end

endmodule
