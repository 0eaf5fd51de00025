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
    input  wire [             `RDS_NUM_QUEUES-1:0] halting_i,
    input  wire [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] halt_squash_seq_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] back_i,
    input  wire [  `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] back_seq_i,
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
    output reg  [             `RDS_NUM_QUEUES-1:0] disp_squashed_o,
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

  // One-hot copies of each leader's queue, one for each group of fields that
  // it selects
  // A binary queue number would select through mux trees whose first level
  // loads each bit hundreds of times. Every copy is loaded with the decode of
  // queue_next, so each equals the decode of queue_reg in every cycle.
  reg [QUEUES-1:0] queue_hot_next[0:LEADERS-1];
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_flag_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_halt_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_back_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_job_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_fetch_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_base_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_slot_reg;
  (* keep *) reg [LEADERS*QUEUES-1:0] hot_route_reg;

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
  integer e;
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

  // Select the fields of each leader's queue through its one-hot copies
  // A queue squashes from the start of its halt while halting, else from the
  // start of its squash-back while that runs. Each sequence number is
  // compared with both starts, and halting picks the result last, because it
  // arrives late from the trap unit. A job that its queue's squash covers
  // before the offer is given up; in LOAD its sequence number is still the
  // queue's FETCH.SEQ. The job's verdict at its answer is formed here too, so
  // that no subtraction follows the answer routing into the squash-back count.
  wire [LEADERS-1:0] abandon;
  wire [LEADERS-1:0] answer_squashed;
  wire [LEADERS*IDX_W-1:0] load_index;
  wire [LEADERS*IDX_W-1:0] load_seq;
  wire [LEADERS*BASE_W-1:0] load_base;
  wire [LEADERS*IDX_W-1:0] load_slot;
  genvar g;

  generate
    for (g = 0; g < LEADERS; g = g + 1) begin : g_leader
      reg [IDX_W-1:0] halt_seq;
      reg [IDX_W-1:0] back_seq;
      reg [IDX_W-1:0] job_fetch_seq;
      reg [IDX_W-1:0] fetch_index;
      reg [IDX_W-1:0] fetch_seq;
      reg [BASE_W-1:0] base;
      reg [IDX_W-1:0] slot;
      integer i;

      always @* begin
        halt_seq      = {IDX_W{1'b0}};
        back_seq      = {IDX_W{1'b0}};
        job_fetch_seq = {IDX_W{1'b0}};
        fetch_index   = {IDX_W{1'b0}};
        fetch_seq     = {IDX_W{1'b0}};
        base          = {BASE_W{1'b0}};
        slot          = {IDX_W{1'b0}};
        for (i = 0; i < QUEUES; i = i + 1) begin
          halt_seq = halt_seq |
              (halt_squash_seq_i[i*IDX_W+:IDX_W] & {IDX_W{hot_halt_reg[g*QUEUES+i]}});
          back_seq = back_seq | (back_seq_i[i*IDX_W+:IDX_W] & {IDX_W{hot_back_reg[g*QUEUES+i]}});
          job_fetch_seq = job_fetch_seq |
              (fetch_seq_i[i*IDX_W+:IDX_W] & {IDX_W{hot_job_reg[g*QUEUES+i]}});
          fetch_index = fetch_index |
              (fetch_index_i[i*IDX_W+:IDX_W] & {IDX_W{hot_fetch_reg[g*QUEUES+i]}});
          fetch_seq = fetch_seq |
              (fetch_seq_i[i*IDX_W+:IDX_W] & {IDX_W{hot_fetch_reg[g*QUEUES+i]}});
          base = base | (desc_base_i[i*BASE_W+:BASE_W] & {BASE_W{hot_base_reg[g*QUEUES+i]}});
          slot = slot | (desc_slot_i[i*IDX_W+:IDX_W] & {IDX_W{hot_slot_reg[g*QUEUES+i]}});
        end
      end

      wire queue_halting = |(hot_flag_reg[g*QUEUES+:QUEUES] & halting_i);
      wire queue_back = |(hot_flag_reg[g*QUEUES+:QUEUES] & back_i);
      wire job_early = (state_reg[g] == LEADER_LOAD) || (state_reg[g] == LEADER_SUM) ||
          (state_reg[g] == LEADER_REQUEST) || (state_reg[g] == LEADER_FETCH);
      wire [IDX_W-1:0] job_seq = (state_reg[g] == LEADER_LOAD) ? job_fetch_seq : seq_reg[g];
      wire [IDX_W-1:0] job_from_halt = job_seq - halt_seq;
      wire [IDX_W-1:0] job_from_back = job_seq - back_seq;
      wire [IDX_W-1:0] answer_from_halt = seq_reg[g] - halt_seq;
      wire [IDX_W-1:0] answer_from_back = seq_reg[g] - back_seq;

      assign abandon[g] = job_early && (queue_halting ? !job_from_halt[IDX_W-1] :
          queue_back && !job_from_back[IDX_W-1]);
      assign answer_squashed[g] = queue_halting ? !answer_from_halt[IDX_W-1] :
          queue_back && !answer_from_back[IDX_W-1];
      assign load_index[g*IDX_W+:IDX_W] = fetch_index;
      assign load_seq[g*IDX_W+:IDX_W] = fetch_seq;
      assign load_base[g*BASE_W+:BASE_W] = base;
      assign load_slot[g*IDX_W+:IDX_W] = slot;
    end
  endgenerate

  // Copy the answer and offer states once for each group of answer fields
  // Each copy drives the routing selects of its own fields, so that no select
  // of a leader and a queue loads every field of the answer. Every copy equals
  // its state decode in every cycle.
  (* keep *) reg [LEADERS-1:0] answer_verdict_reg;
  (* keep *) reg [LEADERS-1:0] answer_index_reg;
  (* keep *) reg [LEADERS-1:0] answer_seq_reg;
  (* keep *) reg [LEADERS-1:0] answer_band_reg;
  (* keep *) reg [LEADERS-1:0] offer_verdict_reg;
  (* keep *) reg [LEADERS-1:0] offer_index_reg;
  (* keep *) reg [LEADERS-1:0] offer_seq_reg;
  (* keep *) reg [LEADERS-1:0] offer_band_reg;

  // Order each group's queues from the one after its last pick
  // The search runs on masks of the queues after the last pick, registered
  // beside it, so that the last pick's register does not load every step.
  // A queue whose parked job now fits goes first, because that job will not
  // park again.
  reg [QUEUES-1:0] after_reg[0:LEADERS-1];
  reg [QUEUES-1:0] group_queues;
  reg [QUEUES-1:0] pool;
  reg [QUEUES-1:0] order;
  reg [QUEUES-1:0] choice_hot[0:LEADERS-1];
  reg [QW-1:0] choice[0:LEADERS-1];
  reg [LEADERS-1:0] found;
  integer p;
  integer b;

  function [QUEUES-1:0] queues_after;
    input [QW-1:0] last;
    integer i;
    begin
      for (i = 0; i < QUEUES; i = i + 1) begin
        queues_after[i] = (i > last);
      end
    end
  endfunction

  always @* begin
    group_queues = {QUEUES{1'b0}};
    pool         = {QUEUES{1'b0}};
    order        = {QUEUES{1'b0}};
    for (p = 0; p < LEADERS; p = p + 1) begin
      for (b = 0; b < QUEUES; b = b + 1) begin
        group_queues[b] = eligible_i[b] && (queue_leader_i[b*2+:2] == p[1:0]);
      end
      pool = ((group_queues & fits_i) != {QUEUES{1'b0}}) ? (group_queues & fits_i) : group_queues;
      order = ((pool & after_reg[p]) != {QUEUES{1'b0}}) ? (pool & after_reg[p]) : pool;
      found[p] = (group_queues != {QUEUES{1'b0}});
      choice_hot[p] = order & (~order + {{(QUEUES - 1) {1'b0}}, 1'b1});
      choice[p] = {QW{1'b0}};
      for (b = 0; b < QUEUES; b = b + 1) begin
        if (choice_hot[p][b]) begin
          choice[p] = choice[p] | b[QW-1:0];
        end
      end
    end
  end

  always @* begin
    pick_o            = {QUEUES{1'b0}};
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
    for (a = 0; a < LEADERS; a = a + 1) begin
      state_next[a] = state_reg[a];
      queue_next[a] = queue_reg[a];
      queue_hot_next[a] = {{(QUEUES - 1) {1'b0}}, 1'b1} << queue_reg[a];
      index_next[a] = index_reg[a];
      seq_next[a] = seq_reg[a];
      base_next[a] = base_reg[a];
      slot_next[a] = slot_reg[a];
      addr_next[a] = addr_reg[a];
      last_next[a] = last_reg[a];
    end
    for (e = 0; e < ORDER_DEPTH; e = e + 1) begin
      order_next[e]      = order_reg[e];
      order_dead_next[e] = order_dead_reg[e] || abandon[order_reg[e]];
    end

    // Pick round-robin among the queues of each group
    for (a = 0; a < LEADERS; a = a + 1) begin
      if (found[a] && pick_enable_i[a] && leader_mask_i[a] && pick_ready_i[a] &&
          (state_reg[a] == LEADER_IDLE)) begin
        pick_o            = pick_o | choice_hot[a];
        state_next[a]     = LEADER_LOAD;
        queue_next[a]     = choice[a];
        queue_hot_next[a] = choice_hot[a];
        last_next[a]      = choice[a];
      end

      // Read the picked queue's indices in the next cycle, off the pick path
      // The queue takes the pick into its indices only at the end of this cycle.
      if (state_reg[a] == LEADER_LOAD) begin
        index_next[a] = load_index[a*IDX_W+:IDX_W];
        seq_next[a]   = load_seq[a*IDX_W+:IDX_W];
        base_next[a]  = load_base[a*BASE_W+:BASE_W];
        slot_next[a]  = load_slot[a*IDX_W+:IDX_W];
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
        desc_drop_o   = desc_drop_o | hot_route_reg[a*QUEUES+:QUEUES];
        state_next[a] = LEADER_IDLE;
        last_next[a]  = queue_reg[a] - 1'b1;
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

    // Free each leader that its array answers
    for (a = 0; a < LEADERS; a = a + 1) begin
      answer_due = (state_reg[a] == LEADER_ANSWER) ||
          ((state_reg[a] == LEADER_OFFER) && offer_taken && (head == a[1:0]));
      if (disp_valid_i[a] && answer_due) begin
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

  // Route each dispatch answer to its queue
  // Each field group takes its select from its own copy of the states.
  reg [LEADERS-1:0] due_verdict;
  reg [LEADERS-1:0] due_index;
  reg [LEADERS-1:0] due_seq;
  reg [LEADERS-1:0] due_band;
  reg [LEADERS-1:0] head_offer;
  integer r;
  integer t;

  always @* begin
    for (r = 0; r < LEADERS; r = r + 1) begin
      head_offer[r] = offer_taken && (head == r[1:0]);
      due_verdict[r] = disp_valid_i[r] &&
          (answer_verdict_reg[r] || (offer_verdict_reg[r] && head_offer[r]));
      due_index[r] = disp_valid_i[r] &&
          (answer_index_reg[r] || (offer_index_reg[r] && head_offer[r]));
      due_seq[r] = disp_valid_i[r] && (answer_seq_reg[r] || (offer_seq_reg[r] && head_offer[r]));
      due_band[r] = disp_valid_i[r] && (answer_band_reg[r] || (offer_band_reg[r] && head_offer[r]));
    end
  end

  always @* begin
    disp_valid_o    = {QUEUES{1'b0}};
    disp_status_o   = {(QUEUES * `RDS_DISP_W) {1'b0}};
    disp_cause_o    = {(QUEUES * `RDS_CAUSE_W) {1'b0}};
    disp_squashed_o = {QUEUES{1'b0}};
    disp_index_o    = {(QUEUES * IDX_W) {1'b0}};
    disp_seq_o      = {(QUEUES * IDX_W) {1'b0}};
    disp_band_o     = {(QUEUES * 2) {1'b0}};
    for (t = 0; t < QUEUES; t = t + 1) begin
      for (r = 0; r < LEADERS; r = r + 1) begin
        if (due_verdict[r] && hot_route_reg[r*QUEUES+t]) begin
          disp_valid_o[t] = 1'b1;
          disp_status_o[t*`RDS_DISP_W+:`RDS_DISP_W] = disp_status_i[r*`RDS_DISP_W+:`RDS_DISP_W];
          disp_cause_o[t*`RDS_CAUSE_W+:`RDS_CAUSE_W] = disp_cause_i[r*`RDS_CAUSE_W+:`RDS_CAUSE_W];
          disp_squashed_o[t] = answer_squashed[r];
        end
        if (due_index[r] && hot_route_reg[r*QUEUES+t]) begin
          disp_index_o[t*IDX_W+:IDX_W] = index_reg[r];
        end
        if (due_seq[r] && hot_route_reg[r*QUEUES+t]) begin
          disp_seq_o[t*IDX_W+:IDX_W] = seq_reg[r];
        end
        if (due_band[r] && hot_route_reg[r*QUEUES+t]) begin
          disp_band_o[t*2+:2] = disp_band_i[r*2+:2];
        end
      end
    end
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
        last_reg[a] <= {QW{1'b1}};
        after_reg[a] <= {QUEUES{1'b0}};
        queue_reg[a] <= {QW{1'b0}};
        hot_flag_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_halt_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_back_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_job_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_fetch_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_base_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_slot_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
        hot_route_reg[a*QUEUES+:QUEUES] <= {{(QUEUES - 1) {1'b0}}, 1'b1};
      end
      answer_verdict_reg <= {LEADERS{1'b0}};
      answer_index_reg   <= {LEADERS{1'b0}};
      answer_seq_reg     <= {LEADERS{1'b0}};
      answer_band_reg    <= {LEADERS{1'b0}};
      offer_verdict_reg  <= {LEADERS{1'b0}};
      offer_index_reg    <= {LEADERS{1'b0}};
      offer_seq_reg      <= {LEADERS{1'b0}};
      offer_band_reg     <= {LEADERS{1'b0}};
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
        state_reg[a]                    <= state_next[a];
        last_reg[a]                     <= last_next[a];
        after_reg[a]                    <= queues_after(last_next[a]);
        queue_reg[a]                    <= queue_next[a];
        hot_flag_reg[a*QUEUES+:QUEUES]  <= queue_hot_next[a];
        hot_halt_reg[a*QUEUES+:QUEUES]  <= queue_hot_next[a];
        hot_back_reg[a*QUEUES+:QUEUES]  <= queue_hot_next[a];
        hot_job_reg[a*QUEUES+:QUEUES]   <= queue_hot_next[a];
        hot_fetch_reg[a*QUEUES+:QUEUES] <= queue_hot_next[a];
        hot_base_reg[a*QUEUES+:QUEUES]  <= queue_hot_next[a];
        hot_slot_reg[a*QUEUES+:QUEUES]  <= queue_hot_next[a];
        hot_route_reg[a*QUEUES+:QUEUES] <= queue_hot_next[a];
        answer_verdict_reg[a]           <= (state_next[a] == LEADER_ANSWER);
        answer_index_reg[a]             <= (state_next[a] == LEADER_ANSWER);
        answer_seq_reg[a]               <= (state_next[a] == LEADER_ANSWER);
        answer_band_reg[a]              <= (state_next[a] == LEADER_ANSWER);
        offer_verdict_reg[a]            <= (state_next[a] == LEADER_OFFER);
        offer_index_reg[a]              <= (state_next[a] == LEADER_OFFER);
        offer_seq_reg[a]                <= (state_next[a] == LEADER_OFFER);
        offer_band_reg[a]               <= (state_next[a] == LEADER_OFFER);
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
