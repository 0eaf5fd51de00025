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
    input logic [ ARRAYS*`RDS_RING_W-1:0]   array_ring_i,
    input logic [ ARRAYS*`RDS_RING_W-1:0]   array_ring_o,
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

  // Find the array whose last PE feeds an array's first PE, from the partition table
  function automatic int ring_source(int array, logic [`RDS_PART_W-1:0] part);
    logic [3:0] group;
    int leader;
    int size;
    group = groups(part)[4*array+:4];
    leader = int'(group[3:2]);
    case (group[1:0])
      `RDS_BAND_256: size = 4;
      `RDS_BAND_128: size = 2;
      default: size = 1;
    endcase
    ring_source = leader + (array - leader + size - 1) % size;
  endfunction

  // Copy the partition in force and follow the advance of each array
  // An array's PEs advance two cycles after its command, as the array
  // registers the command and then the advance bits.
  logic [`RDS_PART_W-1:0] part_now;
  logic [ARRAYS-1:0] command_seen;
  logic [ARRAYS-1:0] advance;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_now <= `RDS_PART_4X64;
      command_seen <= '0;
      advance <= '0;
    end else begin
      part_now <= part_i;
      for (int m = 0; m < ARRAYS; m++) begin
        command_seen[m] <= array_cmd_o[m*`RDS_CMD_W+`RDS_CMD_VALID];
      end
      advance <= command_seen;
    end
  end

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

      // Check that the first PE reads the last PE of the array before it in the ring
      // The links are wires, so every field must match in every cycle, those
      // of an advance and of a partition switch included.
      int source;
      assign source = ring_source(a, part_now);
      wire [`RDS_RING_W-1:0] ring_in = array_ring_o[a*`RDS_RING_W+:`RDS_RING_W];
      wire [`RDS_RING_W-1:0] ring_source_out = array_ring_i[source*`RDS_RING_W+:`RDS_RING_W];
      p_ring_seam :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> ring_in === ring_source_out)
      else $error("rds_chain: array %0d reads ring %h, the last PE of array %0d gives %h",
                  a, $sampled(ring_in), $sampled(source), $sampled(ring_source_out));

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

  // Count the advances checked in each partition
  int advances[5];
  int switches;
  int part_index;
  always_comb begin
    case (part_now)
      `RDS_PART_128_64_64: part_index = 1;
      `RDS_PART_64_64_128: part_index = 2;
      `RDS_PART_2X128: part_index = 3;
      `RDS_PART_1X256: part_index = 4;
      default: part_index = 0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      advances[part_index] <= advances[part_index] + $countones(advance);
      if (part_i != part_now) switches <= switches + 1;
    end
  end

  // Report the counts
  final begin
    string line;
    line = $sformatf("rds_chain: ring checked on array advances, 4x64 %0d, 128+64+64 %0d, ",
                     advances[0], advances[1]);
    line = {line, $sformatf("64+64+128 %0d, 2x128 %0d, 1x256 %0d, %0d partition switches",
                            advances[2], advances[3], advances[4], switches)};
    $display("%s", line);
  end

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
    .array_ring_i(array_ring_i),
    .array_ring_o(array_ring_o),
    .ads_valid_o(ads_valid_o),
    .ads_o      (ads_o),
    .job_start_o(job_start_o)
);
