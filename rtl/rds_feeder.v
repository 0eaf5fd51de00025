// Sequence feeder

`include "rds_defs.vh"

module rds_feeder #(
    parameter ARRAY = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`RDS_PART_W-1:0] part_i,
    input wire [`RDS_PART_W-1:0] part_pick_i,

    // Squashes of the queues
    input wire [           `RDS_NUM_QUEUES-1:0] squash_i,
    input wire [`RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,

    // Pick and dispatch
    input  wire                    pick_valid_i,
    output wire                    pick_ready_o,
    input  wire [ `RDS_DESC_W-1:0] pick_desc_i,
    input  wire [  `RDS_CTX_W-1:0] pick_ctx_i,
    output wire                    disp_valid_o,
    output wire [ `RDS_DISP_W-1:0] disp_status_o,
    output wire [`RDS_CAUSE_W-1:0] disp_cause_o,
    output wire [             1:0] disp_band_o,

    // Dispatch fault, to the trap unit
    output wire                    fault_valid_o,
    output wire [`RDS_QUEUE_W-1:0] fault_queue_o,
    output wire [  `RDS_IDX_W-1:0] fault_seq_o,
    output wire [  `RDS_IDX_W-1:0] fault_index_o,
    output wire [`RDS_CAUSE_W-1:0] fault_cause_o,

    // Parameter set
    output wire                       acq_valid_o,
    output wire [     `RDS_SET_W-1:0] acq_set_o,
    input  wire                       acq_grant_i,
    input  wire                       acq_unpub_i,
    input  wire [   4*`RDS_GAP_W-1:0] acq_gaps_i,
    output wire                       rd_en_o,
    output wire [     `RDS_SET_W-1:0] rd_set_o,
    output wire [     `RDS_SYM_W-1:0] rd_sym_o,
    input  wire [`RDS_PROF_ROW_W-1:0] rd_row_i,

    // Sequence reads, one requester a job slot
    output wire [                  1:0] req_valid_o,
    input  wire [                  1:0] req_ready_i,
    output wire [2*`RDS_AXI_ADDR_W-1:0] req_addr_o,
    output wire [             2*16-1:0] req_len_o,
    input  wire [                  1:0] rsp_valid_i,
    output wire [                  1:0] rsp_ready_o,
    input  wire [2*`RDS_AXI_DATA_W-1:0] rsp_data_i,
    input  wire [                  1:0] rsp_err_i,
    input  wire [                  1:0] rsp_last_i,

    // Screening reads
    output wire                       screen_req_valid_o,
    input  wire                       screen_req_ready_i,
    output wire [`RDS_AXI_ADDR_W-1:0] screen_req_addr_o,
    output wire [               15:0] screen_req_len_o,
    input  wire                       screen_rsp_valid_i,
    output wire                       screen_rsp_ready_o,
    input  wire [`RDS_AXI_DATA_W-1:0] screen_rsp_data_i,
    input  wire                       screen_rsp_err_i,
    input  wire                       screen_rsp_last_i,

    // Core job and streams
    output wire                       job_valid_o,
    input  wire                       job_ready_i,
    output wire [     `RDS_JOB_W-1:0] job_o,
    output wire                       q_valid_o,
    input  wire                       q_ready_i,
    output wire [     `RDS_SYM_W-1:0] q_sym_o,
    output wire [`RDS_PROF_ROW_W-1:0] q_prow_o,
    output wire                       q_bad_o,
    output wire                       t_valid_o,
    input  wire                       t_ready_i,
    output wire [     `RDS_SYM_W-1:0] t_sym_o,
    output wire                       t_bad_o,
    output wire                       abort_o,
    input  wire                       flush_i,
    input  wire                       res_valid_i,
    output wire                       res_ready_o,
    input  wire [     `RDS_RES_W-1:0] res_i,

    // Completion
    output wire                  cmp_valid_o,
    input  wire                  cmp_ready_i,
    output wire [`RDS_RES_W-1:0] cmp_res_o,
    output wire [`RDS_CTX_W-1:0] cmp_ctx_o,

    // Job starts and trap commits, to the queues
    output wire                    start_valid_o,
    output wire [`RDS_QUEUE_W-1:0] start_queue_o,
    output wire [  `RDS_IDX_W-1:0] start_seq_o,
    output wire                    commit_valid_o,
    output wire [`RDS_QUEUE_W-1:0] commit_queue_o,
    output wire [  `RDS_IDX_W-1:0] commit_seq_o,
    output wire [  `RDS_IDX_W-1:0] commit_index_o,
    output wire [`RDS_CAUSE_W-1:0] commit_cause_o,
    output wire                    commit_last_ok_o,
    output wire [ `RDS_DIAG_W-1:0] commit_last_d_o,
    output wire [`RDS_SCORE_W-1:0] commit_score_o,

    // A job validated for the partition in force still waits to start
    output wire waiting_o
);

  localparam BEAT_ADDR_W = `RDS_AXI_ADDR_W - 4;
  localparam BEATS_W = 11;
  // Job numbers must outlast every job a feeder holds at once, so they cover
  // the slots, the started jobs and the jobs in the verdict list
  localparam IDS = 32;
  localparam ID_W = 5;

  // Band width of the group that contains this array
  function [1:0] band_of;
    input [`RDS_PART_W-1:0] part;
    begin
      band_of = `RDS_BAND_64;
      if (part[`RDS_PART_JOINALL]) begin
        band_of = `RDS_BAND_256;
      end else if (ARRAY < 2 && part[`RDS_PART_JOIN01]) begin
        band_of = `RDS_BAND_128;
      end else if (ARRAY >= 2 && part[`RDS_PART_JOIN23]) begin
        band_of = `RDS_BAND_128;
      end
    end
  endfunction

  // Jobs start on the partition in force and are validated for the one that picks
  wire [1:0] group_band = band_of(part_i);
  wire [1:0] pick_band = band_of(part_pick_i);
  wire lead = (ARRAY == 0) || (ARRAY == 2 && !part_i[`RDS_PART_JOINALL]) ||
      (ARRAY == 1 && !part_i[`RDS_PART_JOIN01] && !part_i[`RDS_PART_JOINALL]) ||
      (ARRAY == 3 && !part_i[`RDS_PART_JOIN23] && !part_i[`RDS_PART_JOINALL]);

  // Dispatch to slots
  wire slot_free;
  wire trap_valid;
  wire [`RDS_CTX_W-1:0] trap_ctx;
  wire trap_take;
  wire load;
  wire load_slot;
  wire [`RDS_JOB_W-1:0] load_job;
  wire [`RDS_CTX_W-1:0] load_ctx;
  wire load_alpha;
  wire [BEAT_ADDR_W-1:0] q_load_beat_addr;
  wire [BEATS_W-1:0] q_load_beats;
  wire [3:0] q_load_lane;
  wire [1:0] q_load_sub;
  wire [`RDS_COORD_W-1:0] q_load_inwin;
  wire [`RDS_COORD_W-1:0] q_load_len;
  wire [BEAT_ADDR_W-1:0] t_load_beat_addr;
  wire [BEATS_W-1:0] t_load_beats;
  wire [3:0] t_load_lane;
  wire [1:0] t_load_sub;
  wire [`RDS_COORD_W-1:0] t_load_inwin;
  wire [`RDS_COORD_W-1:0] t_load_len;
  wire load_screen;
  wire [`RDS_LIMIT_W-1:0] load_limit;
  wire load_query_long;
  wire load_at_once;
  wire check_fit;
  wire [1:0] check_band;
  wire slots_waiting;

  // Slots to streams and residue queues
  wire [1:0] cut;
  wire [2*ID_W-1:0] slot_ids;
  wire [2*`RDS_SET_W-1:0] slot_sets;
  wire [ID_W-1:0] id_new;
  wire id_start;
  wire [ID_W-1:0] id_start_id;
  wire [IDS-1:0] id_drop;
  wire [ID_W-1:0] head_id;
  wire [`RDS_CAUSE_W-1:0] head_cause;
  wire rows_ok;

  // Screening of the slot jobs
  // A job being screened keeps its residues in its slot's buffer, so a
  // filtered job leaves nothing in the residue queues to drop.
  wire older_slot;
  wire [1:0] hold;
  wire [1:0] screening;
  wire [1:0] filter;
  wire [1:0] screened;
  wire [1:0] incomplete;
  wire [2*`RDS_SCREEN_BOUND_W-1:0] bound;
  wire [1:0] q_primed;
  wire [1:0] t_primed;

  // Stream outputs
  wire q_sym_valid;
  wire [`RDS_SYM_W-1:0] q_sym;
  wire q_sym_bad;
  wire q_sym_window;
  wire q_sym_slot;
  wire q_done;
  wire q_done_slot;
  wire [1:0] q_idle;
  wire q_room;
  wire t_sym_valid;
  wire [`RDS_SYM_W-1:0] t_sym;
  wire t_sym_bad;
  wire t_sym_window;
  wire t_sym_slot;
  wire t_done;
  wire t_done_slot;
  wire [1:0] t_idle;
  wire t_room;

  // Stream reads
  wire q_req_valid;
  wire q_req_ready;
  wire [`RDS_AXI_ADDR_W-1:0] q_req_addr;
  wire [15:0] q_req_len;
  wire q_req_slot;
  wire q_rsp_valid;
  wire [`RDS_AXI_DATA_W-1:0] q_rsp_data;
  wire q_rsp_err;
  wire q_rsp_last;
  wire q_rsp_slot;
  wire t_req_valid;
  wire t_req_ready;
  wire [`RDS_AXI_ADDR_W-1:0] t_req_addr;
  wire [15:0] t_req_len;
  wire t_req_slot;
  wire t_rsp_valid;
  wire [`RDS_AXI_DATA_W-1:0] t_rsp_data;
  wire t_rsp_err;
  wire t_rsp_last;
  wire t_rsp_slot;

  rds_feeder_dispatch #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_dispatch (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_band_i       (pick_band),
      .pick_valid_i      (pick_valid_i),
      .pick_ready_o      (pick_ready_o),
      .pick_desc_i       (pick_desc_i),
      .pick_ctx_i        (pick_ctx_i),
      .disp_valid_o      (disp_valid_o),
      .disp_status_o     (disp_status_o),
      .disp_cause_o      (disp_cause_o),
      .disp_band_o       (disp_band_o),
      .fault_valid_o     (fault_valid_o),
      .fault_queue_o     (fault_queue_o),
      .fault_seq_o       (fault_seq_o),
      .fault_index_o     (fault_index_o),
      .fault_cause_o     (fault_cause_o),
      .acq_valid_o       (acq_valid_o),
      .acq_set_o         (acq_set_o),
      .acq_grant_i       (acq_grant_i),
      .acq_unpub_i       (acq_unpub_i),
      .acq_gaps_i        (acq_gaps_i),
      .slot_free_i       (slot_free),
      .trap_valid_o      (trap_valid),
      .trap_ctx_o        (trap_ctx),
      .trap_take_i       (trap_take),
      .load_o            (load),
      .load_job_o        (load_job),
      .load_ctx_o        (load_ctx),
      .load_alpha_o      (load_alpha),
      .q_load_beat_addr_o(q_load_beat_addr),
      .q_load_beats_o    (q_load_beats),
      .q_load_lane_o     (q_load_lane),
      .q_load_sub_o      (q_load_sub),
      .q_load_inwin_o    (q_load_inwin),
      .q_load_len_o      (q_load_len),
      .t_load_beat_addr_o(t_load_beat_addr),
      .t_load_beats_o    (t_load_beats),
      .t_load_lane_o     (t_load_lane),
      .t_load_sub_o      (t_load_sub),
      .t_load_inwin_o    (t_load_inwin),
      .t_load_len_o      (t_load_len),
      .load_screen_o     (load_screen),
      .load_limit_o      (load_limit),
      .load_query_long_o (load_query_long),
      .load_at_once_o    (load_at_once),
      .check_fit_o       (check_fit),
      .check_band_o      (check_band)
  );

  rds_feeder_slots #(
      .ID_W(ID_W),
      .IDS (IDS)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .part_i          (part_i),
      .lead_i          (lead),
      .group_band_i    (group_band),
      .squash_i        (squash_i),
      .squash_seq_i    (squash_seq_i),
      .slot_free_o     (slot_free),
      .load_i          (load),
      .load_job_i      (load_job),
      .load_ctx_i      (load_ctx),
      .load_slot_o     (load_slot),
      .trap_valid_i    (trap_valid),
      .trap_ctx_i      (trap_ctx),
      .trap_take_o     (trap_take),
      .job_valid_o     (job_valid_o),
      .job_ready_i     (job_ready_i),
      .job_o           (job_o),
      .abort_o         (abort_o),
      .res_valid_i     (res_valid_i),
      .res_ready_o     (res_ready_o),
      .res_i           (res_i),
      .flush_i         (flush_i),
      .q_done_i        (q_done),
      .q_done_slot_i   (q_done_slot),
      .t_done_i        (t_done),
      .t_done_slot_i   (t_done_slot),
      .q_idle_i        (q_idle),
      .t_idle_i        (t_idle),
      .cut_o           (cut),
      .older_slot_o    (older_slot),
      .hold_i          (hold),
      .screening_i     (screening),
      .filter_i        (filter),
      .screened_i      (screened),
      .incomplete_i    (incomplete),
      .bound_i         (bound),
      .slot_ids_o      (slot_ids),
      .slot_sets_o     (slot_sets),
      .id_new_o        (id_new),
      .id_start_o      (id_start),
      .id_start_id_o   (id_start_id),
      .id_drop_o       (id_drop),
      .head_id_o       (head_id),
      .head_cause_i    (head_cause),
      .rows_ok_o       (rows_ok),
      .cmp_valid_o     (cmp_valid_o),
      .cmp_ready_i     (cmp_ready_i),
      .cmp_res_o       (cmp_res_o),
      .cmp_ctx_o       (cmp_ctx_o),
      .start_valid_o   (start_valid_o),
      .start_queue_o   (start_queue_o),
      .start_seq_o     (start_seq_o),
      .commit_valid_o  (commit_valid_o),
      .commit_queue_o  (commit_queue_o),
      .commit_seq_o    (commit_seq_o),
      .commit_index_o  (commit_index_o),
      .commit_cause_o  (commit_cause_o),
      .commit_last_ok_o(commit_last_ok_o),
      .commit_last_d_o (commit_last_d_o),
      .commit_score_o  (commit_score_o),
      .waiting_o       (slots_waiting)
  );

  // Count a job in the check that was judged for the partition in force
  // The check judges its band again once the pick band moves, so no job is
  // validated for the old partition after the cycle of an accepted write. A
  // job validated by then is counted here or in its slot in every cycle until
  // it leaves, so the controller's two quiet cycles need cover no dispatch.
  wire check_waits = lead && check_fit && (check_band == group_band) && (check_band != pick_band);
  assign waiting_o = slots_waiting || check_waits;

  rds_feeder_screen #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_screen (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_i            (load),
      .load_slot_i       (load_slot),
      .load_screen_i     (load_screen),
      .load_limit_i      (load_limit),
      .load_query_long_i (load_query_long),
      .load_at_once_i    (load_at_once),
      .load_band_i       (load_job[`RDS_JOB_BAND]),
      .load_alpha_i      (load_alpha),
      .q_load_beat_addr_i(q_load_beat_addr),
      .q_load_beats_i    (q_load_beats),
      .q_load_lane_i     (q_load_lane),
      .q_load_sub_i      (q_load_sub),
      .q_load_inwin_i    (q_load_inwin),
      .q_load_len_i      (q_load_len),
      .t_load_beat_addr_i(t_load_beat_addr),
      .t_load_beats_i    (t_load_beats),
      .t_load_lane_i     (t_load_lane),
      .t_load_sub_i      (t_load_sub),
      .t_load_inwin_i    (t_load_inwin),
      .t_load_len_i      (t_load_len),
      .older_slot_i      (older_slot),
      .cut_i             (cut),
      .primed_i          (q_primed & t_primed),
      .hold_o            (hold),
      .screening_o       (screening),
      .filter_o          (filter),
      .screened_o        (screened),
      .incomplete_o      (incomplete),
      .bound_o           (bound),
      .req_valid_o       (screen_req_valid_o),
      .req_ready_i       (screen_req_ready_i),
      .req_addr_o        (screen_req_addr_o),
      .req_len_o         (screen_req_len_o),
      .rsp_valid_i       (screen_rsp_valid_i),
      .rsp_ready_o       (screen_rsp_ready_o),
      .rsp_data_i        (screen_rsp_data_i),
      .rsp_err_i         (screen_rsp_err_i),
      .rsp_last_i        (screen_rsp_last_i)
  );

  rds_feeder_residues #(
      .ID_W(ID_W),
      .IDS (IDS)
  ) u_residues (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_sym_valid_i (q_sym_valid),
      .q_sym_i       (q_sym),
      .q_sym_bad_i   (q_sym_bad),
      .q_sym_window_i(q_sym_window),
      .q_sym_slot_i  (q_sym_slot),
      .q_room_o      (q_room),
      .t_sym_valid_i (t_sym_valid),
      .t_sym_i       (t_sym),
      .t_sym_bad_i   (t_sym_bad),
      .t_sym_window_i(t_sym_window),
      .t_sym_slot_i  (t_sym_slot),
      .t_room_o      (t_room),
      .rows_ok_i     (rows_ok),
      .slot_sets_i   (slot_sets),
      .rd_en_o       (rd_en_o),
      .rd_set_o      (rd_set_o),
      .rd_sym_o      (rd_sym_o),
      .rd_row_i      (rd_row_i),
      .slot_ids_i    (slot_ids),
      .id_load_i     (load),
      .id_new_i      (id_new),
      .id_start_i    (id_start),
      .id_start_id_i (id_start_id),
      .id_drop_i     (id_drop),
      .head_id_i     (head_id),
      .head_cause_o  (head_cause),
      .q_valid_o     (q_valid_o),
      .q_ready_i     (q_ready_i),
      .q_sym_o       (q_sym_o),
      .q_prow_o      (q_prow_o),
      .q_bad_o       (q_bad_o),
      .t_valid_o     (t_valid_o),
      .t_ready_i     (t_ready_i),
      .t_sym_o       (t_sym_o),
      .t_bad_o       (t_bad_o)
  );

  // Put the reads of both streams of a slot on the requester of that slot
  // A requester returns in its request order, so the reads of the next job
  // never wait behind the stale reads of a job that ended early.
  wire [1:0] pick_target;
  wire [1:0] order_target;
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_reads
      wire q_want = q_req_valid && (q_req_slot == g[0]);
      wire t_want = t_req_valid && (t_req_slot == g[0]);
      wire take = (q_want || t_want) && req_ready_i[g];
      wire unused_order_valid;
      wire unused_order_full;
      wire [4:0] unused_order_count;

      // Alternate the streams, and hold a pick that waits
      reg target_first_reg;
      always @(posedge clk) begin
        if (!rst_n) target_first_reg <= 1'b0;
        else if (take) target_first_reg <= !pick_target[g];
        else if (q_want || t_want) target_first_reg <= pick_target[g];
      end
      assign pick_target[g] = t_want && (!q_want || target_first_reg);

      assign req_valid_o[g] = q_want || t_want;
      assign req_addr_o[g*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W] = pick_target[g] ? t_req_addr : q_req_addr;
      assign req_len_o[g*16+:16] = pick_target[g] ? t_req_len : q_req_len;

      // Stream of each read on the bus, in request order
      rds_fifo #(
          .WIDTH(1),
          .DEPTH(16)
      ) u_order (
          .clk        (clk),
          .rst_n      (rst_n),
          .push_i     (take),
          .push_data_i(pick_target[g]),
          .pop_i      (rsp_valid_i[g] && rsp_ready_o[g] && rsp_last_i[g]),
          .valid_o    (unused_order_valid),
          .head_o     (order_target[g]),
          .full_o     (unused_order_full),
          .count_o    (unused_order_count),
          .drop_i     (2'b00)
      );
    end
  endgenerate
  assign q_req_ready = req_ready_i[q_req_slot] && !pick_target[q_req_slot];
  assign t_req_ready = req_ready_i[t_req_slot] && pick_target[t_req_slot];

  // Pass each return to its stream, slot 0 first when both slots return to one stream
  wire [1:0] rsp_query = rsp_valid_i & ~order_target;
  wire [1:0] rsp_target = rsp_valid_i & order_target;
  assign rsp_ready_o[0] = rsp_valid_i[0];
  assign rsp_ready_o[1] = order_target[1] ? rsp_target[1] && !rsp_target[0] : rsp_query[1] && !rsp_query[0];
  assign q_rsp_valid = rsp_query != 2'b00;
  assign q_rsp_slot = !rsp_query[0];
  assign q_rsp_data = rsp_data_i[q_rsp_slot*`RDS_AXI_DATA_W+:`RDS_AXI_DATA_W];
  assign q_rsp_err = rsp_err_i[q_rsp_slot];
  assign q_rsp_last = rsp_last_i[q_rsp_slot];
  assign t_rsp_valid = rsp_target != 2'b00;
  assign t_rsp_slot = !rsp_target[0];
  assign t_rsp_data = rsp_data_i[t_rsp_slot*`RDS_AXI_DATA_W+:`RDS_AXI_DATA_W];
  assign t_rsp_err = rsp_err_i[t_rsp_slot];
  assign t_rsp_last = rsp_last_i[t_rsp_slot];

  // Query stream
  rds_feeder_stream #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_query (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_i          (load),
      .load_slot_i     (load_slot),
      .load_beat_addr_i(q_load_beat_addr),
      .load_beats_i    (q_load_beats),
      .load_lane_i     (q_load_lane),
      .load_sub_i      (q_load_sub),
      .load_inwin_i    (q_load_inwin),
      .load_len_i      (q_load_len),
      .load_alpha_i    (load_alpha),
      .req_valid_o     (q_req_valid),
      .req_ready_i     (q_req_ready),
      .req_addr_o      (q_req_addr),
      .req_len_o       (q_req_len),
      .req_slot_o      (q_req_slot),
      .rsp_valid_i     (q_rsp_valid),
      .rsp_data_i      (q_rsp_data),
      .rsp_err_i       (q_rsp_err),
      .rsp_last_i      (q_rsp_last),
      .rsp_slot_i      (q_rsp_slot),
      .cut_i           (cut),
      .idle_o          (q_idle),
      .primed_o        (q_primed),
      .room_i          (q_room && !hold[q_sym_slot]),
      .sym_valid_o     (q_sym_valid),
      .sym_o           (q_sym),
      .sym_bad_o       (q_sym_bad),
      .sym_window_o    (q_sym_window),
      .sym_slot_o      (q_sym_slot),
      .done_o          (q_done),
      .done_slot_o     (q_done_slot)
  );

  // Target stream
  rds_feeder_stream #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_target (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_i          (load),
      .load_slot_i     (load_slot),
      .load_beat_addr_i(t_load_beat_addr),
      .load_beats_i    (t_load_beats),
      .load_lane_i     (t_load_lane),
      .load_sub_i      (t_load_sub),
      .load_inwin_i    (t_load_inwin),
      .load_len_i      (t_load_len),
      .load_alpha_i    (load_alpha),
      .req_valid_o     (t_req_valid),
      .req_ready_i     (t_req_ready),
      .req_addr_o      (t_req_addr),
      .req_len_o       (t_req_len),
      .req_slot_o      (t_req_slot),
      .rsp_valid_i     (t_rsp_valid),
      .rsp_data_i      (t_rsp_data),
      .rsp_err_i       (t_rsp_err),
      .rsp_last_i      (t_rsp_last),
      .rsp_slot_i      (t_rsp_slot),
      .cut_i           (cut),
      .idle_o          (t_idle),
      .primed_o        (t_primed),
      .room_i          (t_room && !hold[t_sym_slot]),
      .sym_valid_o     (t_sym_valid),
      .sym_o           (t_sym),
      .sym_bad_o       (t_sym_bad),
      .sym_window_o    (t_sym_window),
      .sym_slot_o      (t_sym_slot),
      .done_o          (t_done),
      .done_slot_o     (t_done_slot)
  );

endmodule
