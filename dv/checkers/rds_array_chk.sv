// PE array checker

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_array_chk #(
    parameter int PES = `RDS_ARRAY_PES
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cmd_valid_reg,
    input logic               b_valid_reg,
    input logic               c_valid_reg,
    input logic [  PES-1:0]   advance_reg,
    input logic [2*PES-1:0]   kind_reg,
    input logic [  PES-1:0]   up_ok_reg,
    input logic [  PES-1:0]   left_ok_reg,
    input logic [  PES-1:0]   diag_ok_reg,
    input logic [  PES-1:0]   load_reg,
    input logic [  PES-1:0]   inject_reg,
    input logic               dir_valid_o,
    input logic               dir_we_o,
    input logic [  PES-1:0]   pe_dir_valid,
    input logic [`RDS_PRT_W-1:0] part_o
);

  // Count PEs holding one cell kind
  function automatic int count_kind(logic [2*PES-1:0] kinds, logic [1:0] kind);
    int n = 0;
    for (int k = 0; k < PES; k++) if (kinds[2*k+:2] == kind) n++;
    return n;
  endfunction

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // Every PE advances or holds together
  p_advance_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (advance_reg == '0) || (advance_reg == '1));
  p_advance_follows_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> advance_reg[0] == b_valid_reg);
  p_hold_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_valid_reg |=> advance_reg[0]);

  // One row and one column enter per anti-diagonal at most
  p_one_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(load_reg));
  p_one_inject :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(inject_reg));

  // One boundary cell of each kind
  p_one_row_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> count_kind(kind_reg, `RDS_CELL_BND_ROW) <= 1);
  p_one_column_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> count_kind(kind_reg, `RDS_CELL_BND_COL) <= 1);

  // Only the band edges lose a neighbour
  p_one_up_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(~up_ok_reg));
  p_one_left_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(~left_ok_reg));
  p_one_diag_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> $onehot0(~diag_ok_reg));
  p_diag_mask_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance_reg[0] |-> ((~diag_ok_reg) & up_ok_reg & left_ok_reg) == '0);

  // Direction beats follow an advance
  p_dir_after_advance :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && dir_valid_o |-> c_valid_reg);
  p_write_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && dir_we_o |-> dir_valid_o);
  p_dir_bytes_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (pe_dir_valid != '0) && c_valid_reg |-> dir_valid_o);

  // Partial counts stay within the array
  p_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && part_o[`RDS_PRT_VALID] |-> int'(part_o[`RDS_PRT_COUNT]) <= PES);

endmodule

bind rds_array rds_array_chk u_rds_array_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid_reg(cmd_valid_reg),
    .b_valid_reg  (b_valid_reg),
    .c_valid_reg  (c_valid_reg),
    .advance_reg  (advance_reg),
    .kind_reg     (kind_reg),
    .up_ok_reg    (up_ok_reg),
    .left_ok_reg  (left_ok_reg),
    .diag_ok_reg  (diag_ok_reg),
    .load_reg     (load_reg),
    .inject_reg   (inject_reg),
    .dir_valid_o  (dir_valid_o),
    .dir_we_o     (dir_we_o),
    .pe_dir_valid (pe_dir_valid),
    .part_o       (part_o)
);
