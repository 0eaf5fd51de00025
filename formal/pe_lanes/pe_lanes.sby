# Lane proofs of one PE
#
# Every input is free but for this contract, taken from the lane width
# argument of the algorithm chapter:
#   - the up lanes v and u of the ring lie in [-126, 189], x1 and x2 in
#     [-126, 0], and the boundary lane in [-126, 189]
#   - for a cell with all three neighbours in band, for k = 1, 2:
#       yk(i,j-1) + u(i,j-1) - v(i-1,j) <= 189   (F_k(i,j) - H(i-1,j))
#       xk(i-1,j) + v(i-1,j) - u(i,j-1) <= 189   (E_k(i,j) - H(i,j-1))
# The PE's own left lanes are bounded by the assertion itself. Mode, gap
# costs, mask flags, cell kind, advance, saturated scores and the profile
# are unconstrained.
#
# Task prove shows that every stored lane stays in range, for every mode,
# mask combination and cell kind. Task cell also shows that the lanes and
# the direction byte of a computed cell equal the chapter's formulas, for
# every mask combination that the chapter defines. Both are one-step
# induction (depth 1) after a base case that starts in reset.

[tasks]
prove
cell

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
prove: read_slang rds_defs.vh rds_pe.v rds_pe_lanes_prop.sv --top rds_pe_lanes_prop
cell: read_slang -D RDS_PE_CELL_CHECK rds_defs.vh rds_pe.v rds_pe_lanes_prop.sv --top rds_pe_lanes_prop
prep -top rds_pe_lanes_prop

[files]
../../rtl/rds_defs.vh
../../rtl/rds_pe.v
rds_pe_lanes_prop.sv
