// Read DMA

`include "rds_defs.vh"

module rds_rdma #(
    parameter REQUESTERS   = 13,
    parameter LEN_W        = 16,
    parameter SCREEN_FIRST = 9,
    parameter SCREENERS    = 4,
    parameter SCREEN_READS = 6,
    parameter SCREEN_RATE  = 6,
    parameter SCREEN_DEPTH = 256
) (
    input wire clk,
    input wire rst_n,

    // Requests
    input  wire [                REQUESTERS-1:0] req_valid_i,
    output wire [                REQUESTERS-1:0] req_ready_o,
    input  wire [REQUESTERS*`RDS_AXI_ADDR_W-1:0] req_addr_i,
    input  wire [          REQUESTERS*LEN_W-1:0] req_len_i,

    // Returns in request order
    output wire [                REQUESTERS-1:0] rsp_valid_o,
    input  wire [                REQUESTERS-1:0] rsp_ready_i,
    output wire [REQUESTERS*`RDS_AXI_DATA_W-1:0] rsp_data_o,
    output wire [                REQUESTERS-1:0] rsp_err_o,
    output wire [                REQUESTERS-1:0] rsp_last_o,

    // AXI read channels
    output wire [  `RDS_AXI_ID_W-1:0] m_axi_arid,
    output wire [`RDS_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `RDS_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`RDS_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready
);

  localparam REQ_W = 4;
  localparam ID_W = `RDS_AXI_ID_W;
  localparam IDS = `RDS_AXI_MAX_READS;
  localparam BEAT_W = 5;
  localparam SPLIT_W = 9;
  localparam ROB_W = `RDS_AXI_DATA_W + 1;
  localparam ROB_DEPTH = IDS * `RDS_AXI_MAX_BEATS;
  localparam ROB_ADDR_W = ID_W + 4;
  localparam [BEAT_W-1:0] MAX_BEATS = `RDS_AXI_MAX_BEATS;
  localparam [SPLIT_W-1:0] PAGE_BEATS = 9'd256;

  // Screening meter
  // The contexts are padded to every value of a screener index, and the
  // spare ones are never loaded.
  localparam HAS_SCREEN = (SCREENERS > 0);
  localparam SCREEN_W = 2;
  localparam SCREEN_SLOTS = 1 << SCREEN_W;
  localparam integer SCREEN_BASE = HAS_SCREEN ? SCREEN_FIRST : 0;
  localparam [REQ_W-1:0] SCREEN_REQ = SCREEN_BASE[REQ_W-1:0];
  localparam TOKEN_W = 10;
  localparam [TOKEN_W-1:0] TOKEN_RATE = SCREEN_RATE;
  localparam [TOKEN_W-1:0] TOKEN_DEPTH = SCREEN_DEPTH;
  localparam [ID_W:0] SCREEN_LIMIT = SCREEN_READS;

  integer r;
  integer k;

  // Splitter
  reg split_busy_reg;
  reg split_busy_next;
  reg [REQ_W-1:0] split_req_reg;
  reg [REQ_W-1:0] split_req_next;
  reg [`RDS_AXI_ADDR_W-1:0] split_addr_reg;
  reg [`RDS_AXI_ADDR_W-1:0] split_addr_next;
  reg [SPLIT_W-1:0] split_beats_reg;
  reg [SPLIT_W-1:0] split_beats_next;
  reg [REQ_W-1:0] req_last_reg;
  reg [REQ_W-1:0] req_last_next;

  // Address channel
  reg arvalid_reg;
  reg arvalid_next;
  reg [ID_W-1:0] arid_reg;
  reg [ID_W-1:0] arid_next;
  reg [`RDS_AXI_ADDR_W-1:0] araddr_reg;
  reg [`RDS_AXI_ADDR_W-1:0] araddr_next;
  reg [3:0] arlen_reg;
  reg [3:0] arlen_next;

  // Screening contexts, one a screener, and the next burst picked among them
  reg [SCREEN_SLOTS-1:0] sc_valid_reg;
  reg [SCREEN_SLOTS-1:0] sc_valid_next;
  reg [SCREEN_SLOTS*`RDS_AXI_ADDR_W-1:0] sc_addr_reg;
  reg [SCREEN_SLOTS*`RDS_AXI_ADDR_W-1:0] sc_addr_next;
  reg [SCREEN_SLOTS*SPLIT_W-1:0] sc_beats_reg;
  reg [SCREEN_SLOTS*SPLIT_W-1:0] sc_beats_next;
  reg [SCREEN_W-1:0] sc_last_reg;
  reg [SCREEN_W-1:0] sc_last_next;
  reg sel_valid_reg;
  reg sel_valid_next;
  reg [SCREEN_W-1:0] sel_screen_reg;
  reg [SCREEN_W-1:0] sel_screen_next;
  reg [BEAT_W-1:0] sel_burst_reg;
  reg [BEAT_W-1:0] sel_burst_next;
  reg sel_final_reg;
  reg sel_final_next;
  reg [`RDS_AXI_ADDR_W-1:0] sel_addr_reg;
  reg [`RDS_AXI_ADDR_W-1:0] sel_addr_next;

  // Token bucket in bytes, screening reads holding an ID, and the turn
  // between the two splitters
  reg [TOKEN_W-1:0] tokens_reg;
  reg [TOKEN_W-1:0] tokens_next;
  reg [ID_W:0] sc_reads_reg;
  reg [ID_W:0] sc_reads_next;
  reg [IDS-1:0] sc_id_reg;
  reg [IDS-1:0] sc_id_next;
  reg ar_screen_reg;
  reg ar_screen_next;
  reg screen_turn_reg;
  reg screen_turn_next;

  // Reads in flight, one entry an ID
  reg [IDS-1:0] busy_reg;
  reg [IDS-1:0] busy_next;
  reg [IDS*BEAT_W-1:0] len_reg;
  reg [IDS*BEAT_W-1:0] len_next;
  reg [IDS*BEAT_W-1:0] recv_reg;
  reg [IDS*BEAT_W-1:0] recv_next;
  reg [IDS-1:0] final_reg;
  reg [IDS-1:0] final_next;
  reg [IDS*ID_W-1:0] link_reg;
  reg [IDS*ID_W-1:0] link_next;
  reg [IDS-1:0] link_valid_reg;
  reg [IDS-1:0] link_valid_next;

  // Request order of each requester
  reg [REQUESTERS-1:0] head_valid_reg;
  reg [REQUESTERS-1:0] head_valid_next;
  reg [REQUESTERS*ID_W-1:0] head_reg;
  reg [REQUESTERS*ID_W-1:0] head_next;
  reg [REQUESTERS*ID_W-1:0] tail_reg;
  reg [REQUESTERS*ID_W-1:0] tail_next;
  reg [REQUESTERS*BEAT_W-1:0] drained_reg;
  reg [REQUESTERS*BEAT_W-1:0] drained_next;
  reg [REQ_W-1:0] drain_last_reg;
  reg [REQ_W-1:0] drain_last_next;
  reg [(1<<REQ_W)-1:0] head_valid_padded;
  reg [(1<<REQ_W)*ID_W-1:0] head_padded;
  reg [(1<<REQ_W)*ID_W-1:0] tail_padded;
  reg [(1<<REQ_W)*BEAT_W-1:0] drained_padded;

  // Requester picked for the next read
  reg select_valid_reg;
  reg select_valid_next;
  reg [REQ_W-1:0] select_req_reg;
  reg [REQ_W-1:0] select_req_next;

  // Reorder buffer read in flight
  reg rob_pending_reg;
  reg rob_pending_next;
  reg [REQ_W-1:0] rob_req_reg;
  reg [REQ_W-1:0] rob_req_next;
  reg rob_last_reg;
  reg rob_last_next;

  // Return registers
  reg [REQUESTERS-1:0] out_valid_reg;
  reg [REQUESTERS-1:0] out_valid_next;
  reg [REQUESTERS-1:0] out_err_reg;
  reg [REQUESTERS-1:0] out_err_next;
  reg [REQUESTERS-1:0] out_last_reg;
  reg [REQUESTERS-1:0] out_last_next;
  reg [REQUESTERS*`RDS_AXI_DATA_W-1:0] out_data_reg;
  reg [REQUESTERS*`RDS_AXI_DATA_W-1:0] out_data_next;

  // Reorder buffer ports
  reg rob_we;
  reg [ROB_ADDR_W-1:0] rob_waddr;
  reg [ROB_W-1:0] rob_wdata;
  reg rob_re;
  reg [ROB_ADDR_W-1:0] rob_raddr;
  wire [ROB_W-1:0] rob_rdata;

  // Work signals
  reg [REQUESTERS-1:0] req_grant;
  reg req_found;
  reg [REQ_W-1:0] req_pick;
  reg id_found;
  reg [ID_W-1:0] id_free;
  reg [SPLIT_W-1:0] to_page;
  reg [SPLIT_W-1:0] burst;
  reg issue;
  reg [REQUESTERS-1:0] drain_ready;
  reg drain_found;
  reg [REQ_W-1:0] drain_pick;
  reg [ID_W-1:0] drain_id;
  reg [BEAT_W-1:0] drain_beat;
  reg drain_done;
  reg [ID_W-1:0] rid_index;
  reg [ID_W-1:0] head_id;
  reg [BEAT_W-1:0] beat_count;
  reg [BEAT_W-1:0] beat_drained;
  reg [ID_W-1:0] tail_id;
  reg sc_found;
  reg [SCREEN_W-1:0] sc_pick;
  reg [SCREEN_W-1:0] sc_index;
  reg [`RDS_AXI_ADDR_W-1:0] sc_addr;
  reg [SPLIT_W-1:0] sc_beats;
  reg [SPLIT_W-1:0] sc_to_page;
  reg [SPLIT_W-1:0] sc_burst;
  reg main_ready;
  reg screen_ready;
  reg issue_main;
  reg issue_screen;
  reg [REQ_W-1:0] issue_req;
  reg [TOKEN_W-1:0] token_sum;

  // Screening requester of an index
  function is_screen;
    input integer index;
    begin
      is_screen = HAS_SCREEN && (index >= SCREEN_FIRST) && (index < SCREEN_FIRST + SCREENERS);
    end
  endfunction

  // Pad the order state to every value of a requester index
  // Reads by a registered index then stay inside the vector, and the spare
  // entries read as zero.
  always @(*) begin
    head_valid_padded = {(1 << REQ_W) {1'b0}};
    head_padded = {((1 << REQ_W) * ID_W) {1'b0}};
    tail_padded = {((1 << REQ_W) * ID_W) {1'b0}};
    drained_padded = {((1 << REQ_W) * BEAT_W) {1'b0}};
    head_valid_padded[REQUESTERS-1:0] = head_valid_reg;
    head_padded[REQUESTERS*ID_W-1:0] = head_reg;
    tail_padded[REQUESTERS*ID_W-1:0] = tail_reg;
    drained_padded[REQUESTERS*BEAT_W-1:0] = drained_reg;
  end

  always @(*) begin
    split_busy_next = split_busy_reg;
    split_req_next = split_req_reg;
    split_addr_next = split_addr_reg;
    split_beats_next = split_beats_reg;
    req_last_next = req_last_reg;
    arvalid_next = arvalid_reg;
    arid_next = arid_reg;
    araddr_next = araddr_reg;
    arlen_next = arlen_reg;
    busy_next = busy_reg;
    len_next = len_reg;
    recv_next = recv_reg;
    final_next = final_reg;
    link_next = link_reg;
    link_valid_next = link_valid_reg;
    head_valid_next = head_valid_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    drained_next = drained_reg;
    drain_last_next = drain_last_reg;
    rob_pending_next = 1'b0;
    rob_req_next = rob_req_reg;
    rob_last_next = rob_last_reg;
    out_valid_next = out_valid_reg & ~rsp_ready_i;
    out_err_next = out_err_reg;
    out_last_next = out_last_reg;
    out_data_next = out_data_reg;
    sc_valid_next = sc_valid_reg;
    sc_addr_next = sc_addr_reg;
    sc_beats_next = sc_beats_reg;
    sc_last_next = sc_last_reg;
    sc_reads_next = sc_reads_reg;
    sc_id_next = sc_id_reg;
    ar_screen_next = ar_screen_reg;
    screen_turn_next = screen_turn_reg;
    rob_we = 1'b0;
    rob_waddr = {ROB_ADDR_W{1'b0}};
    rob_wdata = {ROB_W{1'b0}};
    rob_re = 1'b0;
    rob_raddr = {ROB_ADDR_W{1'b0}};
    req_grant = {REQUESTERS{1'b0}};
    req_found = 1'b0;
    req_pick = {REQ_W{1'b0}};
    id_found = 1'b0;
    id_free = {ID_W{1'b0}};
    drain_ready = {REQUESTERS{1'b0}};
    drain_found = 1'b0;
    drain_pick = {REQ_W{1'b0}};
    drain_done = 1'b0;
    drain_id = {ID_W{1'b0}};
    drain_beat = {BEAT_W{1'b0}};
    sc_found = 1'b0;
    sc_pick = {SCREEN_W{1'b0}};
    sc_index = {SCREEN_W{1'b0}};
    sc_addr = {`RDS_AXI_ADDR_W{1'b0}};
    sc_beats = {SPLIT_W{1'b0}};
    issue_req = split_req_reg;

    // Take a new request, round-robin after the last one taken
    // Screening requests go to their own contexts instead.
    if (!split_busy_reg) begin
      for (r = 0; r < REQUESTERS; r = r + 1) begin
        if (!req_found && req_valid_i[r] && !is_screen(r) && r > req_last_reg) begin
          req_found = 1'b1;
          req_pick  = r[REQ_W-1:0];
        end
      end
      for (r = 0; r < REQUESTERS; r = r + 1) begin
        if (!req_found && req_valid_i[r] && !is_screen(r)) begin
          req_found = 1'b1;
          req_pick  = r[REQ_W-1:0];
        end
      end
      if (req_found) begin
        req_grant[req_pick] = 1'b1;
        req_last_next = req_pick;
        split_busy_next = 1'b1;
        split_req_next = req_pick;
        split_addr_next = req_addr_i[req_pick*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W];
        split_beats_next = req_len_i[req_pick*LEN_W+4+:SPLIT_W];
      end
    end

    // Load each empty screening context from its requester
    for (r = 0; r < SCREENERS; r = r + 1) begin
      if (!sc_valid_reg[r] && req_valid_i[SCREEN_BASE+r]) begin
        req_grant[SCREEN_BASE+r] = 1'b1;
        sc_valid_next[r] = 1'b1;
        sc_addr_next[r*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W] =
            req_addr_i[(SCREEN_BASE+r)*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W];
        sc_beats_next[r*SPLIT_W+:SPLIT_W] = req_len_i[(SCREEN_BASE+r)*LEN_W+4+:SPLIT_W];
      end
    end

    // Pick the next screening burst, round-robin after the last one issued
    // The pick is registered. It can go stale only through an issue, and no
    // burst issues in the cycle after another.
    for (r = 0; r < SCREEN_SLOTS; r = r + 1) begin
      if (!sc_found && sc_valid_reg[r] && r > sc_last_reg) begin
        sc_found = 1'b1;
        sc_pick  = r[SCREEN_W-1:0];
      end
    end
    for (r = 0; r < SCREEN_SLOTS; r = r + 1) begin
      if (!sc_found && sc_valid_reg[r]) begin
        sc_found = 1'b1;
        sc_pick  = r[SCREEN_W-1:0];
      end
    end
    sc_addr = sc_addr_reg[sc_pick*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W];
    sc_beats = sc_beats_reg[sc_pick*SPLIT_W+:SPLIT_W];
    sc_to_page = PAGE_BEATS - {1'b0, sc_addr[11:4]};
    sc_burst = sc_beats;
    if (sc_burst > {4'd0, MAX_BEATS}) begin
      sc_burst = {4'd0, MAX_BEATS};
    end
    if (sc_burst > sc_to_page) begin
      sc_burst = sc_to_page;
    end
    sel_valid_next = HAS_SCREEN && sc_found;
    sel_screen_next = sc_pick;
    sel_burst_next = sc_burst[BEAT_W-1:0];
    sel_final_next = (sc_burst == sc_beats);
    sel_addr_next = sc_addr + {{(`RDS_AXI_ADDR_W - SPLIT_W - 4) {1'b0}}, sc_burst, 4'd0};

    // Find a free ID
    for (k = IDS - 1; k >= 0; k = k - 1) begin
      if (!busy_reg[k]) begin
        id_found = 1'b1;
        id_free  = k[ID_W-1:0];
      end
    end

    // Cut the next burst at 16 beats and at the 4 KiB page
    to_page = PAGE_BEATS - {1'b0, split_addr_reg[11:4]};
    burst   = split_beats_reg;
    if (burst > {4'd0, MAX_BEATS}) begin
      burst = {4'd0, MAX_BEATS};
    end
    if (burst > to_page) begin
      burst = to_page;
    end

    // Drop the accepted address
    if (arvalid_reg && m_axi_arready) begin
      arvalid_next = 1'b0;
    end

    // Pay for a screening burst as the slave accepts it
    // Tokens still come in while the burst waits, so the bucket that let it
    // issue covers it then, and the slave sees the metered rate.
    token_sum = tokens_reg + TOKEN_RATE;
    if (arvalid_reg && m_axi_arready && ar_screen_reg) begin
      token_sum = token_sum - {1'b0, arlen_reg + 5'd1, 4'd0};
    end
    tokens_next = (token_sum > TOKEN_DEPTH) ? TOKEN_DEPTH : token_sum;

    // Choose between the two splitters, alternating when both can go
    // A screening burst needs its whole size in tokens and a read to spare.
    main_ready = split_busy_reg && id_found && !arvalid_reg;
    screen_ready = HAS_SCREEN && sel_valid_reg && sc_valid_reg[sel_screen_reg] &&
        id_found && !arvalid_reg && (sc_reads_reg < SCREEN_LIMIT) &&
        (tokens_reg >= {1'b0, sel_burst_reg, 4'd0});
    issue_screen = screen_ready && (!main_ready || screen_turn_reg);
    issue_main = main_ready && !issue_screen;
    issue = issue_main || issue_screen;
    if (issue_screen) begin
      sc_index  = sel_screen_reg;
      issue_req = SCREEN_REQ + {{(REQ_W - SCREEN_W) {1'b0}}, sel_screen_reg};
    end
    tail_id = tail_padded[issue_req*ID_W+:ID_W];

    // Issue one burst on a free ID
    // Only an empty address register takes a burst, which keeps arready off
    // the address adder. One burst every other cycle is still plenty.
    if (issue_main) begin
      arvalid_next = 1'b1;
      arid_next = id_free;
      araddr_next = split_addr_reg;
      arlen_next = burst[3:0] - 4'd1;
      ar_screen_next = 1'b0;
      busy_next[id_free] = 1'b1;
      len_next[id_free*BEAT_W+:BEAT_W] = burst[BEAT_W-1:0];
      recv_next[id_free*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      final_next[id_free] = (burst == split_beats_reg);
      link_valid_next[id_free] = 1'b0;
      sc_id_next[id_free] = 1'b0;
      screen_turn_next = 1'b1;
      split_addr_next = split_addr_reg + {{(`RDS_AXI_ADDR_W - SPLIT_W - 4) {1'b0}}, burst, 4'd0};
      split_beats_next = split_beats_reg - burst;
      if (burst == split_beats_reg) begin
        split_busy_next = 1'b0;
      end
    end

    // Issue a screening burst, and move its context on
    if (issue_screen) begin
      arvalid_next = 1'b1;
      arid_next = id_free;
      araddr_next = sc_addr_reg[sc_index*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W];
      arlen_next = sel_burst_reg[3:0] - 4'd1;
      ar_screen_next = 1'b1;
      busy_next[id_free] = 1'b1;
      len_next[id_free*BEAT_W+:BEAT_W] = sel_burst_reg;
      recv_next[id_free*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      final_next[id_free] = sel_final_reg;
      link_valid_next[id_free] = 1'b0;
      sc_id_next[id_free] = 1'b1;
      screen_turn_next = 1'b0;
      sc_last_next = sc_index;
      sc_addr_next[sc_index*`RDS_AXI_ADDR_W+:`RDS_AXI_ADDR_W] = sel_addr_reg;
      sc_beats_next[sc_index*SPLIT_W+:SPLIT_W] = sc_beats_reg[sc_index*SPLIT_W+:SPLIT_W] -
          {4'd0, sel_burst_reg};
      if (sel_final_reg) begin
        sc_valid_next[sc_index] = 1'b0;
      end
    end

    // Write each returned beat into the slot of its ID
    rid_index = m_axi_rid;
    if (m_axi_rvalid) begin
      beat_count = recv_reg[rid_index*BEAT_W+:BEAT_W];
      rob_we = 1'b1;
      rob_waddr = {rid_index, beat_count[3:0]};
      rob_wdata = {m_axi_rresp[1], m_axi_rdata};
      recv_next[rid_index*BEAT_W+:BEAT_W] = beat_count + 5'd1;
    end

    // Find requesters whose next beat is in and whose return register is free
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      head_id = head_reg[r*ID_W+:ID_W];
      beat_count = recv_reg[head_id*BEAT_W+:BEAT_W];
      beat_drained = drained_reg[r*BEAT_W+:BEAT_W];
      drain_ready[r] = head_valid_reg[r] && (beat_count != beat_drained) && !out_valid_reg[r] &&
          !(rob_pending_reg && rob_req_reg == r[REQ_W-1:0]) &&
          !(select_valid_reg && select_req_reg == r[REQ_W-1:0]);
    end

    // Pick one requester a cycle, round-robin
    // The pick is registered and read out in the next cycle, to keep the
    // search off the path into the reorder buffer.
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      if (!drain_found && drain_ready[r] && r > drain_last_reg) begin
        drain_found = 1'b1;
        drain_pick  = r[REQ_W-1:0];
      end
    end
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      if (!drain_found && drain_ready[r]) begin
        drain_found = 1'b1;
        drain_pick  = r[REQ_W-1:0];
      end
    end
    select_valid_next = drain_found;
    select_req_next   = drain_pick;
    if (drain_found) begin
      drain_last_next = drain_pick;
    end

    // Read the picked requester's next beat
    if (select_valid_reg) begin
      drain_id = head_padded[select_req_reg*ID_W+:ID_W];
      drain_beat = drained_padded[select_req_reg*BEAT_W+:BEAT_W];
      drain_done = (drain_beat + 5'd1 == len_reg[drain_id*BEAT_W+:BEAT_W]);
      rob_re = 1'b1;
      rob_raddr = {drain_id, drain_beat[3:0]};
      rob_pending_next = 1'b1;
      rob_req_next = select_req_reg;
      rob_last_next = drain_done && final_reg[drain_id];
      drained_next[select_req_reg*BEAT_W+:BEAT_W] = drain_done ? {BEAT_W{1'b0}} : drain_beat + 5'd1;
    end

    // Count the screening reads that hold an ID
    sc_reads_next = sc_reads_reg + {{ID_W{1'b0}}, issue_screen} -
        {{ID_W{1'b0}}, drain_done && sc_id_reg[drain_id]};

    // Free the ID after its last beat and move the head on
    if (drain_done) begin
      busy_next[drain_id] = 1'b0;
      if (link_valid_reg[drain_id]) begin
        head_next[select_req_reg*ID_W+:ID_W] = link_reg[drain_id*ID_W+:ID_W];
      end else begin
        head_valid_next[select_req_reg] = 1'b0;
      end
    end

    // Append the new burst to its requester's order
    // A burst that joins an order whose only entry leaves in this cycle
    // becomes its head.
    if (issue) begin
      if (head_valid_padded[issue_req] &&
          !(drain_done && select_req_reg == issue_req && !link_valid_reg[drain_id])) begin
        link_next[tail_id*ID_W+:ID_W] = id_free;
        link_valid_next[tail_id] = 1'b1;
      end else begin
        head_valid_next[issue_req] = 1'b1;
        head_next[issue_req*ID_W+:ID_W] = id_free;
      end
      tail_next[issue_req*ID_W+:ID_W] = id_free;
    end

    // Load the beat read last cycle into its return register
    if (rob_pending_reg) begin
      out_valid_next[rob_req_reg] = 1'b1;
      out_err_next[rob_req_reg] = rob_rdata[`RDS_AXI_DATA_W];
      out_last_next[rob_req_reg] = rob_last_reg;
      out_data_next[rob_req_reg*`RDS_AXI_DATA_W+:`RDS_AXI_DATA_W] = rob_rdata[`RDS_AXI_DATA_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      split_busy_reg <= 1'b0;
      split_req_reg <= {REQ_W{1'b0}};
      split_beats_reg <= {SPLIT_W{1'b0}};
      req_last_reg <= {REQ_W{1'b0}};
      arvalid_reg <= 1'b0;
      arid_reg <= {ID_W{1'b0}};
      arlen_reg <= 4'd0;
      busy_reg <= {IDS{1'b0}};
      len_reg <= {(IDS * BEAT_W) {1'b0}};
      recv_reg <= {(IDS * BEAT_W) {1'b0}};
      final_reg <= {IDS{1'b0}};
      link_reg <= {(IDS * ID_W) {1'b0}};
      link_valid_reg <= {IDS{1'b0}};
      head_valid_reg <= {REQUESTERS{1'b0}};
      head_reg <= {(REQUESTERS * ID_W) {1'b0}};
      tail_reg <= {(REQUESTERS * ID_W) {1'b0}};
      drained_reg <= {(REQUESTERS * BEAT_W) {1'b0}};
      drain_last_reg <= {REQ_W{1'b0}};
      select_valid_reg <= 1'b0;
      select_req_reg <= {REQ_W{1'b0}};
      rob_pending_reg <= 1'b0;
      rob_req_reg <= {REQ_W{1'b0}};
      rob_last_reg <= 1'b0;
      out_valid_reg <= {REQUESTERS{1'b0}};
      out_err_reg <= {REQUESTERS{1'b0}};
      out_last_reg <= {REQUESTERS{1'b0}};
      sc_valid_reg <= {SCREEN_SLOTS{1'b0}};
      sc_beats_reg <= {(SCREEN_SLOTS * SPLIT_W) {1'b0}};
      sc_last_reg <= {SCREEN_W{1'b0}};
      sel_valid_reg <= 1'b0;
      sel_screen_reg <= {SCREEN_W{1'b0}};
      sel_burst_reg <= {BEAT_W{1'b0}};
      sel_final_reg <= 1'b0;
      tokens_reg <= TOKEN_DEPTH;
      sc_reads_reg <= {(ID_W + 1) {1'b0}};
      sc_id_reg <= {IDS{1'b0}};
      ar_screen_reg <= 1'b0;
      screen_turn_reg <= 1'b0;
    end else begin
      split_busy_reg <= split_busy_next;
      split_req_reg <= split_req_next;
      split_beats_reg <= split_beats_next;
      req_last_reg <= req_last_next;
      arvalid_reg <= arvalid_next;
      arid_reg <= arid_next;
      arlen_reg <= arlen_next;
      busy_reg <= busy_next;
      len_reg <= len_next;
      recv_reg <= recv_next;
      final_reg <= final_next;
      link_reg <= link_next;
      link_valid_reg <= link_valid_next;
      head_valid_reg <= head_valid_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      drained_reg <= drained_next;
      drain_last_reg <= drain_last_next;
      select_valid_reg <= select_valid_next;
      select_req_reg <= select_req_next;
      rob_pending_reg <= rob_pending_next;
      rob_req_reg <= rob_req_next;
      rob_last_reg <= rob_last_next;
      out_valid_reg <= out_valid_next;
      out_err_reg <= out_err_next;
      out_last_reg <= out_last_next;
      sc_valid_reg <= sc_valid_next;
      sc_beats_reg <= sc_beats_next;
      sc_last_reg <= sc_last_next;
      sel_valid_reg <= sel_valid_next;
      sel_screen_reg <= sel_screen_next;
      sel_burst_reg <= sel_burst_next;
      sel_final_reg <= sel_final_next;
      tokens_reg <= tokens_next;
      sc_reads_reg <= sc_reads_next;
      sc_id_reg <= sc_id_next;
      ar_screen_reg <= ar_screen_next;
      screen_turn_reg <= screen_turn_next;
    end
  end

  // Addresses and data need no reset
  always @(posedge clk) begin
    split_addr_reg <= split_addr_next;
    araddr_reg <= araddr_next;
    out_data_reg <= out_data_next;
    sc_addr_reg <= sc_addr_next;
    sel_addr_reg <= sel_addr_next;
  end

  // Reorder buffer, one slot of 16 beats an ID
  rds_ram_1r1w #(
      .WIDTH(ROB_W),
      .DEPTH(ROB_DEPTH)
  ) u_rob (
      .clk  (clk),
      .we   (rob_we),
      .waddr(rob_waddr),
      .wdata(rob_wdata),
      .re   (rob_re),
      .raddr(rob_raddr),
      .rdata(rob_rdata)
  );

  // Leave reset out of the requester handshakes
  // The requesters reset on the same edges, so a transfer in reset leaves
  // nothing behind. Through its buffer tree, reset was the latest input of the
  // feeders' request logic.
  assign req_ready_o = req_grant;
  assign rsp_valid_o = out_valid_reg;
  assign rsp_data_o = out_data_reg;
  assign rsp_err_o = out_err_reg;
  assign rsp_last_o = out_last_reg;

  assign m_axi_arid = arid_reg;
  assign m_axi_araddr = araddr_reg;
  assign m_axi_arlen = {4'd0, arlen_reg};
  assign m_axi_arsize = `RDS_AXI_SIZE_16B;
  assign m_axi_arburst = `RDS_AXI_BURST_INCR;
  assign m_axi_arcache = `RDS_AXI_CACHE;
  assign m_axi_arprot = `RDS_AXI_PROT;
  assign m_axi_arvalid = arvalid_reg && rst_n;

  // Every outstanding read has its buffer slot, so returns are never refused
  assign m_axi_rready = rst_n;

  // The ID alone locates a beat
  wire unused_rlast = m_axi_rlast ^ m_axi_rresp[0];

endmodule
