// Completion record path

`include "rds_defs.vh"

module rds_wrback_cpl (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // Completions from the traceback engines
    input  wire [                  `RDS_NUM_ARRAYS-1:0] cpl_valid_i,
    output reg  [                  `RDS_NUM_ARRAYS-1:0] cpl_ready_o,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_RES_W-1:0] cpl_res_i,
    input  wire [       `RDS_NUM_ARRAYS*`RDS_CTX_W-1:0] cpl_ctx_i,
    input  wire [               `RDS_NUM_ARRAYS*32-1:0] cpl_op_count_i,
    input  wire [               `RDS_NUM_ARRAYS*32-1:0] cpl_first_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_COORD_W-1:0] cpl_start_i_i,
    input  wire [     `RDS_NUM_ARRAYS*`RDS_COORD_W-1:0] cpl_start_j_i,
    input  wire [                  `RDS_NUM_ARRAYS-1:0] cpl_tb_trap_i,
    // Queue state from the queue manager
    input  wire [     `RDS_NUM_QUEUES*`RDS_QBASE_W-1:0] cpl_base_i,
    input  wire [`RDS_NUM_QUEUES*`RDS_QRING_LOG2_W-1:0] cpl_size_i,
    input  wire [       `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] cpl_prod_i,
    input  wire [                  `RDS_NUM_QUEUES-1:0] squash_i,
    input  wire [       `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    // Record burst, to the write channel arbiter
    output wire                                         aw_valid_o,
    output wire [                  `RDS_AXI_ADDR_W-1:0] aw_addr_o,
    input  wire                                         aw_take_i,
    output wire                                         beat_valid_o,
    output wire [                  `RDS_AXI_DATA_W-1:0] beat_data_o,
    output wire                                         beat_last_o,
    input  wire                                         beat_take_i,
    // Write response of a completion record
    input  wire                                         resp_valid_i,
    input  wire                                         resp_err_i,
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
    // Cells of each completion record sent
    output wire [                  `RDS_NUM_ARRAYS-1:0] cells_valid_o,
    output wire [     `RDS_NUM_ARRAYS*`RDS_SCORE_W-1:0] cells_o
);

  localparam integer LEADERS = `RDS_NUM_ARRAYS;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer BASE_W = `RDS_QBASE_W;
  localparam integer LOG2_W = `RDS_QRING_LOG2_W;
  localparam integer DATA_W = `RDS_AXI_DATA_W;
  localparam integer RES_W = `RDS_RES_W;
  localparam integer CTX_W = `RDS_CTX_W;
  localparam integer COORD_W = `RDS_COORD_W;
  localparam integer SLOT_W = 3;
  localparam integer LOW_W = 32 - `RDS_QRING_ALIGN;

  // Record path states
  localparam [2:0] PATH_IDLE = 3'd0;
  localparam [2:0] PATH_SLOT = 3'd1;
  localparam [2:0] PATH_LOW = 3'd2;
  localparam [2:0] PATH_HIGH = 3'd3;
  localparam [2:0] PATH_AW = 3'd4;
  localparam [2:0] PATH_W = 3'd5;

  // Traceback fields of a completion
  localparam integer TB_OP_COUNT = 0;
  localparam integer TB_FIRST = TB_OP_COUNT + 32;
  localparam integer TB_START_I = TB_FIRST + 32;
  localparam integer TB_START_J = TB_START_I + COORD_W;
  localparam integer TB_TRAP = TB_START_J + COORD_W;
  localparam integer TB_W = TB_TRAP + 1;

  // Outstanding record fields
  localparam integer OUT_QUEUE = 0;
  localparam integer OUT_SEQ = OUT_QUEUE + QW;
  localparam integer OUT_TRAP = OUT_SEQ + IDX_W;
  localparam integer OUT_SET = OUT_TRAP + 1;
  localparam integer OUT_HELD = OUT_SET + `RDS_SET_W;
  localparam integer OUT_CAUSE = OUT_HELD + 1;
  localparam integer OUT_LAST_OK = OUT_CAUSE + `RDS_CAUSE_W;
  localparam integer OUT_LAST_D = OUT_LAST_OK + 1;
  localparam integer OUT_SCORE = OUT_LAST_D + `RDS_DIAG_W;
  localparam integer OUT_INDEX = OUT_SCORE + `RDS_SCORE_W;
  localparam integer OUT_SCREENED = OUT_INDEX + IDX_W;
  localparam integer OUT_FILTERED = OUT_SCREENED + 1;
  localparam integer OUT_W = OUT_FILTERED + 1;
  localparam integer BOUND_PAD = 32 - `RDS_SCREEN_BOUND_W;

  reg [2:0] path_reg;
  reg [2:0] path_next;
  reg [1:0] turn_reg;
  reg [1:0] turn_next;
  reg [1:0] beat_reg;
  reg [1:0] beat_next;
  reg [RES_W-1:0] res_reg;
  reg [RES_W-1:0] res_next;
  reg [CTX_W-1:0] ctx_reg;
  reg [CTX_W-1:0] ctx_next;
  reg [TB_W-1:0] tb_reg;
  reg [TB_W-1:0] tb_next;
  reg [`RDS_AXI_ADDR_W-1:0] addr_reg;
  reg [`RDS_AXI_ADDR_W-1:0] addr_next;
  reg [BASE_W-1:0] base_reg;
  reg [BASE_W-1:0] base_next;
  reg carry_reg;
  reg carry_next;
  reg [IDX_W-1:0] slot_reg;
  reg [IDX_W-1:0] slot_next;
  reg [LEADERS-1:0] seen_reg;
  reg [LEADERS-1:0] seen_next;
  reg [LEADERS-1:0] no_wait_reg;
  reg [LEADERS-1:0] drop_reg;
  reg [LEADERS-1:0] due_reg;
  reg rec_drop_reg;
  reg rec_drop_next;
  reg [OUT_W-1:0] out_reg[0:(1<<SLOT_W)-1];
  reg [SLOT_W:0] out_head_reg;
  reg [SLOT_W:0] out_head_next;
  reg [SLOT_W:0] out_tail_reg;
  reg [SLOT_W:0] out_tail_next;
  reg done_valid_reg;
  reg done_valid_next;
  reg [OUT_W-1:0] done_reg;
  reg [OUT_W-1:0] done_next;
  reg done_err_reg;
  reg done_err_next;
  reg done_write_reg;
  reg done_write_next;
  reg rel_valid_reg;
  reg rel_valid_next;
  reg [`RDS_SET_W-1:0] rel_set_reg;
  reg [`RDS_SET_W-1:0] rel_set_next;
  reg [1:0] leader_reg;
  reg [1:0] leader_next;
  reg [LEADERS-1:0] cells_valid_reg;
  reg [`RDS_SCORE_W-1:0] cells_reg;

  wire [SLOT_W:0] out_used = out_tail_reg - out_head_reg;
  wire out_room = !out_used[SLOT_W];
  wire [OUT_W-1:0] out_head = out_reg[out_head_reg[SLOT_W-1:0]];
  wire [QW-1:0] done_queue = done_reg[OUT_QUEUE+:QW];
  wire done_trap = done_reg[OUT_TRAP];

  // Queue, sequence number and kind of each leader's completion
  wire [LEADERS*QW-1:0] cand_queue;
  wire [LEADERS*IDX_W-1:0] cand_seq;
  wire [LEADERS-1:0] cand_trap;

  genvar g;
  generate
    for (g = 0; g < LEADERS; g = g + 1) begin : g_cand
      // Only these fields steer the arbiter
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CTX_W-1:0] ctx = cpl_ctx_i[g*CTX_W+:CTX_W];
      wire [RES_W-1:0] res = cpl_res_i[g*RES_W+:RES_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign cand_queue[g*QW+:QW] = ctx[`RDS_CTX_QUEUE];
      assign cand_seq[g*IDX_W+:IDX_W] = ctx[`RDS_CTX_SEQ];
      assign cand_trap[g] = (res[`RDS_RES_TERM] == `RDS_TERM_TRAP) || cpl_tb_trap_i[g];
    end
  endgenerate

  reg [LEADERS-1:0] want;
  reg [LEADERS-1:0] no_wait;
  reg [LEADERS-1:0] drop;
  reg [LEADERS-1:0] due;
  reg [QW-1:0] queue;
  reg [IDX_W-1:0] from_squash;
  reg [IDX_W-1:0] from_failed;
  reg [IDX_W-1:0] from_done;
  reg squashed;
  integer a;
  integer k;
  reg [1:0] leader;
  reg found;
  reg [1:0] chosen;

  // Judge each offered completion one cycle ahead
  // The squash test is registered to keep it off the arbiter path. An offer
  // is taken only after it has been judged, and a squash never ends while a
  // job of its range is still offered, so the registered verdict holds.
  // A plain record is due once CPL_PROD has reached it, or when the record
  // before it returns OKAY now, which moves CPL_PROD to it in the next cycle.
  // A due verdict cannot go stale. CPL_PROD moves only past a record that has
  // returned OKAY, and the offered one is not written yet. Skip, resume and a
  // squash-back leave CPL_PROD alone and a failed record holds it. A queue
  // reset needs an idle or halted queue, which offers no plain record. When
  // the queue ignores the OKAY as squashed, the same squash covers the younger
  // offer, so that offer is dropped, not written.
  always @* begin
    no_wait     = {LEADERS{1'b0}};
    drop        = {LEADERS{1'b0}};
    due         = {LEADERS{1'b0}};
    queue       = {QW{1'b0}};
    from_squash = {IDX_W{1'b0}};
    from_failed = {IDX_W{1'b0}};
    from_done   = {IDX_W{1'b0}};
    squashed    = 1'b0;
    for (a = 0; a < LEADERS; a = a + 1) begin
      queue = cand_queue[a*QW+:QW];
      from_squash = cand_seq[a*IDX_W+:IDX_W] - squash_seq_i[queue*IDX_W+:IDX_W];
      from_failed = cand_seq[a*IDX_W+:IDX_W] - done_reg[OUT_SEQ+:IDX_W];
      from_done = from_failed - 1'b1;

      // A failed record being reported squashes its queue from this cycle on
      squashed = (squash_i[queue] && !from_squash[IDX_W-1]) ||
          (done_valid_reg && done_err_reg && (done_queue == queue) && !from_failed[IDX_W-1]);
      drop[a] = squashed;
      no_wait[a] = !squashed && cand_trap[a];

      // Wait for the queue's turn
      due[a] = (cand_seq[a*IDX_W+:IDX_W] == cpl_prod_i[queue*IDX_W+:IDX_W]) ||
          (done_valid_reg && done_write_reg && !done_err_reg && !done_trap &&
           (done_queue == queue) && (from_done == {IDX_W{1'b0}}));
    end
  end

  // Squashed jobs leave through the done port, which a write response may hold
  // A plain record waiting for its turn holds its leader's port. Each older
  // record of its queue started earlier, and a port passes records in start
  // order, so none of them waits behind it.
  always @* begin
    want = {LEADERS{1'b0}};
    for (a = 0; a < LEADERS; a = a + 1) begin
      if (drop_reg[a]) begin
        want[a] = cpl_valid_i[a] && seen_reg[a] && !resp_valid_i;
      end else begin
        want[a] = cpl_valid_i[a] && seen_reg[a] && out_room && (no_wait_reg[a] || due_reg[a]);
      end
    end
  end

  // Pick a leader round-robin
  always @* begin
    found  = 1'b0;
    chosen = 2'd0;
    leader = 2'd0;
    for (k = 1; k <= LEADERS; k = k + 1) begin
      leader = turn_reg + k[1:0];
      if (!found && want[leader]) begin
        found  = 1'b1;
        chosen = leader;
      end
    end
  end

  wire take = (path_reg == PATH_IDLE) && found;
  wire [RES_W-1:0] take_res = cpl_res_i[chosen*RES_W+:RES_W];
  wire [CTX_W-1:0] take_ctx = cpl_ctx_i[chosen*CTX_W+:CTX_W];
  wire [QW-1:0] take_queue = take_ctx[`RDS_CTX_QUEUE];
  wire take_trap = cand_trap[chosen];
  wire take_drop = drop_reg[chosen];

  // Traceback fields travel with the result
  wire [TB_W-1:0] take_tb = {
    cpl_tb_trap_i[chosen],
    cpl_start_j_i[chosen*COORD_W+:COORD_W],
    cpl_start_i_i[chosen*COORD_W+:COORD_W],
    cpl_first_i[chosen*32+:32],
    cpl_op_count_i[chosen*32+:32]
  };

  // Completion record fields
  // A traceback trap keeps the result of its forward pass, so only a trap of
  // the forward pass empties the result fields.
  wire [QW-1:0] rec_queue = ctx_reg[`RDS_CTX_QUEUE];
  wire rec_term_trap = (res_reg[`RDS_RES_TERM] == `RDS_TERM_TRAP);
  wire rec_trap = rec_term_trap || tb_reg[TB_TRAP];
  wire rec_last_ok = res_reg[`RDS_RES_LAST_D_OK];
  wire rec_mqe_ok = res_reg[`RDS_RES_MQE_OK];
  wire rec_mte_ok = res_reg[`RDS_RES_MTE_OK];
  wire rec_empty = rec_term_trap && !rec_last_ok;
  wire rec_walked = ctx_reg[`RDS_CTX_TB_EN] && !rec_term_trap;
  wire signed [`RDS_SCORE_W-1:0] rec_score = res_reg[`RDS_RES_SCORE];
  wire signed [`RDS_SCORE_W-1:0] rec_gmax = res_reg[`RDS_RES_GMAX];
  wire [`RDS_CAUSE_W-1:0] rec_cause = rec_trap ? ctx_reg[`RDS_CTX_CAUSE] : `RDS_CAUSE_NONE;

  // Judge the record again while it waits for its address
  // A squash or a failed record can show after the completion was taken, and
  // the record must then leave without a write. The verdict is registered,
  // like the one at the take, and kept until the record leaves the path.
  wire [IDX_W-1:0] rec_seq = ctx_reg[`RDS_CTX_SEQ];
  wire [IDX_W-1:0] rec_from_squash = rec_seq - squash_seq_i[rec_queue*IDX_W+:IDX_W];
  wire [IDX_W-1:0] rec_from_failed = rec_seq - done_reg[OUT_SEQ+:IDX_W];
  wire rec_squashed = (squash_i[rec_queue] && !rec_from_squash[IDX_W-1]) ||
      (done_valid_reg && done_err_reg && (done_queue == rec_queue) && !rec_from_failed[IDX_W-1]);
  wire rec_unsent = (path_reg == PATH_SLOT) || (path_reg == PATH_LOW) ||
      (path_reg == PATH_HIGH) || (path_reg == PATH_AW);
  wire path_drop = rec_unsent && rec_drop_reg && !resp_valid_i;

  reg [`RDS_CPL_W-1:0] record;
  always @* begin
    record = {`RDS_CPL_W{1'b0}};
    record[`RDS_CPL_CAUSE] = rec_cause;
    record[`RDS_CPL_TRAPPED] = rec_trap;
    record[`RDS_CPL_ZDROP] = (res_reg[`RDS_RES_TERM] == `RDS_TERM_ZDROP);
    record[`RDS_CPL_LAST_OK] = rec_last_ok;
    record[`RDS_CPL_MQE_OK] = rec_mqe_ok && !rec_empty;
    record[`RDS_CPL_MTE_OK] = rec_mte_ok && !rec_empty;
    // Only the end bonus can lift the score above the global maximum
    record[`RDS_CPL_BONUS] = !rec_term_trap && (rec_score > rec_gmax);
    record[`RDS_CPL_TB] = ctx_reg[`RDS_CTX_TB_EN];
    record[`RDS_CPL_TAG] = ctx_reg[`RDS_CTX_TAG];
    record[`RDS_CPL_INDEX] = ctx_reg[`RDS_CTX_DIDX];
    record[`RDS_CPL_SEQ] = ctx_reg[`RDS_CTX_SEQ];
    record[`RDS_CPL_QUEUE] = rec_queue;
    record[`RDS_CPL_FILTERED] = res_reg[`RDS_RES_FILTERED];
    record[`RDS_CPL_SCREENED] = res_reg[`RDS_RES_SCREENED];
    record[`RDS_CPL_INCOMPLETE] = res_reg[`RDS_RES_INCOMPLETE];
    record[`RDS_CPL_BOUND] = {{BOUND_PAD{1'b0}}, res_reg[`RDS_RES_BOUND]};
    if (rec_last_ok) begin
      record[`RDS_CPL_LAST_D] = res_reg[`RDS_RES_LAST_D];
    end
    if (!rec_empty) begin
      record[`RDS_CPL_SCORE]  = res_reg[`RDS_RES_SCORE];
      record[`RDS_CPL_END_I]  = res_reg[`RDS_RES_END_I];
      record[`RDS_CPL_END_J]  = res_reg[`RDS_RES_END_J];
      record[`RDS_CPL_GMAX]   = res_reg[`RDS_RES_GMAX];
      record[`RDS_CPL_GMAX_I] = res_reg[`RDS_RES_GMAX_I];
      record[`RDS_CPL_GMAX_J] = res_reg[`RDS_RES_GMAX_J];
      record[`RDS_CPL_CELLS]  = res_reg[`RDS_RES_CELLS];
      if (rec_mqe_ok) begin
        record[`RDS_CPL_MQE]   = res_reg[`RDS_RES_MQE];
        record[`RDS_CPL_MQE_J] = res_reg[`RDS_RES_MQE_J];
      end
      if (rec_mte_ok) begin
        record[`RDS_CPL_MTE]   = res_reg[`RDS_RES_MTE];
        record[`RDS_CPL_MTE_I] = res_reg[`RDS_RES_MTE_I];
      end
    end
    if (rec_walked) begin
      record[`RDS_CPL_OP_COUNT] = tb_reg[TB_OP_COUNT+:32];
      record[`RDS_CPL_FIRST] = tb_reg[TB_FIRST+:32];
    end
    if (rec_walked && !rec_trap) begin
      record[`RDS_CPL_START_I] = tb_reg[TB_START_I+:COORD_W];
      record[`RDS_CPL_START_J] = tb_reg[TB_START_J+:COORD_W];
    end
  end

  // What the write response must report
  reg [OUT_W-1:0] out_entry;
  always @* begin
    out_entry = {OUT_W{1'b0}};
    out_entry[OUT_QUEUE+:QW] = rec_queue;
    out_entry[OUT_SEQ+:IDX_W] = ctx_reg[`RDS_CTX_SEQ];
    out_entry[OUT_TRAP] = rec_trap;
    out_entry[OUT_SET+:`RDS_SET_W] = ctx_reg[`RDS_CTX_SET];
    out_entry[OUT_HELD] = ctx_reg[`RDS_CTX_HELD];
    out_entry[OUT_CAUSE+:`RDS_CAUSE_W] = rec_cause;
    out_entry[OUT_LAST_OK] = rec_last_ok;
    out_entry[OUT_LAST_D+:`RDS_DIAG_W] = record[`RDS_CPL_LAST_D];
    out_entry[OUT_SCORE+:`RDS_SCORE_W] = record[`RDS_CPL_SCORE];
    out_entry[OUT_INDEX+:IDX_W] = ctx_reg[`RDS_CTX_DIDX];
    out_entry[OUT_SCREENED] = res_reg[`RDS_RES_SCREENED];
    out_entry[OUT_FILTERED] = res_reg[`RDS_RES_FILTERED];
  end

  // Same entry for a squashed job that leaves without a write
  reg [OUT_W-1:0] drop_entry;
  always @* begin
    drop_entry = {OUT_W{1'b0}};
    drop_entry[OUT_QUEUE+:QW] = take_queue;
    drop_entry[OUT_SEQ+:IDX_W] = take_ctx[`RDS_CTX_SEQ];
    drop_entry[OUT_TRAP] = take_trap;
    drop_entry[OUT_SET+:`RDS_SET_W] = take_ctx[`RDS_CTX_SET];
    drop_entry[OUT_HELD] = take_ctx[`RDS_CTX_HELD];
    drop_entry[OUT_INDEX+:IDX_W] = take_ctx[`RDS_CTX_DIDX];
  end

  // Completion ring slot of the record
  wire [BASE_W-1:0] ring_base = cpl_base_i[rec_queue*BASE_W+:BASE_W];
  wire [LOG2_W-1:0] ring_size = cpl_size_i[rec_queue*LOG2_W+:LOG2_W];
  wire [IDX_W-1:0] slot_mask = ~({IDX_W{1'b1}} << ring_size);
  wire [IDX_W-1:0] ring_slot = ctx_reg[`RDS_CTX_SEQ] & slot_mask;

  wire aw_take = (path_reg == PATH_AW) && aw_take_i;
  wire beat_take = (path_reg == PATH_W) && beat_take_i;
  wire beat_last = (beat_reg == 2'd3);

  always @* begin
    path_next       = path_reg;
    turn_next       = turn_reg;
    beat_next       = beat_reg;
    res_next        = res_reg;
    ctx_next        = ctx_reg;
    tb_next         = tb_reg;
    leader_next     = leader_reg;
    addr_next       = addr_reg;
    base_next       = base_reg;
    carry_next      = carry_reg;
    slot_next       = slot_reg;
    seen_next       = cpl_valid_i;
    out_head_next   = out_head_reg;
    out_tail_next   = out_tail_reg;
    done_valid_next = 1'b0;
    done_next       = done_reg;
    done_err_next   = 1'b0;
    done_write_next = 1'b0;
    rel_valid_next  = 1'b0;
    rel_set_next    = rel_set_reg;
    rec_drop_next   = rec_drop_reg;
    cpl_ready_o     = {LEADERS{1'b0}};

    // Take one completion
    if (take) begin
      cpl_ready_o[chosen] = 1'b1;
      seen_next[chosen] = 1'b0;
      turn_next = chosen;
      if (take_drop) begin
        done_valid_next = 1'b1;
        done_next = drop_entry;
        rel_valid_next = take_ctx[`RDS_CTX_HELD];
        rel_set_next = take_ctx[`RDS_CTX_SET];
      end else begin
        res_next      = take_res;
        ctx_next      = take_ctx;
        tb_next       = take_tb;
        leader_next   = chosen;
        path_next     = PATH_SLOT;
        rec_drop_next = drop[chosen];
      end
    end

    // Form the address
    if (path_reg == PATH_SLOT) begin
      base_next = ring_base;
      slot_next = ring_slot;
      path_next = PATH_LOW;
    end

    // Add in two halves, because one 58-bit add does not fit the cycle
    if (path_reg == PATH_LOW) begin
      {carry_next, addr_next[31:`RDS_QRING_ALIGN]} = {1'b0, base_reg[LOW_W-1:0]} +
          {{(LOW_W + 1 - IDX_W) {1'b0}}, slot_reg};
      addr_next[`RDS_QRING_ALIGN-1:0] = {`RDS_QRING_ALIGN{1'b0}};
      path_next = PATH_HIGH;
    end
    if (path_reg == PATH_HIGH) begin
      addr_next[`RDS_AXI_ADDR_W-1:32] = base_reg[BASE_W-1:LOW_W] +
          {{(BASE_W - LOW_W - 1) {1'b0}}, carry_reg};
      path_next = PATH_AW;
    end

    // Keep judging the record until its address is out
    if (rec_unsent && rec_squashed) begin
      rec_drop_next = 1'b1;
    end

    // Drop a record squashed since its take, as a squashed job that leaves
    // It waits a cycle when a write response holds the done port.
    if (path_drop) begin
      path_next       = PATH_IDLE;
      done_valid_next = 1'b1;
      done_next       = out_entry;
      rel_valid_next  = ctx_reg[`RDS_CTX_HELD];
      rel_set_next    = ctx_reg[`RDS_CTX_SET];
    end

    // Hand the burst to the arbiter, then stream its beats in their turn
    if (aw_take) begin
      path_next = PATH_W;
      beat_next = 2'd0;
      out_tail_next = out_tail_reg + 1'b1;
    end
    if (beat_take) begin
      beat_next = beat_reg + 1'b1;
      if (beat_last) begin
        path_next = PATH_IDLE;
      end
    end

    // Report the write response
    if (resp_valid_i) begin
      done_valid_next = 1'b1;
      done_next = out_head;
      done_err_next = resp_err_i;
      done_write_next = 1'b1;
      rel_valid_next = out_head[OUT_HELD];
      rel_set_next = out_head[OUT_SET+:`RDS_SET_W];
      out_head_next = out_head_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      path_reg       <= PATH_IDLE;
      turn_reg       <= 2'd0;
      beat_reg       <= 2'd0;
      out_head_reg   <= {(SLOT_W + 1) {1'b0}};
      out_tail_reg   <= {(SLOT_W + 1) {1'b0}};
      done_valid_reg <= 1'b0;
      done_err_reg   <= 1'b0;
      done_write_reg <= 1'b0;
      done_reg       <= {OUT_W{1'b0}};
      rel_valid_reg  <= 1'b0;
      rel_set_reg    <= {`RDS_SET_W{1'b0}};
      seen_reg       <= {LEADERS{1'b0}};
      no_wait_reg    <= {LEADERS{1'b0}};
      drop_reg       <= {LEADERS{1'b0}};
      due_reg        <= {LEADERS{1'b0}};
      rec_drop_reg   <= 1'b0;
    end else begin
      path_reg       <= path_next;
      turn_reg       <= turn_next;
      beat_reg       <= beat_next;
      out_head_reg   <= out_head_next;
      out_tail_reg   <= out_tail_next;
      done_valid_reg <= done_valid_next;
      done_err_reg   <= done_err_next;
      done_write_reg <= done_write_next;
      done_reg       <= done_next;
      rel_valid_reg  <= rel_valid_next;
      rel_set_reg    <= rel_set_next;
      seen_reg       <= seen_next;
      no_wait_reg    <= no_wait;
      drop_reg       <= drop;
      due_reg        <= due;
      rec_drop_reg   <= rec_drop_next;
    end
  end

  // Count the cells of a record as its address goes out
  // A squash can still drop the record up to that point, and a squashed job
  // adds no cells wherever its squash finds it.
  wire [LEADERS-1:0] leader_mask = {{(LEADERS - 1) {1'b0}}, 1'b1} << leader_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cells_valid_reg <= {LEADERS{1'b0}};
    end else begin
      cells_valid_reg <= aw_take ? leader_mask : {LEADERS{1'b0}};
    end
  end

  // Record payload needs no reset
  always @(posedge clk) begin
    cells_reg  <= res_reg[`RDS_RES_CELLS];
    res_reg    <= res_next;
    ctx_reg    <= ctx_next;
    tb_reg     <= tb_next;
    leader_reg <= leader_next;
    addr_reg   <= addr_next;
    base_reg   <= base_next;
    carry_reg  <= carry_next;
    slot_reg   <= slot_next;
    if (aw_take) begin
      out_reg[out_tail_reg[SLOT_W-1:0]] <= out_entry;
    end
  end

  // Burst of four beats
  assign aw_valid_o = (path_reg == PATH_AW) && !rec_drop_reg;
  assign aw_addr_o = addr_reg;
  assign beat_valid_o = (path_reg == PATH_W);
  assign beat_data_o = record[beat_reg*DATA_W+:DATA_W];
  assign beat_last_o = beat_last;

  // Done and release
  assign done_valid_o = done_valid_reg;
  assign done_queue_o = done_queue;
  assign done_seq_o = done_reg[OUT_SEQ+:IDX_W];
  assign done_err_o = done_err_reg;
  assign done_trap_o = done_trap;
  assign done_cause_o = done_reg[OUT_CAUSE+:`RDS_CAUSE_W];
  assign done_last_ok_o = done_reg[OUT_LAST_OK];
  assign done_last_d_o = done_reg[OUT_LAST_D+:`RDS_DIAG_W];
  assign done_score_o = done_reg[OUT_SCORE+:`RDS_SCORE_W];
  assign done_index_o = done_reg[OUT_INDEX+:IDX_W];
  assign done_screened_o = done_reg[OUT_SCREENED];
  assign done_filtered_o = done_reg[OUT_FILTERED];
  assign rel_valid_o = rel_valid_reg;
  assign rel_set_o = rel_set_reg;
  assign cells_valid_o = cells_valid_reg;
  assign cells_o = {LEADERS{cells_reg}};

endmodule
