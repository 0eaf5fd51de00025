// Profile unit checker

`include "rds_defs.vh"

module rds_profile_chk #(
    parameter int RELEASES = 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      cfg_wr_valid_i,
    input logic                                      cfg_wr_ready_o,
    input logic [              `RDS_AXIL_ADDR_W-1:0] cfg_addr_i,
    input logic [               `RDS_NUM_ARRAYS-1:0] acq_valid_i,
    input logic [    `RDS_NUM_ARRAYS*`RDS_SET_W-1:0] acq_set_i,
    input logic [               `RDS_NUM_ARRAYS-1:0] acq_grant_o,
    input logic [               `RDS_NUM_ARRAYS-1:0] acq_unpub_o,
    input logic [                      RELEASES-1:0] rel_valid_i,
    input logic [           RELEASES*`RDS_SET_W-1:0] rel_set_i,
    input logic [               `RDS_NUM_ARRAYS-1:0] rd_en_i,
    input logic [    `RDS_NUM_ARRAYS*`RDS_SET_W-1:0] rd_set_i,
    input logic [                 `RDS_NUM_SETS-1:0] valid_reg,
    input logic [`RDS_NUM_SETS*`RDS_SET_COUNT_W-1:0] count_reg,
    input logic                                      busy_reg,
    input logic [                    `RDS_SET_W-1:0] copy_set_reg,
    input logic                                      copy_write_reg
);

  localparam int SETS = `RDS_NUM_SETS;
  localparam int LEADERS = `RDS_NUM_ARRAYS;
  localparam int SET_W = `RDS_SET_W;
  localparam int COUNT_W = `RDS_SET_COUNT_W;
  localparam int COPY_CYCLES = 40;

  // Pick the count of one set
  // The counts are passed in, because a function that reads count_reg itself
  // sees its current value in a property instead of the sampled one.
  function automatic logic [COUNT_W-1:0] count_of(logic [SETS*COUNT_W-1:0] counts,
                                                  logic [SET_W-1:0] set);
    return counts[set*COUNT_W+:COUNT_W];
  endfunction

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // No row of a set is written while jobs hold it
  a_write_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && copy_write_reg |-> count_of(count_reg, copy_set_reg) == '0)
  else
    $error(
        "rds_profile: set %0d written while %0d jobs hold it",
        $sampled(copy_set_reg),
        count_of($sampled(count_reg), $sampled(copy_set_reg))
    );

  // A copy ends within 40 cycles
  a_copy_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $rose(busy_reg) |-> ##[1:COPY_CYCLES] !busy_reg)
  else $error("rds_profile: publish copy of set %0d runs too long", copy_set_reg);

  // Staging writes wait for the copy
  a_stage_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && busy_reg && cfg_wr_valid_i &&
      (cfg_addr_i[15:10] == 6'b010000 || cfg_addr_i[15:2] == 14'h1100) |->
      !cfg_wr_ready_o)
  else $error("rds_profile: staging write at %h accepted during a copy", cfg_addr_i);

  // Counts follow acquires and releases, and never wrap
  for (genvar s = 0; s < SETS; s++) begin : g_set
    int grants;
    int releases;

    always_comb begin
      grants   = 0;
      releases = 0;
      for (int a = 0; a < LEADERS; a++) begin
        if (acq_grant_o[a] && acq_set_i[a*SET_W+:SET_W] == s) grants++;
      end
      for (int r = 0; r < RELEASES; r++) begin
        if (rel_valid_i[r] && rel_set_i[r*SET_W+:SET_W] == s) releases++;
      end
    end

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> releases <= int'(count_reg[s*COUNT_W+:COUNT_W]) + grants)
    else $error("rds_profile: set %0d released more often than it was acquired", s);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> int'(count_reg[s*COUNT_W+:COUNT_W]) + grants - releases < (1 << COUNT_W))
    else $error("rds_profile: count of set %0d wraps", s);

    // Keep last cycle's count and its changes
    int   expect_count_reg;
    logic expect_valid_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_valid_reg <= 1'b0;
      end else begin
        expect_valid_reg <= 1'b1;
        expect_count_reg <= int'(count_reg[s*COUNT_W+:COUNT_W]) + grants - releases;
      end
    end

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && expect_valid_reg |-> int'(count_reg[s*COUNT_W+:COUNT_W]) == expect_count_reg)
    else $error("rds_profile: count of set %0d moved wrongly", s);
  end

  // Acquire answers
  for (genvar a = 0; a < LEADERS; a++) begin : g_leader
    wire [SET_W-1:0] acq_set = acq_set_i[a*SET_W+:SET_W];
    wire [SET_W-1:0] rd_set = rd_set_i[a*SET_W+:SET_W];

    a_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (acq_grant_o[a] || acq_unpub_o[a]) |->
        acq_valid_i[a] && !(acq_grant_o[a] && acq_unpub_o[a]))
    else $error("rds_profile: leader %0d got two answers", a);

    a_grant_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && acq_grant_o[a] |-> valid_reg[acq_set] && !(busy_reg && copy_set_reg == acq_set))
    else $error("rds_profile: leader %0d granted set %0d while not valid or busy", a, acq_set);

    a_unpub :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && acq_valid_i[a] && !valid_reg[acq_set] |-> acq_unpub_o[a])
    else $error("rds_profile: leader %0d acquired set %0d, which is not published", a, acq_set);

    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && rd_en_i[a] |-> count_of(count_reg, rd_set) != '0 &&
          !(busy_reg && copy_set_reg == rd_set))
    else
      $error("rds_profile: leader %0d read set %0d, which it does not hold", a, $sampled(rd_set));
  end

endmodule

bind rds_profile rds_profile_chk #(
    .RELEASES(RELEASES)
) u_rds_profile_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_wr_valid_i(cfg_wr_valid_i),
    .cfg_wr_ready_o(cfg_wr_ready_o),
    .cfg_addr_i    (cfg_addr_i),
    .acq_valid_i   (acq_valid_i),
    .acq_set_i     (acq_set_i),
    .acq_grant_o   (acq_grant_o),
    .acq_unpub_o   (acq_unpub_o),
    .rel_valid_i   (rel_valid_i),
    .rel_set_i     (rel_set_i),
    .rd_en_i       (rd_en_i),
    .rd_set_i      (rd_set_i),
    .valid_reg     (valid_reg),
    .count_reg     (count_reg),
    .busy_reg      (busy_reg),
    .copy_set_reg  (copy_set_reg),
    .copy_write_reg(copy_write_reg)
);
