// Feeder sequence stream

`include "rds_defs.vh"

module rds_feeder_stream #(
    parameter BEAT_ADDR_W = `RDS_AXI_ADDR_W - 4,
    parameter BEATS_W     = 11
) (
    input wire clk,
    input wire rst_n,

    // Slot set-up at dispatch
    input wire                    load_i,
    input wire                    load_slot_i,
    input wire [ BEAT_ADDR_W-1:0] load_beat_addr_i,
    input wire [     BEATS_W-1:0] load_beats_i,
    input wire [             3:0] load_lane_i,
    input wire [             1:0] load_sub_i,
    input wire [`RDS_COORD_W-1:0] load_inwin_i,
    input wire [`RDS_COORD_W-1:0] load_len_i,
    input wire                    load_alpha_i,

    // Sequence reads, whose returns are always taken
    output wire                       req_valid_o,
    input  wire                       req_ready_i,
    output wire [`RDS_AXI_ADDR_W-1:0] req_addr_o,
    output wire [               15:0] req_len_o,
    output wire                       req_slot_o,
    input  wire                       rsp_valid_i,
    input  wire [`RDS_AXI_DATA_W-1:0] rsp_data_i,
    input  wire                       rsp_err_i,
    input  wire                       rsp_last_i,
    input  wire                       rsp_slot_i,

    // Slot of a dropped job, and the slots free for a new job
    input  wire [1:0] cut_i,
    output wire [1:0] idle_o,
    output wire [1:0] primed_o,

    // Residues, one a cycle while room_i is high
    input  wire                  room_i,
    output wire                  sym_valid_o,
    output wire [`RDS_SYM_W-1:0] sym_o,
    output wire                  sym_bad_o,
    output wire                  sym_window_o,
    output wire                  sym_slot_o,
    output wire                  done_o,
    output wire                  done_slot_o
);

  localparam SLOTS = 2;
  localparam LOW_W = 12;
  localparam HIGH_W = BEAT_ADDR_W - 4 - LOW_W;
  localparam PTR_W = 5;
  localparam COUNT_W = 6;
  localparam BUF_W = `RDS_AXI_DATA_W + 1;
  localparam TAG_COUNT_W = 4;
  localparam [TAG_COUNT_W-1:0] TAGS = 4'd8;
  localparam [COUNT_W-1:0] HALF_BEATS = 6'd32;
  localparam [BEATS_W-1:0] CHUNK_BEATS = 11'd16;

  integer s;

  // Slot state
  reg [SLOTS-1:0] loaded_reg;
  reg [SLOTS-1:0] loaded_next;
  reg [SLOTS-1:0] alpha_reg;
  reg [SLOTS-1:0] alpha_next;
  reg [SLOTS*BEAT_ADDR_W-1:0] req_addr_reg;
  reg [SLOTS*BEAT_ADDR_W-1:0] req_addr_next;
  reg [SLOTS*HIGH_W-1:0] high_plus_reg;
  reg [SLOTS*HIGH_W-1:0] high_plus_next;
  reg [SLOTS-1:0] settle_reg;
  reg [SLOTS-1:0] settle_next;
  reg [SLOTS*BEATS_W-1:0] req_left_reg;
  reg [SLOTS*BEATS_W-1:0] req_left_next;
  reg [SLOTS*BEATS_W-1:0] read_left_reg;
  reg [SLOTS*BEATS_W-1:0] read_left_next;
  reg [SLOTS*COUNT_W-1:0] held_reg;
  reg [SLOTS*COUNT_W-1:0] held_next;
  reg [SLOTS*COUNT_W-1:0] avail_reg;
  reg [SLOTS*COUNT_W-1:0] avail_next;
  reg [SLOTS*PTR_W-1:0] wptr_reg;
  reg [SLOTS*PTR_W-1:0] wptr_next;
  reg [SLOTS*PTR_W-1:0] rptr_reg;
  reg [SLOTS*PTR_W-1:0] rptr_next;
  reg [SLOTS*`RDS_COORD_W-1:0] len_reg;
  reg [SLOTS*`RDS_COORD_W-1:0] len_next;

  // First beat of the job in place, or none to read
  reg [SLOTS-1:0] primed_reg;
  reg [SLOTS-1:0] primed_next;

  // Request register
  reg req_valid_reg;
  reg req_valid_next;
  reg [BEAT_ADDR_W-1:0] req_beat_reg;
  reg [BEAT_ADDR_W-1:0] req_beat_next;
  reg [4:0] req_beats_reg;
  reg [4:0] req_beats_next;
  reg req_slot_reg;
  reg req_slot_next;

  // Unpack position of each slot, set up at dispatch
  // The slot that is not being unpacked reads its first beat ahead, so that
  // it can hand out its first residue in the cycle after the older job ends.
  reg [SLOTS*`RDS_COORD_W-1:0] produced_reg;
  reg [SLOTS*`RDS_COORD_W-1:0] produced_next;
  reg [SLOTS*`RDS_COORD_W-1:0] win_left_reg;
  reg [SLOTS*`RDS_COORD_W-1:0] win_left_next;
  reg [SLOTS*4-1:0] lane_reg;
  reg [SLOTS*4-1:0] lane_next;
  reg [SLOTS*2-1:0] sub_reg;
  reg [SLOTS*2-1:0] sub_next;
  reg [SLOTS-1:0] beat_valid_reg;
  reg [SLOTS-1:0] beat_valid_next;
  reg [SLOTS*BUF_W-1:0] beat_reg;
  reg [SLOTS*BUF_W-1:0] beat_next;

  // Unpacker, and the buffer read in flight
  reg unpack_slot_reg;
  reg unpack_slot_next;
  reg read_pending_reg;
  reg read_pending_next;
  reg read_slot_reg;
  reg read_slot_next;

  // Requests of each slot on the bus, and how many of them belong to a
  // dropped job. A slot's returns come back in request order, so those of a
  // dropped job are the first ones and are thrown away, and the slot can take
  // a new job at once.
  reg [SLOTS*TAG_COUNT_W-1:0] out_reg;
  reg [SLOTS*TAG_COUNT_W-1:0] out_next;
  reg [SLOTS*TAG_COUNT_W-1:0] stale_reg;
  reg [SLOTS*TAG_COUNT_W-1:0] stale_next;
  wire [TAG_COUNT_W-1:0] out_total = out_reg[0+:TAG_COUNT_W] + out_reg[TAG_COUNT_W+:TAG_COUNT_W];
  wire tag_full = out_total >= TAGS;

  // Buffer ports
  reg buf_we;
  reg [PTR_W:0] buf_waddr;
  reg buf_re;
  reg [PTR_W:0] buf_raddr;
  wire [BUF_W-1:0] buf_rdata;

  // Work signals
  reg [SLOTS-1:0] can_request;
  reg [SLOTS*BEATS_W-1:0] chunk;
  reg [SLOTS*BEATS_W-1:0] left_after;
  reg [BEATS_W-1:0] chunk_slot;
  reg [BEATS_W-1:0] to_boundary;
  reg req_load;
  reg req_slot;
  reg write_slot;
  reg rsp_keep;
  reg rsp_end;
  reg [BEAT_ADDR_W-1:0] slot_addr;
  reg [LOW_W-1:0] slot_low;
  reg [BEATS_W-1:0] slot_left;
  reg [COUNT_W-1:0] slot_held;
  reg [COUNT_W-1:0] slot_count;
  reg [PTR_W-1:0] slot_ptr;
  reg front;
  reg back;
  reg front_live;
  reg [`RDS_COORD_W-1:0] win_left;
  reg [`RDS_COORD_W-1:0] produced;
  reg [3:0] lane;
  reg [1:0] sub;
  reg [BUF_W-1:0] cur_beat;
  reg cur_valid;
  reg produce;
  reg from_window;
  reg beat_end;
  reg fetch;
  reg fetch_slot;
  reg [7:0] cur_byte;
  reg [`RDS_SYM_W-1:0] sym;
  reg sym_bad;
  reg done;

  always @(*) begin
    loaded_next = loaded_reg;
    primed_next = primed_reg;
    alpha_next = alpha_reg;
    req_addr_next = req_addr_reg;
    settle_next = {SLOTS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      high_plus_next[s*HIGH_W+:HIGH_W] = req_addr_reg[s*BEAT_ADDR_W+4+LOW_W+:HIGH_W] + 1'b1;
    end
    req_left_next = req_left_reg;
    read_left_next = read_left_reg;
    held_next = held_reg;
    avail_next = avail_reg;
    wptr_next = wptr_reg;
    rptr_next = rptr_reg;
    len_next = len_reg;
    req_valid_next = req_valid_reg;
    req_beat_next = req_beat_reg;
    req_beats_next = req_beats_reg;
    req_slot_next = req_slot_reg;
    produced_next = produced_reg;
    win_left_next = win_left_reg;
    lane_next = lane_reg;
    sub_next = sub_reg;
    beat_valid_next = beat_valid_reg;
    beat_next = beat_reg;
    unpack_slot_next = unpack_slot_reg;
    read_pending_next = 1'b0;
    read_slot_next = read_slot_reg;
    out_next = out_reg;
    stale_next = stale_reg;
    buf_we = 1'b0;
    buf_waddr = {(PTR_W + 1) {1'b0}};
    buf_re = 1'b0;
    buf_raddr = {(PTR_W + 1) {1'b0}};
    can_request = {SLOTS{1'b0}};
    chunk = {(SLOTS * BEATS_W) {1'b0}};
    left_after = {(SLOTS * BEATS_W) {1'b0}};
    req_slot = 1'b0;
    produce = 1'b0;
    beat_end = 1'b0;
    fetch = 1'b0;
    fetch_slot = 1'b0;
    done = 1'b0;
    sym = {`RDS_SYM_W{1'b0}};
    sym_bad = 1'b0;
    slot_ptr = {PTR_W{1'b0}};
    slot_count = {COUNT_W{1'b0}};
    slot_addr = {BEAT_ADDR_W{1'b0}};
    slot_low = {LOW_W{1'b0}};
    slot_left = {BEATS_W{1'b0}};
    slot_held = {COUNT_W{1'b0}};
    chunk_slot = {BEATS_W{1'b0}};
    to_boundary = {BEATS_W{1'b0}};
    write_slot = 1'b0;

    // Cut requests at 256-byte boundaries and within the free half
    // Every request but the last ends on a boundary, so the next one starts
    // at the boundary that follows. The high address bits take a copy
    // incremented in the cycle before, which keeps the long carry chain off
    // the request path. A slot whose high bits have just changed waits one
    // cycle for that copy.
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_addr = req_addr_reg[s*BEAT_ADDR_W+:BEAT_ADDR_W];
      slot_left = req_left_reg[s*BEATS_W+:BEATS_W];
      slot_held = held_reg[s*COUNT_W+:COUNT_W];
      to_boundary = CHUNK_BEATS - {7'd0, slot_addr[3:0]};
      chunk_slot = (slot_left < to_boundary) ? slot_left : to_boundary;
      chunk[s*BEATS_W+:BEATS_W] = chunk_slot;
      left_after[s*BEATS_W+:BEATS_W] = slot_left - chunk_slot;
      can_request[s] = loaded_reg[s] && !settle_reg[s] && (slot_left != {BEATS_W{1'b0}}) &&
          ({5'd0, slot_held} + chunk_slot <= {5'd0, HALF_BEATS});
    end

    // Pick the slot of the next request, the older job first
    // The pick and the new counts leave out req_ready_i, which comes late from
    // the read arbiter, and it only enables the load.
    req_slot   = can_request[unpack_slot_reg] ? unpack_slot_reg : !unpack_slot_reg;
    chunk_slot = chunk[req_slot*BEATS_W+:BEATS_W];
    slot_addr  = req_addr_reg[req_slot*BEAT_ADDR_W+:BEAT_ADDR_W];

    // Issue one request
    if (req_valid_reg && req_ready_i) begin
      req_valid_next = 1'b0;
    end
    req_load = (!req_valid_reg || req_ready_i) && !tag_full && (can_request != {SLOTS{1'b0}});
    if (req_load) begin
      req_valid_next = 1'b1;
      req_beat_next = slot_addr;
      req_beats_next = chunk_slot[4:0];
      req_slot_next = req_slot;
      req_left_next[req_slot*BEATS_W+:BEATS_W] = left_after[req_slot*BEATS_W+:BEATS_W];
    end

    // Write each returned beat into the half of its slot
    write_slot = rsp_slot_i;
    rsp_keep = rsp_valid_i && stale_reg[write_slot*TAG_COUNT_W+:TAG_COUNT_W] == {TAG_COUNT_W{1'b0}};
    rsp_end = rsp_valid_i && rsp_last_i;
    if (rsp_keep) begin
      slot_ptr = wptr_reg[write_slot*PTR_W+:PTR_W];
      buf_we = 1'b1;
      buf_waddr = {write_slot, slot_ptr};
      wptr_next[write_slot*PTR_W+:PTR_W] = slot_ptr + 5'd1;
      primed_next[write_slot] = 1'b1;
    end

    // Count the requests on the bus
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (req_load && req_slot == s[0]) begin
        out_next[s*TAG_COUNT_W+:TAG_COUNT_W] = out_next[s*TAG_COUNT_W+:TAG_COUNT_W] + 4'd1;
      end
      if (rsp_end && write_slot == s[0]) begin
        out_next[s*TAG_COUNT_W+:TAG_COUNT_W] = out_next[s*TAG_COUNT_W+:TAG_COUNT_W] - 4'd1;
        if (!rsp_keep) begin
          stale_next[s*TAG_COUNT_W+:TAG_COUNT_W] = stale_reg[s*TAG_COUNT_W+:TAG_COUNT_W] - 4'd1;
        end
      end
    end

    // Drop a job: no more requests, and the unpacker passes its slot over
    // Every request of the slot still on the bus is then stale.
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (cut_i[s]) begin
        stale_next[s*TAG_COUNT_W+:TAG_COUNT_W] = out_next[s*TAG_COUNT_W+:TAG_COUNT_W];
      end
      if (cut_i[s] && loaded_reg[s]) begin
        loaded_next[s] = 1'b0;
        req_left_next[s*BEATS_W+:BEATS_W] = {BEATS_W{1'b0}};
      end
    end

    // Move to the other slot while this one holds no job
    // Jobs load in order, so a job waiting there is older than any that
    // this slot can take later.
    front = unpack_slot_reg;
    back  = !unpack_slot_reg;
    if ((!loaded_reg[front] || cut_i[front]) && loaded_reg[back] && !cut_i[back]) begin
      unpack_slot_next = back;
    end

    // Current beat of the slot being unpacked, straight from the buffer when
    // it was read last cycle
    front_live = loaded_reg[front] && !cut_i[front];
    win_left = win_left_reg[front*`RDS_COORD_W+:`RDS_COORD_W];
    produced = produced_reg[front*`RDS_COORD_W+:`RDS_COORD_W];
    lane = lane_reg[front*4+:4];
    sub = sub_reg[front*2+:2];
    cur_valid = beat_valid_reg[front] || (read_pending_reg && read_slot_reg == front);
    cur_beat = (read_pending_reg && read_slot_reg == front) ? buf_rdata :
        beat_reg[front*BUF_W+:BUF_W];
    cur_byte = cur_beat[lane*8+:8];
    from_window = win_left != {`RDS_COORD_W{1'b0}};

    // Keep the beat read last cycle in the slot that read it
    if (read_pending_reg) begin
      beat_valid_next[read_slot_reg] = 1'b1;
      beat_next[read_slot_reg*BUF_W+:BUF_W] = buf_rdata;
    end

    // Unpack one residue
    if (front_live && room_i && (!from_window || cur_valid)) begin
      produce = 1'b1;
      produced_next[front*`RDS_COORD_W+:`RDS_COORD_W] = produced + 16'd1;
      if (from_window) begin
        sym = alpha_reg[front] ? cur_byte[`RDS_SYM_W-1:0] : {3'd0, cur_byte[sub*2+:2]};
        win_left_next[front*`RDS_COORD_W+:`RDS_COORD_W] = win_left - 16'd1;
        if (alpha_reg[front] || sub == 2'd3) begin
          lane_next[front*4+:4] = lane + 4'd1;
          beat_end = lane == 4'd15;
        end
        sub_next[front*2+:2] = sub + 2'd1;
        if (beat_end || win_left == 16'd1) begin
          beat_valid_next[front] = 1'b0;
        end
        sym_bad = cur_beat[`RDS_AXI_DATA_W];
      end else begin
        sym_bad = 1'b1;
      end
      if (produced + 16'd1 == len_reg[front*`RDS_COORD_W+:`RDS_COORD_W]) begin
        done = 1'b1;
        loaded_next[front] = 1'b0;
        unpack_slot_next = back;
      end
    end

    // Read the next beat as the current one runs out, and otherwise the
    // first beat of the other slot
    slot_count = avail_reg[front*COUNT_W+:COUNT_W];
    slot_left  = read_left_reg[front*BEATS_W+:BEATS_W];
    if (front_live && slot_left != {BEATS_W{1'b0}} && slot_count != {COUNT_W{1'b0}} &&
        (!cur_valid || (produce && beat_end))) begin
      fetch = 1'b1;
      fetch_slot = front;
    end else if (loaded_reg[back] && !cut_i[back] && !beat_valid_reg[back] &&
                 !(read_pending_reg && read_slot_reg == back) &&
                 read_left_reg[back*BEATS_W+:BEATS_W] != {BEATS_W{1'b0}} &&
                 avail_reg[back*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}}) begin
      fetch = 1'b1;
      fetch_slot = back;
    end
    if (fetch) begin
      slot_ptr = rptr_reg[fetch_slot*PTR_W+:PTR_W];
      buf_re = 1'b1;
      buf_raddr = {fetch_slot, slot_ptr};
      rptr_next[fetch_slot*PTR_W+:PTR_W] = slot_ptr + 5'd1;
      read_left_next[fetch_slot*BEATS_W+:BEATS_W] = read_left_reg[fetch_slot*BEATS_W+:BEATS_W] -
          11'd1;
      read_pending_next = 1'b1;
      read_slot_next = fetch_slot;
    end

    // Count beats held and beats waiting in each half
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_held  = held_reg[s*COUNT_W+:COUNT_W];
      slot_count = avail_reg[s*COUNT_W+:COUNT_W];
      if (req_load && req_slot == s[0]) begin
        slot_held = slot_held + {1'b0, chunk[s*BEATS_W+:5]};
        slot_low = req_addr_reg[s*BEAT_ADDR_W+4+:LOW_W] + 1'b1;
        req_addr_next[s*BEAT_ADDR_W+4+:LOW_W] = slot_low;
        req_addr_next[s*BEAT_ADDR_W+:4] = 4'd0;
        if (slot_low == {LOW_W{1'b0}}) begin
          req_addr_next[s*BEAT_ADDR_W+4+LOW_W+:HIGH_W] = high_plus_reg[s*HIGH_W+:HIGH_W];
          settle_next[s] = 1'b1;
        end
      end
      if (fetch && fetch_slot == s[0]) begin
        slot_held  = slot_held - 6'd1;
        slot_count = slot_count - 6'd1;
      end
      if (rsp_keep && write_slot == s[0]) begin
        slot_count = slot_count + 6'd1;
      end
      held_next[s*COUNT_W+:COUNT_W]  = slot_held;
      avail_next[s*COUNT_W+:COUNT_W] = slot_count;
      if (load_i && load_slot_i == s[0]) begin
        held_next[s*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
        avail_next[s*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
        wptr_next[s*PTR_W+:PTR_W] = {PTR_W{1'b0}};
        rptr_next[s*PTR_W+:PTR_W] = {PTR_W{1'b0}};
      end
    end

    // Set up a slot
    if (load_i) begin
      loaded_next[load_slot_i] = 1'b1;
      primed_next[load_slot_i] = load_beats_i == {BEATS_W{1'b0}};
      alpha_next[load_slot_i] = load_alpha_i;
      req_addr_next[load_slot_i*BEAT_ADDR_W+:BEAT_ADDR_W] = load_beat_addr_i;
      settle_next[load_slot_i] = 1'b1;
      req_left_next[load_slot_i*BEATS_W+:BEATS_W] = load_beats_i;
      read_left_next[load_slot_i*BEATS_W+:BEATS_W] = load_beats_i;
      len_next[load_slot_i*`RDS_COORD_W+:`RDS_COORD_W] = load_len_i;
      produced_next[load_slot_i*`RDS_COORD_W+:`RDS_COORD_W] = {`RDS_COORD_W{1'b0}};
      win_left_next[load_slot_i*`RDS_COORD_W+:`RDS_COORD_W] = load_inwin_i;
      lane_next[load_slot_i*4+:4] = load_lane_i;
      sub_next[load_slot_i*2+:2] = load_sub_i;
      beat_valid_next[load_slot_i] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg <= {SLOTS{1'b0}};
      primed_reg <= {SLOTS{1'b0}};
      settle_reg <= {SLOTS{1'b0}};
      alpha_reg <= {SLOTS{1'b0}};
      req_left_reg <= {(SLOTS * BEATS_W) {1'b0}};
      read_left_reg <= {(SLOTS * BEATS_W) {1'b0}};
      held_reg <= {(SLOTS * COUNT_W) {1'b0}};
      avail_reg <= {(SLOTS * COUNT_W) {1'b0}};
      wptr_reg <= {(SLOTS * PTR_W) {1'b0}};
      rptr_reg <= {(SLOTS * PTR_W) {1'b0}};
      len_reg <= {(SLOTS * `RDS_COORD_W) {1'b0}};
      req_valid_reg <= 1'b0;
      req_beats_reg <= 5'd0;
      req_slot_reg <= 1'b0;
      produced_reg <= {(SLOTS * `RDS_COORD_W) {1'b0}};
      win_left_reg <= {(SLOTS * `RDS_COORD_W) {1'b0}};
      lane_reg <= {(SLOTS * 4) {1'b0}};
      sub_reg <= {(SLOTS * 2) {1'b0}};
      beat_valid_reg <= {SLOTS{1'b0}};
      unpack_slot_reg <= 1'b0;
      read_pending_reg <= 1'b0;
      read_slot_reg <= 1'b0;
      out_reg <= {(SLOTS * TAG_COUNT_W) {1'b0}};
      stale_reg <= {(SLOTS * TAG_COUNT_W) {1'b0}};
    end else begin
      loaded_reg <= loaded_next;
      primed_reg <= primed_next;
      settle_reg <= settle_next;
      alpha_reg <= alpha_next;
      req_left_reg <= req_left_next;
      read_left_reg <= read_left_next;
      held_reg <= held_next;
      avail_reg <= avail_next;
      wptr_reg <= wptr_next;
      rptr_reg <= rptr_next;
      len_reg <= len_next;
      req_valid_reg <= req_valid_next;
      req_beats_reg <= req_beats_next;
      req_slot_reg <= req_slot_next;
      produced_reg <= produced_next;
      win_left_reg <= win_left_next;
      lane_reg <= lane_next;
      sub_reg <= sub_next;
      beat_valid_reg <= beat_valid_next;
      unpack_slot_reg <= unpack_slot_next;
      read_pending_reg <= read_pending_next;
      read_slot_reg <= read_slot_next;
      out_reg <= out_next;
      stale_reg <= stale_next;
    end
  end

  // Addresses and data need no reset
  always @(posedge clk) begin
    req_addr_reg <= req_addr_next;
    high_plus_reg <= high_plus_next;
    req_beat_reg <= req_beat_next;
    beat_reg <= beat_next;
  end

  // Stream buffer, one half of 32 beats a slot
  rds_ram_1r1w #(
      .WIDTH(BUF_W),
      .DEPTH(SLOTS * 32)
  ) u_buffer (
      .clk  (clk),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata({rsp_err_i, rsp_data_i}),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  assign req_valid_o = req_valid_reg;
  assign req_addr_o = {req_beat_reg, 4'd0};
  assign req_len_o = {7'd0, req_beats_reg, 4'd0};
  assign req_slot_o = req_slot_reg;
  assign sym_valid_o = produce;
  assign sym_o = sym;
  assign sym_bad_o = sym_bad;
  assign sym_window_o = !from_window;
  assign sym_slot_o = unpack_slot_reg;
  assign done_o = done;
  assign done_slot_o = unpack_slot_reg;

  // A slot is idle once nothing of its job is loaded
  assign idle_o = ~loaded_reg;
  assign primed_o = primed_reg;

endmodule
