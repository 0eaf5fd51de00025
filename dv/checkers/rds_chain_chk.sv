// Chain and partition switch checker

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_chain_chk #(
    parameter int ARRAYS = `RDS_NUM_ARRAYS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [          `RDS_PART_W-1:0] part_i,
    input logic [          `RDS_PART_W-1:0] part_reg,
    input logic [               ARRAYS-1:0] lead_o,
    input logic [               ARRAYS-1:0] idle_o,
    input logic [               ARRAYS-1:0] job_valid_i,
    input logic [  ARRAYS*`RDS_CMD_W-1:0]   array_cmd_o,
    input logic [               ARRAYS-1:0] ads_valid_o,
    input logic [  ARRAYS*`RDS_ADS_W-1:0]   ads_o,
    input logic [               ARRAYS-1:0] job_start_o
);

  import rds_part_pkg::*;

  // Leader of each array under the held partition
  wire join_all = part_reg[`RDS_PART_JOINALL];
  wire join01 = part_reg[`RDS_PART_JOIN01] || join_all;
  wire join23 = part_reg[`RDS_PART_JOIN23] || join_all;
  int leader[ARRAYS];
  always_comb begin
    leader[0] = 0;
    leader[1] = join01 ? 0 : 1;
    leader[2] = join_all ? 0 : 2;
    leader[3] = join_all ? 0 : (join23 ? 2 : 3);
  end

  // Arrays whose group changes at this edge
  logic [ARRAYS-1:0] moving;
  always_comb begin
    for (int m = 0; m < ARRAYS; m++) begin
      moving[m] = groups(part_i)[4*m+:4] != groups(part_reg)[4*m+:4];
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Partition changes are legal and move only idle arrays with no job offered
  // Arrays that keep their group may run through the change.
  p_part_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && part_i[`RDS_PART_JOINALL] |-> part_i[`RDS_PART_JOIN01] && part_i[`RDS_PART_JOIN23]);
  p_part_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (part_i != part_reg) |-> (moving & ~idle_o) == '0 && (moving & job_valid_i) == '0);

  genvar a;
  generate
    for (a = 0; a < ARRAYS; a++) begin : g_array
      // Every array of a group sees its leader's command, hold included
      wire [`RDS_CMD_W-1:0] own_cmd = array_cmd_o[a*`RDS_CMD_W+:`RDS_CMD_W];
      wire [`RDS_CMD_W-1:0] leader_cmd = array_cmd_o[leader[a]*`RDS_CMD_W+:`RDS_CMD_W];
      p_group_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n |-> own_cmd[`RDS_CMD_VALID] == leader_cmd[`RDS_CMD_VALID]);
      p_group_command :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && own_cmd[`RDS_CMD_VALID] |-> own_cmd === leader_cmd);

      // Summaries of a leader come in anti-diagonal order
      wire [`RDS_ADS_W-1:0] ads = ads_o[a*`RDS_ADS_W+:`RDS_ADS_W];
      wire [`RDS_DIAG_W-1:0] ads_d = ads[`RDS_ADS_D];
      logic seen_reg;
      logic epoch_reg;
      logic [`RDS_DIAG_W-1:0] d_reg;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          seen_reg <= 1'b0;
          epoch_reg <= 1'b0;
          d_reg <= '0;
        end else if (ads_valid_o[a]) begin
          seen_reg <= 1'b1;
          epoch_reg <= ads[`RDS_ADS_EPOCH];
          d_reg <= ads_d;
        end
      end

      p_ads_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && ads_valid_o[a] && seen_reg && (ads[`RDS_ADS_EPOCH] == epoch_reg) |->
          ads_d == d_reg + 16'd1);
      // Count started jobs that have sent no summary yet
      logic [2:0] waiting_reg;
      wire new_job = ads_valid_o[a] && (!seen_reg || (ads[`RDS_ADS_EPOCH] != epoch_reg));
      always_ff @(posedge clk) begin
        if (!rst_n) waiting_reg <= '0;
        else waiting_reg <= waiting_reg + 3'(job_start_o[a]) - 3'(new_job);
      end

      p_ads_new_job :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && new_job |-> ads_d == '0 && waiting_reg != '0);
      p_starts_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> waiting_reg <= 3'd2);
      p_ads_any :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && ads_valid_o[a] |-> ads[`RDS_ADS_ANY] == (ads[`RDS_ADS_CELLS] != '0));
      p_ads_cells :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && ads_valid_o[a] |-> ads[`RDS_ADS_CELLS] <= `RDS_MAX_BAND);
      p_follower_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !lead_o[a] |-> !ads_valid_o[a] && !job_start_o[a]);
    end
  endgenerate

endmodule

bind rds_chain rds_chain_chk u_rds_chain_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .part_i     (part_i),
    .part_reg   (part_reg),
    .lead_o     (lead_o),
    .idle_o     (idle_o),
    .job_valid_i(job_valid_i),
    .array_cmd_o(array_cmd_o),
    .ads_valid_o(ads_valid_o),
    .ads_o      (ads_o),
    .job_start_o(job_start_o)
);
