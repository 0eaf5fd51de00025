// Partition table for the checkers

`include "rds_defs.vh"

package rds_part_pkg;

  // Give the leader and band width of the group of each array
  function automatic logic [4*`RDS_NUM_ARRAYS-1:0] groups(logic [`RDS_PART_W-1:0] part);
    groups = {2'd3, `RDS_BAND_64, 2'd2, `RDS_BAND_64, 2'd1, `RDS_BAND_64, 2'd0, `RDS_BAND_64};
    if (part[`RDS_PART_JOINALL]) begin
      groups = {4{2'd0, `RDS_BAND_256}};
    end else begin
      if (part[`RDS_PART_JOIN01]) groups[7:0] = {2{2'd0, `RDS_BAND_128}};
      if (part[`RDS_PART_JOIN23]) groups[15:8] = {2{2'd2, `RDS_BAND_128}};
    end
  endfunction

  // Check a code against the partition table
  function automatic logic legal(logic [`RDS_PART_W-1:0] part);
    legal = (part == `RDS_PART_4X64) || (part == `RDS_PART_128_64_64) ||
        (part == `RDS_PART_64_64_128) || (part == `RDS_PART_2X128) || (part == `RDS_PART_1X256);
  endfunction

endpackage
