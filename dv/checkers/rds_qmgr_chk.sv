// Queue manager checkers

`include "rds_defs.vh"

module rds_qmgr_chk (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [                   `RDS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                                          s_axil_awvalid,
    input logic                                          s_axil_awready,
    input logic [                   `RDS_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                                          s_axil_wvalid,
    input logic                                          s_axil_wready,
    input logic                                          s_axil_bvalid,
    input logic                                          s_axil_bready,
    input logic [                   `RDS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                                          s_axil_arvalid,
    input logic                                          s_axil_arready,
    input logic [                   `RDS_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic                                          s_axil_rvalid,
    input logic                                          s_axil_rready,
    input logic                                          irq_o,
    input logic                                          cfg_wr_valid_o,
    input logic                                          cfg_wr_ready_i,
    input logic                                          req_valid_o,
    input logic                                          req_ready_i,
    input logic [                    `RDS_AXI_ADDR_W-1:0] req_addr_o,
    input logic [                                   15:0] req_len_o,
    input logic                                          rsp_valid_i,
    input logic                                          rsp_ready_o,
    input logic [                    `RDS_NUM_ARRAYS-1:0] pick_valid_o,
    input logic [                    `RDS_NUM_ARRAYS-1:0] pick_ready_i,
    input logic [                        `RDS_DESC_W-1:0] pick_desc_o,
    input logic [                         `RDS_CTX_W-1:0] pick_ctx_o,
    input logic [                    `RDS_NUM_ARRAYS-1:0] disp_valid_i,
    input logic                                          done_valid_i,
    input logic [                       `RDS_QUEUE_W-1:0] done_queue_i,
    input logic [                    `RDS_NUM_QUEUES-1:0] eligible,
    input logic [                    `RDS_NUM_QUEUES-1:0] pick,
    input logic [                  `RDS_NUM_QUEUES*2-1:0] queue_leader,
    input logic [                    `RDS_NUM_ARRAYS-1:0] leader_mask,
    input logic [                        `RDS_PART_W-1:0] part_current,
    input logic [                    `RDS_NUM_ARRAYS-1:0] pick_pause,
    input logic                                          done_err_i,
    input logic                                          done_trap_i,
    input logic [                         `RDS_IDX_W-1:0] done_seq_i,
    input logic                                          done_screened_i,
    input logic                                          done_filtered_i,
    input logic [                    `RDS_NUM_QUEUES-1:0] visible,
    input logic [                    `RDS_NUM_QUEUES-1:0] visible_screened,
    input logic [                    `RDS_NUM_QUEUES-1:0] visible_filtered,
    input logic [         `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] cpl_prod_o,
    input logic [                    `RDS_NUM_QUEUES-1:0] squash_o,
    input logic [         `RDS_NUM_QUEUES*`RDS_IDX_W-1:0] squash_seq_o,
    input logic [                                   31:0] stat_screened_reg,
    input logic [                                   31:0] stat_filtered_reg,
    input logic [                    `RDS_NUM_QUEUES-1:0] halting_i,
    input logic [                    `RDS_NUM_QUEUES-1:0] halting_drop_i
);

  // The pick unit's copy of halting agrees
  a_pick_halting :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> halting_drop_i == halting_i)
  else $error("rds_qmgr: the pick unit's copy of halting differs");

  // Leaders of the partition in force, which may still hand over old picks
  logic [`RDS_NUM_ARRAYS-1:0] current_mask;
  assign current_mask = {
    !part_current[`RDS_PART_JOIN23] && !part_current[`RDS_PART_JOINALL],
    !part_current[`RDS_PART_JOINALL],
    !part_current[`RDS_PART_JOIN01] && !part_current[`RDS_PART_JOINALL],
    1'b1
  };

  // Screening marks follow the records made visible by a cycle, and the
  // counters by another
  wire [`RDS_IDX_W-1:0] done_prod = cpl_prod_o[done_queue_i*`RDS_IDX_W+:`RDS_IDX_W];
  wire done_shown = done_valid_i && !done_err_i && visible[done_queue_i] && (done_seq_i == done_prod);
  wire filtered_visible = done_shown && done_filtered_i;

  a_marks_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) |-> ((visible_screened | visible_filtered) & ~$past(visible)) == '0)
  else $error("rds_qmgr: screened or filtered mark on a record not made visible");

  a_filtered_screened :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (visible_filtered & ~visible_screened) == '0)
  else $error("rds_qmgr: filtered record not marked screened");

  a_filtered_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid_i && done_filtered_i |-> done_screened_i && !done_trap_i)
  else $error("rds_qmgr: filtered completion unscreened or trapped");

  a_marks_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_shown |=>
        visible_screened[$past(done_queue_i)] == $past(done_screened_i) &&
        visible_filtered[$past(done_queue_i)] == $past(done_filtered_i))
  else $error("rds_qmgr: record made visible with marks other than its completion's");

  a_stat_filtered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $past(rst_n, 2) |->
        stat_filtered_reg == $past(stat_filtered_reg) + 32'($past(filtered_visible, 2)))
  else $error("rds_qmgr: STAT_FILTERED moved apart from the filtered records made visible");

  a_stat_screened :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $past(rst_n, 2) |->
        stat_screened_reg - $past(stat_screened_reg) <= 32'($countones($past(visible, 2))))
  else $error("rds_qmgr: STAT_SCREENED counted more than the records made visible");

  // A record made visible later as the queue's early trap record is marked
  // with the screened bit of the trap completion that the queue kept
  wire [`RDS_IDX_W-1:0] done_from_squash = done_seq_i - squash_seq_o[done_queue_i*`RDS_IDX_W+:`RDS_IDX_W];
  wire done_kept = done_valid_i && !done_err_i && done_trap_i && (done_seq_i != done_prod) &&
      !(squash_o[done_queue_i] && !done_from_squash[`RDS_IDX_W-1]);
  logic [`RDS_NUM_QUEUES-1:0] kept_screened_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) kept_screened_reg <= '0;
    else if (done_kept) kept_screened_reg[done_queue_i] <= done_screened_i;
  end

  for (genvar q = 0; q < `RDS_NUM_QUEUES; q++) begin : g_early_marks
    wire shown_here = done_shown && (done_queue_i == q);

    a_marks_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && visible[q] && !shown_here |=>
          visible_screened[q] == $past(kept_screened_reg[q]) && !visible_filtered[q])
    else $error("rds_qmgr: early record of queue %0d marked apart from its trap completion", q);
  end

  c_filtered_visible :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && filtered_visible);

  c_screened_early :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $past(visible != '0 && !done_shown) && visible_screened != '0);

  // Register port handshakes
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                                             !s_axil_bvalid && !s_axil_rvalid && !irq_o)
  else $error("rds_qmgr: register port active in reset");

  a_write_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready)
  else $error("rds_qmgr: write address and data accepted apart");

  a_write_needs_both :
  assert property (@(posedge clk) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("rds_qmgr: write accepted without address and data");

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_axil_awready |-> !s_axil_bvalid)
  else $error("rds_qmgr: write accepted while a response waits");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_axil_arready |-> !s_axil_rvalid)
  else $error("rds_qmgr: read accepted while a response waits");

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("rds_qmgr: write response dropped before it was taken");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("rds_qmgr: read response changed before it was taken");

  a_bvalid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_axil_awready |=> s_axil_bvalid)
  else $error("rds_qmgr: no write response the cycle after the write");

  a_rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_axil_arready |=> s_axil_rvalid)
  else $error("rds_qmgr: no read response the cycle after the read");

  a_staging_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cfg_wr_valid_o && !cfg_wr_ready_i |-> !s_axil_awready)
  else $error("rds_qmgr: staging write accepted while the profile unit stalls it");

  // Descriptor read requests
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_addr_o))
  else $error("rds_qmgr: descriptor request changed before it was taken");

  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && req_valid_o |-> req_len_o == `RDS_DESC_BYTES && req_addr_o[5:0] == 6'd0)
  else $error("rds_qmgr: descriptor request of %0d bytes at %h", req_len_o, req_addr_o);

  // Picks to the group leaders
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(pick_valid_o))
  else $error("rds_qmgr: descriptor offered to several leaders");

  a_pick_leader :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (pick_valid_o & ~(leader_mask | current_mask)) == '0)
  else $error("rds_qmgr: descriptor offered to an array that leads no group");

  a_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (pick_valid_o & ~pick_ready_i) != '0 |=>
      pick_valid_o == $past(pick_valid_o) && $stable(pick_desc_o) && $stable(pick_ctx_o))
  else $error("rds_qmgr: offered descriptor changed before it was taken");

  // A pick only for an eligible queue of the picking group
  genvar q;
  generate
    for (q = 0; q < `RDS_NUM_QUEUES; q = q + 1) begin : g_queue
      a_pick_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && pick[q] |-> eligible[q] && !pick_pause[queue_leader[q*2+:2]])
      else $error("rds_qmgr: queue %0d picked while not eligible", q);

      a_pick_group :
      assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && pick[q] |-> leader_mask[queue_leader[q*2+:2]])
      else $error("rds_qmgr: queue %0d picked for an array that leads no group", q);
    end
  endgenerate

  a_pick_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> $countones(pick) <= `RDS_NUM_ARRAYS)
  else $error("rds_qmgr: more picks than groups in one cycle");

  // Cover the main events
  c_pick :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pick != '0);

  c_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && disp_valid_i != '0);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && done_valid_i);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && irq_o);

endmodule

// Completion bookkeeping of one queue
module rds_qmgr_queue_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pick_i,
    input logic                         eligible_o,
    input logic                         done_valid_i,
    input logic [       `RDS_IDX_W-1:0] done_seq_i,
    input logic                         done_err_i,
    input logic                         done_trap_i,
    input logic                         visible_o,
    input logic                         irq_clear_o,
    input logic [       `RDS_IDX_W-1:0] cpl_prod_reg,
    input logic [       `RDS_IDX_W-1:0] squash_seq_reg,
    input logic                         squashing,
    input logic                         pick_back_o,
    input logic [       `RDS_IDX_W-1:0] pick_back_seq_o,
    input logic [       `RDS_IDX_W-1:0] back_seq_reg,
    input logic [  `RDS_NUM_ARRAYS-1:0] feed_squash_o,
    input logic [`RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] feed_squash_seq_o,
    input logic                         back_reg,
    input logic [  `RDS_NUM_ARRAYS-1:0] back_feed_reg,
    input logic [                  4:0] back_count_reg,
    input logic [       `RDS_IDX_W-1:0] fetch_seq_reg,
    input logic [       `RDS_IDX_W-1:0] start_seq_reg,
    input logic [                  4:0] flight_reg,
    input logic [`RDS_QSTATE_W-1:0] state_reg,
    input logic                         early_valid_reg,
    input logic [       `RDS_IDX_W-1:0] early_seq_reg,
    input logic                         halting_i,
    input logic                         halting_pick_i,
    input logic                         halting_squash_i,
    input logic                         halting_start_i,
    input logic [  `RDS_NUM_ARRAYS-1:0] halting_feed_i,
    input logic                         halt_i,
    input logic [       `RDS_IDX_W-1:0] halt_index_i,
    input logic [       `RDS_IDX_W-1:0] halt_seq_i,
    input logic [       `RDS_IDX_W-1:0] fetch_index_reg,
    input logic [                  4:0] back_count_next
);

  localparam int IDX_W = `RDS_IDX_W;

  logic [IDX_W-1:0] done_from_squash;
  logic done_squashed;
  logic done_ok;
  assign done_from_squash = done_seq_i - squash_seq_reg;
  assign done_squashed = squashing && !done_from_squash[IDX_W-1];
  assign done_ok = done_valid_i && !done_err_i && !done_squashed;

  // Remember one early trap record, as the result writer may return it ahead
  logic early_ok_reg;
  logic [IDX_W-1:0] early_ok_seq_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || irq_clear_o) begin
      early_ok_reg <= 1'b0;
      early_ok_seq_reg <= '0;
    end else if (done_ok && done_seq_i != cpl_prod_reg && done_trap_i) begin
      early_ok_reg <= 1'b1;
      early_ok_seq_reg <= done_seq_i;
    end else if (visible_o && early_ok_reg && early_ok_seq_reg == cpl_prod_reg) begin
      early_ok_reg <= 1'b0;
    end
  end

  // A pick only for an eligible queue
  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pick_i |-> eligible_o)
  else $error("rds_qmgr: queue picked while not eligible");

  // Completions in order: the producer index moves by one, past a record that returned OKAY
  a_prod_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && !$past(irq_clear_o) |->
      cpl_prod_reg == $past(cpl_prod_reg) || cpl_prod_reg == $past(cpl_prod_reg) + 1'b1)
  else $error("rds_qmgr: completion producer index jumped from %0d to %0d", $past(cpl_prod_reg),
              cpl_prod_reg);

  a_prod_after_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && visible_o |-> (done_ok && done_seq_i == cpl_prod_reg) ||
                  (early_ok_reg && early_ok_seq_reg == cpl_prod_reg))
  else $error("rds_qmgr: record %0d made visible without its OKAY", cpl_prod_reg);

  // Jobs in flight never wrap
  a_flight_range :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> flight_reg <= 5'd16)
  else $error("rds_qmgr: %0d jobs in flight on one queue", flight_reg);

  // A plain record returns OKAY only in its turn, so the queue never drops one
  a_done_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_ok && !done_trap_i |-> done_seq_i == cpl_prod_reg)
  else $error("rds_qmgr: record %0d returned OKAY with CPL_PROD at %0d", done_seq_i, cpl_prod_reg);

  a_early_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_ok && done_trap_i && done_seq_i != cpl_prod_reg |-> !early_valid_reg ||
      early_seq_reg == done_seq_i)
  else $error("rds_qmgr: second early trap record %0d while %0d waits", done_seq_i, early_seq_reg);

  // A squash-back covers only jobs in flight
  a_back_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && back_reg |-> back_count_reg != '0 && back_count_reg <= flight_reg)
  else $error("rds_qmgr: squash-back of %0d jobs with %0d in flight", back_count_reg, flight_reg);

  // A halt can begin while a squash-back runs, and then ends it in that cycle
  a_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && back_reg |-> state_reg != `RDS_QSTATE_HALTED)
  else $error("rds_qmgr: squash-back in a halted queue");

  a_back_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $rose(back_reg) |->
        $past(state_reg) != `RDS_QSTATE_HALTING && $past(state_reg) != `RDS_QSTATE_HALTED)
  else $error("rds_qmgr: squash-back started in state %0d", $past(state_reg));

  a_back_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && back_reg && state_reg == `RDS_QSTATE_HALTING |=> !back_reg)
  else $error("rds_qmgr: squash-back still running a cycle into a halt");

  // A halt sets the fetch pointer, also when a squash-back counts out in the
  // same cycle and rolls the pointer back to its first job
  a_halt_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && halt_i |=>
        fetch_seq_reg == $past(halt_seq_i) && fetch_index_reg == $past(halt_index_i))
  else $error("rds_qmgr: fetch at %0d after a halt at %0d", fetch_seq_reg, $past(halt_seq_i));

  c_halt_back_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && halt_i && back_reg && back_count_next == '0);

  // Every copy of halting agrees
  a_halting_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> halting_pick_i == halting_i &&
      halting_squash_i == halting_i && halting_start_i == halting_i &&
      halting_feed_i == {`RDS_NUM_ARRAYS{halting_i}})
  else $error("rds_qmgr: the copies of halting differ");

  // Every copy of the squash-back flag agrees
  a_back_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> back_feed_reg == {`RDS_NUM_ARRAYS{back_reg}} && pick_back_o == back_reg &&
      pick_back_seq_o == back_seq_reg)
  else $error("rds_qmgr: the copies of the squash-back flag differ");

  // Each feeder's squash output equals the other
  a_feed_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> feed_squash_o == {`RDS_NUM_ARRAYS{squashing}} &&
      feed_squash_seq_o == {`RDS_NUM_ARRAYS{squash_seq_reg}})
  else $error("rds_qmgr: the squash output of a feeder differs from the other");

  // Outside a squash, the jobs that have not started are the youngest in flight
  a_start_behind_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !squashing && (state_reg == `RDS_QSTATE_RUNNING || state_reg == `RDS_QSTATE_DRAINING)
      |-> IDX_W'(fetch_seq_reg - start_seq_reg) <= IDX_W'(flight_reg))
  else
    $error(
        "rds_qmgr: next start %0d behind fetch %0d with %0d in flight",
        $sampled(start_seq_reg),
        $sampled(fetch_seq_reg),
        $sampled(flight_reg)
    );

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> state_reg <= `RDS_QSTATE_DRAINING)
  else $error("rds_qmgr: queue state %0d", state_reg);

  c_early_record :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && early_valid_reg && visible_o);

  c_halted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && state_reg == `RDS_QSTATE_HALTED);

endmodule

bind rds_qmgr rds_qmgr_chk u_rds_qmgr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq_o         (irq_o),
    .cfg_wr_valid_o(cfg_wr_valid_o),
    .cfg_wr_ready_i(cfg_wr_ready_i),
    .req_valid_o   (req_valid_o),
    .req_ready_i   (req_ready_i),
    .req_addr_o    (req_addr_o),
    .req_len_o     (req_len_o),
    .rsp_valid_i   (rsp_valid_i),
    .rsp_ready_o   (rsp_ready_o),
    .pick_valid_o  (pick_valid_o),
    .pick_ready_i  (pick_ready_i),
    .pick_desc_o   (pick_desc_o),
    .pick_ctx_o    (pick_ctx_o),
    .disp_valid_i  (disp_valid_i),
    .done_valid_i  (done_valid_i),
    .done_queue_i  (done_queue_i),
    .eligible      (eligible),
    .pick          (pick),
    .queue_leader  (queue_leader),
    .leader_mask   (leader_mask),
    .part_current  (part_current),
    .pick_pause       (back),
    .done_err_i       (done_err_i),
    .done_trap_i      (done_trap_i),
    .done_seq_i       (done_seq_i),
    .done_screened_i  (done_screened_i),
    .done_filtered_i  (done_filtered_i),
    .visible          (visible),
    .visible_screened (visible_screened),
    .visible_filtered (visible_filtered),
    .cpl_prod_o       (cpl_prod_o),
    .squash_o         (squash_o),
    .squash_seq_o     (squash_seq_o),
    .stat_screened_reg(u_regs.stat_screened_reg),
    .stat_filtered_reg(u_regs.stat_filtered_reg),
    .halting_i        (halting_i),
    .halting_drop_i   (halting_drop_i)
);

bind rds_qmgr_queue rds_qmgr_queue_chk u_rds_qmgr_queue_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pick_i           (pick_i),
    .eligible_o       (eligible_o),
    .done_valid_i     (done_valid_i),
    .done_seq_i       (done_seq_i),
    .done_err_i       (done_err_i),
    .done_trap_i      (done_trap_i),
    .visible_o        (visible_o),
    .irq_clear_o      (irq_clear_o),
    .cpl_prod_reg     (cpl_prod_reg),
    .squash_seq_reg   (squash_seq),
    .squashing        (squashing),
    .pick_back_o      (pick_back_o),
    .pick_back_seq_o  (pick_back_seq_o),
    .back_seq_reg     (back_seq_reg),
    .feed_squash_o    (feed_squash_o),
    .feed_squash_seq_o(feed_squash_seq_o),
    .back_reg         (back_reg),
    .back_feed_reg    (back_feed_reg),
    .back_count_reg   (back_count_reg),
    .fetch_seq_reg    (fetch_seq_reg),
    .start_seq_reg    (start_seq_reg),
    .flight_reg       (flight_reg),
    .state_reg        (state_shown),
    .early_valid_reg  (early_valid_reg),
    .early_seq_reg    (early_seq_reg),
    .halting_i        (halting_i),
    .halting_pick_i   (halting_pick_i),
    .halting_squash_i (halting_squash_i),
    .halting_start_i  (halting_start_i),
    .halting_feed_i   (halting_feed_i),
    .halt_i           (halt_i),
    .halt_index_i     (halt_index_i),
    .halt_seq_i       (halt_seq_i),
    .fetch_index_reg  (fetch_index_reg),
    .back_count_next  (back_count_next)
);
