// Traceback store and routing checkers

`include "rds_defs.vh"

module rds_tbstore_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rd_valid_i,
    input logic [`RDS_TB_ADDR_W-1:0] rd_addr0_i,
    input logic [`RDS_TB_ADDR_W-1:0] rd_addr1_i,
    input logic                      rd_two_i,
    input logic                      rt_valid_o,
    input logic [ `RDS_TB_WIN*8-1:0] rt_bytes0_o,
    input logic [ `RDS_TB_WIN*8-1:0] rt_bytes1_o,
    input logic                      idle_o,
    input logic                      wr_valid_reg,
    input logic [`RDS_TB_ADDR_W-1:0] wr_addr_reg,
    input logic                      cand_valid,
    input logic [`RDS_TB_ADDR_W-1:0] cand_addr0,
    input logic [`RDS_TB_ADDR_W-1:0] cand_addr1,
    input logic                      cand_two,
    input logic                      issue,
    input logic                      push
);

  localparam int AW = `RDS_TB_ADDR_W;
  localparam int CREDITS = `RDS_TB_RD_CREDITS;
  localparam int MACRO_ROWS = 256;
  localparam int SHADOW = 2 * CREDITS;

  // Macro group of a row, by bank and 256-row block within the bank
  function automatic int macro_of(logic [AW-1:0] addr);
    return (int'(addr >> 1) / MACRO_ROWS) * 2 + int'(addr[0]);
  endfunction

  // Reads accepted and not yet returned
  int outstanding;
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= 0;
    else outstanding <= outstanding + int'(rd_valid_i) - int'(rt_valid_o);
  end

  // Reads accepted and not yet issued, oldest first
  logic [AW-1:0] wait_addr0 [SHADOW];
  logic [AW-1:0] wait_addr1 [SHADOW];
  logic          wait_two   [SHADOW];
  int            wait_head;
  int            wait_tail;
  int            wait_count;

  always_comb wait_count = wait_tail - wait_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_head <= 0;
      wait_tail <= 0;
    end else begin
      if (rd_valid_i) begin
        wait_addr0[wait_tail%SHADOW] <= rd_addr0_i;
        wait_addr1[wait_tail%SHADOW] <= rd_addr1_i;
        wait_two[wait_tail%SHADOW] <= rd_two_i;
        wait_tail <= wait_tail + 1;
      end
      if (issue) wait_head <= wait_head + 1;
    end
  end

  logic [AW-1:0] oldest_addr0;
  logic [AW-1:0] oldest_addr1;
  logic          oldest_two;
  always_comb begin
    oldest_addr0 = wait_count > 0 ? wait_addr0[wait_head%SHADOW] : rd_addr0_i;
    oldest_addr1 = wait_count > 0 ? wait_addr1[wait_head%SHADOW] : rd_addr1_i;
    oldest_two   = wait_count > 0 ? wait_two[wait_head%SHADOW] : rd_two_i;
  end

  // A write that lands on a row with an older read still waiting. A read
  // that arrives with the write waits for it and gets the new row, as wanted.
  logic hazard;
  always_comb begin
    hazard = 1'b0;
    for (int k = 0; k < SHADOW; k++) begin
      if (k < wait_count && ((wait_addr0[(wait_head+k)%SHADOW] == wr_addr_reg) ||
          (wait_two[(wait_head+k)%SHADOW] && wait_addr1[(wait_head+k)%SHADOW] == wr_addr_reg))) begin
        hazard = 1'b1;
      end
    end
  end

  // Follow each issued read to its return
  logic issued_reg;
  logic issued_two_reg;
  logic ready_reg;
  logic ready_two_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
      ready_reg  <= 1'b0;
    end else begin
      issued_reg <= issue;
      ready_reg  <= issued_reg;
    end
    issued_two_reg <= cand_two;
    ready_two_reg  <= issued_two_reg;
  end

  // Requests
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> outstanding <= CREDITS)
  else $error("rds_tbstore: %0d reads without a return", outstanding);

  a_pair_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_valid_i && rd_two_i |->
      (rd_addr1_i == rd_addr0_i + 1'b1) || (rd_addr1_i == rd_addr0_i - 1'b1))
  else $error("rds_tbstore: read pair %0d and %0d are not neighbours", rd_addr0_i, rd_addr1_i);

  a_shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_valid_i |-> wait_count < SHADOW)
  else $error("rds_tbstore: more reads waiting than the checker follows");

  // Reads leave in arrival order
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && issue |-> cand_addr0 == oldest_addr0 && cand_two == oldest_two &&
      (!cand_two || cand_addr1 == oldest_addr1))
  else $error("rds_tbstore: read of row %0d issued out of order", cand_addr0);

  a_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> cand_valid == (wait_count > 0 || rd_valid_i))
  else $error("rds_tbstore: read waiting without a request");

  // A write and a read meet on one macro only with the write going first
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && issue && wr_valid_reg |-> macro_of(
      wr_addr_reg
  ) != macro_of(
      cand_addr0
  ) && (!cand_two || macro_of(
      wr_addr_reg
  ) != macro_of(
      cand_addr1
  )))
  else
    $error(
        "rds_tbstore: write of row %0d and read of row %0d on one macro", wr_addr_reg, cand_addr0
    );

  a_wait_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cand_valid && !issue |-> wr_valid_reg)
  else $error("rds_tbstore: read of row %0d held with no write", cand_addr0);

  // The interlock keeps writes off rows still to be read
  a_write_on_waiting_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wr_valid_reg |-> !hazard)
  else $error("rds_tbstore: row %0d written while an older read of it waits", wr_addr_reg);

  // Returns
  a_return_time :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rt_valid_o == ready_reg)
  else $error("rds_tbstore: return not two cycles after its read");

  a_return_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !rt_valid_o |-> rt_bytes0_o == '0 && rt_bytes1_o == '0)
  else $error("rds_tbstore: return bytes driven between returns");

  a_absent_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rt_valid_o && !ready_two_reg |-> rt_bytes1_o == '0)
  else $error("rds_tbstore: bytes returned for an absent second row");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && idle_o |-> outstanding == 0)
  else $error("rds_tbstore: idle with %0d reads outstanding", outstanding);

  // Coverage of waits and of the queue
  c_meet :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && cand_valid && !issue);
  c_both :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && issue && wr_valid_reg);
  c_queued :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && push && wait_count >= 2);

endmodule

module rds_tbroute_chk (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [             `RDS_NUM_ARRAYS*2-1:0] leader,
    input logic [               `RDS_NUM_ARRAYS-1:0] eng_rd_valid,
    input logic [               `RDS_NUM_ARRAYS-1:0] store_rt_valid,
    input logic [               `RDS_NUM_ARRAYS-1:0] rt_valid_reg
);

  localparam int ARRAYS = `RDS_NUM_ARRAYS;
  localparam int CREDITS = `RDS_TB_RD_CREDITS;

  // Reads of each engine without a return
  int outstanding[ARRAYS];
  always_ff @(posedge clk) begin
    for (int a = 0; a < ARRAYS; a++) begin
      if (!rst_n) outstanding[a] <= 0;
      else outstanding[a] <= outstanding[a] + int'(eng_rd_valid[a]) - int'(rt_valid_reg[a]);
    end
  end

  // Compare every pair of arrays in one group
  // The rows that the members write come with their leader's command, which
  // rds_chain_chk compares.
  logic split_return;
  logic over_credit;
  logic stray_return;
  logic follower_read;
  always_comb begin
    split_return  = 1'b0;
    over_credit   = 1'b0;
    stray_return  = 1'b0;
    follower_read = 1'b0;
    for (int a = 0; a < ARRAYS; a++) begin
      for (int b = 0; b < ARRAYS; b++) begin
        if (leader[a*2+:2] == leader[b*2+:2]) begin
          if (store_rt_valid[a] != store_rt_valid[b]) split_return = 1'b1;
        end
      end
      if (outstanding[a] > CREDITS) over_credit = 1'b1;
      if (rt_valid_reg[a] && outstanding[a] == 0) stray_return = 1'b1;
      if (eng_rd_valid[a] && leader[a*2+:2] != 2'(a)) follower_read = 1'b1;
    end
  end

  // Members of a group return in lockstep
  a_group_returns :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !split_return)
  else $error("rds_tb: members of one group return in different cycles");

  // Engines keep within their credits and get only their own returns
  a_engine_credits :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !over_credit)
  else $error("rds_tb: an engine has more than %0d reads without a return", CREDITS);

  a_engine_returns :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !stray_return)
  else $error("rds_tb: return to an engine with no read outstanding");

  a_leader_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !follower_read)
  else $error("rds_tb: read from an engine that leads no group");

endmodule

bind rds_tbstore rds_tbstore_chk u_rds_tbstore_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_valid_i  (rd_valid_i),
    .rd_addr0_i  (rd_addr0_i),
    .rd_addr1_i  (rd_addr1_i),
    .rd_two_i    (rd_two_i),
    .rt_valid_o  (rt_valid_o),
    .rt_bytes0_o (rt_bytes0_o),
    .rt_bytes1_o (rt_bytes1_o),
    .idle_o      (idle_o),
    .wr_valid_reg(wr_valid_reg),
    .wr_addr_reg (wr_addr_reg),
    .cand_valid  (cand_valid),
    .cand_addr0  (cand_addr0),
    .cand_addr1  (cand_addr1),
    .cand_two    (cand_two),
    .issue       (issue),
    .push        (push)
);

bind rds_tb rds_tbroute_chk u_rds_tbroute_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .leader        (leader),
    .eng_rd_valid  (eng_rd_valid),
    .store_rt_valid(store_rt_valid),
    .rt_valid_reg  (rt_valid_reg)
);
