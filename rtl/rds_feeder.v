// Sequence feeder

`include "rds_defs.vh"

module rds_feeder #(
    parameter ARRAY = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`RDS_PART_W-1:0] part_i,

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
    output wire                       t_valid_o,
    input  wire                       t_ready_i,
    output wire [     `RDS_SYM_W-1:0] t_sym_o,
    input  wire                       res_valid_i,
    output wire                       res_ready_o,
    input  wire [     `RDS_RES_W-1:0] res_i,

    // Completion
    output wire                  cmp_valid_o,
    input  wire                  cmp_ready_i,
    output wire [`RDS_RES_W-1:0] cmp_res_o,
    output wire [`RDS_CTX_W-1:0] cmp_ctx_o,

    // First bad residue of the streaming job
    output wire                    qmark_valid_o,
    output wire [`RDS_CAUSE_W-1:0] qmark_cause_o,
    output wire [`RDS_COORD_W-1:0] qmark_row_o,
    output wire                    tmark_valid_o,
    output wire [`RDS_CAUSE_W-1:0] tmark_cause_o,
    output wire [`RDS_COORD_W-1:0] tmark_col_o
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
  reg [1:0] group_band;
  always @(*) begin
    group_band = `RDS_BAND_64;
    if (ARRAY == 0 && part_i[`RDS_PART_JOINALL]) begin
      group_band = `RDS_BAND_256;
    end else if (ARRAY == 0 && part_i[`RDS_PART_JOIN01]) begin
      group_band = `RDS_BAND_128;
    end else if (ARRAY == 2 && part_i[`RDS_PART_JOIN23]) begin
      group_band = `RDS_BAND_128;
    end
  end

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

  // Query residues waiting for their rows, and the two output queues
  reg row_pending_reg;
  reg row_pending_next;
  reg [`RDS_SYM_W-1:0] row_sym_reg;
  reg [`RDS_SYM_W-1:0] row_sym_next;
  reg t_pending_reg;
  reg t_pending_next;
  reg [`RDS_SYM_W-1:0] t_pend_sym_reg;
  reg [`RDS_SYM_W-1:0] t_pend_sym_next;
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
  wire q_sym_slot;
  wire q_done;
  wire q_done_slot;
  wire t_sym_valid;
  wire [`RDS_SYM_W-1:0] t_sym;
  wire t_sym_slot;
  wire t_done;
  wire t_done_slot;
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

  // Work signals
  reg [SPAN_W-1:0] q_span;
  reg [SPAN_W-1:0] t_span;
  reg [SPAN_W-1:0] q_beat_span;
  reg [SPAN_W-1:0] t_beat_span;
  reg [`RDS_JOB_W-1:0] new_job;
  reg [`RDS_CTX_W-1:0] new_ctx;
  reg job_take;
  reg cmp_load;
  reg res_take;
  reg [`RDS_RES_W-1:0] trap_res;
  reg q_pop;
  reg t_pop;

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
    alloc_next = alloc_reg;
    start_next = start_reg;
    busy_next = busy_reg;
    started_next = started_reg;
    q_done_next = q_done_reg;
    t_done_next = t_done_reg;
    job_next = job_reg;
    ctx_next = ctx_reg;
    set_next = set_reg;
    row_pending_next = q_sym_valid;
    row_sym_next = q_sym_valid ? q_sym : row_sym_reg;
    t_pending_next = t_sym_valid;
    t_pend_sym_next = t_sym_valid ? t_sym : t_pend_sym_reg;
    qf_sym_next = qf_sym_reg;
    qf_row_next = qf_row_reg;
    qf_head_next = qf_head_reg;
    qf_tail_next = qf_tail_reg;
    tf_sym_next = tf_sym_reg;
    tf_head_next = tf_head_reg;
    tf_tail_next = tf_tail_reg;
    cf_ctx_next = cf_ctx_reg;
    cf_head_next = cf_head_reg;
    cf_tail_next = cf_tail_reg;
    cmp_valid_next = cmp_valid_reg;
    cmp_res_next = cmp_res_reg;
    cmp_ctx_next = cmp_ctx_reg;
    stream_load = 1'b0;
    q_span = {SPAN_W{1'b0}};
    t_span = {SPAN_W{1'b0}};
    q_beat_span = {SPAN_W{1'b0}};
    t_beat_span = {SPAN_W{1'b0}};
    new_job = {`RDS_JOB_W{1'b0}};
    new_ctx = pick_ctx_reg;
    job_take = 1'b0;
    cmp_load = 1'b0;
    res_take = 1'b0;
    trap_res = {`RDS_RES_W{1'b0}};
    q_pop = 1'b0;
    t_pop = 1'b0;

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
        band_other_next = d_band != group_band;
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
          q_done_next[alloc_reg] = 1'b0;
          t_done_next[alloc_reg] = 1'b0;
          job_next[alloc_reg*`RDS_JOB_W+:`RDS_JOB_W] = new_job;
          ctx_next[alloc_reg*`RDS_CTX_W+:`RDS_CTX_W] = new_ctx;
          ctx_next[alloc_reg*`RDS_CTX_W+`RDS_CTX_HELD] = 1'b1;
          set_next[alloc_reg*`RDS_SET_W+:`RDS_SET_W] = d_set;
          alloc_next = !alloc_reg;
          disp_state_next = DISP_IDLE;
        end
      end
      default: begin
        disp_state_next = DISP_IDLE;
      end
    endcase

    // Start the oldest dispatched job
    if (busy_reg[start_reg] && !started_reg[start_reg] && cf_count_reg != CTX_FULL) begin
      job_take = job_ready_i;
    end
    if (job_take) begin
      started_next[start_reg] = 1'b1;
      start_next = !start_reg;
      cf_ctx_next[cf_tail_reg*`RDS_CTX_W+:`RDS_CTX_W] = ctx_reg[start_reg*`RDS_CTX_W+:`RDS_CTX_W];
      cf_tail_next = cf_tail_reg + 2'd1;
    end

    // Free a slot once its job has started and both streams are unpacked
    if (q_done) begin
      q_done_next[q_done_slot] = 1'b1;
    end
    if (t_done) begin
      t_done_next[t_done_slot] = 1'b1;
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (busy_reg[k] && started_reg[k] && q_done_reg[k] && t_done_reg[k]) begin
        busy_next[k] = 1'b0;
      end
    end

    // Queue each query residue with the row read for it last cycle
    if (row_pending_reg) begin
      qf_sym_next[qf_tail_reg*`RDS_SYM_W+:`RDS_SYM_W] = row_sym_reg;
      qf_row_next[qf_tail_reg*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W] = rd_row_i;
      qf_tail_next = qf_tail_reg + 2'd1;
    end
    if (t_pending_reg) begin
      tf_sym_next[tf_tail_reg*`RDS_SYM_W+:`RDS_SYM_W] = t_pend_sym_reg;
      tf_tail_next = tf_tail_reg + 2'd1;
    end
    q_pop = q_ready_i && qf_count_reg != {FIFO_COUNT_W{1'b0}};
    t_pop = t_ready_i && tf_count_reg != {FIFO_COUNT_W{1'b0}};
    if (q_pop) begin
      qf_head_next = qf_head_reg + 2'd1;
    end
    if (t_pop) begin
      tf_head_next = tf_head_reg + 2'd1;
    end

    // Pass on a dispatch trap first, then the core result with its context
    trap_res[`RDS_RES_TERM] = `RDS_TERM_TRAP;
    trap_res[`RDS_RES_TAG] = trap_ctx_reg[`RDS_CTX_TAG];
    cmp_load = !cmp_valid_reg || cmp_ready_i;
    if (cmp_valid_reg && cmp_ready_i) begin
      cmp_valid_next = 1'b0;
    end
    if (cmp_load && trap_valid_reg) begin
      cmp_valid_next = 1'b1;
      cmp_res_next = trap_res;
      cmp_ctx_next = trap_ctx_reg;
      trap_valid_next = 1'b0;
    end else if (cmp_load && res_valid_i && cf_count_reg != {CTX_COUNT_W{1'b0}}) begin
      res_take = 1'b1;
      cmp_valid_next = 1'b1;
      cmp_res_next = res_i;
      cmp_ctx_next = cf_ctx_reg[cf_head_reg*`RDS_CTX_W+:`RDS_CTX_W];
      cf_head_next = cf_head_reg + 2'd1;
    end

    // Keep the queue counts
    qf_count_next = qf_count_reg + {2'd0, row_pending_reg} - {2'd0, q_pop};
    tf_count_next = tf_count_reg + {2'd0, t_pending_reg} - {2'd0, t_pop};
    cf_count_next = cf_count_reg + {2'd0, job_take} - {2'd0, res_take};
    q_ahead_next  = q_ahead_reg + {3'd0, q_done} - {3'd0, res_take};

    q_load_addr   = q_first_reg[`RDS_AXI_ADDR_W-1:4];
    t_load_addr   = t_first_reg[`RDS_AXI_ADDR_W-1:4];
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
      alloc_reg <= 1'b0;
      start_reg <= 1'b0;
      busy_reg <= {SLOTS{1'b0}};
      started_reg <= {SLOTS{1'b0}};
      q_done_reg <= {SLOTS{1'b0}};
      t_done_reg <= {SLOTS{1'b0}};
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
      q_ahead_reg <= {AHEAD_W{1'b0}};
      cmp_valid_reg <= 1'b0;
    end else begin
      disp_state_reg <= disp_state_next;
      desc_bad_reg <= desc_bad_next;
      band_other_reg <= band_other_next;
      disp_valid_reg <= disp_valid_next;
      disp_status_reg <= disp_status_next;
      disp_cause_reg <= disp_cause_next;
      disp_band_reg <= disp_band_next;
      trap_valid_reg <= trap_valid_next;
      alloc_reg <= alloc_next;
      start_reg <= start_next;
      busy_reg <= busy_next;
      started_reg <= started_next;
      q_done_reg <= q_done_next;
      t_done_reg <= t_done_next;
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
      q_ahead_reg <= q_ahead_next;
      cmp_valid_reg <= cmp_valid_next;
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
    job_reg <= job_next;
    ctx_reg <= ctx_next;
    set_reg <= set_next;
    row_sym_reg <= row_sym_next;
    t_pend_sym_reg <= t_pend_sym_next;
    qf_sym_reg <= qf_sym_next;
    qf_row_reg <= qf_row_next;
    tf_sym_reg <= tf_sym_next;
    cf_ctx_reg <= cf_ctx_next;
    cmp_res_reg <= cmp_res_next;
    cmp_ctx_reg <= cmp_ctx_next;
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
      .room_i          (q_room),
      .sym_valid_o     (q_sym_valid),
      .sym_o           (q_sym),
      .sym_slot_o      (q_sym_slot),
      .done_o          (q_done),
      .done_slot_o     (q_done_slot),
      .mark_valid_o    (qmark_valid_o),
      .mark_cause_o    (qmark_cause_o),
      .mark_index_o    (qmark_row_o)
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
      .room_i          (t_room),
      .sym_valid_o     (t_sym_valid),
      .sym_o           (t_sym),
      .sym_slot_o      (t_sym_slot),
      .done_o          (t_done),
      .done_slot_o     (t_done_slot),
      .mark_valid_o    (tmark_valid_o),
      .mark_cause_o    (tmark_cause_o),
      .mark_index_o    (tmark_col_o)
  );

  assign pick_ready_o = disp_state_reg == DISP_IDLE && !disp_valid_reg && !busy_reg[alloc_reg] && !trap_valid_reg;
  assign disp_valid_o = disp_valid_reg;
  assign disp_status_o = disp_status_reg;
  assign disp_cause_o = disp_cause_reg;
  assign disp_band_o = disp_band_reg;

  assign acq_valid_o = acquire;
  assign acq_set_o = d_set;
  assign rd_en_o = q_sym_valid && q_ahead_reg != {AHEAD_W{1'b1}};
  assign rd_set_o = set_reg[q_sym_slot*`RDS_SET_W+:`RDS_SET_W];
  assign rd_sym_o = q_sym;

  assign job_valid_o = busy_reg[start_reg] && !started_reg[start_reg] && cf_count_reg != CTX_FULL;
  assign job_o = job_reg[start_reg*`RDS_JOB_W+:`RDS_JOB_W];
  assign q_valid_o = qf_count_reg != {FIFO_COUNT_W{1'b0}};
  assign q_sym_o = qf_sym_reg[qf_head_reg*`RDS_SYM_W+:`RDS_SYM_W];
  assign q_prow_o = qf_row_reg[qf_head_reg*`RDS_PROF_ROW_W+:`RDS_PROF_ROW_W];
  assign t_valid_o = tf_count_reg != {FIFO_COUNT_W{1'b0}};
  assign t_sym_o = tf_sym_reg[tf_head_reg*`RDS_SYM_W+:`RDS_SYM_W];
  assign res_ready_o = res_take;

  assign cmp_valid_o = cmp_valid_reg;
  assign cmp_res_o = cmp_res_reg;
  assign cmp_ctx_o = cmp_ctx_reg;

  // Reserved descriptor bytes and the target slot tag are not needed
  wire unused_desc = ^{desc_reg[7], desc_reg[15:11], desc_reg[383:352], desc_reg[511:480], t_sym_slot};

  // Spans of lengths that fail validation may not fit, and such jobs never load
  wire unused_span = ^{q_beat_span[SPAN_W-1:BEATS_W], t_beat_span[SPAN_W-1:BEATS_W]};

endmodule
