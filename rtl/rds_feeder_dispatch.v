// Feeder dispatch and validation

`include "rds_defs.vh"

module rds_feeder_dispatch #(
    parameter BEAT_ADDR_W = `RDS_AXI_ADDR_W - 4,
    parameter BEATS_W     = 11
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] pick_band_i,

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
    output wire                     acq_valid_o,
    output wire [   `RDS_SET_W-1:0] acq_set_o,
    input  wire                     acq_grant_i,
    input  wire                     acq_unpub_i,
    input  wire [4*`RDS_GAP_W-1:0] acq_gaps_i,

    // Slot for the next job
    input wire slot_free_i,

    // Dispatch trap waiting for the completion port
    output wire                  trap_valid_o,
    output wire [`RDS_CTX_W-1:0] trap_ctx_o,
    input  wire                  trap_take_i,

    // Job loaded into the free slot
    output wire                    load_o,
    output wire [  `RDS_JOB_W-1:0] load_job_o,
    output wire [  `RDS_CTX_W-1:0] load_ctx_o,
    output wire                    load_alpha_o,
    output wire [ BEAT_ADDR_W-1:0] q_load_beat_addr_o,
    output wire [     BEATS_W-1:0] q_load_beats_o,
    output wire [             3:0] q_load_lane_o,
    output wire [             1:0] q_load_sub_o,
    output wire [`RDS_COORD_W-1:0] q_load_inwin_o,
    output wire [`RDS_COORD_W-1:0] q_load_len_o,
    output wire [ BEAT_ADDR_W-1:0] t_load_beat_addr_o,
    output wire [     BEATS_W-1:0] t_load_beats_o,
    output wire [             3:0] t_load_lane_o,
    output wire [             1:0] t_load_sub_o,
    output wire [`RDS_COORD_W-1:0] t_load_inwin_o,
    output wire [`RDS_COORD_W-1:0] t_load_len_o,

    // Screening of the loaded job
    output wire                    load_screen_o,
    output wire [`RDS_LIMIT_W-1:0] load_limit_o,
    output wire                    load_query_long_o,
    output wire                    load_at_once_o,

    // Job in the check that fits the band it was judged for
    output wire       check_fit_o,
    output wire [1:0] check_band_o
);

  localparam SPAN_W = 17;
  localparam [`RDS_COORD_W-1:0] DNA_MAX = `RDS_DNA_MAX_LEN;
  localparam [`RDS_COORD_W-1:0] PROT_MAX = `RDS_PROT_MAX_LEN;

  // Dispatch states
  localparam [2:0] DISP_IDLE = 3'd0;
  localparam [2:0] DISP_WINDOW = 3'd1;
  localparam [2:0] DISP_CLIP = 3'd2;
  localparam [2:0] DISP_SPAN = 3'd3;
  localparam [2:0] DISP_CHECK = 3'd4;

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

  // Column axis of a screened job, and whether its length difference alone filters it
  reg query_long_reg;
  reg query_long_next;
  reg [`RDS_COORD_W:0] len_diff_reg;
  reg [`RDS_COORD_W:0] len_diff_next;
  reg at_once_reg;
  reg at_once_next;

  // Trap completion waiting for the completion port
  reg trap_valid_reg;
  reg trap_valid_next;
  reg [`RDS_CTX_W-1:0] trap_ctx_reg;
  reg [`RDS_CTX_W-1:0] trap_ctx_next;

  // Descriptor fields
  wire [1:0] d_mode = desc_reg[`RDS_DESC_MODE];
  wire d_tb = desc_reg[`RDS_DESC_TB];
  wire d_alpha = desc_reg[`RDS_DESC_ALPHA];
  wire [1:0] d_band = desc_reg[`RDS_DESC_BAND];
  wire d_zdrop_en = desc_reg[`RDS_DESC_ZDROP_EN];
  wire d_screen = desc_reg[`RDS_DESC_SCREEN];
  wire [`RDS_LIMIT_W-1:0] d_limit = desc_reg[`RDS_DESC_LIMIT];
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
  wire rule_screen = d_screen && (d_mode != `RDS_MODE_GLOBAL || d_tb);

  // The longer sequence gives the columns, the target on a tie
  wire query_long = d_qlen > d_tlen;
  wire [`RDS_COORD_W:0] len_diff = query_long ? {1'b0, d_qlen} - {1'b0, d_tlen} :
      {1'b0, d_tlen} - {1'b0, d_qlen};
  wire read_bad = pick_ctx_reg[`RDS_CTX_CAUSE] != `RDS_CAUSE_NONE;

  // A screened job filtered at once reads neither sequence
  wire read_none = d_screen && at_once_reg;

  // Checks are taken a cycle before the dispatch to keep the acquire path short
  // The band is judged again when the pick band has moved since, so that the
  // dispatch validates against the partition of its own cycle.
  reg desc_bad_reg;
  reg desc_bad_next;
  reg band_other_reg;
  reg band_other_next;
  reg [1:0] judged_band_reg;
  reg [1:0] judged_band_next;
  wire band_moved = pick_band_i != judged_band_reg;
  wire check_fit = disp_state_reg == DISP_CHECK && !read_bad && !desc_bad_reg && !band_other_reg;
  wire acquire = check_fit && !band_moved;

  // Work signals
  reg [SPAN_W-1:0] q_span;
  reg [SPAN_W-1:0] t_span;
  reg [SPAN_W-1:0] q_beat_span;
  reg [SPAN_W-1:0] t_beat_span;
  reg [`RDS_JOB_W-1:0] new_job;
  reg [`RDS_CTX_W-1:0] new_ctx;
  reg load;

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
    t_beats_next = t_beats_reg;
    desc_bad_next = desc_bad_reg;
    band_other_next = band_other_reg;
    judged_band_next = judged_band_reg;
    disp_valid_next = 1'b0;
    disp_status_next = disp_status_reg;
    disp_cause_next = disp_cause_reg;
    disp_band_next = disp_band_reg;
    query_long_next = query_long_reg;
    len_diff_next = len_diff_reg;
    at_once_next = at_once_reg;
    trap_valid_next = trap_valid_reg && !trap_take_i;
    trap_ctx_next = trap_ctx_reg;
    load = 1'b0;
    q_span = {SPAN_W{1'b0}};
    t_span = {SPAN_W{1'b0}};
    q_beat_span = {SPAN_W{1'b0}};
    t_beat_span = {SPAN_W{1'b0}};
    new_job = {`RDS_JOB_W{1'b0}};
    new_ctx = pick_ctx_reg;

    // Fill the context from the descriptor
    new_ctx[`RDS_CTX_SET] = d_set;
    new_ctx[`RDS_CTX_TB_EN] = d_tb;
    new_ctx[`RDS_CTX_RBUF_ADDR] = d_rbase;
    new_ctx[`RDS_CTX_RBUF_SIZE] = d_rsize;
    new_ctx[`RDS_CTX_TAG] = read_bad ? 16'd0 : d_tag;
    new_ctx[`RDS_CTX_HELD] = 1'b0;
    new_ctx[`RDS_CTX_RAN] = 1'b0;
    new_ctx[`RDS_CTX_MODE] = d_mode;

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
        query_long_next = query_long;
        len_diff_next = len_diff;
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
        at_once_next = len_diff_reg > {1'b0, d_limit};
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
        desc_bad_next = rule_mode || rule_band || rule_zdrop || rule_len || rule_rsize || rule_rbase ||
            rule_screen;
        band_other_next = d_band != pick_band_i;
        judged_band_next = pick_band_i;
        q_beats_next = (q_inwin_reg == 16'd0 || read_none) ? {BEATS_W{1'b0}} :
            q_beat_span[BEATS_W-1:0] + 11'd1;
        t_beats_next = (t_inwin_reg == 16'd0 || read_none) ? {BEATS_W{1'b0}} :
            t_beat_span[BEATS_W-1:0] + 11'd1;

        // Give the streams an empty window for a job filtered at once
        if (read_none) begin
          q_inwin_next = {`RDS_COORD_W{1'b0}};
          t_inwin_next = {`RDS_COORD_W{1'b0}};
        end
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
        end else if (band_moved) begin
          disp_state_next = DISP_SPAN;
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
          load = 1'b1;
          disp_state_next = DISP_IDLE;
        end
      end
      default: begin
        disp_state_next = DISP_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_state_reg <= DISP_IDLE;
      desc_bad_reg <= 1'b0;
      band_other_reg <= 1'b0;
      judged_band_reg <= `RDS_BAND_64;
      disp_valid_reg <= 1'b0;
      disp_status_reg <= `RDS_DISP_DISPATCHED;
      disp_cause_reg <= `RDS_CAUSE_NONE;
      disp_band_reg <= `RDS_BAND_64;
      trap_valid_reg <= 1'b0;
    end else begin
      disp_state_reg <= disp_state_next;
      desc_bad_reg <= desc_bad_next;
      band_other_reg <= band_other_next;
      judged_band_reg <= judged_band_next;
      disp_valid_reg <= disp_valid_next;
      disp_status_reg <= disp_status_next;
      disp_cause_reg <= disp_cause_next;
      disp_band_reg <= disp_band_next;
      trap_valid_reg <= trap_valid_next;
    end
  end

  // Descriptor and address payloads need no reset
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
    query_long_reg <= query_long_next;
    len_diff_reg <= len_diff_next;
    at_once_reg <= at_once_next;
  end

  assign pick_ready_o = disp_state_reg == DISP_IDLE && !disp_valid_reg && slot_free_i && !trap_valid_reg;
  assign disp_valid_o = disp_valid_reg;
  assign disp_status_o = disp_status_reg;
  assign disp_cause_o = disp_cause_reg;
  assign disp_band_o = disp_band_reg;

  assign acq_valid_o = acquire;
  assign acq_set_o = d_set;

  assign trap_valid_o = trap_valid_reg;
  assign trap_ctx_o = trap_ctx_reg;

  // Report a dispatch trap with the answer, from the context of its record
  assign fault_valid_o = disp_valid_reg && (disp_status_reg == `RDS_DISP_TRAP);
  assign fault_queue_o = trap_ctx_reg[`RDS_CTX_QUEUE];
  assign fault_seq_o = trap_ctx_reg[`RDS_CTX_SEQ];
  assign fault_index_o = trap_ctx_reg[`RDS_CTX_DIDX];
  assign fault_cause_o = trap_ctx_reg[`RDS_CTX_CAUSE];

  // A dispatched job holds its set from here on
  reg [`RDS_CTX_W-1:0] load_ctx;
  always @(*) begin
    load_ctx = new_ctx;
    load_ctx[`RDS_CTX_HELD] = 1'b1;
  end

  assign load_o = load;
  assign load_job_o = new_job;
  assign load_ctx_o = load_ctx;
  assign load_alpha_o = d_alpha;
  assign q_load_beat_addr_o = q_first_reg[`RDS_AXI_ADDR_W-1:4];
  assign q_load_beats_o = q_beats_reg;
  assign q_load_lane_o = q_first_reg[3:0];
  assign q_load_sub_o = d_qstart[1:0];
  assign q_load_inwin_o = q_inwin_reg;
  assign q_load_len_o = d_qlen;
  assign t_load_beat_addr_o = t_first_reg[`RDS_AXI_ADDR_W-1:4];
  assign t_load_beats_o = t_beats_reg;
  assign t_load_lane_o = t_first_reg[3:0];
  assign t_load_sub_o = d_tstart[1:0];
  assign t_load_inwin_o = t_inwin_reg;
  assign t_load_len_o = d_tlen;
  assign load_screen_o = d_screen;
  assign load_limit_o = d_limit;
  assign load_query_long_o = query_long_reg;
  assign load_at_once_o = at_once_reg;
  assign check_fit_o = check_fit;
  assign check_band_o = judged_band_reg;

  // Reserved descriptor bytes are not needed
  wire unused_desc = ^{desc_reg[15:11], desc_reg[383:368], desc_reg[511:480]};

  // Spans of lengths that fail validation may not fit, and such jobs never load
  wire unused_span = ^{q_beat_span[SPAN_W-1:BEATS_W], t_beat_span[SPAN_W-1:BEATS_W]};

endmodule
