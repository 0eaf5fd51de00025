// Traceback record packer

`include "rds_defs.vh"

module rds_tbpack (
    input  wire clk,
    input  wire rst_n,
    output wire advance_o,

    // Walk items
    input wire                    item_start_i,
    input wire [             1:0] item_steps_i,
    input wire [             1:0] item_op0_i,
    input wire [             1:0] item_op1_i,
    input wire                    item_gap_i,
    input wire [`RDS_COORD_W-1:0] item_len_i,
    input wire                    item_close_i,
    input wire                    item_end_i,
    input wire                    item_slot_i,

    // Job of each slot
    input wire [`RDS_AXI_ADDR_W-1:0] top_i,
    input wire [               16:0] cap_i,
    input wire [                1:0] kill_i,
    input wire [ 2*`RDS_QUEUE_W-1:0] slot_queue_i,
    input wire [   2*`RDS_IDX_W-1:0] slot_seq_i,
    input wire                       leave_i,
    input wire                       leave_slot_i,

    // Record state of each slot
    output wire [     1:0] done_o,
    output wire [2*17-1:0] count_o,
    output wire [     1:0] buf_pend_o,
    output wire [     1:0] rsp_pend_o,
    output wire            ovf_o,
    output wire            ovf_slot_o,
    output wire            err_o,
    output wire            err_slot_o,
    output wire            idle_o,

    // Burst headers
    output wire                       rb_valid_o,
    input  wire                       rb_ready_i,
    output wire [`RDS_AXI_ADDR_W-1:0] rb_addr_o,
    output wire [                3:0] rb_len_o,
    output wire [   `RDS_QUEUE_W-1:0] rb_queue_o,
    output wire [     `RDS_IDX_W-1:0] rb_seq_o,

    // Burst beats
    output wire                         rw_valid_o,
    input  wire                         rw_ready_i,
    output wire [  `RDS_AXI_DATA_W-1:0] rw_data_o,
    output wire [`RDS_AXI_DATA_W/8-1:0] rw_strb_o,
    output wire                         rw_last_o,

    // Burst responses
    input wire rr_valid_i,
    input wire rr_err_i
);

  localparam integer CNT_W = 17;
  localparam integer LEN_W = 28;
  localparam integer QW = `RDS_QUEUE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer DATA_W = `RDS_AXI_DATA_W;
  localparam integer STRB_W = `RDS_AXI_DATA_W / 8;
  localparam integer BLOCK_W = `RDS_AXI_ADDR_W - 8;
  localparam integer BEAT_W = STRB_W + DATA_W;
  localparam integer OWN_DEPTH = `RDS_AXI_MAX_WRITES;
  localparam integer OWN_PTR_W = 3;

  // Burst buffer states
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_SEALED = 2'd2;
  localparam [1:0] BUF_SEND = 2'd3;

  // Global stall of walk, merger and packer
  reg advance_reg;

  // Run merging
  reg m_slot_reg;
  reg run_valid_reg;
  reg [1:0] run_op_reg;
  reg [CNT_W-1:0] run_len_reg;
  reg [CNT_W-1:0] runs_reg;
  reg [CNT_W-1:0] cap_reg;
  reg m_ovf_reg;
  reg [CNT_W-1:0] count_reg[0:1];
  reg ovf_reg;
  reg ovf_slot_reg;

  // Records to the packer
  reg p_start_reg;
  reg p_end_reg;
  reg p_slot_reg;
  reg [1:0] p_count_reg;
  reg [31:0] p_rec0_reg;
  reg [31:0] p_rec1_reg;

  // Packing
  reg pk_slot_reg;
  reg [1:0] lane_reg;
  reg [3:0] beat_reg;
  reg [BLOCK_W-1:0] block_reg;
  reg [DATA_W-1:0] data_reg;
  reg [STRB_W-1:0] strb_reg;
  reg [1:0] done_reg;

  // Burst buffers
  reg [1:0] buf_state_reg[0:1];
  reg [1:0] buf_slot_reg;
  reg [BLOCK_W-1:0] buf_block_reg[0:1];
  reg [3:0] buf_low_reg[0:1];
  reg [3:0] buf_high_reg[0:1];
  reg [3:0] buf_read_reg[0:1];
  reg fill_ptr_reg;
  reg send_ptr_reg;
  reg stream_ptr_reg;

  // Beat output buffer
  reg in_flight_reg;
  reg in_flight_last_reg;
  reg [1:0] out_count_reg;
  reg out_head_reg;
  reg [BEAT_W-1:0] out_beat_reg[0:1];
  reg [1:0] out_last_reg;

  // Bursts waiting for their response
  reg [OWN_DEPTH-1:0] own_valid_reg;
  reg [OWN_DEPTH-1:0] own_live_reg;
  reg [OWN_DEPTH-1:0] own_slot_reg;
  reg [OWN_PTR_W-1:0] own_head_reg;
  reg [OWN_PTR_W-1:0] own_tail_reg;
  reg err_reg;
  reg err_slot_reg;

  // Merge one item into the open run
  reg run_valid_next;
  reg [1:0] run_op_next;
  reg [CNT_W-1:0] run_len_next;
  reg [CNT_W-1:0] runs_next;
  reg m_ovf_next;
  reg ovf_event;
  reg [1:0] emit_count;
  reg [31:0] emit0;
  reg [31:0] emit1;
  reg [1:0] op_take;
  reg [CNT_W-1:0] len_take;
  reg [31:0] record;
  integer k;

  wire [1:0] ops_in = item_gap_i ? 2'd1 : item_steps_i;
  wire [CNT_W-1:0] len_in = item_gap_i ? {1'b0, item_len_i} : {{(CNT_W - 1) {1'b0}}, 1'b1};

  always @* begin
    run_valid_next = run_valid_reg;
    run_op_next = run_op_reg;
    run_len_next = run_len_reg;
    runs_next = runs_reg;
    m_ovf_next = m_ovf_reg;
    ovf_event = 1'b0;
    emit_count = 2'd0;
    emit0 = 32'd0;
    emit1 = 32'd0;
    op_take = 2'd0;
    len_take = {CNT_W{1'b0}};
    record = 32'd0;

    // A new job starts with no run
    if (item_start_i) begin
      run_valid_next = 1'b0;
      runs_next = {CNT_W{1'b0}};
      m_ovf_next = 1'b0;
    end

    // Extend the run or close it and open the next one
    // A run that would be record RESULT_SIZE/4 or later overflows the buffer.
    for (k = 0; k < 2; k = k + 1) begin
      if (k < ops_in) begin
        op_take  = (k == 0) ? item_op0_i : item_op1_i;
        len_take = len_in;
        if (!m_ovf_next) begin
          if (run_valid_next && (op_take == run_op_next)) begin
            run_len_next = run_len_next + len_take;
          end else begin
            if (run_valid_next) begin
              record = {{(LEN_W - CNT_W) {1'b0}}, run_len_next, 2'b00, run_op_next};
              if (emit_count == 2'd0) begin
                emit0 = record;
              end else begin
                emit1 = record;
              end
              emit_count = emit_count + 2'd1;
            end
            if (runs_next == cap_reg) begin
              m_ovf_next = 1'b1;
              run_valid_next = 1'b0;
              ovf_event = 1'b1;
            end else begin
              run_valid_next = 1'b1;
              run_op_next = op_take;
              run_len_next = len_take;
              runs_next = runs_next + 1'b1;
            end
          end
        end
      end
    end

    // Close the last run
    if (item_close_i && run_valid_next) begin
      emit0 = {{(LEN_W - CNT_W) {1'b0}}, run_len_next, 2'b00, run_op_next};
      emit_count = 2'd1;
      run_valid_next = 1'b0;
    end
  end

  // Place the records in the beat, last lane first
  reg [DATA_W-1:0] data_next;
  reg [STRB_W-1:0] strb_next;
  reg [1:0] lane_next;
  reg beat_out;
  reg [DATA_W-1:0] beat_data;
  reg [STRB_W-1:0] beat_strb;
  reg [31:0] place;
  integer r;

  wire kill_now = kill_i[pk_slot_reg];

  always @* begin
    data_next = data_reg;
    strb_next = strb_reg;
    lane_next = lane_reg;
    beat_out = 1'b0;
    beat_data = {DATA_W{1'b0}};
    beat_strb = {STRB_W{1'b0}};
    place = 32'd0;

    if (p_start_reg) begin
      lane_next = top_i[3:2];
    end

    for (r = 0; r < 2; r = r + 1) begin
      if (r < p_count_reg) begin
        place = (r == 0) ? p_rec0_reg : p_rec1_reg;
        data_next[lane_next*32+:32] = place;
        strb_next[lane_next*4+:4] = 4'hf;
        if (lane_next == 2'd0) begin
          beat_out  = 1'b1;
          beat_data = data_next;
          beat_strb = strb_next;
          data_next = {DATA_W{1'b0}};
          strb_next = {STRB_W{1'b0}};
        end
        lane_next = lane_next - 2'd1;
      end
    end

    // Write out the partial beat at the end of the job
    if (p_end_reg && (strb_next != {STRB_W{1'b0}})) begin
      beat_out  = 1'b1;
      beat_data = data_next;
      beat_strb = strb_next;
      data_next = {DATA_W{1'b0}};
      strb_next = {STRB_W{1'b0}};
    end

    // A killed job writes nothing more
    if (kill_now) begin
      beat_out  = 1'b0;
      data_next = {DATA_W{1'b0}};
      strb_next = {STRB_W{1'b0}};
    end
  end

  // Burst buffer control
  reg [1:0] buf_state_next[0:1];
  reg [1:0] buf_slot_next;
  reg [BLOCK_W-1:0] buf_block_next[0:1];
  reg [3:0] buf_low_next[0:1];
  reg [3:0] buf_high_next[0:1];
  reg [3:0] buf_read_next[0:1];
  reg fill_ptr_next;
  reg send_ptr_next;
  reg stream_ptr_next;
  reg [3:0] beat_next;
  reg [BLOCK_W-1:0] block_next;
  reg [1:0] done_next;
  reg seal;
  reg write_beat;
  reg read_beat;
  reg read_last;
  integer b;

  wire own_full = own_valid_reg[own_tail_reg];
  wire out_take = (out_count_reg != 2'd0) && rw_ready_i;
  wire [2:0] out_held = {1'b0, out_count_reg} + {2'b0, in_flight_reg} - {2'b0, out_take};
  wire send_slot = buf_slot_reg[send_ptr_reg];

  // Hold back the headers of a job from the cycle after its error response,
  // one cycle before its kill arrives
  wire [1:0] stop = kill_i | ({err_slot_reg, !err_slot_reg} & {2{err_reg}});
  wire header_valid = (buf_state_reg[send_ptr_reg] == BUF_SEALED) && !stop[send_slot] && !own_full;
  wire header_take = header_valid && rb_ready_i;
  wire step = advance_reg;

  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      buf_state_next[b] = buf_state_reg[b];
      buf_block_next[b] = buf_block_reg[b];
      buf_low_next[b]   = buf_low_reg[b];
      buf_high_next[b]  = buf_high_reg[b];
      buf_read_next[b]  = buf_read_reg[b];
    end
    buf_slot_next = buf_slot_reg;
    fill_ptr_next = fill_ptr_reg;
    beat_next = beat_reg;
    block_next = block_reg;
    done_next = done_reg;
    seal = 1'b0;
    write_beat = 1'b0;
    read_beat = 1'b0;
    read_last = 1'b0;

    // Hand a sealed burst to the writer
    if (header_take) begin
      buf_state_next[send_ptr_reg] = BUF_SEND;
      buf_read_next[send_ptr_reg]  = buf_low_reg[send_ptr_reg];
    end

    // Read the beats of the oldest burst the writer took
    if ((buf_state_reg[stream_ptr_reg] == BUF_SEND) && (out_held < 3'd2)) begin
      read_beat = 1'b1;
      read_last = (buf_read_reg[stream_ptr_reg] == buf_high_reg[stream_ptr_reg]);
      buf_read_next[stream_ptr_reg] = buf_read_reg[stream_ptr_reg] + 4'd1;
      if (read_last) begin
        buf_state_next[stream_ptr_reg] = BUF_FREE;
      end
    end

    // Drop the unsent bursts of a killed job
    for (b = 0; b < 2; b = b + 1) begin
      if (kill_i[buf_slot_reg[b]] &&
          (buf_state_reg[b] == BUF_FILL || buf_state_reg[b] == BUF_SEALED)) begin
        buf_state_next[b] = BUF_FREE;
      end
    end

    if (step) begin
      // Load the job's first beat and block
      if (p_start_reg) begin
        beat_next = top_i[7:4];
        block_next = top_i[`RDS_AXI_ADDR_W-1:8];
        done_next[p_slot_reg] = 1'b0;
      end

      // Write a full or final beat, downward from the top of the buffer
      if (beat_out) begin
        write_beat = 1'b1;
        if (buf_state_reg[fill_ptr_reg] == BUF_FREE) begin
          buf_state_next[fill_ptr_reg] = BUF_FILL;
          buf_slot_next[fill_ptr_reg]  = pk_slot_reg;
          buf_block_next[fill_ptr_reg] = block_reg;
          buf_high_next[fill_ptr_reg]  = beat_reg;
        end
        buf_low_next[fill_ptr_reg] = beat_reg;
        beat_next = beat_reg - 4'd1;
        if (beat_reg == 4'd0) begin
          seal = 1'b1;
          block_next = block_reg - 1'b1;
        end
      end

      // Seal the last burst of the job
      if (p_end_reg) begin
        done_next[pk_slot_reg] = 1'b1;
        if (!kill_now && (beat_out || buf_state_reg[fill_ptr_reg] == BUF_FILL)) begin
          seal = 1'b1;
        end
      end

      if (seal) begin
        buf_state_next[fill_ptr_reg] = BUF_SEALED;
        fill_ptr_next = !fill_ptr_reg;
      end
    end

    // Keep the send and stream pointers on the oldest burst of each kind
    send_ptr_next = send_ptr_reg;
    if (buf_state_next[send_ptr_reg] != BUF_SEALED && buf_state_next[!send_ptr_reg] == BUF_SEALED) begin
      send_ptr_next = !send_ptr_reg;
    end
    stream_ptr_next = stream_ptr_reg;
    if (buf_state_next[stream_ptr_reg] != BUF_SEND && buf_state_next[!stream_ptr_reg] == BUF_SEND) begin
      stream_ptr_next = !stream_ptr_reg;
    end
  end

  // The pipeline moves only when the buffer it fills next can take a beat
  wire advance_next = (buf_state_next[fill_ptr_next] == BUF_FREE) ||
      (buf_state_next[fill_ptr_next] == BUF_FILL);

  // Response bookkeeping
  reg [OWN_DEPTH-1:0] own_valid_next;
  reg [OWN_DEPTH-1:0] own_live_next;
  reg [OWN_DEPTH-1:0] own_slot_next;
  integer e;

  always @* begin
    own_valid_next = own_valid_reg;
    own_live_next  = own_live_reg;
    own_slot_next  = own_slot_reg;
    if (rr_valid_i) begin
      own_valid_next[own_head_reg] = 1'b0;
    end
    if (leave_i) begin
      for (e = 0; e < OWN_DEPTH; e = e + 1) begin
        if (own_slot_reg[e] == leave_slot_i) begin
          own_live_next[e] = 1'b0;
        end
      end
    end
    if (header_take) begin
      own_valid_next[own_tail_reg] = 1'b1;
      own_live_next[own_tail_reg]  = 1'b1;
      own_slot_next[own_tail_reg]  = send_slot;
    end
  end

  // Output buffer pointers
  wire out_tail = out_head_reg ^ out_count_reg[0];
  wire [1:0] out_count_next = out_count_reg + {1'b0, in_flight_reg} - {1'b0, out_take};
  wire [BEAT_W-1:0] read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      advance_reg <= 1'b0;
      run_valid_reg <= 1'b0;
      runs_reg <= {CNT_W{1'b0}};
      m_ovf_reg <= 1'b0;
      m_slot_reg <= 1'b0;
      ovf_reg <= 1'b0;
      p_start_reg <= 1'b0;
      p_end_reg <= 1'b0;
      p_count_reg <= 2'd0;
      pk_slot_reg <= 1'b0;
      lane_reg <= 2'd0;
      beat_reg <= 4'd0;
      strb_reg <= {STRB_W{1'b0}};
      done_reg <= 2'b00;
      buf_state_reg[0] <= BUF_FREE;
      buf_state_reg[1] <= BUF_FREE;
      buf_slot_reg <= 2'b00;
      fill_ptr_reg <= 1'b0;
      send_ptr_reg <= 1'b0;
      stream_ptr_reg <= 1'b0;
      in_flight_reg <= 1'b0;
      out_count_reg <= 2'd0;
      out_head_reg <= 1'b0;
      own_valid_reg <= {OWN_DEPTH{1'b0}};
      own_live_reg <= {OWN_DEPTH{1'b0}};
      own_head_reg <= {OWN_PTR_W{1'b0}};
      own_tail_reg <= {OWN_PTR_W{1'b0}};
      err_reg <= 1'b0;
    end else begin
      advance_reg <= advance_next;
      ovf_reg <= step && ovf_event;
      if (step) begin
        run_valid_reg <= run_valid_next;
        runs_reg <= runs_next;
        m_ovf_reg <= m_ovf_next;
        if (item_start_i) begin
          m_slot_reg <= item_slot_i;
        end
        p_start_reg <= item_start_i;
        p_end_reg   <= item_end_i;
        p_count_reg <= emit_count;
        if (p_start_reg) begin
          pk_slot_reg <= p_slot_reg;
        end
        lane_reg <= lane_next;
        strb_reg <= strb_next;
      end else if (kill_now) begin
        strb_reg <= {STRB_W{1'b0}};
      end
      beat_reg <= beat_next;
      done_reg <= done_next;
      buf_state_reg[0] <= buf_state_next[0];
      buf_state_reg[1] <= buf_state_next[1];
      buf_slot_reg <= buf_slot_next;
      fill_ptr_reg <= fill_ptr_next;
      send_ptr_reg <= send_ptr_next;
      stream_ptr_reg <= stream_ptr_next;
      in_flight_reg <= read_beat;
      out_count_reg <= out_count_next;
      out_head_reg <= out_head_reg ^ out_take;
      own_valid_reg <= own_valid_next;
      own_live_reg <= own_live_next;
      own_head_reg <= own_head_reg + {{(OWN_PTR_W - 1) {1'b0}}, rr_valid_i};
      own_tail_reg <= own_tail_reg + {{(OWN_PTR_W - 1) {1'b0}}, header_take};
      err_reg <= rr_valid_i && rr_err_i && own_live_reg[own_head_reg];
    end
  end

  // Run values, records, addresses and beats need no reset
  always @(posedge clk) begin
    if (step) begin
      run_op_reg  <= run_op_next;
      run_len_reg <= run_len_next;
      if (item_start_i) begin
        cap_reg <= cap_i;
      end
      if (item_end_i) begin
        count_reg[m_slot_reg] <= runs_reg;
      end
      p_slot_reg <= item_slot_i;
      p_rec0_reg <= emit0;
      p_rec1_reg <= emit1;
      data_reg   <= data_next;
    end
    block_reg <= block_next;
    ovf_slot_reg <= m_slot_reg;
    err_slot_reg <= own_slot_reg[own_head_reg];
    in_flight_last_reg <= read_last;
    own_slot_reg <= own_slot_next;
    buf_block_reg[0] <= buf_block_next[0];
    buf_block_reg[1] <= buf_block_next[1];
    buf_low_reg[0] <= buf_low_next[0];
    buf_low_reg[1] <= buf_low_next[1];
    buf_high_reg[0] <= buf_high_next[0];
    buf_high_reg[1] <= buf_high_next[1];
    buf_read_reg[0] <= buf_read_next[0];
    buf_read_reg[1] <= buf_read_next[1];
    if (in_flight_reg) begin
      out_beat_reg[out_tail] <= read_data;
      out_last_reg[out_tail] <= in_flight_last_reg;
    end
  end

  // Burst buffers, two bursts of sixteen beats
  rds_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(32)
  ) u_beats (
      .clk  (clk),
      .we   (write_beat),
      .waddr({fill_ptr_reg, beat_reg}),
      .wdata({beat_strb, beat_data}),
      .re   (read_beat),
      .raddr({stream_ptr_reg, buf_read_reg[stream_ptr_reg]}),
      .rdata(read_data)
  );

  // Outputs
  wire [BEAT_W-1:0] out_beat = out_beat_reg[out_head_reg];

  assign advance_o = advance_reg;
  assign done_o = done_reg;
  assign count_o = {count_reg[1], count_reg[0]};
  assign buf_pend_o[0] = (buf_state_reg[0] != BUF_FREE && buf_state_reg[0] != BUF_SEND && !buf_slot_reg[0]) ||
      (buf_state_reg[1] != BUF_FREE && buf_state_reg[1] != BUF_SEND && !buf_slot_reg[1]);
  assign buf_pend_o[1] = (buf_state_reg[0] != BUF_FREE && buf_state_reg[0] != BUF_SEND && buf_slot_reg[0]) ||
      (buf_state_reg[1] != BUF_FREE && buf_state_reg[1] != BUF_SEND && buf_slot_reg[1]);
  assign rsp_pend_o[0] = |(own_valid_reg & own_live_reg & ~own_slot_reg);
  assign rsp_pend_o[1] = |(own_valid_reg & own_live_reg & own_slot_reg);
  assign ovf_o = ovf_reg;
  assign ovf_slot_o = ovf_slot_reg;
  assign err_o = err_reg;
  assign err_slot_o = err_slot_reg;
  assign idle_o = (buf_state_reg[0] == BUF_FREE) && (buf_state_reg[1] == BUF_FREE) &&
      (own_valid_reg == {OWN_DEPTH{1'b0}}) && (out_count_reg == 2'd0) && !in_flight_reg &&
      !p_start_reg && !p_end_reg && (p_count_reg == 2'd0);
  assign rb_valid_o = header_valid && rst_n;
  assign rb_addr_o = {buf_block_reg[send_ptr_reg], buf_low_reg[send_ptr_reg], 4'd0};
  assign rb_len_o = buf_high_reg[send_ptr_reg] - buf_low_reg[send_ptr_reg];
  assign rb_queue_o = slot_queue_i[send_slot*QW+:QW];
  assign rb_seq_o = slot_seq_i[send_slot*IDX_W+:IDX_W];
  assign rw_valid_o = (out_count_reg != 2'd0) && rst_n;
  assign rw_data_o = out_beat[DATA_W-1:0];
  assign rw_strb_o = out_beat[BEAT_W-1:DATA_W];
  assign rw_last_o = out_last_reg[out_head_reg];

  // The top record is word aligned
  wire unused_top = ^top_i[1:0];

endmodule
