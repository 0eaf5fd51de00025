// Four-way maximum with ties to the smaller offset

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_max4 (
    input  wire [               3:0] valid_i,
    input  wire [4*`RDS_SCORE_W-1:0] score_i,
    input  wire [  4*`RDS_POS_W-1:0] offset_i,
    output wire                      valid_o,
    output wire [  `RDS_SCORE_W-1:0] score_o,
    output wire [    `RDS_POS_W-1:0] offset_o
);

  localparam integer SW = `RDS_SCORE_W;
  localparam integer PW = `RDS_POS_W;

  // Compare one pair
  function beats;
    input valid_a;
    input signed [SW-1:0] score_a;
    input [PW-1:0] offset_a;
    input valid_b;
    input signed [SW-1:0] score_b;
    input [PW-1:0] offset_b;
    begin
      beats = valid_a && (!valid_b || (score_a > score_b) ||
                          ((score_a == score_b) && (offset_a < offset_b)));
    end
  endfunction

  wire signed [SW-1:0] score0 = score_i[0*SW+:SW];
  wire signed [SW-1:0] score1 = score_i[1*SW+:SW];
  wire signed [SW-1:0] score2 = score_i[2*SW+:SW];
  wire signed [SW-1:0] score3 = score_i[3*SW+:SW];
  wire [PW-1:0] offset0 = offset_i[0*PW+:PW];
  wire [PW-1:0] offset1 = offset_i[1*PW+:PW];
  wire [PW-1:0] offset2 = offset_i[2*PW+:PW];
  wire [PW-1:0] offset3 = offset_i[3*PW+:PW];

  // Compare all pairs in parallel
  wire beats01 = beats(valid_i[0], score0, offset0, valid_i[1], score1, offset1);
  wire beats02 = beats(valid_i[0], score0, offset0, valid_i[2], score2, offset2);
  wire beats03 = beats(valid_i[0], score0, offset0, valid_i[3], score3, offset3);
  wire beats12 = beats(valid_i[1], score1, offset1, valid_i[2], score2, offset2);
  wire beats13 = beats(valid_i[1], score1, offset1, valid_i[3], score3, offset3);
  wire beats23 = beats(valid_i[2], score2, offset2, valid_i[3], score3, offset3);

  // Select the winner one-hot
  wire win0 = beats01 && beats02 && beats03;
  wire win1 = !beats01 && beats12 && beats13;
  wire win2 = !beats02 && !beats12 && beats23;
  wire win3 = !beats03 && !beats13 && !beats23;

  assign valid_o = |valid_i;
  assign score_o = ({SW{win0}} & score0) | ({SW{win1}} & score1) |
      ({SW{win2}} & score2) | ({SW{win3}} & score3);
  assign offset_o = ({PW{win0}} & offset0) | ({PW{win1}} & offset1) |
      ({PW{win2}} & offset2) | ({PW{win3}} & offset3);

endmodule
