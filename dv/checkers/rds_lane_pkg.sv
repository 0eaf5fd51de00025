// Gap cost and boundary lanes for the checkers

`include "rds_defs.vh"

package rds_lane_pkg;

  // Gap cost g(l) of a job, from its packed q1, e1, q2 and e2
  function automatic int gap_cost(int count, logic [4*`RDS_GAP_W-1:0] gaps);
    int first = int'(gaps[0+:`RDS_GAP_W]) + count * int'(gaps[`RDS_GAP_W+:`RDS_GAP_W]);
    int second = int'(gaps[2*`RDS_GAP_W+:`RDS_GAP_W]) +
        count * int'(gaps[3*`RDS_GAP_W+:`RDS_GAP_W]);
    if (count == 0) return 0;
    return (first < second) ? first : second;
  endfunction

  // Boundary lane g(d+1) - g(d+2) of anti-diagonal d
  function automatic int lane_of(int d, logic [1:0] mode, logic [4*`RDS_GAP_W-1:0] gaps);
    if (mode == `RDS_MODE_LOCAL || d == -2) return 0;
    return gap_cost(d + 1, gaps) - gap_cost(d + 2, gaps);
  endfunction

endpackage
