// Top-level testbench

`timescale 1ns / 1ps
`include "rds_defs.vh"

module tb_top;
  import top_tb_pkg::*;

  localparam logic [1:0] OKAY = `RDS_AXI_RESP_OKAY;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Register port and reset
  tb_axil_if axil (.clk(clk));

  assign rst_n = axil.rst_n;

  // Memory port
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic irq;

  rds_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .irq(irq)
  );

  tb_axi_mem memory_model (
      .clk(clk),
      .rst_n(rst_n),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready)
  );

  // Run settings
  string test_name;
  string seed_name;
  rng_t rng;
  top_software sw;
  int watchdog_cycles = 50000;
  longint max_cycles = 20000000;
  int jobs_wanted = -1;
  int max_len = -1;
  int tb_percent = 0;

  function automatic void record_error(string text);
    report.error(text);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (sw != null && sw.watchdog_on && sw.jobs_outstanding > 0 &&
        axil.cycle - sw.last_progress > watchdog_cycles) begin
      sw.show_queues();
      memory_model.show();
      report.fail($sformatf("watchdog: no completion for %0d cycles with %0d jobs outstanding",
                            watchdog_cycles, sw.jobs_outstanding));
    end
    if (axil.cycle > max_cycles) report.fail("cycle limit reached");
    if (memory_model.errors > 0) report.fail("memory protocol error");
  end

  // Register port behaviour seen from the master
  default clocking cb @(posedge clk);
  endclocking

  // The first cycles from power-up are left out, because registers there are not yet reset
  axil_reset_quiet :
  assert property (!rst_n && axil.cycle > 2 |-> !axil.awready && !axil.wready && !axil.arready &&
                   !axil.bvalid && !axil.rvalid && !irq)
  else record_error("register port or irq active during reset");
  axil_write_pair :
  assert property (rst_n && axil.awvalid && axil.wvalid |-> axil.awready == axil.wready)
  else record_error("AWREADY and WREADY differ for a write");
  axil_write_response :
  assert property (rst_n && axil.awvalid && axil.awready |=> !rst_n || axil.bvalid)
  else record_error("no write response in the cycle after the write");
  axil_read_accept :
  assert property (rst_n && axil.arvalid && !axil.rvalid |-> axil.arready)
  else record_error("read not accepted with no response waiting");
  axil_read_response :
  assert property (rst_n && axil.arvalid && axil.arready |=> !rst_n || axil.rvalid)
  else record_error("no read data in the cycle after the read");
  axil_responses_okay :
  assert property (rst_n |-> (!axil.bvalid || axil.bresp == OKAY) &&
                   (!axil.rvalid || axil.rresp == OKAY))
  else record_error("register response other than OKAY");

  `include "tb_top_tests.svh"
  `include "tb_top_trap_tests.svh"
  `include "tb_top_reg_tests.svh"
  `include "tb_top_tb_tests.svh"
  `include "tb_top_trap2_tests.svh"
  `include "tb_top_reconf_tests.svh"
  `include "tb_top_reconf2_tests.svh"
  `include "tb_top_close_tests.svh"
  `include "tb_top_stats_tests.svh"
  `include "tb_top_lane_tests.svh"
  `include "tb_top_screen_tests.svh"
  `include "tb_top_screen_targets.svh"
  `include "tb_top_race_tests.svh"
  `include "tb_top_drop_tests.svh"
  `include "tb_top_order_tests.svh"

  initial begin
    int poll_gap;
    axil.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_one_queue";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = {"seed_", test_name};
    void'($value$plusargs("max_errors=%d", report.max_errors));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("jobs=%d", jobs_wanted));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("tb_percent=%d", tb_percent));
    report.test_name = test_name;
    report.seed_name = seed_name;
    rng = new(seed_of(seed_name));
    sw = new(axil, rng);
    if ($value$plusargs("poll_gap=%d", poll_gap)) sw.poll_gap = poll_gap;
    sw.bus.idle();
    $display("tb_top: test %s, seed %s", test_name, seed_name);

    // Run each test in a fork of its own, which Verilator builds as a coroutine of
    // its own, so that no one C++ function holds every test
    case (test_name)
      "top_one_queue": fork
        test_one_queue();
      join
      "top_publish": fork
        test_publish();
      join
      "top_full_ring": fork
        test_full_ring();
      join
      "top_doorbell_race": fork
        test_doorbell_race();
      join
      "top_reset_mid": fork
        test_reset_mid();
      join
      "top_random_16q": fork
        test_random_16q();
      join
      "top_util_4x64": fork
        test_util(jobs_wanted > 0 ? jobs_wanted : 120);
      join
      "top_util_4x64_short": fork
        test_util(jobs_wanted > 0 ? jobs_wanted : 12);
      join
      "top_trap_desc": fork
        test_trap_desc();
      join
      "top_trap_window": fork
        test_trap_window();
      join
      "top_read_error": fork
        test_read_error();
      join
      "top_cpl_write_error": fork
        test_cpl_write_error();
      join
      "top_squash_older_job": fork
        test_squash_older_job();
      join
      "top_publish_busy": fork
        test_publish_busy();
      join
      "top_width_park": fork
        test_width_park();
      join
      "top_reset_values": fork
        test_reset_values();
      join
      "top_irq_coalesce": fork
        test_irq_coalesce();
      join
      "top_reg_access": fork
        test_reg_access();
      join
      "top_reg_enable": fork
        test_reg_enable();
      join
      "top_reg_same_cycle": fork
        test_reg_same_cycle();
      join
      "top_irq_timer_lowered": fork
        test_irq_timer_lowered();
      join
      "top_reg_staging_reset": fork
        test_reg_staging_reset();
      join
      "top_tb_part_2x128": fork
        test_tb_partition(`RDS_PART_2X128);
      join
      "top_tb_part_64_64_128": fork
        test_tb_partition(`RDS_PART_64_64_128);
      join
      "top_tb_part_128_64_64": fork
        test_tb_partition(`RDS_PART_128_64_64);
      join
      "top_tb_part_1x256": fork
        test_tb_partition(`RDS_PART_1X256);
      join
      "top_tb_store_interlock": fork
        test_tb_store_interlock();
      join
      "top_tb_depth_edge": fork
        test_tb_depth_edge();
      join
      "top_tb_result_overflow": fork
        test_tb_result_overflow();
      join
      "top_tb_write_error": fork
        test_tb_write_error();
      join
      "top_tb_directed": fork
        test_tb_directed();
      join
      "top_util_4x64_tb": fork
        test_util_load("4x64 traceback", `RDS_PART_4X64, jobs_wanted > 0 ? jobs_wanted : 120, 1000,
                       6000, 0, 1'b0, 1'b1, 85);
      join
      "top_util_1x256": fork
        test_util_load("1x256 score only", `RDS_PART_1X256, jobs_wanted > 0 ? jobs_wanted : 32,
                       2100, 4000, 4000, 1'b1, 1'b0, 80);
      join
      "top_util_1x256_tb": fork
        test_util_load("1x256 traceback", `RDS_PART_1X256, jobs_wanted > 0 ? jobs_wanted : 32, 2100,
                       4000, 4000, 1'b1, 1'b1, 80);
      join
      "top_trap_latency": fork
        test_trap_latency();
      join
      "top_trap_isolation": fork
        test_trap_isolation();
      join
      "top_trap_chained": fork
        test_trap_chained();
      join
      "top_flush": fork
        test_flush();
      join
      "top_reconf_zero_loss": fork
        test_reconf_zero_loss();
      join
      "top_reconf_return": fork
        test_reconf_return();
      join
      "top_reconf_stress": fork
        test_reconf_stress();
      join
      "top_reconf_corners": fork
        test_reconf_corners();
      join
      "top_reconf_every_change": fork
        test_reconf_every_change();
      join
      "top_reconf_unknown_fit": fork
        test_reconf_unknown_fit();
      join
      "top_reconf_halting": fork
        test_reconf_halting();
      join
      "top_steer_live": fork
        test_steer_live();
      join
      "top_close_band_moves": fork
        test_close_band_moves();
      join
      "top_close_publish_busy": fork
        test_close_publish_busy();
      join
      "top_close_halting_walk": fork
        test_close_halting_walk();
      join
      "top_close_cpl_reset": fork
        test_close_cpl_reset();
      join
      "top_close_traps_together": fork
        test_close_traps_together();
      join
      "top_close_two_commits": fork
        test_close_two_commits();
      join
      "top_close_record_drop": fork
        test_close_record_drop();
      join
      "top_close_record_withdraw": fork
        test_close_record_withdraw();
      join
      "top_close_latency_walk": fork
        test_close_latency_walk();
      join
      "top_stats_busy": fork
        test_stats_busy();
      join
      "top_stats_cells": fork
        test_stats_cells();
      join
      "top_lane_edges": fork
        test_lane_edges();
      join
      "top_screen_mixed": fork
        test_screen_mixed();
      join
      "top_screen_desc": fork
        test_screen_desc();
      join
      "top_screen_read_error": fork
        test_screen_read_error();
      join
      "top_screen_squash": fork
        test_screen_squash();
      join
      "top_screen_list_full": fork
        test_screen_list_full();
      join
      "top_screen_reconf": fork
        test_screen_reconf();
      join
      "top_screen_publish": fork
        test_screen_publish();
      join
      "top_screen_reset_mid": fork
        test_screen_reset_mid();
      join
      "top_screen_random": fork
        test_screen_random();
      join
      "top_reconf_slot_handover": fork
        test_reconf_slot_handover();
      join
      "top_reconf_dispatch_drain": fork
        test_reconf_dispatch_drain();
      join
      "top_reconf_back_to_back": fork
        test_reconf_back_to_back();
      join
      "top_screen_order_drain": fork
        test_screen_order_drain();
      join
      "top_screen_at_once_reads": fork
        test_screen_at_once_reads();
      join
      "top_screen_rate", "top_screen_util", "top_screen_util_short", "top_screen_traffic",
          "top_screen_return", "top_screen_trap_latency": fork
        run_screen_test(test_name);
      join
      "top_drop_pop": fork
        test_drop_pop();
      join
      "top_screen_reset_short": fork
        test_screen_reset_short();
      join
      default: report.fail({"unknown test ", test_name});
    endcase

    if (report.jobs_checked == 0) report.fail("no job was checked");
    if (report.errors > 0) report.fail("errors");
    $display("tb_top: %0d jobs checked in %0d cycles", report.jobs_checked, axil.cycle);
    $display("tb_top: PASS test=%s seed=%s", test_name, seed_name);
    $finish;
  end

endmodule
