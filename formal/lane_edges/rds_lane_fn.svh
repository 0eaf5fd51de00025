// Gap cost and boundary lane functions of the lane proofs

// Each function is one expression and is called from a continuous
// assignment, so that a cost formed twice is one term to the solver. The
// lane forms both costs from the one product (d + 2) * e of each gap.
function automatic int product_cost(int count, int product1, int product2, int q1, int q2);
  return (count == 0) ? 0 : (q1 + product1 < q2 + product2) ? q1 + product1 : q2 + product2;
endfunction

function automatic int product_lane(int d, logic [1:0] mode, int product1, int product2,
                                    int q1, int e1, int q2, int e2);
  return (mode == `RDS_MODE_LOCAL || d == -2) ? 0
      : product_cost(d + 1, product1 - e1, product2 - e2, q1, q2)
      - product_cost(d + 2, product1, product2, q1, q2);
endfunction

function automatic int lane_of(int d, logic [1:0] mode, int q1, int e1, int q2, int e2);
  return product_lane(d, mode, (d + 2) * e1, (d + 2) * e2, q1, e1, q2, e2);
endfunction
