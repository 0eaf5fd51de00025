// Result writer

`include "rds_defs.vh"

module rds_wrback (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // Completions from the traceback engines
    input  wire [                  `RDS_NUM_ARRAYS-1:0] cpl_valid_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] cpl_ready_o,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_RES_W-1:0] cpl_res_i,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_CTX_W-1:0] cpl_ctx_i,
    input  wire [               `RDS_NUM_ARRAYS*32-1:0] cpl_op_count_i,
    input  wire [               `RDS_NUM_ARRAYS*32-1:0] cpl_first_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_COORD_W-1:0] cpl_start_i_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_COORD_W-1:0] cpl_start_j_i,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] cpl_tb_trap_i,
    // Operation record bursts from the traceback engines
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rb_valid_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rb_ready_o,
    input  wire [  `RDS_NUM_ARRAYS*`RDS_AXI_ADDR_W-1:0] rb_addr_i,
    input  wire [                `RDS_NUM_ARRAYS*4-1:0] rb_len_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] rb_queue_i,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] rb_seq_i,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rw_valid_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rw_ready_o,
    input  wire [  `RDS_NUM_ARRAYS*`RDS_AXI_DATA_W-1:0] rw_data_i,
    input  wire [`RDS_NUM_ARRAYS*`RDS_AXI_DATA_W/8-1:0] rw_strb_i,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] rw_last_i,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rr_valid_o,
    output wire [                  `RDS_NUM_ARRAYS-1:0] rr_err_o,
    // Queue state from the queue manager
    input  wire [     `RDS_NUM_QUEUES*`RDS_QBASE_W-1:0] cpl_base_i,
    input  wire [`RDS_NUM_QUEUES*`RDS_QRING_LOG2_W-1:0] cpl_size_i,
    input  wire [       `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] cpl_prod_i,
    input  wire [                  `RDS_NUM_QUEUES-1:0] squash_i,
    input  wire [       `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    // Completion record returned
    output wire                                         done_valid_o,
    output wire [                     `RDS_QUEUE_W-1:0] done_queue_o,
    output wire [                       `RDS_IDX_W-1:0] done_seq_o,
    output wire                                         done_err_o,
    output wire                                         done_trap_o,
    output wire [                     `RDS_CAUSE_W-1:0] done_cause_o,
    output wire                                         done_last_ok_o,
    output wire [                      `RDS_DIAG_W-1:0] done_last_d_o,
    output wire [                     `RDS_SCORE_W-1:0] done_score_o,
    output wire [                       `RDS_IDX_W-1:0] done_index_o,
    output wire                                         done_screened_o,
    output wire                                         done_filtered_o,
    // Parameter set release
    output wire                                         rel_valid_o,
    output wire [                       `RDS_SET_W-1:0] rel_set_o,
    // Cells of each completion that is written
    output wire [                  `RDS_NUM_ARRAYS-1:0] cells_valid_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_SCORE_W-1:0] cells_o,
    // AXI write channels
    output wire [                    `RDS_AXI_ID_W-1:0] m_axi_awid,
    output wire [                  `RDS_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                                  7:0] m_axi_awlen,
    output wire [                                  2:0] m_axi_awsize,
    output wire [                                  1:0] m_axi_awburst,
    output wire [                                  3:0] m_axi_awcache,
    output wire [                                  2:0] m_axi_awprot,
    output wire                                         m_axi_awvalid,
    input  wire                                         m_axi_awready,
    output wire [                  `RDS_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [                `RDS_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                                         m_axi_wlast,
    output wire                                         m_axi_wvalid,
    input  wire                                         m_axi_wready,
    input  wire [                    `RDS_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                                  1:0] m_axi_bresp,
    input  wire                                         m_axi_bvalid,
    output wire                                         m_axi_bready
);

  localparam integer ENGINES = `RDS_NUM_ARRAYS;
  localparam integer SOURCES = ENGINES + 1;
  localparam [3:0] SOURCE_COUNT = SOURCES[3:0];
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer ADDR_W = `RDS_AXI_ADDR_W;
  localparam integer DATA_W = `RDS_AXI_DATA_W;
  localparam integer STRB_W = `RDS_AXI_DATA_W / 8;
  localparam integer BEAT_W = DATA_W + STRB_W + 1;
  localparam integer LIST_W = 3;
  localparam integer COUNT_W = LIST_W + 1;

  // Sources of a write: engines 0 to 3, then the completion record path
  localparam integer SRC_W = 3;
  localparam [SRC_W-1:0] SRC_CPL = 3'd4;

  // Record bursts leave one write slot free, so that a trap record always
  // finds one within its latency bound however busy the engines are.
  localparam [COUNT_W-1:0] WRITES_ALL = `RDS_AXI_MAX_WRITES;
  localparam [COUNT_W-1:0] WRITES_RECORDS = `RDS_AXI_MAX_WRITES - 1;

  // Job of an issued write
  localparam integer JOB_QUEUE = 0;
  localparam integer JOB_SEQ = JOB_QUEUE + QW;
  localparam integer JOB_W = JOB_SEQ + IDX_W;

  // Completion record path
  wire cpl_aw_valid;
  wire [ADDR_W-1:0] cpl_aw_addr;
  wire cpl_aw_take;
  wire cpl_beat_valid;
  wire [DATA_W-1:0] cpl_beat_data;
  wire cpl_beat_last;
  wire cpl_beat_take;
  wire cpl_resp;

  // Write address register
  reg aw_valid_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg [3:0] aw_len_reg;
  reg [SRC_W-1:0] aw_src_reg;
  reg [JOB_W-1:0] aw_job_reg;

  // Issued writes in order, read once for the beats and once for the response
  reg [SRC_W-1:0] issue_src_reg[0:(1<<LIST_W)-1];
  reg [JOB_W-1:0] issue_job_reg[0:(1<<LIST_W)-1];
  reg [COUNT_W-1:0] issue_tail_reg;
  reg [COUNT_W-1:0] issue_beat_reg;
  reg [COUNT_W-1:0] issue_resp_reg;

  // Header judged a cycle ahead, per engine
  reg [ENGINES-1:0] judged_reg;
  reg [ENGINES-1:0] verdict_reg;
  reg [ENGINES*QW-1:0] judged_queue_reg;
  reg [ENGINES*IDX_W-1:0] judged_seq_reg;

  // Job of each engine whose record write failed
  reg [ENGINES-1:0] failed_reg;
  reg [ENGINES-1:0] failed_next;
  reg [ENGINES*QW-1:0] failed_queue_reg;
  reg [ENGINES*QW-1:0] failed_queue_next;
  reg [ENGINES*IDX_W-1:0] failed_seq_reg;
  reg [ENGINES*IDX_W-1:0] failed_seq_next;

  // Responses routed back to the engines
  reg [ENGINES-1:0] rr_valid_reg;
  reg rr_err_reg;

  // Write data output and its skid register
  reg w_valid_reg;
  reg [BEAT_W-1:0] w_beat_reg;
  reg skid_valid_reg;
  reg [BEAT_W-1:0] skid_beat_reg;

  reg [2:0] turn_reg;

  // Find the source of each response
  wire b_take = m_axi_bvalid && rst_n;
  wire b_err = m_axi_bresp[1];
  wire [SRC_W-1:0] b_src = issue_src_reg[issue_resp_reg[LIST_W-1:0]];
  wire [JOB_W-1:0] b_job = issue_job_reg[issue_resp_reg[LIST_W-1:0]];
  assign cpl_resp = b_take && (b_src == SRC_CPL);

  // Count writes in flight, the one waiting on the address channel included
  wire [COUNT_W-1:0] issued = issue_tail_reg - issue_resp_reg +
      {{(COUNT_W - 1) {1'b0}}, aw_valid_reg};
  wire room_records = (issued < WRITES_RECORDS);
  wire room_all = (issued < WRITES_ALL);

  // Mark the job of a failed record write, until its completion leaves
  // Only the queue and sequence number of a leaving job are compared
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`RDS_CTX_W-1:0] left_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENGINES-1:0] cpl_left;
  integer e;
  always @* begin
    failed_next       = failed_reg;
    failed_queue_next = failed_queue_reg;
    failed_seq_next   = failed_seq_reg;
    left_ctx          = {`RDS_CTX_W{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      left_ctx = cpl_ctx_i[e*`RDS_CTX_W+:`RDS_CTX_W];
      cpl_left[e] = cpl_valid_i[e] && cpl_ready_o[e] &&
          (left_ctx[`RDS_CTX_QUEUE] == failed_queue_reg[e*QW+:QW]) &&
          (left_ctx[`RDS_CTX_SEQ] == failed_seq_reg[e*IDX_W+:IDX_W]);
      if (cpl_left[e]) begin
        failed_next[e] = 1'b0;
      end
      if (b_take && b_err && (b_src == e[SRC_W-1:0])) begin
        failed_next[e] = 1'b1;
        failed_queue_next[e*QW+:QW] = b_job[JOB_QUEUE+:QW];
        failed_seq_next[e*IDX_W+:IDX_W] = b_job[JOB_SEQ+:IDX_W];
      end
    end
  end

  // Judge each offered header one cycle ahead
  // A header of queue q and sequence s may go once every record of q before s
  // is visible, while s is not squashed and no write of its job has failed.
  // The verdict holds for any header of the same job, so the next burst of a
  // job can follow its previous one at once.
  reg [ENGINES-1:0] verdict;
  reg [QW-1:0] head_queue;
  reg [IDX_W-1:0] head_seq;
  reg [IDX_W-1:0] from_squash;
  always @* begin
    head_queue  = {QW{1'b0}};
    head_seq    = {IDX_W{1'b0}};
    from_squash = {IDX_W{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      head_queue = rb_queue_i[e*QW+:QW];
      head_seq = rb_seq_i[e*IDX_W+:IDX_W];
      from_squash = head_seq - squash_seq_i[head_queue*IDX_W+:IDX_W];
      verdict[e] = (cpl_prod_i[head_queue*IDX_W+:IDX_W] == head_seq) &&
          !(squash_i[head_queue] && !from_squash[IDX_W-1]) &&
          !(failed_next[e] && (failed_queue_next[e*QW+:QW] == head_queue) &&
            (failed_seq_next[e*IDX_W+:IDX_W] == head_seq));
    end
  end

  // Request the address channel
  // An error response in this cycle stops the engine's next header at once,
  // before the engine itself has seen it.
  // The pick reads it with a 3-bit index, so it has all eight entries.
  reg [(1<<SRC_W)-1:0] request;
  always @* begin
    request = {(1 << SRC_W) {1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      request[e] = rb_valid_i[e] && judged_reg[e] && verdict_reg[e] &&
          (rb_queue_i[e*QW+:QW] == judged_queue_reg[e*QW+:QW]) &&
          (rb_seq_i[e*IDX_W+:IDX_W] == judged_seq_reg[e*IDX_W+:IDX_W]) &&
          !(b_take && b_err && (b_src == e[SRC_W-1:0])) && room_records;
    end
    request[ENGINES] = cpl_aw_valid && room_all;
  end

  // Pick a source round-robin
  reg found;
  reg [2:0] chosen;
  reg [3:0] source;
  integer k;
  always @* begin
    found  = 1'b0;
    chosen = 3'd0;
    source = 4'd0;
    for (k = 1; k <= SOURCES; k = k + 1) begin
      source = {1'b0, turn_reg} + k[3:0];
      if (source >= SOURCE_COUNT) begin
        source = source - SOURCE_COUNT;
      end
      if (!found && request[source[2:0]]) begin
        found  = 1'b1;
        chosen = source[2:0];
      end
    end
  end

  // Load the address register as it empties
  wire aw_take = aw_valid_reg && m_axi_awready;
  wire aw_load = found && (!aw_valid_reg || m_axi_awready);
  wire load_cpl = (chosen == SRC_CPL);
  wire [1:0] chosen_engine = chosen[1:0];

  assign rb_ready_o = aw_load && !load_cpl ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << chosen_engine) :
      {ENGINES{1'b0}};
  assign cpl_aw_take = aw_load && load_cpl;

  wire [JOB_W-1:0] load_job = {
    rb_seq_i[chosen_engine*IDX_W+:IDX_W], rb_queue_i[chosen_engine*QW+:QW]
  };

  // Take the beats of the oldest issued write whose data is not yet out
  wire [SRC_W-1:0] w_src = issue_src_reg[issue_beat_reg[LIST_W-1:0]];
  wire w_pending = (issue_beat_reg != issue_tail_reg);
  wire w_cpl = (w_src == SRC_CPL);
  wire [1:0] w_engine = w_src[1:0];
  wire w_offer = w_cpl ? cpl_beat_valid : rw_valid_i[w_engine];
  wire w_open = w_pending && !skid_valid_reg;
  wire w_move = w_open && w_offer;

  wire [BEAT_W-1:0] w_in = w_cpl ? {cpl_beat_data, {STRB_W{1'b1}}, cpl_beat_last} :
      {rw_data_i[w_engine*DATA_W+:DATA_W], rw_strb_i[w_engine*STRB_W+:STRB_W], rw_last_i[w_engine]};
  wire w_in_last = w_in[0];

  assign rw_ready_o = (w_open && !w_cpl) ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << w_engine) :
      {ENGINES{1'b0}};
  assign cpl_beat_take = w_open && w_cpl;

  wire w_free = !w_valid_reg || m_axi_wready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg     <= 1'b0;
      issue_tail_reg   <= {COUNT_W{1'b0}};
      issue_beat_reg   <= {COUNT_W{1'b0}};
      issue_resp_reg   <= {COUNT_W{1'b0}};
      judged_reg       <= {ENGINES{1'b0}};
      verdict_reg      <= {ENGINES{1'b0}};
      failed_reg       <= {ENGINES{1'b0}};
      failed_queue_reg <= {(ENGINES * QW) {1'b0}};
      failed_seq_reg   <= {(ENGINES * IDX_W) {1'b0}};
      rr_valid_reg     <= {ENGINES{1'b0}};
      rr_err_reg       <= 1'b0;
      w_valid_reg      <= 1'b0;
      skid_valid_reg   <= 1'b0;
      turn_reg         <= 3'd0;
    end else begin
      // Address channel
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
        turn_reg     <= chosen;
      end else if (aw_take) begin
        aw_valid_reg <= 1'b0;
      end
      if (aw_take) begin
        issue_tail_reg <= issue_tail_reg + 1'b1;
      end

      // Data channel
      if (w_move && w_in_last) begin
        issue_beat_reg <= issue_beat_reg + 1'b1;
      end
      if (w_free) begin
        w_valid_reg <= skid_valid_reg || w_move;
        skid_valid_reg <= 1'b0;
      end else if (w_move) begin
        skid_valid_reg <= 1'b1;
      end

      // Response channel
      if (b_take) begin
        issue_resp_reg <= issue_resp_reg + 1'b1;
      end
      rr_valid_reg <= (b_take && !b_src[2]) ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << b_src[1:0]) :
          {ENGINES{1'b0}};
      rr_err_reg <= b_err;

      // Headers
      judged_reg <= rb_valid_i;
      verdict_reg <= verdict;
      failed_reg <= failed_next;
      failed_queue_reg <= failed_queue_next;
      failed_seq_reg <= failed_seq_next;
    end
  end

  // Payload registers need no reset
  always @(posedge clk) begin
    judged_queue_reg <= rb_queue_i;
    judged_seq_reg   <= rb_seq_i;
    if (aw_load) begin
      aw_addr_reg <= load_cpl ? cpl_aw_addr : rb_addr_i[chosen_engine*ADDR_W+:ADDR_W];
      aw_len_reg  <= load_cpl ? 4'd3 : rb_len_i[chosen_engine*4+:4];
      aw_src_reg  <= chosen;
      aw_job_reg  <= load_job;
    end
    if (aw_take) begin
      issue_src_reg[issue_tail_reg[LIST_W-1:0]] <= aw_src_reg;
      issue_job_reg[issue_tail_reg[LIST_W-1:0]] <= aw_job_reg;
    end
    if (w_free) begin
      w_beat_reg <= skid_valid_reg ? skid_beat_reg : w_in;
    end else if (w_move) begin
      skid_beat_reg <= w_in;
    end
  end

  rds_wrback_cpl u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cpl_valid_i   (cpl_valid_i),
      .cpl_ready_o   (cpl_ready_o),
      .cpl_res_i     (cpl_res_i),
      .cpl_ctx_i     (cpl_ctx_i),
      .cpl_op_count_i(cpl_op_count_i),
      .cpl_first_i   (cpl_first_i),
      .cpl_start_i_i (cpl_start_i_i),
      .cpl_start_j_i (cpl_start_j_i),
      .cpl_tb_trap_i (cpl_tb_trap_i),
      .cpl_base_i    (cpl_base_i),
      .cpl_size_i    (cpl_size_i),
      .cpl_prod_i    (cpl_prod_i),
      .squash_i      (squash_i),
      .squash_seq_i  (squash_seq_i),
      .aw_valid_o    (cpl_aw_valid),
      .aw_addr_o     (cpl_aw_addr),
      .aw_take_i     (cpl_aw_take),
      .beat_valid_o  (cpl_beat_valid),
      .beat_data_o   (cpl_beat_data),
      .beat_last_o   (cpl_beat_last),
      .beat_take_i   (cpl_beat_take),
      .resp_valid_i  (cpl_resp),
      .resp_err_i    (b_err),
      .done_valid_o  (done_valid_o),
      .done_queue_o  (done_queue_o),
      .done_seq_o    (done_seq_o),
      .done_err_o    (done_err_o),
      .done_trap_o   (done_trap_o),
      .done_cause_o  (done_cause_o),
      .done_last_ok_o(done_last_ok_o),
      .done_last_d_o (done_last_d_o),
      .done_score_o  (done_score_o),
      .done_index_o  (done_index_o),
      .done_screened_o(done_screened_o),
      .done_filtered_o(done_filtered_o),
      .rel_valid_o   (rel_valid_o),
      .rel_set_o     (rel_set_o),
      .cells_valid_o (cells_valid_o),
      .cells_o       (cells_o)
  );

  // AXI write channels
  assign m_axi_awid = `RDS_AXI_WRITE_ID;
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {4'd0, aw_len_reg};
  assign m_axi_awsize = `RDS_AXI_SIZE_16B;
  assign m_axi_awburst = `RDS_AXI_BURST_INCR;
  assign m_axi_awcache = `RDS_AXI_CACHE;
  assign m_axi_awprot = `RDS_AXI_PROT;
  assign m_axi_awvalid = aw_valid_reg && rst_n;
  assign m_axi_wdata = w_beat_reg[BEAT_W-1-:DATA_W];
  assign m_axi_wstrb = w_beat_reg[1+:STRB_W];
  assign m_axi_wlast = w_beat_reg[0];
  assign m_axi_wvalid = w_valid_reg && rst_n;
  assign m_axi_bready = rst_n;

  // Route the responses
  assign rr_valid_o = rr_valid_reg;
  assign rr_err_o = {ENGINES{rr_err_reg}};

  // All writes use one ID, so responses return in issue order. OKAY and
  // EXOKAY both count as success.
  wire unused_response = ^{m_axi_bid, m_axi_bresp[0]};

endmodule
