// Result writer checker

`include "rds_defs.vh"

module rds_wrback_chk (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [                    `RDS_NUM_ARRAYS-1:0] cpl_valid_i,
    input logic [                    `RDS_NUM_ARRAYS-1:0] cpl_ready_o,
    input logic [         `RDS_NUM_ARRAYS*`RDS_CTX_W-1:0] cpl_ctx_i,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rb_valid_i,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rb_ready_o,
    input logic [    `RDS_NUM_ARRAYS*`RDS_AXI_ADDR_W-1:0] rb_addr_i,
    input logic [                  `RDS_NUM_ARRAYS*4-1:0] rb_len_i,
    input logic [       `RDS_NUM_ARRAYS*`RDS_QUEUE_W-1:0] rb_queue_i,
    input logic [         `RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] rb_seq_i,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rw_valid_i,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rw_ready_o,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rw_last_i,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rr_valid_o,
    input logic [                    `RDS_NUM_ARRAYS-1:0] rr_err_o,
    input logic [         `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] cpl_prod_i,
    input logic [                    `RDS_NUM_QUEUES-1:0] squash_i,
    input logic [         `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_i,
    input logic                                          done_valid_o,
    input logic [                       `RDS_QUEUE_W-1:0] done_queue_o,
    input logic                                          done_trap_o,
    input logic                                          rel_valid_o,
    input logic [                    `RDS_NUM_ARRAYS-1:0] cells_valid_o,
    input logic [                      `RDS_AXI_ID_W-1:0] m_axi_awid,
    input logic [                    `RDS_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                                    7:0] m_axi_awlen,
    input logic [                                    2:0] m_axi_awsize,
    input logic [                                    1:0] m_axi_awburst,
    input logic                                          m_axi_awvalid,
    input logic                                          m_axi_awready,
    input logic [                    `RDS_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [                  `RDS_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                                          m_axi_wlast,
    input logic                                          m_axi_wvalid,
    input logic                                          m_axi_wready,
    input logic [                                    1:0] m_axi_bresp,
    input logic                                          m_axi_bvalid,
    input logic                                          m_axi_bready,
    input logic                                          cpl_aw_take,
    input logic                                          cpl_beat_take,
    input logic                                          cpl_beat_last,
    input logic [                                    3:0] issue_tail_reg,
    input logic [                                    3:0] issue_resp_reg,
    input logic [                                    3:0] cpl_out_head_reg,
    input logic [                                    3:0] cpl_out_tail_reg,
    input logic [                                    2:0] aw_src_reg,
    input logic                                          done_err_o,
    input logic [                         `RDS_IDX_W-1:0] done_seq_o,
    input logic                                          cpl_take,
    input logic                                          cpl_take_drop,
    input logic                                          cpl_take_trap,
    input logic                                          cpl_rec_trap,
    input logic                                          cpl_path_drop,
    input logic [                                    1:0] cpl_chosen,
    input logic [                         `RDS_CTX_W-1:0] cpl_ctx_reg,
    input logic [         `RDS_NUM_ARRAYS*`RDS_RES_W-1:0] cpl_res_i,
    input logic                                          done_screened_o,
    input logic                                          done_filtered_o
);

  localparam int ENGINES = `RDS_NUM_ARRAYS;
  localparam int QUEUES = `RDS_NUM_QUEUES;
  localparam int QW = `RDS_QUEUE_W;
  localparam int IDX_W = `RDS_IDX_W;
  localparam int CTX_W = `RDS_CTX_W;
  localparam int SHADOW = 16;
  localparam logic [2:0] SRC_CPL = 3'd4;

  // Count writes in flight, and bursts whose address is out ahead of their data
  int outstanding;
  int bursts_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      bursts_sent <= 0;
    end else begin
      outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
      bursts_sent <= bursts_sent + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  // Shadow of the write order: source, job and length of each write as it
  // is loaded, read again for its beats and for its response
  logic [2:0] shadow_src[SHADOW];
  logic [QW-1:0] shadow_queue[SHADOW];
  logic [IDX_W-1:0] shadow_seq[SHADOW];
  logic [3:0] shadow_len[SHADOW];
  logic [3:0] loaded;
  logic [3:0] beats_done;
  logic [3:0] answered;
  logic [3:0] port_done;
  int source_beats;
  int port_beats;
  int cpl_outstanding;

  // Header and beat taken this cycle
  logic header_take;
  logic [1:0] header_engine;
  logic beat_take;
  logic [1:0] beat_engine;
  always_comb begin
    header_take = 1'b0;
    header_engine = 2'd0;
    beat_take = 1'b0;
    beat_engine = 2'd0;
    for (int e = 0; e < ENGINES; e++) begin
      if (rb_valid_i[e] && rb_ready_o[e]) begin
        header_take = 1'b1;
        header_engine = 2'(e);
      end
      if (rw_valid_i[e] && rw_ready_o[e]) begin
        beat_take = 1'b1;
        beat_engine = 2'(e);
      end
    end
  end

  wire [QW-1:0] header_queue = rb_queue_i[header_engine*QW+:QW];
  wire [IDX_W-1:0] header_seq = rb_seq_i[header_engine*IDX_W+:IDX_W];
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire [2:0] b_src = shadow_src[answered];
  wire [2:0] w_src = shadow_src[beats_done];
  wire w_burst_end = (beat_take && rw_last_i[beat_engine]) || (cpl_beat_take && cpl_beat_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= '0;
      beats_done <= '0;
      answered <= '0;
      port_done <= '0;
      source_beats <= 0;
      port_beats <= 0;
      cpl_outstanding <= 0;
    end else begin
      if (header_take || cpl_aw_take) begin
        shadow_src[loaded] <= cpl_aw_take ? SRC_CPL : {1'b0, header_engine};
        shadow_queue[loaded] <= header_queue;
        shadow_seq[loaded] <= header_seq;
        shadow_len[loaded] <= cpl_aw_take ? 4'd3 : rb_len_i[header_engine*4+:4];
        loaded <= loaded + 1'b1;
      end
      if (w_burst_end) begin
        beats_done <= beats_done + 1'b1;
        source_beats <= 0;
      end else if (beat_take || cpl_beat_take) begin
        source_beats <= source_beats + 1;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        port_done <= port_done + 1'b1;
        port_beats <= 0;
      end else if (m_axi_wvalid && m_axi_wready) begin
        port_beats <= port_beats + 1;
      end
      if (b_take) begin
        answered <= answered + 1'b1;
      end
      cpl_outstanding <= cpl_outstanding + int'(cpl_aw_take) - int'(b_take && b_src == SRC_CPL);
    end
  end

  function automatic logic [QW-1:0] ctx_queue(input logic [CTX_W-1:0] ctx);
    return ctx[`RDS_CTX_QUEUE];
  endfunction

  function automatic logic [IDX_W-1:0] ctx_seq(input logic [CTX_W-1:0] ctx);
    return ctx[`RDS_CTX_SEQ];
  endfunction

  // Sequence number at or after the first one of a squash
  function automatic logic from_squash(input logic [IDX_W-1:0] seq, input logic [IDX_W-1:0] first);
    logic [IDX_W-1:0] gap;
    gap = seq - first;
    return !gap[IDX_W-1];
  endfunction

  // Job of each engine whose record write failed, until its completion leaves
  logic [ENGINES-1:0] failed;
  logic [QW-1:0] failed_queue[ENGINES];
  logic [IDX_W-1:0] failed_seq[ENGINES];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (cpl_valid_i[e] && cpl_ready_o[e] && failed[e] &&
            ctx_queue(cpl_ctx_i[e*CTX_W+:CTX_W]) == failed_queue[e] &&
            ctx_seq(cpl_ctx_i[e*CTX_W+:CTX_W]) == failed_seq[e]) begin
          failed[e] <= 1'b0;
        end
        if (b_take && m_axi_bresp[1] && b_src == 3'(e)) begin
          failed[e] <= 1'b1;
          failed_queue[e] <= shadow_queue[answered];
          failed_seq[e] <= shadow_seq[answered];
        end
      end
    end
  end

  // No transfer in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("rds_wrback: write channel active in reset");

  a_bready :
  assert property (@(posedge clk) rst_n |-> m_axi_bready)
  else $error("rds_wrback: write response not ready");

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Address and data held until taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
      $stable(m_axi_awlen) && $stable(m_axi_awid))
  else $error("rds_wrback: write address changed before it was taken");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else $error("rds_wrback: write data changed before it was taken");

  // Burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid |->
      m_axi_awid == `RDS_AXI_WRITE_ID && m_axi_awsize == `RDS_AXI_SIZE_16B &&
      m_axi_awburst == `RDS_AXI_BURST_INCR && m_axi_awlen < 8'd16 && m_axi_awaddr[3:0] == 4'd0)
  else $error("rds_wrback: bad write burst at %h", m_axi_awaddr);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid |-> (m_axi_awaddr[11:4] + {4'd0, m_axi_awlen[3:0]}) < 9'd256)
  else $error("rds_wrback: burst at %h crosses 4 KiB", m_axi_awaddr);

  // Data only after its address, last on the last beat
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axi_wvalid |-> bursts_sent > 0)
  else $error("rds_wrback: write data ahead of its address");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_wvalid |-> m_axi_wlast == (port_beats == int'(shadow_len[port_done])))
  else $error("rds_wrback: WLAST on the wrong beat");

  // At most eight writes outstanding, one of them kept for completion records
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> outstanding <= `RDS_AXI_MAX_WRITES)
  else $error("rds_wrback: %0d writes outstanding", outstanding);

  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid |-> outstanding < `RDS_AXI_MAX_WRITES)
  else $error("rds_wrback: write issued with eight outstanding");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axi_bvalid |-> outstanding > 0)
  else $error("rds_wrback: write response with no write outstanding");

  a_list_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> 4'(issue_tail_reg - issue_resp_reg) == 4'(outstanding))
  else $error("rds_wrback: issued writes out of step with the bus");

  a_cpl_list_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> 4'(cpl_out_tail_reg - cpl_out_head_reg) == 4'(cpl_outstanding))
  else $error("rds_wrback: completion records out of step with the bus");

  // Completions taken only when offered
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (cpl_ready_o & ~cpl_valid_i) == '0)
  else $error("rds_wrback: completion taken that was not offered");

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(cpl_ready_o))
  else $error("rds_wrback: several completions taken in one cycle");

  // Cells of at most one written completion a cycle
  a_cells_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(cells_valid_o))
  else $error("rds_wrback: cells counted for several completions in one cycle");

  // Record headers taken one at a time, only when offered
  a_header_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (rb_ready_o & ~rb_valid_i) == '0)
  else $error("rds_wrback: record header taken that was not offered");

  a_header_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(rb_ready_o))
  else $error("rds_wrback: several record headers taken in one cycle");

  a_header_with_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(header_take && cpl_aw_take))
  else $error("rds_wrback: record header and completion record loaded in one cycle");

  a_header_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_take |-> rb_addr_i[header_engine*`RDS_AXI_ADDR_W+:4] == 4'd0 &&
      ({1'b0, rb_addr_i[header_engine*`RDS_AXI_ADDR_W+4+:8]} + 9'(rb_len_i[header_engine*4+:4])) <
      9'd256)
  else $error("rds_wrback: engine %0d header is misaligned or crosses 4 KiB", header_engine);

  // A job writes its records only after the records of its queue before it
  a_header_cpl_prod :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_take |-> cpl_prod_i[header_queue*IDX_W+:IDX_W] == header_seq)
  else $error("rds_wrback: header of queue %0d sequence %0d taken with CPL_PROD %0d",
              header_queue, header_seq, cpl_prod_i[header_queue*IDX_W+:IDX_W]);

  a_header_not_squashed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_take |-> !(squash_i[header_queue] &&
      from_squash(header_seq, squash_seq_i[header_queue*IDX_W+:IDX_W])))
  else $error("rds_wrback: header of squashed job %0d of queue %0d taken", header_seq,
              header_queue);

  // No header of a job after the error response to one of its writes
  a_header_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_take && failed[header_engine] |->
      !(failed_queue[header_engine] == header_queue && failed_seq[header_engine] == header_seq))
  else $error("rds_wrback: header of queue %0d sequence %0d taken after its error response",
              header_queue, header_seq);

  a_header_at_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && header_take && b_take && m_axi_bresp[1] && b_src == {1'b0, header_engine} |->
      !(shadow_queue[answered] == header_queue && shadow_seq[answered] == header_seq))
  else $error("rds_wrback: header of queue %0d sequence %0d taken with its error response",
              header_queue, header_seq);

  // Beats taken in the order of the headers, the last one on the last beat
  a_beat_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> $onehot0(rw_valid_i & rw_ready_o) && !(beat_take && cpl_beat_take))
  else $error("rds_wrback: beats of two sources taken in one cycle");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (beat_take || cpl_beat_take) |-> beats_done != loaded &&
      w_src == (cpl_beat_take ? SRC_CPL : {1'b0, beat_engine}))
  else $error("rds_wrback: beat taken out of header order");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && beat_take |-> rw_last_i[beat_engine] == (source_beats == int'(shadow_len[beats_done])))
  else $error("rds_wrback: engine %0d marks the wrong beat last", beat_engine);

  // Each response goes back to the engine that issued the write
  a_route :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && b_take && b_src != SRC_CPL |=>
      rr_valid_o == (4'd1 << $past(b_src[1:0])) && rr_err_o[$past(b_src[1:0])] == $past(m_axi_bresp[1]))
  else $error("rds_wrback: response of engine %0d not routed to it", $past(b_src));

  a_route_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && b_take && b_src == SRC_CPL |=> rr_valid_o == '0 && done_valid_o)
  else $error("rds_wrback: completion record response not reported as done");

  a_route_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && !$past(b_take) |-> rr_valid_o == '0)
  else $error("rds_wrback: response routed with none received");

  // Squash and failed completion records as the writer saw them a cycle ago
  logic [`RDS_NUM_QUEUES-1:0] squash_past;
  logic [`RDS_NUM_QUEUES*IDX_W-1:0] squash_seq_past;
  logic failed_record_past;
  logic [QW-1:0] failed_record_queue;
  logic [IDX_W-1:0] failed_record_seq;

  always_ff @(posedge clk) begin
    squash_past <= squash_i;
    squash_seq_past <= squash_seq_i;
    failed_record_past <= rst_n && done_valid_o && done_err_o;
    failed_record_queue <= done_queue_o;
    failed_record_seq <= done_seq_o;
  end

  // Completion taken for its record, and the record waiting for the address channel
  wire record_write = cpl_take && !cpl_take_drop;
  wire [CTX_W-1:0] record_ctx = cpl_ctx_i[cpl_chosen*CTX_W+:CTX_W];
  wire [QW-1:0] record_queue = ctx_queue(record_ctx);
  wire [IDX_W-1:0] record_seq = ctx_seq(record_ctx);
  logic record_pending;
  logic [QW-1:0] pending_queue;
  logic [IDX_W-1:0] pending_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_pending <= 1'b0;
    end else if (record_write) begin
      record_pending <= 1'b1;
      pending_queue <= ctx_queue(record_ctx);
      pending_seq <= ctx_seq(record_ctx);
    end else if (cpl_aw_take || cpl_path_drop) begin
      record_pending <= 1'b0;
    end
  end

  // Squash or failed completion record shown in this cycle
  function automatic logic squash_now(input logic [QW-1:0] queue, input logic [IDX_W-1:0] seq);
    return (squash_i[queue] && from_squash(seq, squash_seq_i[queue*IDX_W+:IDX_W])) ||
        (done_valid_o && done_err_o && (done_queue_o == queue) && from_squash(seq, done_seq_o));
  endfunction

  // Squash of the waiting record's job seen since its take
  logic pending_squashed;
  always_ff @(posedge clk) begin
    if (record_write) begin
      pending_squashed <= squash_now(ctx_queue(record_ctx), ctx_seq(record_ctx));
    end else if (record_pending) begin
      pending_squashed <= pending_squashed || squash_now(pending_queue, pending_seq);
    end
  end

  // Squash seen a cycle ago by the header and the record taken now
  // Keep these as wires, not functions that read the flops by name. The
  // standard leaves open whether an assertion samples such flops, and the
  // simulator reads them after the clock edge, which puts them a cycle late.
  wire header_squash_seen = squash_past[header_queue] &&
      from_squash(header_seq, squash_seq_past[header_queue*IDX_W+:IDX_W]);
  wire record_squash_seen = (squash_past[record_queue] &&
      from_squash(record_seq, squash_seq_past[record_queue*IDX_W+:IDX_W])) ||
      (failed_record_past && (failed_record_queue == record_queue) &&
       from_squash(record_seq, failed_record_seq));

  // No write of a job once its squash has been seen
  a_header_squash_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && header_take |-> !header_squash_seen)
  else $error("rds_wrback: header of queue %0d sequence %0d taken after its squash",
              header_queue, header_seq);

  a_record_squash_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && record_write |-> !record_squash_seen)
  else $error("rds_wrback: completion record of queue %0d sequence %0d taken after its squash",
              record_queue, record_seq);

  // Each completion record loaded belongs to the last completion taken for it
  a_record_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_write |-> !record_pending)
  else $error("rds_wrback: completion taken while the previous record waits");

  a_record_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_aw_take |-> record_pending && ctx_queue(cpl_ctx_reg) == pending_queue &&
      ctx_seq(cpl_ctx_reg) == pending_seq)
  else $error("rds_wrback: completion record loaded with no completion taken for it");

  // A record squashed after its take is dropped, not written
  a_record_squash_since_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_aw_take |-> !pending_squashed)
  else $error("rds_wrback: completion record of queue %0d sequence %0d loaded after its squash",
              pending_queue, pending_seq);

  a_record_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_path_drop |-> record_pending && pending_squashed)
  else $error("rds_wrback: completion record of queue %0d sequence %0d dropped with no squash",
              pending_queue, pending_seq);

  // Plain completion records in turn
  // A plain record is taken and put on the bus only as the next of its queue
  // to become visible, so one per queue is in the writer at a time.
  logic [QUEUES-1:0] plain_busy;
  logic record_resp_past;
  logic aw_record_trap;
  logic [QW-1:0] aw_record_queue;
  logic [IDX_W-1:0] aw_record_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plain_busy <= '0;
      record_resp_past <= 1'b0;
    end else begin
      record_resp_past <= b_take && b_src == SRC_CPL;
      if (done_valid_o && !done_trap_o && record_resp_past) begin
        plain_busy[done_queue_o] <= 1'b0;
      end
      if (cpl_path_drop && !cpl_rec_trap) begin
        plain_busy[pending_queue] <= 1'b0;
      end
      if (record_write && !cpl_take_trap) begin
        plain_busy[record_queue] <= 1'b1;
      end
    end
    if (cpl_aw_take) begin
      aw_record_trap <= cpl_rec_trap;
      aw_record_queue <= ctx_queue(cpl_ctx_reg);
      aw_record_seq <= ctx_seq(cpl_ctx_reg);
    end
  end

  wire aw_record = m_axi_awvalid && m_axi_awready && aw_src_reg == SRC_CPL;

  a_record_take_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && record_write && !cpl_take_trap |-> cpl_prod_i[record_queue*IDX_W+:IDX_W] == record_seq)
  else $error("rds_wrback: completion record of queue %0d sequence %0d taken with CPL_PROD %0d",
              record_queue, record_seq, cpl_prod_i[record_queue*IDX_W+:IDX_W]);

  a_record_aw_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && aw_record && !aw_record_trap |->
      cpl_prod_i[aw_record_queue*IDX_W+:IDX_W] == aw_record_seq)
  else $error("rds_wrback: completion record of queue %0d sequence %0d written with CPL_PROD %0d",
              aw_record_queue, aw_record_seq, cpl_prod_i[aw_record_queue*IDX_W+:IDX_W]);

  a_record_one_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && record_write && !cpl_take_trap |-> !plain_busy[record_queue])
  else $error("rds_wrback: second plain completion record of queue %0d taken", record_queue);

  // Only the response of a completion record reports one. A squashed job can
  // leave through the done port in the cycle after a record burst's response,
  // and no record of its queue need be outstanding then.
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && done_valid_o && !done_trap_o && record_resp_past |->
      plain_busy[done_queue_o])
  else $error("rds_wrback: record of queue %0d returned while none was outstanding", done_queue_o);

  c_record_aw_in_turn :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && aw_record && !aw_record_trap);

  a_record_drop_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cpl_path_drop |=> done_valid_o && !done_err_o &&
      done_queue_o == $past(pending_queue) && done_seq_o == $past(pending_seq) &&
      rel_valid_o == $past(cpl_ctx_reg[`RDS_CTX_HELD]))
  else $error("rds_wrback: dropped completion record not reported as a squashed job");

  c_record_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && cpl_path_drop);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && outstanding == `RDS_AXI_MAX_WRITES);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && rel_valid_o);

  c_drop_after_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && done_valid_o && !done_trap_o && $past(b_take && b_src != SRC_CPL));

  c_header :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && header_take);

  c_record_error :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (rr_valid_o & rr_err_o) != '0);

  // A filtered job arrives with an empty result and leaves as a screened,
  // untrapped record
  for (genvar g = 0; g < ENGINES; g++) begin : g_filtered
    wire [`RDS_RES_W-1:0] res = cpl_res_i[g*`RDS_RES_W+:`RDS_RES_W];
    wire [CTX_W-1:0] ctx = cpl_ctx_i[g*CTX_W+:CTX_W];

    a_filtered_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cpl_valid_i[g] && res[`RDS_RES_FILTERED] |->
        res[`RDS_RES_SCREENED] && !res[`RDS_RES_INCOMPLETE] && res[`RDS_RES_TERM] == `RDS_TERM_END &&
        !res[`RDS_RES_LAST_D_OK] && !res[`RDS_RES_MQE_OK] && !res[`RDS_RES_MTE_OK] &&
        res[`RDS_RES_CELLS] == '0 && res[`RDS_RES_SCORE] == '0 && res[`RDS_RES_GMAX] == '0 &&
        res[`RDS_RES_END_I] == '0 && res[`RDS_RES_END_J] == '0 && res[`RDS_RES_GMAX_I] == '0 &&
        res[`RDS_RES_GMAX_J] == '0 && res[`RDS_RES_MQE] == '0 && res[`RDS_RES_MQE_J] == '0 &&
        res[`RDS_RES_MTE] == '0 && res[`RDS_RES_MTE_I] == '0 && res[`RDS_RES_LAST_D] == '0 &&
        !ctx[`RDS_CTX_TB_EN])
    else $error("rds_wrback: filtered completion from engine %0d carries a result", g);

    a_unscreened_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cpl_valid_i[g] && !res[`RDS_RES_SCREENED] |->
        !res[`RDS_RES_FILTERED] && !res[`RDS_RES_INCOMPLETE] && res[`RDS_RES_BOUND] == '0)
    else $error("rds_wrback: unscreened completion from engine %0d carries screening fields", g);
  end

  a_done_filtered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid_o && done_filtered_o |-> done_screened_o && !done_trap_o)
  else $error("rds_wrback: filtered record reported as unscreened or trapped");

  c_done_filtered :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid_o && done_filtered_o && !done_err_o);

  c_done_screened_trap :
  cover property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid_o && done_screened_o && done_trap_o && !done_err_o);

endmodule

bind rds_wrback rds_wrback_chk u_rds_wrback_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cpl_valid_i     (cpl_valid_i),
    .cpl_ready_o     (cpl_ready_o),
    .cpl_ctx_i       (cpl_ctx_i),
    .rb_valid_i      (rb_valid_i),
    .rb_ready_o      (rb_ready_o),
    .rb_addr_i       (rb_addr_i),
    .rb_len_i        (rb_len_i),
    .rb_queue_i      (rb_queue_i),
    .rb_seq_i        (rb_seq_i),
    .rw_valid_i      (rw_valid_i),
    .rw_ready_o      (rw_ready_o),
    .rw_last_i       (rw_last_i),
    .rr_valid_o      (rr_valid_o),
    .rr_err_o        (rr_err_o),
    .cpl_prod_i      (cpl_prod_i),
    .squash_i        (squash_i),
    .squash_seq_i    (squash_seq_i),
    .done_valid_o    (done_valid_o),
    .done_queue_o    (done_queue_o),
    .done_trap_o     (done_trap_o),
    .rel_valid_o     (rel_valid_o),
    .cells_valid_o   (cells_valid_o),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .cpl_aw_take     (cpl_aw_take),
    .cpl_beat_take   (cpl_beat_take),
    .cpl_beat_last   (cpl_beat_last),
    .issue_tail_reg  (issue_tail_reg),
    .issue_resp_reg  (issue_resp_reg),
    .cpl_out_head_reg(u_cpl.out_head_reg),
    .cpl_out_tail_reg(u_cpl.out_tail_reg),
    .aw_src_reg      (aw_src_reg),
    .done_err_o      (done_err_o),
    .done_seq_o      (done_seq_o),
    .cpl_take        (u_cpl.take),
    .cpl_take_drop   (u_cpl.take_drop),
    .cpl_take_trap   (u_cpl.take_trap),
    .cpl_rec_trap    (u_cpl.rec_trap),
    .cpl_path_drop   (u_cpl.path_drop),
    .cpl_chosen      (u_cpl.chosen),
    .cpl_ctx_reg     (u_cpl.ctx_reg),
    .cpl_res_i       (cpl_res_i),
    .done_screened_o (done_screened_o),
    .done_filtered_o (done_filtered_o)
);
