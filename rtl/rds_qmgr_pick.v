// Job pick and descriptor fetch

`include "rds_defs.vh"

module rds_qmgr_pick (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [             `RDS_NUM_ARRAYS-1:0] pick_enable_i,
    input  wire [             `RDS_NUM_ARRAYS-1:0] leader_mask_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] eligible_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] fits_i,
    input  wire [           `RDS_NUM_QUEUES*2-1:0] queue_leader_i,
    input  wire [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] fetch_index_i,
    input  wire [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] fetch_seq_i,
    input  wire [`RDS_NUM_QUEUES*`RDS_QBASE_W-1:0] desc_base_i,
    input  wire [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] desc_slot_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] squash_i,
    input  wire [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    output reg  [             `RDS_NUM_QUEUES-1:0] pick_o,
    // Descriptor read requests
    output wire                                    req_valid_o,
    input  wire                                    req_ready_i,
    output wire [             `RDS_AXI_ADDR_W-1:0] req_addr_o,
    output wire [                            15:0] req_len_o,
    input  wire                                    rsp_valid_i,
    output wire                                    rsp_ready_o,
    input  wire [             `RDS_AXI_DATA_W-1:0] rsp_data_i,
    input  wire                                    rsp_err_i,
    input  wire                                    rsp_last_i,
    // Picked descriptors to the group leaders
    output wire [             `RDS_NUM_ARRAYS-1:0] pick_valid_o,
    input  wire [             `RDS_NUM_ARRAYS-1:0] pick_ready_i,
    output wire [                 `RDS_DESC_W-1:0] pick_desc_o,
    output wire [                  `RDS_CTX_W-1:0] pick_ctx_o,
    input  wire [             `RDS_NUM_ARRAYS-1:0] disp_valid_i,
    input  wire [ `RDS_NUM_ARRAYS*`RDS_DISP_W-1:0] disp_status_i,
    input  wire [`RDS_NUM_ARRAYS*`RDS_CAUSE_W-1:0] disp_cause_i,
    input  wire [           `RDS_NUM_ARRAYS*2-1:0] disp_band_i,
    // Dispatch answers and dropped descriptors, per queue
    output reg  [             `RDS_NUM_QUEUES-1:0] disp_valid_o,
    output reg  [ `RDS_NUM_QUEUES*`RDS_DISP_W-1:0] disp_status_o,
    output reg  [`RDS_NUM_QUEUES*`RDS_CAUSE_W-1:0] disp_cause_o,
    output reg  [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] disp_index_o,
    output reg  [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] disp_seq_o,
    output reg  [           `RDS_NUM_QUEUES*2-1:0] disp_band_o,
    output reg  [             `RDS_NUM_QUEUES-1:0] desc_drop_o
);

  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer LEADERS = `RDS_NUM_ARRAYS;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer BASE_W = `RDS_QBASE_W;
  localparam integer DATA_W = `RDS_AXI_DATA_W;
  localparam integer BEATS = `RDS_DESC_BEATS;
  localparam integer BEAT_LAST_INT = BEATS - 1;
  localparam [1:0] BEAT_LAST = BEAT_LAST_INT[1:0];

  // Leader states
  localparam [2:0] LEADER_IDLE = 3'd0;
  localparam [2:0] LEADER_REQUEST = 3'd1;
  localparam [2:0] LEADER_FETCH = 3'd2;
  localparam [2:0] LEADER_OFFER = 3'd3;
  localparam [2:0] LEADER_ANSWER = 3'd4;
  localparam [2:0] LEADER_LOAD = 3'd5;
  localparam [2:0] LEADER_SUM = 3'd6;
  localparam integer LOW_W = 32 - `RDS_QRING_ALIGN;

  // Return order, deep enough for a live fetch of every leader and the dead
  // fetches of the picks they gave up
  localparam integer ORDER_DEPTH = 8;
  localparam integer ORDER_W = 4;
  localparam [ORDER_W-1:0] ORDER_FULL = ORDER_DEPTH[ORDER_W-1:0];

  reg [2:0] state_reg[0:LEADERS-1];
  reg [2:0] state_next[0:LEADERS-1];
  reg [QW-1:0] queue_reg[0:LEADERS-1];
  reg [QW-1:0] queue_next[0:LEADERS-1];
  reg [IDX_W-1:0] index_reg[0:LEADERS-1];
  reg [IDX_W-1:0] index_next[0:LEADERS-1];
  reg [IDX_W-1:0] seq_reg[0:LEADERS-1];
  reg [IDX_W-1:0] seq_next[0:LEADERS-1];
  reg [BASE_W-1:0] base_reg[0:LEADERS-1];
  reg [BASE_W-1:0] base_next[0:LEADERS-1];
  reg [IDX_W-1:0] slot_reg[0:LEADERS-1];
  reg [IDX_W-1:0] slot_next[0:LEADERS-1];
  reg [BASE_W-1:0] addr_reg[0:LEADERS-1];
  reg [BASE_W-1:0] addr_next[0:LEADERS-1];
  reg [QW-1:0] last_reg[0:LEADERS-1];
  reg [QW-1:0] last_next[0:LEADERS-1];

  // Shared request stage and return order
  reg req_valid_reg;
  reg req_valid_next;
  reg [`RDS_AXI_ADDR_W-1:0] req_addr_reg;
  reg [`RDS_AXI_ADDR_W-1:0] req_addr_next;
  reg [1:0] req_turn_reg;
  reg [1:0] req_turn_next;
  reg [1:0] order_reg[0:ORDER_DEPTH-1];
  reg [1:0] order_next[0:ORDER_DEPTH-1];
  reg order_dead_reg[0:ORDER_DEPTH-1];
  reg order_dead_next[0:ORDER_DEPTH-1];
  reg [ORDER_W-1:0] order_count_reg;
  reg [ORDER_W-1:0] order_count_next;

  // Descriptor assembly
  reg [`RDS_DESC_W-1:0] desc_reg;
  reg [`RDS_DESC_W-1:0] desc_next;
  reg [1:0] beat_reg;
  reg [1:0] beat_next;
  reg err_reg;
  reg err_next;
  reg offer_reg;
  reg offer_next;

  wire [1:0] head = order_reg[0];
  wire head_dead = order_dead_reg[0];
  wire [QW-1:0] head_queue = queue_reg[head];
  wire [IDX_W-1:0] head_seq = seq_reg[head];
  wire order_empty = (order_count_reg == {ORDER_W{1'b0}});
  wire order_full = (order_count_reg == ORDER_FULL);
  wire rsp_take = rsp_valid_i && !offer_reg && !order_empty;
  wire rsp_done = rsp_take && (rsp_last_i || (beat_reg == BEAT_LAST));
  wire offer_taken = offer_reg && pick_ready_i[head];

  integer a;
  integer k;
  integer q;
  integer e;
  reg found;
  reg [QW-1:0] choice;
  reg fit_found;
  reg [QW-1:0] fit_choice;
  reg [QW-1:0] candidate;
  reg request_found;
  reg [1:0] request_leader;
  reg [1:0] request_candidate;
  reg order_pop;
  reg order_push;
  reg sum_carry;
  reg [LOW_W-1:0] sum_low;
  reg [BASE_W-LOW_W-1:0] sum_high;
  reg answer_due;
  reg [2:0] order_slot;

  // Give up a job that its queue's squash covers before the offer
  // In LOAD the job's sequence number is still the queue's FETCH.SEQ.
  reg [LEADERS-1:0] abandon;
  reg [IDX_W-1:0] job_seq;
  reg [IDX_W-1:0] job_from_squash;
  reg job_early;
  integer n;

  always @* begin
    job_seq = {IDX_W{1'b0}};
    job_from_squash = {IDX_W{1'b0}};
    job_early = 1'b0;
    for (n = 0; n < LEADERS; n = n + 1) begin
      job_early = (state_reg[n] == LEADER_LOAD) || (state_reg[n] == LEADER_SUM) ||
          (state_reg[n] == LEADER_REQUEST) || (state_reg[n] == LEADER_FETCH);
      job_seq = (state_reg[n] == LEADER_LOAD) ? fetch_seq_i[queue_reg[n]*IDX_W+:IDX_W] : seq_reg[n];
      job_from_squash = job_seq - squash_seq_i[queue_reg[n]*IDX_W+:IDX_W];
      abandon[n] = job_early && squash_i[queue_reg[n]] && !job_from_squash[IDX_W-1];
    end
  end

  always @* begin
    pick_o            = {QUEUES{1'b0}};
    disp_valid_o      = {QUEUES{1'b0}};
    disp_status_o     = {(QUEUES * `RDS_DISP_W) {1'b0}};
    disp_cause_o      = {(QUEUES * `RDS_CAUSE_W) {1'b0}};
    disp_index_o      = {(QUEUES * IDX_W) {1'b0}};
    disp_seq_o        = {(QUEUES * IDX_W) {1'b0}};
    disp_band_o       = {(QUEUES * 2) {1'b0}};
    desc_drop_o       = {QUEUES{1'b0}};
    req_valid_next    = req_valid_reg;
    req_addr_next     = req_addr_reg;
    req_turn_next     = req_turn_reg;
    order_count_next  = order_count_reg;
    desc_next         = desc_reg;
    beat_next         = beat_reg;
    err_next          = err_reg;
    offer_next        = offer_reg;
    order_pop         = 1'b0;
    order_push        = 1'b0;
    answer_due        = 1'b0;
    sum_carry         = 1'b0;
    sum_low           = {LOW_W{1'b0}};
    sum_high          = {(BASE_W - LOW_W) {1'b0}};
    order_slot        = 3'd0;
    request_found     = 1'b0;
    request_leader    = 2'd0;
    request_candidate = 2'd0;
    q                 = 0;
    found             = 1'b0;
    choice            = {QW{1'b0}};
    fit_found         = 1'b0;
    fit_choice        = {QW{1'b0}};
    candidate         = {QW{1'b0}};
    for (a = 0; a < LEADERS; a = a + 1) begin
      state_next[a] = state_reg[a];
      queue_next[a] = queue_reg[a];
      index_next[a] = index_reg[a];
      seq_next[a]   = seq_reg[a];
      base_next[a]  = base_reg[a];
      slot_next[a]  = slot_reg[a];
      addr_next[a]  = addr_reg[a];
      last_next[a]  = last_reg[a];
    end
    for (e = 0; e < ORDER_DEPTH; e = e + 1) begin
      order_next[e]      = order_reg[e];
      order_dead_next[e] = order_dead_reg[e] || abandon[order_reg[e]];
    end

    // Pick round-robin among the queues of each group
    // A queue whose parked job now fits goes first, because that job will
    // not park again.
    for (a = 0; a < LEADERS; a = a + 1) begin
      found      = 1'b0;
      choice     = {QW{1'b0}};
      fit_found  = 1'b0;
      fit_choice = {QW{1'b0}};
      for (k = 1; k <= QUEUES; k = k + 1) begin
        candidate = last_reg[a] + k[QW-1:0];
        if (eligible_i[candidate] && (queue_leader_i[candidate*2+:2] == a[1:0])) begin
          if (!found) begin
            found  = 1'b1;
            choice = candidate;
          end
          if (!fit_found && fits_i[candidate]) begin
            fit_found  = 1'b1;
            fit_choice = candidate;
          end
        end
      end
      if (fit_found) begin
        choice = fit_choice;
      end
      if (found && pick_enable_i[a] && leader_mask_i[a] && pick_ready_i[a] &&
          (state_reg[a] == LEADER_IDLE)) begin
        pick_o[choice] = 1'b1;
        state_next[a]  = LEADER_LOAD;
        queue_next[a]  = choice;
        last_next[a]   = choice;
      end

      // Read the picked queue's indices in the next cycle, off the pick path
      // The queue takes the pick into its indices only at the end of this cycle.
      if (state_reg[a] == LEADER_LOAD) begin
        index_next[a] = fetch_index_i[queue_reg[a]*IDX_W+:IDX_W];
        seq_next[a]   = fetch_seq_i[queue_reg[a]*IDX_W+:IDX_W];
        base_next[a]  = desc_base_i[queue_reg[a]*BASE_W+:BASE_W];
        slot_next[a]  = desc_slot_i[queue_reg[a]*IDX_W+:IDX_W];
        state_next[a] = LEADER_SUM;
      end

      // Form the descriptor address
      // The upper half is incremented beside the lower add and then selected,
      // because one 58-bit carry chain does not fit the cycle.
      if (state_reg[a] == LEADER_SUM) begin
        {sum_carry, sum_low} = {1'b0, base_reg[a][LOW_W-1:0]} +
            {{(LOW_W + 1 - IDX_W) {1'b0}}, slot_reg[a]};
        sum_high = base_reg[a][BASE_W-1:LOW_W] + 1'b1;
        addr_next[a] = {sum_carry ? sum_high : base_reg[a][BASE_W-1:LOW_W], sum_low};
        state_next[a] = LEADER_REQUEST;
      end

      // Drop a squashed job at once and free the leader
      // A fetch already issued stays in the return order as a dead entry. The
      // round-robin turn goes back to the dropped queue, so that a job squashed
      // back by a partition change is picked again before queues behind it.
      if (abandon[a]) begin
        desc_drop_o[queue_reg[a]] = 1'b1;
        state_next[a] = LEADER_IDLE;
        last_next[a] = queue_reg[a] - 1'b1;
      end
    end

    // Load the request stage round-robin among waiting leaders
    // The stage holds while the return order is full.
    if (req_valid_reg && req_ready_i) begin
      req_valid_next = 1'b0;
    end
    for (k = 1; k <= LEADERS; k = k + 1) begin
      request_candidate = req_turn_reg + k[1:0];
      if (!request_found && !order_full && (state_reg[request_candidate] == LEADER_REQUEST) &&
          !abandon[request_candidate]) begin
        request_found  = 1'b1;
        request_leader = request_candidate;
      end
    end
    if (request_found && (!req_valid_reg || req_ready_i)) begin
      req_valid_next = 1'b1;
      req_addr_next = {addr_reg[request_leader], {`RDS_QRING_ALIGN{1'b0}}};
      req_turn_next = request_leader;
      state_next[request_leader] = LEADER_FETCH;
      order_push = 1'b1;
    end

    // Collect the four beats of the head descriptor
    if (rsp_take) begin
      desc_next[beat_reg*DATA_W+:DATA_W] = rsp_data_i;
      beat_next = beat_reg + 1'b1;
      if (rsp_err_i) begin
        err_next = 1'b1;
      end
    end
    if (rsp_done) begin
      beat_next = 2'd0;
      if (head_dead || abandon[head]) begin
        // Discard the returns of a job given up
        err_next  = 1'b0;
        order_pop = 1'b1;
      end else begin
        offer_next = 1'b1;
        state_next[head] = LEADER_OFFER;
      end
    end

    // Hand the descriptor to the leader
    if (offer_taken) begin
      offer_next = 1'b0;
      err_next = 1'b0;
      order_pop = 1'b1;
      state_next[head] = LEADER_ANSWER;
    end

    // Route each dispatch answer to its queue
    for (a = 0; a < LEADERS; a = a + 1) begin
      answer_due = (state_reg[a] == LEADER_ANSWER) ||
          ((state_reg[a] == LEADER_OFFER) && offer_taken && (head == a[1:0]));
      if (disp_valid_i[a] && answer_due) begin
        q = {28'd0, queue_reg[a]};
        disp_valid_o[q] = 1'b1;
        disp_status_o[q*`RDS_DISP_W+:`RDS_DISP_W] = disp_status_i[a*`RDS_DISP_W+:`RDS_DISP_W];
        disp_cause_o[q*`RDS_CAUSE_W+:`RDS_CAUSE_W] = disp_cause_i[a*`RDS_CAUSE_W+:`RDS_CAUSE_W];
        disp_index_o[q*IDX_W+:IDX_W] = index_reg[a];
        disp_seq_o[q*IDX_W+:IDX_W] = seq_reg[a];
        disp_band_o[q*2+:2] = disp_band_i[a*2+:2];
        state_next[a] = LEADER_IDLE;
      end
    end

    // Keep the return order
    if (order_pop) begin
      for (e = 0; e < ORDER_DEPTH - 1; e = e + 1) begin
        order_next[e]      = order_reg[e+1];
        order_dead_next[e] = order_dead_reg[e+1] || abandon[order_reg[e+1]];
      end
    end
    if (order_push) begin
      order_slot = order_count_reg[2:0] - {2'd0, order_pop};
      order_next[order_slot] = request_leader;
      order_dead_next[order_slot] = 1'b0;
    end
    order_count_next = order_count_reg + {{(ORDER_W - 1) {1'b0}}, order_push} -
        {{(ORDER_W - 1) {1'b0}}, order_pop};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg   <= 1'b0;
      req_turn_reg    <= 2'd0;
      order_count_reg <= {ORDER_W{1'b0}};
      beat_reg        <= 2'd0;
      err_reg         <= 1'b0;
      offer_reg       <= 1'b0;
      for (a = 0; a < LEADERS; a = a + 1) begin
        state_reg[a] <= LEADER_IDLE;
        last_reg[a]  <= {QW{1'b1}};
        queue_reg[a] <= {QW{1'b0}};
      end
      for (e = 0; e < ORDER_DEPTH; e = e + 1) begin
        order_reg[e]      <= 2'd0;
        order_dead_reg[e] <= 1'b0;
      end
    end else begin
      req_valid_reg   <= req_valid_next;
      req_turn_reg    <= req_turn_next;
      order_count_reg <= order_count_next;
      beat_reg        <= beat_next;
      err_reg         <= err_next;
      offer_reg       <= offer_next;
      for (a = 0; a < LEADERS; a = a + 1) begin
        state_reg[a] <= state_next[a];
        last_reg[a]  <= last_next[a];
        queue_reg[a] <= queue_next[a];
      end
      for (e = 0; e < ORDER_DEPTH; e = e + 1) begin
        order_reg[e]      <= order_next[e];
        order_dead_reg[e] <= order_dead_next[e];
      end
    end
  end

  // Payload registers need no reset
  always @(posedge clk) begin
    req_addr_reg <= req_addr_next;
    desc_reg     <= desc_next;
    for (a = 0; a < LEADERS; a = a + 1) begin
      index_reg[a] <= index_next[a];
      seq_reg[a]   <= seq_next[a];
      base_reg[a]  <= base_next[a];
      slot_reg[a]  <= slot_next[a];
      addr_reg[a]  <= addr_next[a];
    end
  end

  // Request port
  assign req_valid_o = req_valid_reg;
  assign req_addr_o = req_addr_reg;
  assign req_len_o = `RDS_DESC_BYTES;
  assign rsp_ready_o = !offer_reg && !order_empty;

  // Offer port
  assign pick_valid_o = offer_reg ? ({{(LEADERS - 1) {1'b0}}, 1'b1} << head) : {LEADERS{1'b0}};

  // A descriptor that came back with a read error is passed on as zeros,
  // so that its tag reads 0 in the trap record.
  assign pick_desc_o = err_reg ? {`RDS_DESC_W{1'b0}} : desc_reg;

  reg [`RDS_CTX_W-1:0] job_context;
  always @* begin
    job_context = {`RDS_CTX_W{1'b0}};
    job_context[`RDS_CTX_QUEUE] = head_queue;
    job_context[`RDS_CTX_SEQ] = head_seq;
    job_context[`RDS_CTX_DIDX] = index_reg[head];
    job_context[`RDS_CTX_CAUSE] = err_reg ? `RDS_CAUSE_AXI_READ : `RDS_CAUSE_NONE;
  end
  assign pick_ctx_o = job_context;

endmodule
