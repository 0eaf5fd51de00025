// Read DMA checker

`include "rds_defs.vh"

module rds_rdma_chk #(
    parameter int REQUESTERS = 13,
    parameter int LEN_W = 16,
    parameter int SCREENERS = 4,
    parameter int SCREEN_READS = 6,
    parameter int SCREEN_RATE = 6,
    parameter int SCREEN_DEPTH = 256
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                REQUESTERS-1:0] req_valid_i,
    input logic [                REQUESTERS-1:0] req_ready_o,
    input logic [REQUESTERS*`RDS_AXI_ADDR_W-1:0] req_addr_i,
    input logic [          REQUESTERS*LEN_W-1:0] req_len_i,
    input logic [                REQUESTERS-1:0] rsp_valid_o,
    input logic [                REQUESTERS-1:0] rsp_ready_i,
    input logic [REQUESTERS*`RDS_AXI_DATA_W-1:0] rsp_data_o,
    input logic [                REQUESTERS-1:0] rsp_err_o,
    input logic [                REQUESTERS-1:0] rsp_last_o,
    input logic [             `RDS_AXI_ID_W-1:0] m_axi_arid,
    input logic [           `RDS_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                           7:0] m_axi_arlen,
    input logic [                           2:0] m_axi_arsize,
    input logic [                           1:0] m_axi_arburst,
    input logic                                  m_axi_arvalid,
    input logic                                  m_axi_arready,
    input logic [             `RDS_AXI_ID_W-1:0] m_axi_rid,
    input logic                                  m_axi_rlast,
    input logic                                  m_axi_rvalid,
    input logic                                  m_axi_rready,
    input logic                                  ar_screen,
    input logic [             `RDS_AXI_ID_W:0] sc_reads
);

  localparam int IDS = `RDS_AXI_MAX_READS;
  localparam int REQ_DEPTH = 64;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;

  // Track outstanding reads by ID
  logic [IDS-1:0] outstanding_reg;
  logic [4:0] outstanding_count_reg;
  logic [8:0] beats_left_reg[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
      outstanding_count_reg <= '0;
      for (int k = 0; k < IDS; k++) begin
        beats_left_reg[k] <= '0;
      end
    end else begin
      if (ar_take) begin
        outstanding_reg[m_axi_arid] <= 1'b1;
        beats_left_reg[m_axi_arid]  <= 9'(m_axi_arlen) + 9'd1;
      end
      if (r_take) begin
        beats_left_reg[m_axi_rid] <= beats_left_reg[m_axi_rid] - 9'd1;
        if (m_axi_rlast) begin
          outstanding_reg[m_axi_rid] <= 1'b0;
        end
      end
      outstanding_count_reg <= outstanding_count_reg + 5'(ar_take) - 5'(r_take && m_axi_rlast);
    end
  end

  // Shadow of the screening meter, paid as the slave accepts a burst
  logic [IDS-1:0] screen_id_reg;
  logic [4:0] screen_flight_reg;
  logic [10:0] tokens_reg;
  wire screen_take = ar_take && ar_screen;
  wire [10:0] screen_bytes = 11'((m_axi_arlen + 8'd1) * 16);
  wire [10:0] tokens_paid = tokens_reg - (screen_take ? screen_bytes : 11'd0);
  wire screen_done = r_take && m_axi_rlast && screen_id_reg[m_axi_rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      screen_id_reg <= '0;
      screen_flight_reg <= '0;
      tokens_reg <= 11'(SCREEN_DEPTH);
    end else begin
      if (ar_take) begin
        screen_id_reg[m_axi_arid] <= ar_screen;
      end
      screen_flight_reg <= screen_flight_reg + 5'(screen_take) - 5'(screen_done);
      tokens_reg <= (tokens_paid + 11'(SCREEN_RATE) > 11'(SCREEN_DEPTH)) ? 11'(SCREEN_DEPTH) :
          tokens_paid + 11'(SCREEN_RATE);
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Address channel holds its request until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("rds_rdma: read address changed before it was accepted");

  // Bursts are legal INCR bursts inside one 4 KiB page
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_arvalid |-> m_axi_arlen < 8'd16 && m_axi_araddr[3:0] == 4'd0 &&
      m_axi_arsize == `RDS_AXI_SIZE_16B && m_axi_arburst == `RDS_AXI_BURST_INCR)
  else
    $error(
        "rds_rdma: burst at %h of %0d beats is not a legal burst", m_axi_araddr, m_axi_arlen + 1
    );

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + 13'((m_axi_arlen + 8'd1) * 16) <= 13'h1000)
  else $error("rds_rdma: burst at %h of %0d beats crosses 4 KiB", m_axi_araddr, m_axi_arlen + 1);

  // At most 16 reads outstanding, each on its own ID
  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ar_take |-> outstanding_count_reg < 5'(IDS))
  else $error("rds_rdma: a 17th read issued");

  a_ar_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ar_take |-> !outstanding_reg[m_axi_arid])
  else $error("rds_rdma: read issued on ID %0d, which is outstanding", m_axi_arid);

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && r_take |->
      outstanding_reg[m_axi_rid] && (m_axi_rlast == (beats_left_reg[m_axi_rid] == 9'd1)))
  else $error("rds_rdma: beat on ID %0d does not belong to an outstanding burst", m_axi_rid);

  // Screening bursts stay within the token bucket and the reads allowed
  a_screen_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && screen_take |-> tokens_reg >= screen_bytes)
  else
    $error(
        "rds_rdma: screening burst of %0d bytes with %0d bytes in the bucket",
        screen_bytes,
        tokens_reg
    );

  a_screen_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && screen_take |-> screen_flight_reg < 5'(SCREEN_READS))
  else $error("rds_rdma: screening read issued with %0d in flight", screen_flight_reg);

  a_screen_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> sc_reads <= 5'(SCREEN_READS) && 5'(sc_reads) >= screen_flight_reg)
  else $error("rds_rdma: screening reads hold %0d IDs", sc_reads);

  a_screen_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && SCREENERS == 0 |-> !screen_take)
  else $error("rds_rdma: screening burst without screening requesters");

  // Each limit is reached
  c_screen_tokens :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && screen_take && tokens_paid < 11'(SCREEN_RATE));

  c_screen_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && screen_flight_reg == 5'(SCREEN_READS));

  // Returns are always taken and nothing moves in reset
  a_r_ready :
  assert property (@(posedge clk) m_axi_rready == rst_n)
  else $error("rds_rdma: rready differs from reset");

  // Registers are unknown until the first clock edge in reset
  logic reset_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen_reg |-> !m_axi_arvalid)
  else $error("rds_rdma: transfer offered in reset");

  // Returns to the requesters are not gated by reset, so they stop one edge
  // into each reset
  logic in_reset_reg = 1'b0;

  always_ff @(posedge clk) begin
    in_reset_reg <= !rst_n;
  end

  a_reset_returns :
  assert property (@(posedge clk) !rst_n && in_reset_reg |-> rsp_valid_o == '0)
  else $error("rds_rdma: return offered after the first edge of reset");

  // Per requester: handshakes and the beat count of each request in order
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req
    logic [8:0] req_beats_reg[REQ_DEPTH];
    logic [5:0] head_reg;
    logic [5:0] tail_reg;
    logic [8:0] taken_reg;
    wire [LEN_W-1:0] len = req_len_i[r*LEN_W+:LEN_W];
    wire req_take = req_valid_i[r] && req_ready_o[r];
    wire rsp_take = rsp_valid_o[r] && rsp_ready_i[r];
    wire [8:0] expect_beats = req_beats_reg[head_reg];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_reg  <= '0;
        tail_reg  <= '0;
        taken_reg <= '0;
      end else begin
        if (req_take) begin
          req_beats_reg[tail_reg] <= len[12:4];
          tail_reg <= tail_reg + 6'd1;
        end
        if (rsp_take) begin
          if (rsp_last_o[r]) begin
            head_reg  <= head_reg + 6'd1;
            taken_reg <= '0;
          end else begin
            taken_reg <= taken_reg + 9'd1;
          end
        end
      end
    end

    a_req_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_take |-> len[3:0] == 4'd0 && len != '0 && len <= 16'h1000)
    else $error("rds_rdma: requester %0d asked for %0d bytes", r, len);

    a_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rsp_valid_o[r] && !rsp_ready_i[r] |=> rsp_valid_o[r] &&
        $stable(
        rsp_data_o[r*`RDS_AXI_DATA_W+:`RDS_AXI_DATA_W]
    ) && $stable(
        rsp_err_o[r]
    ) && $stable(
        rsp_last_o[r]
    ))
    else $error("rds_rdma: return of requester %0d changed before it was taken", r);

    a_rsp_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rsp_valid_o[r] |->
        head_reg != tail_reg && rsp_last_o[r] == (taken_reg + 9'd1 == expect_beats))
    else $error("rds_rdma: requester %0d got a beat out of its request order", r);
  end

endmodule

bind rds_rdma rds_rdma_chk #(
    .REQUESTERS  (REQUESTERS),
    .LEN_W       (LEN_W),
    .SCREENERS   (SCREENERS),
    .SCREEN_READS(SCREEN_READS),
    .SCREEN_RATE (SCREEN_RATE),
    .SCREEN_DEPTH(SCREEN_DEPTH)
) u_rds_rdma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_addr_i   (req_addr_i),
    .req_len_i    (req_len_i),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_data_o   (rsp_data_o),
    .rsp_err_o    (rsp_err_o),
    .rsp_last_o   (rsp_last_o),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .ar_screen    (ar_screen_reg),
    .sc_reads     (sc_reads_reg)
);
