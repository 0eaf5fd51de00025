// Parameter set write guard

`include "rds_defs.vh"

module rds_param_set_prop (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      rel_valid_i,
    input wire [                    `RDS_SET_W-1:0] rel_set_i,
    input wire [`RDS_NUM_SETS*`RDS_SET_COUNT_W-1:0] count_reg,
    input wire [                    `RDS_SET_W-1:0] copy_set_reg,
    input wire                                      copy_write_reg
);

  localparam COUNT_W = `RDS_SET_COUNT_W;

  // Start in reset
  reg first = 1'b1;
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(*) begin
    if (first) begin
      assume (!rst_n);
    end

    // Only a holder releases a set
    if (rel_valid_i) begin
      assume (count_reg[rel_set_i*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
    end

    // No row of a set is written while jobs hold it
    if (reset_seen && rst_n && copy_write_reg) begin
      assert (count_reg[copy_set_reg*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});
    end
  end

endmodule

bind rds_profile rds_param_set_prop u_param_set_prop (
    .clk           (clk),
    .rst_n         (rst_n),
    .rel_valid_i   (rel_valid_i),
    .rel_set_i     (rel_set_i),
    .count_reg     (count_reg),
    .copy_set_reg  (copy_set_reg),
    .copy_write_reg(copy_write_reg)
);
