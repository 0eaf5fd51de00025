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

    // Query reads
    output wire                       qreq_valid_o,
    input  wire                       qreq_ready_i,
    output wire [`RDS_AXI_ADDR_W-1:0] qreq_addr_o,
    output wire [               15:0] qreq_len_o,
    input  wire                       qrsp_valid_i,
    output wire                       qrsp_ready_o,
    input  wire [`RDS_AXI_DATA_W-1:0] qrsp_data_i,
    input  wire                       qrsp_err_i,
    input  wire                       qrsp_last_i,

    // Target reads
    output wire                       treq_valid_o,
    input  wire                       treq_ready_i,
    output wire [`RDS_AXI_ADDR_W-1:0] treq_addr_o,
    output wire [               15:0] treq_len_o,
    input  wire                       trsp_valid_i,
    output wire                       trsp_ready_o,
    input  wire [`RDS_AXI_DATA_W-1:0] trsp_data_i,
    input  wire                       trsp_err_i,
    input  wire                       trsp_last_i,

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

  localparam SLOTS = 2;
  localparam BEAT_ADDR_W = `RDS_AXI_ADDR_W - 4;
  localparam BEATS_W = 11;
  localparam SPAN_W = 17;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_PTR_W = 2;
  localparam FIFO_COUNT_W = 3;
  localparam [FIFO_COUNT_W-1:0] FIFO_ROOM = FIFO_DEPTH - 1;
  localparam CTX_DEPTH = 4;
  localparam CTX_PTR_W = 2;
  localparam CTX_COUNT_W = 3;
  localparam [CTX_COUNT_W-1:0] CTX_FULL = CTX_DEPTH;
  localparam AHEAD_W = 4;
  localparam IDS = 8;
  localparam ID_W = 3;
  localparam QUEUES = `RDS_NUM_QUEUES;
  localparam IDX_W = `RDS_IDX_W;
  localparam [`RDS_COORD_W-1:0] DNA_MAX = `RDS_DNA_MAX_LEN;
  localparam [`RDS_COORD_W-1:0] PROT_MAX = `RDS_PROT_MAX_LEN;

  // Dispatch states
  localparam [2:0] DISP_IDLE = 3'd0;
  localparam [2:0] DISP_WINDOW = 3'd1;
  localparam [2:0] DISP_CLIP = 3'd2;
  localparam [2:0] DISP_SPAN = 3'd3;
  localparam [2:0] DISP_CHECK = 3'd4;

  integer k;

  // Group band width of this leader
  function [1:0] band_of;
    input [`RDS_PART_W-1:0] part;
    begin
      band_of = `RDS_BAND_64;
      if (ARRAY == 0 && part[`RDS_PART_JOINALL]) begin
        band_of = `RDS_BAND_256;
      end else if (ARRAY == 0 && part[`RDS_PART_JOIN01]) begin
        band_of = `RDS_BAND_128;
      end else if (ARRAY == 2 && part[`RDS_PART_JOIN23]) begin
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

  // A job is squashed while its queue squashes from its sequence number on
  function squashed;
    input [`RDS_QUEUE_W-1:0] queue;
    input [IDX_W-1:0] seq;
    input [QUEUES-1:0] squash;
    input [QUEUES*IDX_W-1:0] squash_seq;
    reg [IDX_W-1:0] from_squash;
    begin
      from_squash = seq - squash_seq[queue*IDX_W+:IDX_W];
      squashed = squash[queue] && !from_squash[IDX_W-1];
    end
  endfunction

  // Dispatch state
  reg [2:0] disp_state_reg;
  reg [2:0] disp_state_next;
  reg [`RDS_DESC_W-1:0] desc_reg;
  reg [`RDS_DESC_W-1:0] desc_next;
  reg [`RDS_CTX_W-1:0] pick_ctx_reg;
  reg [`RDS_CTX_W-1:0] pick_ctx_next;
  reg [32:0] q_diff_reg;
  reg [32:0] q_diff_next;
  reg [32:0] t_diff_reg;
  reg [32:0] t_diff_next;
  reg [31:0] q_off_reg;
  reg [31:0] q_off_next;
  reg [31:0] t_off_reg;
  reg [31:0] t_off_next;
  reg q_carry_reg;
  reg q_carry_next;
  reg t_carry_reg;
  reg t_carry_next;
  reg [`RDS_AXI_ADDR_W-1:0] q_first_reg;
  reg [`RDS_AXI_ADDR_W-1:0] q_first_next;
  reg [`RDS_AXI_ADDR_W-1:0] t_first_reg;
  reg [`RDS_AXI_ADDR_W-1:0] t_first_next;
  reg [`RDS_COORD_W-1:0] q_inwin_reg;
  reg [`RDS_COORD_W-1:0] q_inwin_next;
  reg [`RDS_COORD_W-1:0] t_inwin_reg;
  reg [`RDS_COORD_W-1:0] t_inwin_next;
  reg [BEATS_W-1:0] q_beats_reg;
  reg [BEATS_W-1:0] q_beats_next;
  reg [BEATS_W-1:0] t_beats_reg;
  reg [BEATS_W-1:0] t_beats_next;
  reg disp_valid_reg;
  reg disp_valid_next;
  reg [`RDS_DISP_W-1:0] disp_status_reg;
  reg [`RDS_DISP_W-1:0] disp_status_next;
  reg [`RDS_CAUSE_W-1:0] disp_cause_reg;
  reg [`RDS_CAUSE_W-1:0] disp_cause_next;
  reg [1:0] disp_band_reg;
  reg [1:0] disp_band_next;

  // Trap completion waiting for the completion port
  reg trap_valid_reg;
  reg trap_valid_next;
  reg [`RDS_CTX_W-1:0] trap_ctx_reg;
  reg [`RDS_CTX_W-1:0] trap_ctx_next;

  // Job slots
  reg alloc_reg;
  reg alloc_next;
  reg start_reg;
  reg start_next;
  reg [SLOTS-1:0] busy_reg;
  reg [SLOTS-1:0] busy_next;
  reg [SLOTS-1:0] started_reg;
  reg [SLOTS-1:0] started_next;
  reg [SLOTS-1:0] q_done_reg;
  reg [SLOTS-1:0] q_done_next;
  reg [SLOTS-1:0] t_done_reg;
  reg [SLOTS-1:0] t_done_next;
  reg [SLOTS*`RDS_JOB_W-1:0] job_reg;
  reg [SLOTS*`RDS_JOB_W-1:0] job_next;
  reg [SLOTS*`RDS_CTX_W-1:0] ctx_reg;
  reg [SLOTS*`RDS_CTX_W-1:0] ctx_next;
  reg [SLOTS*`RDS_SET_W-1:0] set_reg;
  reg [SLOTS*`RDS_SET_W-1:0] set_next;
  reg [SLOTS*ID_W-1:0] slot_id_reg;
  reg [SLOTS*ID_W-1:0] slot_id_next;

  // Squash verdicts of the slots, a cycle old
  reg [SLOTS-1:0] judged_reg;
  reg [SLOTS-1:0] slot_squash_reg;
  reg [SLOTS-1:0] cut_reg;
  reg [SLOTS-1:0] cut_next;

  // Dispatched jobs by number: started, dropped, and the cause of their
  // first bad residue that the core took
  reg [ID_W-1:0] next_id_reg;
  reg [ID_W-1:0] next_id_next;
  reg [IDS-1:0] id_started_reg;
  reg [IDS-1:0] id_started_next;
  reg [IDS-1:0] id_cut_reg;
  reg [IDS-1:0] id_cut_next;
  reg [IDS*`RDS_CAUSE_W-1:0] id_cause_reg;
  reg [IDS*`RDS_CAUSE_W-1:0] id_cause_next;

  // Dropped job waiting for the completion port
  reg drop_valid_reg;
  reg drop_valid_next;
  reg [`RDS_CTX_W-1:0] drop_ctx_reg;
  reg [`RDS_CTX_W-1:0] drop_ctx_next;

  // Reports to the queues
  reg start_valid_reg;
  reg [`RDS_CTX_W-1:0] start_ctx_reg;
  reg [`RDS_CTX_W-1:0] start_ctx_next;
  reg commit_valid_reg;
  reg commit_valid_next;
  reg [`RDS_CTX_W-1:0] commit_ctx_reg;
  reg [`RDS_CTX_W-1:0] commit_ctx_next;
  reg commit_last_ok_reg;
  reg commit_last_ok_next;
  reg [`RDS_DIAG_W-1:0] commit_last_d_reg;
  reg [`RDS_DIAG_W-1:0] commit_last_d_next;
  reg [`RDS_SCORE_W-1:0] commit_score_reg;
  reg [`RDS_SCORE_W-1:0] commit_score_next;

  // Query residues waiting for their rows, and the two output queues
  // Each residue carries its job number and whether it is bad, and why
  localparam FLAG_W = ID_W + 2;
  localparam FLAG_BAD = ID_W;
  localparam FLAG_WINDOW = ID_W + 1;
  reg row_pending_reg;
  reg row_pending_next;
  reg [`RDS_SYM_W-1:0] row_sym_reg;
  reg [`RDS_SYM_W-1:0] row_sym_next;
  reg [FLAG_W-1:0] row_flag_reg;
  reg [FLAG_W-1:0] row_flag_next;
  reg t_pending_reg;
  reg t_pending_next;
  reg [`RDS_SYM_W-1:0] t_pend_sym_reg;
  reg [`RDS_SYM_W-1:0] t_pend_sym_next;
  reg [FLAG_W-1:0] t_pend_flag_reg;
  reg [FLAG_W-1:0] t_pend_flag_next;
  reg [FIFO_DEPTH*FLAG_W-1:0] qf_flag_reg;
  reg [FIFO_DEPTH*FLAG_W-1:0] qf_flag_next;
  reg [FIFO_DEPTH*FLAG_W-1:0] tf_flag_reg;
  reg [FIFO_DEPTH*FLAG_W-1:0] tf_flag_next;
  reg [FIFO_DEPTH*`RDS_SYM_W-1:0] qf_sym_reg;
  reg [FIFO_DEPTH*`RDS_SYM_W-1:0] qf_sym_next;
  reg [FIFO_DEPTH*`RDS_PROF_ROW_W-1:0] qf_row_reg;
  reg [FIFO_DEPTH*`RDS_PROF_ROW_W-1:0] qf_row_next;
  reg [FIFO_PTR_W-1:0] qf_head_reg;
  reg [FIFO_PTR_W-1:0] qf_head_next;
  reg [FIFO_PTR_W-1:0] qf_tail_reg;
  reg [FIFO_PTR_W-1:0] qf_tail_next;
  reg [FIFO_COUNT_W-1:0] qf_count_reg;
  reg [FIFO_COUNT_W-1:0] qf_count_next;
  reg [FIFO_DEPTH*`RDS_SYM_W-1:0] tf_sym_reg;
  reg [FIFO_DEPTH*`RDS_SYM_W-1:0] tf_sym_next;
  reg [FIFO_PTR_W-1:0] tf_head_reg;
  reg [FIFO_PTR_W-1:0] tf_head_next;
  reg [FIFO_PTR_W-1:0] tf_tail_reg;
  reg [FIFO_PTR_W-1:0] tf_tail_next;
  reg [FIFO_COUNT_W-1:0] tf_count_reg;
  reg [FIFO_COUNT_W-1:0] tf_count_next;

  // Contexts of started jobs, oldest first
  reg [CTX_DEPTH*`RDS_CTX_W-1:0] cf_ctx_reg;
  reg [CTX_DEPTH*`RDS_CTX_W-1:0] cf_ctx_next;
  reg [CTX_PTR_W-1:0] cf_head_reg;
  reg [CTX_PTR_W-1:0] cf_head_next;
  reg [CTX_PTR_W-1:0] cf_tail_reg;
  reg [CTX_PTR_W-1:0] cf_tail_next;
  reg [CTX_COUNT_W-1:0] cf_count_reg;
  reg [CTX_COUNT_W-1:0] cf_count_next;
  reg [CTX_DEPTH*ID_W-1:0] cf_id_reg;
  reg [CTX_DEPTH*ID_W-1:0] cf_id_next;
  reg [CTX_DEPTH-1:0] cf_abort_reg;
  reg [CTX_DEPTH-1:0] cf_abort_next;

  // Squash verdict of the oldest started job, valid while it stays the oldest
  reg head_judged_reg;
  reg head_squash_reg;

  // Query streams ended minus results taken
  // Both follow dispatch order, so the count is -1 exactly while the job being
  // unpacked has already passed its result on, as after a Z-drop whose query
  // is still being drained. Its set can be released and republished from then
  // on, so its remaining residues read no profile rows.
  reg [AHEAD_W-1:0] q_ahead_reg;
  reg [AHEAD_W-1:0] q_ahead_next;

  // Completion register
  reg cmp_valid_reg;
  reg cmp_valid_next;
  reg [`RDS_RES_W-1:0] cmp_res_reg;
  reg [`RDS_RES_W-1:0] cmp_res_next;
  reg [`RDS_CTX_W-1:0] cmp_ctx_reg;
  reg [`RDS_CTX_W-1:0] cmp_ctx_next;

  // Stream ports
  wire q_sym_valid;
  wire [`RDS_SYM_W-1:0] q_sym;
  wire q_sym_bad;
  wire q_sym_window;
  wire q_sym_slot;
  wire q_done;
  wire q_done_slot;
  wire [SLOTS-1:0] q_idle;
  wire t_sym_valid;
  wire [`RDS_SYM_W-1:0] t_sym;
  wire t_sym_bad;
  wire t_sym_window;
  wire t_sym_slot;
  wire t_done;
  wire t_done_slot;
  wire [SLOTS-1:0] t_idle;

  // Offer no job for a few cycles after the partition changes
  // The core registers the partition and sizes a job from it in the cycle
  // before it takes the job, so an early offer would run at the old width.
  localparam [1:0] PART_SETTLE = 2'd3;
  reg [`RDS_PART_W-1:0] part_seen_reg;
  reg [1:0] part_settle_reg;
  wire part_steady = (part_i == part_seen_reg) && (part_settle_reg == 2'd0);

  // An offer to the core stands until taken, so a job squashed while offered
  // starts and is aborted instead
  reg offered_reg;
  wire [SLOTS-1:0] offered = {offered_reg && start_reg, offered_reg && !start_reg};
  wire [SLOTS-1:0] cut = busy_reg & ~started_reg & judged_reg & slot_squash_reg & ~cut_reg & ~offered;

  reg stream_load;
  reg [BEAT_ADDR_W-1:0] q_load_addr;
  reg [BEAT_ADDR_W-1:0] t_load_addr;
  wire q_room = (qf_count_reg + {2'd0, row_pending_reg}) <= FIFO_ROOM;
  wire t_room = (tf_count_reg + {2'd0, t_pending_reg}) <= FIFO_ROOM;

  // Descriptor fields
  wire [1:0] d_mode = desc_reg[`RDS_DESC_MODE];
  wire d_tb = desc_reg[`RDS_DESC_TB];
  wire d_alpha = desc_reg[`RDS_DESC_ALPHA];
  wire [1:0] d_band = desc_reg[`RDS_DESC_BAND];
  wire d_zdrop_en = desc_reg[`RDS_DESC_ZDROP_EN];
  wire [`RDS_SET_W-1:0] d_set = desc_reg[`RDS_DESC_SET];
  wire [15:0] d_tag = desc_reg[`RDS_DESC_TAG];
  wire [`RDS_AXI_ADDR_W-1:0] d_qbase = desc_reg[`RDS_DESC_QUERY_BASE];
  wire [`RDS_AXI_ADDR_W-1:0] d_tbase = desc_reg[`RDS_DESC_TARGET_BASE];
  wire [31:0] d_qwin = desc_reg[`RDS_DESC_QUERY_WINDOW];
  wire [31:0] d_twin = desc_reg[`RDS_DESC_TARGET_WINDOW];
  wire [31:0] d_qstart = desc_reg[`RDS_DESC_QUERY_START];
  wire [31:0] d_tstart = desc_reg[`RDS_DESC_TARGET_START];
  wire [`RDS_COORD_W-1:0] d_qlen = desc_reg[`RDS_DESC_QUERY_LEN];
  wire [`RDS_COORD_W-1:0] d_tlen = desc_reg[`RDS_DESC_TARGET_LEN];
  wire [`RDS_AXI_ADDR_W-1:0] d_rbase = desc_reg[`RDS_DESC_RESULT_BASE];
  wire [31:0] d_rsize = desc_reg[`RDS_DESC_RESULT_SIZE];

  // Validation rules in their order
  wire [`RDS_COORD_W-1:0] len_max = d_alpha ? PROT_MAX : DNA_MAX;
  wire rule_mode = d_mode != `RDS_MODE_GLOBAL && d_mode != `RDS_MODE_EXTEND && d_mode != `RDS_MODE_LOCAL;
  wire rule_band = d_band != `RDS_BAND_64 && d_band != `RDS_BAND_128 && d_band != `RDS_BAND_256;
  wire rule_zdrop = d_mode == `RDS_MODE_GLOBAL && d_zdrop_en;
  wire rule_len = d_qlen == 16'd0 || d_tlen == 16'd0 || d_qlen > len_max || d_tlen > len_max;
  wire rule_rsize = d_tb && (d_rsize == 32'd0 || d_rsize[1:0] != 2'd0);
  wire rule_rbase = d_tb && d_rbase[1:0] != 2'd0;
  wire read_bad = pick_ctx_reg[`RDS_CTX_CAUSE] != `RDS_CAUSE_NONE;

  // Checks are taken a cycle before the dispatch to keep the acquire path short
  reg desc_bad_reg;
  reg desc_bad_next;
  reg band_other_reg;
  reg band_other_next;
  wire acquire = disp_state_reg == DISP_CHECK && !read_bad && !desc_bad_reg && !band_other_reg;

  // Queue, sequence number and band of the job in each slot
  wire [`RDS_QUEUE_W-1:0] slot_queue[0:SLOTS-1];
  wire [IDX_W-1:0] slot_seq[0:SLOTS-1];
  wire [1:0] slot_band[0:SLOTS-1];
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // Only these fields are judged here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`RDS_CTX_W-1:0] ctx = ctx_reg[g*`RDS_CTX_W+:`RDS_CTX_W];
      wire [`RDS_JOB_W-1:0] job = job_reg[g*`RDS_JOB_W+:`RDS_JOB_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign slot_queue[g] = ctx[`RDS_CTX_QUEUE];
      assign slot_seq[g]   = ctx[`RDS_CTX_SEQ];
      assign slot_band[g]  = job[`RDS_JOB_BAND];
    end
  endgenerate

  // Work signals
  reg [SPAN_W-1:0] q_span;
  reg [SPAN_W-1:0] t_span;
  reg [SPAN_W-1:0] q_beat_span;
  reg [SPAN_W-1:0] t_beat_span;
  reg [`RDS_JOB_W-1:0] new_job;
  reg [`RDS_CTX_W-1:0] new_ctx;
  reg job_take;
  reg skip;
  reg cmp_load;
  reg res_take;
  reg [`RDS_RES_W-1:0] trap_res;
  reg [`RDS_CTX_W-1:0] head_ctx;
  reg [ID_W-1:0] head_id;
  reg head_trap;
  reg q_pop;
  reg t_pop;
  reg q_take;
  reg t_take;
  reg [`RDS_CAUSE_W-1:0] q_cause;
  reg [`RDS_CAUSE_W-1:0] t_cause;
  reg [FLAG_W-1:0] q_head_flag;
  reg [FLAG_W-1:0] t_head_flag;
  reg [ID_W-1:0] start_id;

  always @(*) begin
    disp_state_next = disp_state_reg;
    desc_next = desc_reg;
    pick_ctx_next = pick_ctx_reg;
    q_diff_next = q_diff_reg;
    t_diff_next = t_diff_reg;
    q_off_next = q_off_reg;
    t_off_next = t_off_reg;
    q_carry_next = q_carry_reg;
    t_carry_next = t_carry_reg;
    q_first_next = q_first_reg;
    t_first_next = t_first_reg;
    q_inwin_next = q_inwin_reg;
    t_inwin_next = t_inwin_reg;
    q_beats_next = q_beats_reg;
    desc_bad_next = desc_bad_reg;
    band_other_next = band_other_reg;
    t_beats_next = t_beats_reg;
    disp_valid_next = 1'b0;
    disp_status_next = disp_status_reg;
    disp_cause_next = disp_cause_reg;
    disp_band_next = disp_band_reg;
    trap_valid_next = trap_valid_reg;
    trap_ctx_next = trap_ctx_reg;
    drop_valid_next = drop_valid_reg;
    drop_ctx_next = drop_ctx_reg;
    alloc_next = alloc_reg;
    start_next = start_reg;
    busy_next = busy_reg;
    started_next = started_reg;
    job_next = job_reg;
    ctx_next = ctx_reg;
    set_next = set_reg;
    slot_id_next = slot_id_reg;
    cut_next = cut_reg;
    next_id_next = next_id_reg;
    id_started_next = id_started_reg;
    id_cut_next = id_cut_reg;
    id_cause_next = id_cause_reg;
    row_pending_next = q_sym_valid;
    row_sym_next = q_sym_valid ? q_sym : row_sym_reg;
    row_flag_next = row_flag_reg;
    t_pending_next = t_sym_valid;
    t_pend_sym_next = t_sym_valid ? t_sym : t_pend_sym_reg;
    t_pend_flag_next = t_pend_flag_reg;
    qf_sym_next = qf_sym_reg;
    qf_row_next = qf_row_reg;
    qf_flag_next = qf_flag_reg;
    qf_head_next = qf_head_reg;
    qf_tail_next = qf_tail_reg;
    tf_sym_next = tf_sym_reg;
    tf_flag_next = tf_flag_reg;
    tf_head_next = tf_head_reg;
    tf_tail_next = tf_tail_reg;
    cf_ctx_next = cf_ctx_reg;
    cf_id_next = cf_id_reg;
    cf_abort_next = cf_abort_reg;
    cf_head_next = cf_head_reg;
    cf_tail_next = cf_tail_reg;
    cmp_valid_next = cmp_valid_reg;
    cmp_res_next = cmp_res_reg;
    cmp_ctx_next = cmp_ctx_reg;
    start_ctx_next = start_ctx_reg;
    commit_valid_next = 1'b0;
    commit_ctx_next = commit_ctx_reg;
    commit_last_ok_next = commit_last_ok_reg;
    commit_last_d_next = commit_last_d_reg;
    commit_score_next = commit_score_reg;
    stream_load = 1'b0;
    q_span = {SPAN_W{1'b0}};
    t_span = {SPAN_W{1'b0}};
    q_beat_span = {SPAN_W{1'b0}};
    t_beat_span = {SPAN_W{1'b0}};
    new_job = {`RDS_JOB_W{1'b0}};
    new_ctx = pick_ctx_reg;
    job_take = 1'b0;
    skip = 1'b0;
    cmp_load = 1'b0;
    res_take = 1'b0;
    trap_res = {`RDS_RES_W{1'b0}};
    head_ctx = cf_ctx_reg[cf_head_reg*`RDS_CTX_W+:`RDS_CTX_W];
    head_id = cf_id_reg[cf_head_reg*ID_W+:ID_W];
    head_trap = res_i[`RDS_RES_TERM] == `RDS_TERM_TRAP;
    q_pop = 1'b0;
    t_pop = 1'b0;
    q_head_flag = qf_flag_reg[qf_head_reg*FLAG_W+:FLAG_W];
    t_head_flag = tf_flag_reg[tf_head_reg*FLAG_W+:FLAG_W];
    q_take = q_ready_i && q_valid_o;
    t_take = t_ready_i && t_valid_o;
    q_cause = q_head_flag[FLAG_WINDOW] ? `RDS_CAUSE_WINDOW : `RDS_CAUSE_AXI_READ;
    t_cause = t_head_flag[FLAG_WINDOW] ? `RDS_CAUSE_WINDOW : `RDS_CAUSE_AXI_READ;
    start_id = slot_id_reg[start_reg*ID_W+:ID_W];

    // Fill the context from the descriptor
    new_ctx[`RDS_CTX_SET] = d_set;
    new_ctx[`RDS_CTX_TB_EN] = d_tb;
    new_ctx[`RDS_CTX_RBUF_ADDR] = d_rbase;
    new_ctx[`RDS_CTX_RBUF_SIZE] = d_rsize;
    new_ctx[`RDS_CTX_TAG] = read_bad ? 16'd0 : d_tag;
    new_ctx[`RDS_CTX_HELD] = 1'b0;

    // Build the job bundle with the gap costs of the grant
    new_job[`RDS_JOB_M_LEN] = d_qlen;
    new_job[`RDS_JOB_N_LEN] = d_tlen;
    new_job[`RDS_JOB_MODE] = d_mode;
    new_job[`RDS_JOB_BAND] = d_band;
    new_job[`RDS_JOB_Q1] = acq_gaps_i[0*`RDS_GAP_W+:`RDS_GAP_W];
    new_job[`RDS_JOB_E1] = acq_gaps_i[1*`RDS_GAP_W+:`RDS_GAP_W];
    new_job[`RDS_JOB_Q2] = acq_gaps_i[2*`RDS_GAP_W+:`RDS_GAP_W];
    new_job[`RDS_JOB_E2] = acq_gaps_i[3*`RDS_GAP_W+:`RDS_GAP_W];
    new_job[`RDS_JOB_ZDROP_EN] = d_zdrop_en;
    new_job[`RDS_JOB_ZDROP] = desc_reg[`RDS_DESC_ZDROP];
    new_job[`RDS_JOB_BONUS] = desc_reg[`RDS_DESC_BONUS];
    new_job[`RDS_JOB_TB_EN] = d_tb;
    new_job[`RDS_JOB_TAG] = d_tag;

    // Dispatch, with the window and address arithmetic spread over three cycles
    case (disp_state_reg)
      DISP_IDLE: begin
        if (pick_valid_i && pick_ready_o) begin
          desc_next = pick_desc_i;
          pick_ctx_next = pick_ctx_i;
          disp_state_next = DISP_WINDOW;
        end
      end
      DISP_WINDOW: begin
        q_diff_next = {1'b0, d_qwin} - {1'b0, d_qstart};
        t_diff_next = {1'b0, d_twin} - {1'b0, d_tstart};
        q_off_next = d_alpha ? d_qstart : {2'd0, d_qstart[31:2]};
        t_off_next = d_alpha ? d_tstart : {2'd0, d_tstart[31:2]};
        disp_state_next = DISP_CLIP;
      end
      DISP_CLIP: begin
        {q_carry_next, q_first_next[31:0]} = {1'b0, d_qbase[31:0]} + {1'b0, q_off_reg};
        {t_carry_next, t_first_next[31:0]} = {1'b0, d_tbase[31:0]} + {1'b0, t_off_reg};
        q_inwin_next = d_qlen;
        if (q_diff_reg[32]) begin
          q_inwin_next = {`RDS_COORD_W{1'b0}};
        end else if (q_diff_reg[31:16] == 16'd0 && q_diff_reg[15:0] < d_qlen) begin
          q_inwin_next = q_diff_reg[15:0];
        end
        t_inwin_next = d_tlen;
        if (t_diff_reg[32]) begin
          t_inwin_next = {`RDS_COORD_W{1'b0}};
        end else if (t_diff_reg[31:16] == 16'd0 && t_diff_reg[15:0] < d_tlen) begin
          t_inwin_next = t_diff_reg[15:0];
        end
        disp_state_next = DISP_SPAN;
      end
      DISP_SPAN: begin
        q_first_next[63:32] = d_qbase[63:32] + {31'd0, q_carry_reg};
        t_first_next[63:32] = d_tbase[63:32] + {31'd0, t_carry_reg};
        q_span = d_alpha ? {1'b0, q_inwin_reg} - 17'd1 :
            ({15'd0, d_qstart[1:0]} + {1'b0, q_inwin_reg} - 17'd1) >> 2;
        t_span = d_alpha ? {1'b0, t_inwin_reg} - 17'd1 :
            ({15'd0, d_tstart[1:0]} + {1'b0, t_inwin_reg} - 17'd1) >> 2;
        q_beat_span = ({13'd0, q_first_reg[3:0]} + q_span) >> 4;
        t_beat_span = ({13'd0, t_first_reg[3:0]} + t_span) >> 4;
        desc_bad_next = rule_mode || rule_band || rule_zdrop || rule_len || rule_rsize || rule_rbase;
        band_other_next = d_band != pick_band;
        q_beats_next = (q_inwin_reg == 16'd0) ? {BEATS_W{1'b0}} : q_beat_span[BEATS_W-1:0] + 11'd1;
        t_beats_next = (t_inwin_reg == 16'd0) ? {BEATS_W{1'b0}} : t_beat_span[BEATS_W-1:0] + 11'd1;
        disp_state_next = DISP_CHECK;
      end
      DISP_CHECK: begin
        disp_band_next = d_band;
        if (read_bad || desc_bad_reg) begin
          disp_valid_next = 1'b1;
          disp_status_next = `RDS_DISP_TRAP;
          disp_cause_next = read_bad ? `RDS_CAUSE_AXI_READ : `RDS_CAUSE_DESC;
          trap_valid_next = 1'b1;
          trap_ctx_next = new_ctx;
          trap_ctx_next[`RDS_CTX_CAUSE] = disp_cause_next;
          disp_state_next = DISP_IDLE;
        end else if (band_other_reg) begin
          disp_valid_next  = 1'b1;
          disp_status_next = `RDS_DISP_PARKED;
          disp_cause_next  = `RDS_CAUSE_NONE;
          disp_state_next  = DISP_IDLE;
        end else if (acq_unpub_i) begin
          disp_valid_next = 1'b1;
          disp_status_next = `RDS_DISP_TRAP;
          disp_cause_next = `RDS_CAUSE_SET;
          trap_valid_next = 1'b1;
          trap_ctx_next = new_ctx;
          trap_ctx_next[`RDS_CTX_CAUSE] = `RDS_CAUSE_SET;
          disp_state_next = DISP_IDLE;
        end else if (acq_grant_i) begin
          disp_valid_next = 1'b1;
          disp_status_next = `RDS_DISP_DISPATCHED;
          disp_cause_next = `RDS_CAUSE_NONE;
          stream_load = 1'b1;
          busy_next[alloc_reg] = 1'b1;
          started_next[alloc_reg] = 1'b0;
          cut_next[alloc_reg] = 1'b0;
          job_next[alloc_reg*`RDS_JOB_W+:`RDS_JOB_W] = new_job;
          ctx_next[alloc_reg*`RDS_CTX_W+:`RDS_CTX_W] = new_ctx;
          ctx_next[alloc_reg*`RDS_CTX_W+`RDS_CTX_HELD] = 1'b1;
          set_next[alloc_reg*`RDS_SET_W+:`RDS_SET_W] = d_set;
          slot_id_next[alloc_reg*ID_W+:ID_W] = next_id_reg;
          next_id_next = next_id_reg + 1'b1;
          alloc_next = !alloc_reg;
          disp_state_next = DISP_IDLE;
        end
      end
      default: begin
        disp_state_next = DISP_IDLE;
      end
    endcase

    // Drop a squashed job that has not started: its streams stop at once
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (cut[k]) begin
        cut_next[k] = 1'b1;
        id_cut_next[slot_id_reg[k*ID_W+:ID_W]] = 1'b1;
      end
    end

    // Start the oldest dispatched job, or pass a dropped one to the completion port
    if (job_valid_o) begin
      job_take = job_ready_i;
    end
    if (job_take) begin
      started_next[start_reg] = 1'b1;
      start_next = !start_reg;
      id_started_next[start_id] = 1'b1;
      cf_ctx_next[cf_tail_reg*`RDS_CTX_W+:`RDS_CTX_W] = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
      cf_id_next[cf_tail_reg*ID_W+:ID_W] = start_id;
      cf_abort_next[cf_tail_reg] = 1'b0;
      cf_tail_next = cf_tail_reg + 2'd1;
      start_ctx_next = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
    end
    if (busy_reg[start_reg] && !started_reg[start_reg] && cut_reg[start_reg] && !drop_valid_reg) begin
      skip = 1'b1;
      started_next[start_reg] = 1'b1;
      start_next = !start_reg;
      drop_valid_next = 1'b1;
      drop_ctx_next = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
    end

    // Free a slot once its job has started and both streams are unpacked
    // A dropped job's slot waits until its reads already on the bus are back.
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (busy_reg[k] && started_reg[k] &&
          (cut_reg[k] ? (q_idle[k] && t_idle[k]) : (q_done_reg[k] && t_done_reg[k]))) begin
        busy_next[k] = 1'b0;
      end
    end

    // Queue each query residue with the row read for it last cycle
    if (q_sym_valid) begin
      row_flag_next = {q_sym_window, q_sym_bad, slot_id_reg[q_sym_slot*ID_W+:ID_W]};
    end
    if (t_sym_valid) begin
      t_pend_flag_next = {t_sym_window, t_sym_bad, slot_id_reg[t_sym_slot*ID_W+:ID_W]};
    end
    if (row_pending_reg) begin
      qf_sym_next[qf_tail_reg*`RDS_SYM_W+:`RDS_SYM_W] = row_sym_reg;
      qf_row_next[qf_tail_reg*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W] = rd_row_i;
      qf_flag_next[qf_tail_reg*FLAG_W+:FLAG_W] = row_flag_reg;
      qf_tail_next = qf_tail_reg + 2'd1;
    end
    if (t_pending_reg) begin
      tf_sym_next[tf_tail_reg*`RDS_SYM_W+:`RDS_SYM_W] = t_pend_sym_reg;
      tf_flag_next[tf_tail_reg*FLAG_W+:FLAG_W] = t_pend_flag_reg;
      tf_tail_next = tf_tail_reg + 2'd1;
    end

    // Residues of a dropped job leave the queue without reaching the core
    q_pop = q_take || (qf_count_reg != {FIFO_COUNT_W{1'b0}} && id_cut_reg[q_head_flag[ID_W-1:0]]);
    t_pop = t_take || (tf_count_reg != {FIFO_COUNT_W{1'b0}} && id_cut_reg[t_head_flag[ID_W-1:0]]);
    if (q_pop) begin
      qf_head_next = qf_head_reg + 2'd1;
    end
    if (t_pop) begin
      tf_head_next = tf_head_reg + 2'd1;
    end

    // Keep the cause of the first bad residue that the core takes
    // Both taken in one cycle are needed on one anti-diagonal, where the lower
    // code, WINDOW, wins.
    if (q_take && q_head_flag[FLAG_BAD] &&
        id_cause_reg[q_head_flag[ID_W-1:0]*`RDS_CAUSE_W+:`RDS_CAUSE_W] == `RDS_CAUSE_NONE) begin
      id_cause_next[q_head_flag[ID_W-1:0]*`RDS_CAUSE_W+:`RDS_CAUSE_W] = q_cause;
    end
    if (t_take && t_head_flag[FLAG_BAD] &&
        id_cause_reg[t_head_flag[ID_W-1:0]*`RDS_CAUSE_W+:`RDS_CAUSE_W] == `RDS_CAUSE_NONE &&
        !(q_take && q_head_flag[FLAG_BAD] && q_head_flag[ID_W-1:0] == t_head_flag[ID_W-1:0] &&
          q_cause == `RDS_CAUSE_WINDOW)) begin
      id_cause_next[t_head_flag[ID_W-1:0]*`RDS_CAUSE_W+:`RDS_CAUSE_W] = t_cause;
    end

    // Clear the number of a new job
    if (stream_load) begin
      id_started_next[next_id_reg] = 1'b0;
      id_cut_next[next_id_reg] = 1'b0;
      id_cause_next[next_id_reg*`RDS_CAUSE_W+:`RDS_CAUSE_W] = `RDS_CAUSE_NONE;
    end

    // Abort a squashed job that the core still runs
    // An abort always hits the oldest job whose result is not taken, so only
    // that one is aborted, and never while a result is out.
    if (abort_o) begin
      cf_abort_next[cf_head_reg] = 1'b1;
    end

    // Pass on a dispatch trap first, then a dropped job, then the core result
    trap_res[`RDS_RES_TERM] = `RDS_TERM_TRAP;
    trap_res[`RDS_RES_TAG] = trap_valid_reg ? trap_ctx_reg[`RDS_CTX_TAG] : drop_ctx_reg[`RDS_CTX_TAG];
    cmp_load = !cmp_valid_reg || cmp_ready_i;
    if (cmp_valid_reg && cmp_ready_i) begin
      cmp_valid_next = 1'b0;
    end
    if (cmp_load && trap_valid_reg) begin
      cmp_valid_next = 1'b1;
      cmp_res_next = trap_res;
      cmp_ctx_next = trap_ctx_reg;
      trap_valid_next = 1'b0;
    end else if (cmp_load && drop_valid_reg) begin
      cmp_valid_next = 1'b1;
      cmp_res_next = trap_res;
      cmp_ctx_next = drop_ctx_reg;
      drop_valid_next = 1'b0;
    end else if (cmp_load && res_valid_i && cf_count_reg != {CTX_COUNT_W{1'b0}} && head_judged_reg) begin
      res_take = 1'b1;
      cmp_valid_next = 1'b1;
      cmp_res_next = res_i;
      cmp_ctx_next = head_ctx;
      cf_head_next = cf_head_reg + 2'd1;

      // A trap of a job that is not squashed commits here
      if (head_trap && !head_squash_reg) begin
        cmp_ctx_next[`RDS_CTX_CAUSE] = id_cause_reg[head_id*`RDS_CAUSE_W+:`RDS_CAUSE_W];
        commit_valid_next = 1'b1;
        commit_ctx_next = cmp_ctx_next;
        commit_last_ok_next = res_i[`RDS_RES_LAST_D_OK];
        commit_last_d_next = res_i[`RDS_RES_LAST_D_OK] ? res_i[`RDS_RES_LAST_D] : {`RDS_DIAG_W{1'b0}};
        commit_score_next = res_i[`RDS_RES_LAST_D_OK] ? res_i[`RDS_RES_SCORE] : {`RDS_SCORE_W{1'b0}};
      end
    end

    // Keep the queue counts
    qf_count_next = qf_count_reg + {2'd0, row_pending_reg} - {2'd0, q_pop};
    tf_count_next = tf_count_reg + {2'd0, t_pending_reg} - {2'd0, t_pop};
    cf_count_next = cf_count_reg + {2'd0, job_take} - {2'd0, res_take};

    q_load_addr   = q_first_reg[`RDS_AXI_ADDR_W-1:4];
    t_load_addr   = t_first_reg[`RDS_AXI_ADDR_W-1:4];
  end

  // Note the end of each stream
  // A dropped job whose query stream had ended counts as a result taken.
  always @(*) begin
    q_done_next = q_done_reg;
    t_done_next = t_done_reg;
    if (stream_load) begin
      q_done_next[alloc_reg] = 1'b0;
      t_done_next[alloc_reg] = 1'b0;
    end
    if (q_done) begin
      q_done_next[q_done_slot] = 1'b1;
    end
    if (t_done) begin
      t_done_next[t_done_slot] = 1'b1;
    end
    q_ahead_next = q_ahead_reg + {3'd0, q_done} - {3'd0, res_take} -
        {3'd0, skip && q_done_reg[start_reg]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_state_reg <= DISP_IDLE;
      desc_bad_reg <= 1'b0;
      band_other_reg <= 1'b0;
      disp_valid_reg <= 1'b0;
      disp_status_reg <= `RDS_DISP_DISPATCHED;
      disp_cause_reg <= `RDS_CAUSE_NONE;
      disp_band_reg <= `RDS_BAND_64;
      trap_valid_reg <= 1'b0;
      drop_valid_reg <= 1'b0;
      alloc_reg <= 1'b0;
      start_reg <= 1'b0;
      busy_reg <= {SLOTS{1'b0}};
      started_reg <= {SLOTS{1'b0}};
      q_done_reg <= {SLOTS{1'b0}};
      t_done_reg <= {SLOTS{1'b0}};
      judged_reg <= {SLOTS{1'b0}};
      slot_squash_reg <= {SLOTS{1'b0}};
      cut_reg <= {SLOTS{1'b0}};
      next_id_reg <= {ID_W{1'b0}};
      id_started_reg <= {IDS{1'b0}};
      id_cut_reg <= {IDS{1'b0}};
      id_cause_reg <= {(IDS * `RDS_CAUSE_W) {1'b0}};
      row_pending_reg <= 1'b0;
      t_pending_reg <= 1'b0;
      qf_head_reg <= {FIFO_PTR_W{1'b0}};
      qf_tail_reg <= {FIFO_PTR_W{1'b0}};
      qf_count_reg <= {FIFO_COUNT_W{1'b0}};
      tf_head_reg <= {FIFO_PTR_W{1'b0}};
      tf_tail_reg <= {FIFO_PTR_W{1'b0}};
      tf_count_reg <= {FIFO_COUNT_W{1'b0}};
      cf_head_reg <= {CTX_PTR_W{1'b0}};
      cf_tail_reg <= {CTX_PTR_W{1'b0}};
      cf_count_reg <= {CTX_COUNT_W{1'b0}};
      cf_abort_reg <= {CTX_DEPTH{1'b0}};
      offered_reg <= 1'b0;
      part_seen_reg <= `RDS_PART_4X64;
      part_settle_reg <= 2'd0;
      head_judged_reg <= 1'b0;
      head_squash_reg <= 1'b0;
      q_ahead_reg <= {AHEAD_W{1'b0}};
      cmp_valid_reg <= 1'b0;
      start_valid_reg <= 1'b0;
      commit_valid_reg <= 1'b0;
    end else begin
      disp_state_reg <= disp_state_next;
      desc_bad_reg <= desc_bad_next;
      band_other_reg <= band_other_next;
      disp_valid_reg <= disp_valid_next;
      disp_status_reg <= disp_status_next;
      disp_cause_reg <= disp_cause_next;
      disp_band_reg <= disp_band_next;
      trap_valid_reg <= trap_valid_next;
      drop_valid_reg <= drop_valid_next;
      alloc_reg <= alloc_next;
      start_reg <= start_next;
      busy_reg <= busy_next;
      started_reg <= started_next;
      q_done_reg <= q_done_next;
      t_done_reg <= t_done_next;
      judged_reg <= busy_reg;
      slot_squash_reg[0] <= squashed(slot_queue[0], slot_seq[0], squash_i, squash_seq_i);
      slot_squash_reg[1] <= squashed(slot_queue[1], slot_seq[1], squash_i, squash_seq_i);
      cut_reg <= cut_next;
      next_id_reg <= next_id_next;
      id_started_reg <= id_started_next;
      id_cut_reg <= id_cut_next;
      id_cause_reg <= id_cause_next;
      row_pending_reg <= row_pending_next;
      t_pending_reg <= t_pending_next;
      qf_head_reg <= qf_head_next;
      qf_tail_reg <= qf_tail_next;
      qf_count_reg <= qf_count_next;
      tf_head_reg <= tf_head_next;
      tf_tail_reg <= tf_tail_next;
      tf_count_reg <= tf_count_next;
      cf_head_reg <= cf_head_next;
      cf_tail_reg <= cf_tail_next;
      cf_count_reg <= cf_count_next;
      cf_abort_reg <= cf_abort_next;
      offered_reg <= job_valid_o && !job_ready_i;
      part_seen_reg <= part_i;
      if (part_i != part_seen_reg) part_settle_reg <= PART_SETTLE;
      else if (part_settle_reg != 2'd0) part_settle_reg <= part_settle_reg - 2'd1;
      head_judged_reg <= cf_count_reg != {CTX_COUNT_W{1'b0}} && !res_take;
      head_squash_reg <= squashed(
          head_ctx[`RDS_CTX_QUEUE], head_ctx[`RDS_CTX_SEQ], squash_i, squash_seq_i
      );
      q_ahead_reg <= q_ahead_next;
      cmp_valid_reg <= cmp_valid_next;
      start_valid_reg <= job_take;
      commit_valid_reg <= commit_valid_next;
    end
  end

  // Descriptor, job and queue payloads need no reset
  always @(posedge clk) begin
    desc_reg <= desc_next;
    pick_ctx_reg <= pick_ctx_next;
    q_diff_reg <= q_diff_next;
    t_diff_reg <= t_diff_next;
    q_off_reg <= q_off_next;
    t_off_reg <= t_off_next;
    q_carry_reg <= q_carry_next;
    t_carry_reg <= t_carry_next;
    q_first_reg <= q_first_next;
    t_first_reg <= t_first_next;
    q_inwin_reg <= q_inwin_next;
    t_inwin_reg <= t_inwin_next;
    q_beats_reg <= q_beats_next;
    t_beats_reg <= t_beats_next;
    trap_ctx_reg <= trap_ctx_next;
    drop_ctx_reg <= drop_ctx_next;
    job_reg <= job_next;
    ctx_reg <= ctx_next;
    set_reg <= set_next;
    slot_id_reg <= slot_id_next;
    row_sym_reg <= row_sym_next;
    row_flag_reg <= row_flag_next;
    t_pend_sym_reg <= t_pend_sym_next;
    t_pend_flag_reg <= t_pend_flag_next;
    qf_sym_reg <= qf_sym_next;
    qf_row_reg <= qf_row_next;
    qf_flag_reg <= qf_flag_next;
    tf_sym_reg <= tf_sym_next;
    tf_flag_reg <= tf_flag_next;
    cf_ctx_reg <= cf_ctx_next;
    cf_id_reg <= cf_id_next;
    cmp_res_reg <= cmp_res_next;
    cmp_ctx_reg <= cmp_ctx_next;
    start_ctx_reg <= start_ctx_next;
    commit_ctx_reg <= commit_ctx_next;
    commit_last_ok_reg <= commit_last_ok_next;
    commit_last_d_reg <= commit_last_d_next;
    commit_score_reg <= commit_score_next;
  end

  // Query stream
  rds_feeder_stream #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_query (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_i          (stream_load),
      .load_slot_i     (alloc_reg),
      .load_beat_addr_i(q_load_addr),
      .load_beats_i    (q_beats_reg),
      .load_lane_i     (q_first_reg[3:0]),
      .load_sub_i      (d_qstart[1:0]),
      .load_inwin_i    (q_inwin_reg),
      .load_len_i      (d_qlen),
      .load_alpha_i    (d_alpha),
      .req_valid_o     (qreq_valid_o),
      .req_ready_i     (qreq_ready_i),
      .req_addr_o      (qreq_addr_o),
      .req_len_o       (qreq_len_o),
      .rsp_valid_i     (qrsp_valid_i),
      .rsp_ready_o     (qrsp_ready_o),
      .rsp_data_i      (qrsp_data_i),
      .rsp_err_i       (qrsp_err_i),
      .rsp_last_i      (qrsp_last_i),
      .cut_i           (cut),
      .idle_o          (q_idle),
      .room_i          (q_room),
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
      .load_i          (stream_load),
      .load_slot_i     (alloc_reg),
      .load_beat_addr_i(t_load_addr),
      .load_beats_i    (t_beats_reg),
      .load_lane_i     (t_first_reg[3:0]),
      .load_sub_i      (d_tstart[1:0]),
      .load_inwin_i    (t_inwin_reg),
      .load_len_i      (d_tlen),
      .load_alpha_i    (d_alpha),
      .req_valid_o     (treq_valid_o),
      .req_ready_i     (treq_ready_i),
      .req_addr_o      (treq_addr_o),
      .req_len_o       (treq_len_o),
      .rsp_valid_i     (trsp_valid_i),
      .rsp_ready_o     (trsp_ready_o),
      .rsp_data_i      (trsp_data_i),
      .rsp_err_i       (trsp_err_i),
      .rsp_last_i      (trsp_last_i),
      .cut_i           (cut),
      .idle_o          (t_idle),
      .room_i          (t_room),
      .sym_valid_o     (t_sym_valid),
      .sym_o           (t_sym),
      .sym_bad_o       (t_sym_bad),
      .sym_window_o    (t_sym_window),
      .sym_slot_o      (t_sym_slot),
      .done_o          (t_done),
      .done_slot_o     (t_done_slot)
  );

  assign pick_ready_o = disp_state_reg == DISP_IDLE && !disp_valid_reg && !busy_reg[alloc_reg] &&
      !trap_valid_reg;
  assign disp_valid_o = disp_valid_reg;
  assign disp_status_o = disp_status_reg;
  assign disp_cause_o = disp_cause_reg;
  assign disp_band_o = disp_band_reg;

  assign acq_valid_o = acquire;
  assign acq_set_o = d_set;
  assign rd_en_o = q_sym_valid && q_ahead_reg != {AHEAD_W{1'b1}};
  assign rd_set_o = set_reg[q_sym_slot*`RDS_SET_W+:`RDS_SET_W];
  assign rd_sym_o = q_sym;

  // Start only a judged job that is not squashed and fits the group in force
  wire [`RDS_JOB_W-1:0] start_job = job_reg[start_reg*`RDS_JOB_W+:`RDS_JOB_W];
  assign job_valid_o = offered_reg || (busy_reg[start_reg] && !started_reg[start_reg] &&
      judged_reg[start_reg] && !slot_squash_reg[start_reg] && !cut_reg[start_reg] && lead &&
      part_steady &&
      (start_job[`RDS_JOB_BAND] == group_band) && cf_count_reg != CTX_FULL);
  assign job_o = start_job;

  // Offer residues of started jobs only
  wire [FLAG_W-1:0] q_flag = qf_flag_reg[qf_head_reg*FLAG_W+:FLAG_W];
  wire [FLAG_W-1:0] t_flag = tf_flag_reg[tf_head_reg*FLAG_W+:FLAG_W];
  assign q_valid_o = qf_count_reg != {FIFO_COUNT_W{1'b0}} && id_started_reg[q_flag[ID_W-1:0]];
  assign q_sym_o = qf_sym_reg[qf_head_reg*`RDS_SYM_W+:`RDS_SYM_W];
  assign q_prow_o = qf_row_reg[qf_head_reg*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W];
  assign q_bad_o = q_flag[FLAG_BAD];
  assign t_valid_o = tf_count_reg != {FIFO_COUNT_W{1'b0}} && id_started_reg[t_flag[ID_W-1:0]];
  assign t_sym_o = tf_sym_reg[tf_head_reg*`RDS_SYM_W+:`RDS_SYM_W];
  assign t_bad_o = t_flag[FLAG_BAD];
  assign res_ready_o = res_take;
  assign abort_o = cf_count_reg != {CTX_COUNT_W{1'b0}} && head_judged_reg && head_squash_reg &&
      !cf_abort_reg[cf_head_reg] && !res_valid_i;

  assign cmp_valid_o = cmp_valid_reg;
  assign cmp_res_o = cmp_res_reg;
  assign cmp_ctx_o = cmp_ctx_reg;

  // Reports
  assign start_valid_o = start_valid_reg;
  assign start_queue_o = start_ctx_reg[`RDS_CTX_QUEUE];
  assign start_seq_o = start_ctx_reg[`RDS_CTX_SEQ];
  assign commit_valid_o = commit_valid_reg;
  assign commit_queue_o = commit_ctx_reg[`RDS_CTX_QUEUE];
  assign commit_seq_o = commit_ctx_reg[`RDS_CTX_SEQ];
  assign commit_index_o = commit_ctx_reg[`RDS_CTX_DIDX];
  assign commit_cause_o = commit_ctx_reg[`RDS_CTX_CAUSE];
  assign commit_last_ok_o = commit_last_ok_reg;
  assign commit_last_d_o = commit_last_d_reg;
  assign commit_score_o = commit_score_reg;

  // Jobs that the partition in force still has to run before it may change
  wire [SLOTS-1:0] slot_fits = {slot_band[1] == group_band, slot_band[0] == group_band};
  assign waiting_o = lead && ((busy_reg & ~started_reg & ~cut_reg & slot_fits) != {SLOTS{1'b0}});

  // Reserved descriptor bytes are not needed
  wire unused_desc = ^{desc_reg[7], desc_reg[15:11], desc_reg[383:352], desc_reg[511:480]};

  // Spans of lengths that fail validation may not fit, and such jobs never load
  wire unused_span = ^{q_beat_span[SPAN_W-1:BEATS_W], t_beat_span[SPAN_W-1:BEATS_W]};

endmodule
