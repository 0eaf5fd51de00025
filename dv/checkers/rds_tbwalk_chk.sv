// Traceback walk checker

`include "rds_defs.vh"

module rds_tbwalk_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    advance_i,
    input logic                    start_i,
    input logic [             2:0] state_reg,
    input logic                    issue,
    input logic                    pop,
    input logic                    take,
    input logic                    head_tag,
    input logic                    tag_reg,
    input logic [`RDS_COORD_W-1:0] base_new,
    input logic [`RDS_COORD_W-1:0] row_reg,
    input logic [`RDS_COORD_W-1:0] col_reg,
    input logic [             4:0] off_now,
    input logic                    zero1,
    input logic                    zero2,
    input logic                    second,
    input logic                    local_reg,
    input logic [             3:0] out_count_reg,
    input logic [             4:0] all_count,
    input logic                    item_start_o,
    input logic [             1:0] item_steps_o,
    input logic                    item_gap_o,
    input logic                    item_close_o,
    input logic                    item_end_o
);

  localparam logic [2:0] WALK_IDLE = 3'd0;

  typedef struct packed {
    logic tag;
    logic [`RDS_COORD_W-1:0] base;
  } entry_t;

  // Window base of every pair not yet taken
  entry_t entries[$];

  // Check the pair taken against its request before the list moves on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries.delete();
    end else begin
      if (take) begin
        a_row_in_window :
        assert (entries.size() > 0 && entries[0].tag == tag_reg && row_reg >= entries[0].base &&
                row_reg - entries[0].base == {11'd0, off_now})
        else $error("rds_tbwalk: row %0d outside the window of its pair (offset %0d)", row_reg, off_now);
      end
      if (pop) begin
        a_entry_tag :
        assert (entries.size() > 0 && entries[0].tag == head_tag)
        else $error("rds_tbwalk: pair buffer out of step with its requests");
        if (entries.size() > 0) void'(entries.pop_front());
      end
      if (issue) begin
        entry_t e;
        e.tag = tag_reg;
        e.base = base_new;
        entries.push_back(e);
      end
    end
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.

  // A walk never steps off the matrix, and stops on origin zero only in local mode
  a_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && take |-> row_reg != '0 && col_reg != '0)
  else $error("rds_tbwalk: walk on the boundary at (%0d, %0d)", row_reg, col_reg);

  a_zero_local :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && take && (zero1 || (second && zero2)) |-> local_reg)
  else $error("rds_tbwalk: origin zero or an unknown origin outside local mode at (%0d, %0d)", row_reg, col_reg);

  // Counts stay within the credits and the pair buffer
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> out_count_reg <= `RDS_TB_RD_CREDITS)
  else $error("rds_tbwalk: %0d reads outstanding", out_count_reg);

  a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> all_count <= 5'd16)
  else $error("rds_tbwalk: %0d pairs held", all_count);

  // A walk starts only when the last one has ended
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && start_i |-> state_reg == WALK_IDLE)
  else $error("rds_tbwalk: walk started while one runs");

  // One kind of item at a time
  a_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> $onehot0({item_start_o, item_steps_o != 2'd0, item_gap_o, item_close_o, item_end_o}))
  else $error("rds_tbwalk: items of several kinds at once");

  a_item_steps :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> item_steps_o != 2'd3)
  else $error("rds_tbwalk: three steps in one item");

  c_two_steps :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && advance_i && item_steps_o == 2'd2);

endmodule

bind rds_tbwalk rds_tbwalk_chk u_rds_tbwalk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance_i    (advance_i),
    .start_i      (start_i),
    .state_reg    (state_reg),
    .issue        (issue),
    .pop          (pop),
    .take         (take),
    .head_tag     (head_tag),
    .tag_reg      (tag_reg),
    .base_new     (base_new),
    .row_reg      (row_reg),
    .col_reg      (col_reg),
    .off_now      (off_now),
    .zero1        (zero1),
    .zero2        (zero2),
    .second       (second),
    .local_reg    (local_reg),
    .out_count_reg(out_count_reg),
    .all_count    (all_count),
    .item_start_o (item_start_o),
    .item_steps_o (item_steps_o),
    .item_gap_o   (item_gap_o),
    .item_close_o (item_close_o),
    .item_end_o   (item_end_o)
);
