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
#
# Task lanes_cover takes the same contract and reaches both ends of every
# stored lane after a full cell, the ends of the lane that an edge or a
# boundary cell stores, and a full cell at which each cross-lane assumption
# holds with equality. Task cell_cover reaches every winner of each mask
# combination that the reference defines, and each extend flag of a full
# cell beside a winner of another kind. Both reach every case by step 3.
#
# The link tasks drop the cross-lane assumptions. They read the up
# neighbour's y lanes, cell kind and left mask beside its ring lanes, and
# take a contract on them that each PE is shown to meet for its own lanes.
# Each link task shows one group of invariants from all groups one cycle
# earlier, and task link_cross shows the cross-lane conditions from the
# invariants, at every cell with all three neighbours in band. A ghost
# input gives the anti-diagonal d of each cell. The link tasks assume that
# it steps by one or restarts a job at -2, that a computed cell lies on
# anti-diagonal 0 or later, that a boundary cell reads the lane
# g(d+1) - g(d+2) exactly (0 at d = -2 and in local mode), and one more
# band shape rule: above a column 1 cell that reads column 0 is a column 1
# cell that read column 0. Task link_bound shows the anti-diagonal and exact
# lane of every boundary cell, and tasks link_edge_column and link_edge_row
# bound E_k(r+1,1) - H(r,0) down column 1 and F_k(1,c+1) - H(0,c) along
# row 1. The substitution score and the absolute score are cut to free
# values, which covers every profile entry and every saturated score.
#
# The lane is formed from the spread of the two gap pieces. Tasks
# link_gaps, link_step and link_spread show that it equals the definition
# of g, how the spread steps from one anti-diagonal to the next, and on
# which side of q2 - q1 it lies. The link tasks take these facts and cut the
# spread itself to a free value. The fact tasks restart the solver for each
# check, because it only rewrites the products well on a fresh problem.
# Task link_gaps runs on yices, which decides it in under a fifth of the CPU
# time of bitwuzla.
#
# Tasks link_spread_reg and link_spread_next show the five facts that the
# cut tasks take on the spread, on the true spread of d_i and its register,
# given the checks of link_step and link_spread at the registered row. The
# spread is formed there from a row register that counts along with d_i,
# and link_spread_reg shows that the row is d_i + 1 and its register
# d_reg + 1. Task link_spread_next shows the step alone, because the solver
# resolves the counted row only when d_i = d_reg + 1 is the whole check. Both
# restart the solver like the fact tasks.
#
# Task hold shows that a PE with its advance low keeps every lane, its cell
# kind and its left mask, which is what lets the link tasks take an advance
# in every cycle: the array proof shows that all PEs of an array advance
# together. It also shows that the ring carries the PE's own lanes, and
# that the stored left mask is the effective one that the link tasks read.
#
# Task link_cover starts a job after reset with the true spread, and
# reaches each kind of cell, edge cells on column 1 and row 1 two steps
# away from cell (1, 1), and a row 0 cell with a nonzero lane after another,
# which is the second case of the column group.

[tasks]
prove lanes
cell lanes
lanes_cover lanes covers
cell_cover lanes covers
link_range link cut
link_left link cut
link_column link cut
link_up link cut
link_row link cut
link_bound link cut
link_edge_column link cut
link_edge_row link cut
link_cross link cut
link_cover link covers
link_gaps facts
link_step facts
link_spread facts
link_spread_reg link facts
link_spread_next link facts
hold

[options]
~covers: mode prove
~covers: depth 1
covers: mode cover
link_cover: depth 10
lanes_cover: depth 4
cell_cover: depth 4

[engines]
~facts: smtbmc bitwuzla
facts:
~link_gaps: smtbmc bitwuzla -- --noincr
link_gaps: smtbmc yices -- --noincr
--

[script]
prove: read_slang rds_defs.vh rds_pe.v rds_pe_lanes_prop.sv --top rds_pe_lanes_prop
cell: read_slang -D RDS_PE_CELL_CHECK rds_defs.vh rds_pe.v rds_pe_lanes_prop.sv --top rds_pe_lanes_prop
lanes_cover: read_slang -D RDS_PE_LANES_COVER rds_defs.vh rds_pe.v rds_pe_lanes_prop.sv --top rds_pe_lanes_prop
cell_cover: read_slang -D RDS_PE_CELL_CHECK -D RDS_PE_CELL_COVER rds_defs.vh rds_pe.v rds_pe_lanes_prop.sv --top rds_pe_lanes_prop
link_range: read_slang -D RDS_PE_LINK_RANGE rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_left: read_slang -D RDS_PE_LINK_LEFT rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_column: read_slang -D RDS_PE_LINK_COLUMN rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_up: read_slang -D RDS_PE_LINK_UP rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_row: read_slang -D RDS_PE_LINK_ROW rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_bound: read_slang -D RDS_PE_LINK_BOUND rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_edge_column: read_slang -D RDS_PE_LINK_EDGE_COLUMN rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_edge_row: read_slang -D RDS_PE_LINK_EDGE_ROW rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_spread_reg: read_slang -D RDS_PE_LINK_SPREAD_REG rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_spread_next: read_slang -D RDS_PE_LINK_SPREAD_REG -D RDS_PE_LINK_SPREAD_NEXT rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_cross: read_slang -D RDS_PE_CROSS_CHECK rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_cover: read_slang -D RDS_PE_LINK_COVER rds_defs.vh rds_pe.v rds_pe_link_prop.sv --top rds_pe_link_prop
link_gaps: read_slang rds_defs.vh rds_pe_link_prop.sv --top rds_pe_link_gaps_prop
link_step: read_slang rds_defs.vh rds_pe_link_prop.sv --top rds_pe_link_step_prop
link_spread: read_slang rds_defs.vh rds_pe_link_prop.sv --top rds_pe_link_spread_prop
hold: read_slang rds_defs.vh rds_pe.v rds_pe_hold_prop.sv --top rds_pe_hold_prop
lanes: prep -top rds_pe_lanes_prop
link_gaps: prep -top rds_pe_link_gaps_prop
link_step: prep -top rds_pe_link_step_prop
link_spread: prep -top rds_pe_link_spread_prop
hold: prep -top rds_pe_hold_prop
link: prep -top rds_pe_link_prop
link: cutpoint rds_pe_link_prop/w:dut.sub_next rds_pe_link_prop/w:dut.abs_next
cut: cutpoint rds_pe_link_prop/w:spread_next
link: opt_clean

[files]
../../rtl/rds_defs.vh
../../rtl/rds_pe.v
rds_pe_lanes_prop.sv
rds_pe_link_prop.sv
rds_pe_hold_prop.sv
