// Result writer checker

`include "rds_defs.vh"

module rds_wrback_chk (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [            `RDS_NUM_ARRAYS-1:0] cmp_valid_i,
    input logic [            `RDS_NUM_ARRAYS-1:0] cmp_ready_o,
    input logic                                  done_valid_o,
    input logic [               `RDS_QUEUE_W-1:0] done_queue_o,
    input logic                                  done_trap_o,
    input logic                                  rel_valid_o,
    input logic [            `RDS_NUM_ARRAYS-1:0] cells_valid_o,
    input logic [              `RDS_AXI_ID_W-1:0] m_axi_awid,
    input logic [            `RDS_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                            7:0] m_axi_awlen,
    input logic [                            2:0] m_axi_awsize,
    input logic [                            1:0] m_axi_awburst,
    input logic                                  m_axi_awvalid,
    input logic                                  m_axi_awready,
    input logic [            `RDS_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [        `RDS_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                                  m_axi_wlast,
    input logic                                  m_axi_wvalid,
    input logic                                  m_axi_wready,
    input logic                                  m_axi_bvalid,
    input logic                                  m_axi_bready,
    input logic [                            3:0] out_head_reg,
    input logic [                            3:0] out_tail_reg,
    input logic [            `RDS_NUM_QUEUES-1:0] busy_reg
);

  // Count writes in flight and beats of the burst being sent
  int outstanding;
  int bursts_sent;
  int beats_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      bursts_sent <= 0;
      beats_left  <= 0;
    end else begin
      outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
      bursts_sent <= bursts_sent + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
      if (m_axi_awvalid && m_axi_awready) begin
        beats_left <= int'(m_axi_awlen) + 1;
      end else if (m_axi_wvalid && m_axi_wready) begin
        beats_left <= beats_left - 1;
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
    rst_n && m_axi_wvalid |-> m_axi_wlast == (beats_left == 1))
  else $error("rds_wrback: WLAST on the wrong beat");

  // At most eight writes outstanding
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

  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> 4'(out_tail_reg - out_head_reg) == 4'(outstanding))
  else $error("rds_wrback: outstanding list out of step with the bus");

  // Completions taken only when offered
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (cmp_ready_o & ~cmp_valid_i) == '0)
  else $error("rds_wrback: completion taken that was not offered");

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(cmp_ready_o))
  else $error("rds_wrback: several completions taken in one cycle");

  // One plain record per queue on the bus at a time
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && done_valid_o && !done_trap_o && $past(m_axi_bvalid) |->
      busy_reg[done_queue_o])
  else $error("rds_wrback: record of queue %0d returned while none was outstanding", done_queue_o);

  // Cells of at most one written completion a cycle
  a_cells_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(cells_valid_o))
  else $error("rds_wrback: cells counted for several completions in one cycle");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && outstanding == `RDS_AXI_MAX_WRITES);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && rel_valid_o);

endmodule

bind rds_wrback rds_wrback_chk u_rds_wrback_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmp_valid_i  (cmp_valid_i),
    .cmp_ready_o  (cmp_ready_o),
    .done_valid_o (done_valid_o),
    .done_queue_o (done_queue_o),
    .done_trap_o  (done_trap_o),
    .rel_valid_o  (rel_valid_o),
    .cells_valid_o(cells_valid_o),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .out_head_reg (out_head_reg),
    .out_tail_reg (out_tail_reg),
    .busy_reg     (busy_reg)
);
