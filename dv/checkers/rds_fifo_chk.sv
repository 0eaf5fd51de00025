// FIFO checker

module rds_fifo_chk #(
    parameter int DEPTH   = 4,
    parameter int DROP    = 0,
    parameter int MARK_W  = 1,
    parameter int PTR_W   = 2,
    parameter int COUNT_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     push_i,
    input logic                     pop_i,
    input logic                     valid_o,
    input logic                     full_o,
    input logic [      COUNT_W-1:0] count_o,
    input logic [(1 << MARK_W)-1:0] drop_i,
    input logic [       MARK_W-1:0] head_mark,
    input logic [      COUNT_W-1:0] dropped,
    input logic [      COUNT_W-1:0] dropped_behind
);

  // Pointers wrap at DEPTH
  initial begin
    a_depth :
    assert (DEPTH >= 2 && DEPTH == (1 << PTR_W) && COUNT_W > PTR_W)
    else $error("rds_fifo: depth %0d is not a power of two of at least 2", DEPTH);
  end

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push_i |-> !full_o)
  else $error("rds_fifo: push into a full FIFO");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop_i |-> valid_o)
  else $error("rds_fifo: pop from an empty FIFO");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> count_o <= COUNT_W'(DEPTH))
  else $error("rds_fifo: count %0d above the depth %0d", count_o, DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (full_o == (count_o == COUNT_W'(DEPTH))) && (valid_o == (count_o != '0)))
  else $error("rds_fifo: flags disagree with the count %0d", count_o);

  // A pop never takes an entry that is being dropped
  a_pop_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && DROP != 0 && pop_i |-> !drop_i[head_mark])
  else $error("rds_fifo: pop of an entry with a dropped mark");

  // Entries with a dropped mark are all gone in the next cycle
  logic [(1 << MARK_W)-1:0] drop_seen_reg;
  always_ff @(posedge clk) drop_seen_reg <= drop_i;

  a_drop_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && DROP != 0 && valid_o |-> !drop_seen_reg[head_mark])
  else $error("rds_fifo: entry with mark %0d left behind by a drop", head_mark);

  // A pop that meets a drop behind the head takes the dropped run along
  c_pop_meets_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && DROP != 0 && pop_i && dropped_behind != '0);

  a_dropped_range :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> dropped <= count_o)
  else $error("rds_fifo: %0d entries dropped of %0d", dropped, count_o);

endmodule

bind rds_fifo rds_fifo_chk #(
    .DEPTH  (DEPTH),
    .DROP   (DROP),
    .MARK_W (MARK_W),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_rds_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_i        (push_i),
    .pop_i         (pop_i),
    .valid_o       (valid_o),
    .full_o        (full_o),
    .count_o       (count_o),
    .drop_i        (drop_i),
    .head_mark     (head_o[MARK_W-1:0]),
    .dropped       (dropped),
    .dropped_behind(dropped_behind)
);
