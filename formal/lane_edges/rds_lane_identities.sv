// Product identities of the lane step

`include "rds_defs.vh"

module rds_lane_identity #(
    parameter int LINE = 0
) (
    input int                    count,
    input int                    past_count,
    input int                    cmd_count,
    input int                    past_cmd_count,
    input logic [`RDS_GAP_W-1:0] e1_reg,
    input logic [`RDS_GAP_W-1:0] e2_reg,
    input logic [`RDS_GAP_W-1:0] past_e1_reg,
    input logic [`RDS_GAP_W-1:0] past_e2_reg,
    input logic [`RDS_GAP_W-1:0] cmd_e1_field,
    input logic [`RDS_GAP_W-1:0] cmd_e2_field,
    input logic [`RDS_GAP_W-1:0] past_cmd_e1_field,
    input logic [`RDS_GAP_W-1:0] past_cmd_e2_field
);

  // Widen the gap costs
  int e1;
  int e2;
  int cmd_e1;
  int cmd_e2;
  int past_e1;
  int past_e2;
  int past_cmd_e1;
  int past_cmd_e2;

  assign e1 = 32'(e1_reg);
  assign e2 = 32'(e2_reg);
  assign cmd_e1 = 32'(cmd_e1_field);
  assign cmd_e2 = 32'(cmd_e2_field);
  assign past_e1 = 32'(past_e1_reg);
  assign past_e2 = 32'(past_e2_reg);
  assign past_cmd_e1 = 32'(past_cmd_e1_field);
  assign past_cmd_e2 = 32'(past_cmd_e2_field);

  // Form the products
  int count_e1;
  int count_e2;
  int cmd_count_e1;
  int cmd_count_e2;
  int past_count_e1;
  int past_count_e2;
  int past_cmd_count_e1;
  int past_cmd_count_e2;

  assign count_e1 = count * e1;
  assign count_e2 = count * e2;
  assign cmd_count_e1 = cmd_count * cmd_e1;
  assign cmd_count_e2 = cmd_count * cmd_e2;
  assign past_count_e1 = past_count * past_e1;
  assign past_count_e2 = past_count * past_e2;
  assign past_cmd_count_e1 = past_cmd_count * past_cmd_e1;
  assign past_cmd_count_e2 = past_cmd_count * past_cmd_e2;

  wire same_e1 = (e1_reg == past_e1_reg);
  wire same_e2 = (e2_reg == past_e2_reg);
  wire load_e1 = (cmd_e1_field == past_e1_reg);
  wire load_e2 = (cmd_e2_field == past_e2_reg);
  wire held_e1 = (cmd_e1_field == past_cmd_e1_field);
  wire held_e2 = (cmd_e2_field == past_cmd_e2_field);

  // Take the condition of one step assumption and show its product
  // The condition is assumed rather than tested, so that the solver can
  // substitute it into the products.
  always_comb begin
    case (LINE)
      0: begin
        assume (count == past_count && same_e1);
        a_count_e1_same : assert (count_e1 == past_count_e1);
      end
      1: begin
        assume (count == past_count && same_e2);
        a_count_e2_same : assert (count_e2 == past_count_e2);
      end
      2: begin
        assume (count == past_count + 1 && same_e1);
        a_count_e1_step : assert (count_e1 == past_count_e1 + past_e1);
      end
      3: begin
        assume (count == past_count + 1 && same_e2);
        a_count_e2_step : assert (count_e2 == past_count_e2 + past_e2);
      end
      4: begin
        assume (cmd_count == past_count && load_e1);
        a_cmd_count_e1_load : assert (cmd_count_e1 == past_count_e1);
      end
      5: begin
        assume (cmd_count == past_count && load_e2);
        a_cmd_count_e2_load : assert (cmd_count_e2 == past_count_e2);
      end
      6: begin
        assume (cmd_count == past_cmd_count && held_e1);
        a_cmd_count_e1_held : assert (cmd_count_e1 == past_cmd_count_e1);
      end
      7: begin
        assume (cmd_count == past_cmd_count && held_e2);
        a_cmd_count_e2_held : assert (cmd_count_e2 == past_cmd_count_e2);
      end
      default: ;
    endcase
  end

endmodule

module rds_lane_identities (
    input int                    count            [8],
    input int                    past_count       [8],
    input int                    cmd_count        [8],
    input int                    past_cmd_count   [8],
    input logic [`RDS_GAP_W-1:0] e1_reg           [8],
    input logic [`RDS_GAP_W-1:0] e2_reg           [8],
    input logic [`RDS_GAP_W-1:0] past_e1_reg      [8],
    input logic [`RDS_GAP_W-1:0] past_e2_reg      [8],
    input logic [`RDS_GAP_W-1:0] cmd_e1_field     [8],
    input logic [`RDS_GAP_W-1:0] cmd_e2_field     [8],
    input logic [`RDS_GAP_W-1:0] past_cmd_e1_field[8],
    input logic [`RDS_GAP_W-1:0] past_cmd_e2_field[8]
);

  // Check each line on its own free values
  // No input is shared, so the condition assumed for one line restricts no
  // other.
  for (genvar line = 0; line < 8; line++) begin : identity
    rds_lane_identity #(
        .LINE(line)
    ) check (
        .count            (count[line]),
        .past_count       (past_count[line]),
        .cmd_count        (cmd_count[line]),
        .past_cmd_count   (past_cmd_count[line]),
        .e1_reg           (e1_reg[line]),
        .e2_reg           (e2_reg[line]),
        .past_e1_reg      (past_e1_reg[line]),
        .past_e2_reg      (past_e2_reg[line]),
        .cmd_e1_field     (cmd_e1_field[line]),
        .cmd_e2_field     (cmd_e2_field[line]),
        .past_cmd_e1_field(past_cmd_e1_field[line]),
        .past_cmd_e2_field(past_cmd_e2_field[line])
    );
  end

endmodule
