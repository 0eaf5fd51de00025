# Boundary lanes and band shape as the sequencer and array form them
#
# rds_seq at full size with every input free, except that an offered job
# holds still until it is taken or withdrawn and its lengths lie within the
# specification's limits. The gap costs are any 6-bit values.
#
# Ghost registers follow the anti-diagonal count l of the running job and of
# the command in cmd_data_reg, and the sums of e1 and e2 that the gap
# pipeline adds up. Task bnd_lane shows the gap pipeline and the lane of
# every valid command exactly in terms of these sums, that consecutive valid
# commands have counts l and l + 1, or l and 0 when a job was taken between
# them, and that a command with l < 2 marks no normal cell. It has no
# multiplication and is inductive at depth 1. Task bnd_lane_product takes
# these invariants and shows that the sums are l*e1 and l*e2. The solver
# does not carry a product through the multiplexer that picks the next
# count, so the task assumes eight identities of 32-bit arithmetic for the
# step, such as (x + 1) * e == x * e + e. Task bnd_lane_identities proves
# them over free counts and gap costs of the same types and widths, with one
# assertion for each assumption, in the same order. The counts need no
# bound, because each identity holds modulo 2^32. Each identity takes its
# own copy of the values and assumes its condition, so that the solver can
# substitute it. Tested as eight implications at once, they had no answer
# after 10 minutes. Task bnd_lane_exact takes the invariants and the
# products and shows that every valid command carries the lane g(l-1) - g(l)
# of its own mode and gaps. Task bnd_lane_cover reaches the lane -126, a
# lane of -1 several anti-diagonals in, and the lane where a two-piece g
# changes piece.
#
# Task array_lane takes those results as the contract on the command of
# rds_array, with the count of each command as a free input beside it. It
# shows for every PE at an advance that the anti-diagonal d = l - 2 of the
# command that drove its controls follows the last one or starts again at
# -2, that a normal cell has d >= 0, and that a boundary cell reads the lane
# lane(d) of the mode and gaps that the PE reads. On the way it shows that
# every PE reads the mode, gaps and lane of that command. It is inductive at
# depth 1. The PEs lie outside the cone of the properties and are removed.
# Task array_lane_cover takes the same contract and reaches, at an advance,
# a row 0 cell with the lane -126, row 0 cells with a nonzero lane and in
# local mode from anti-diagonal 2 on, a column 0 cell with a nonzero lane,
# a computed cell, a restart at -2 after a computed cell, and a step after
# a cycle without an advance (by step 7).
#
# Task array_wiring shows that every PE port reads the array's control
# register or copy that the array proof is about, and that the ring runs
# from each PE to the next and in and out at the two ends.
#
# These tasks restart the solver for every check. In incremental mode it
# keeps the registers of the two cycles of the induction step apart, and
# the step had no answer after 15 minutes. The base case of
# bnd_lane_identities took 3 minutes in incremental mode and takes under a
# second with a restart.
#
# Task band runs one sequencer into one array with a 64-wide band, the
# smallest that the RTL allows, with the same job rules and every other
# input free, so stalls, steering, aborts and resets come in any cycle. It
# shows the seven band shape rules for a freely chosen PE and the PE before
# it on the ring, which for PE 0 is PE 63. The seventh says that the up
# neighbour of a column 1 cell that reads column 0 read column 0 as well.
# Invariants on the band geometry and on the commands in flight make it
# inductive at depth 3, which is unbounded. Task band shows these
# invariants, and task band_rules shows the rules from them at depth 1.
# Task band_cover takes the invariants as well and reaches a cell next to
# column 0, one below row 0, and a column 1 cell below another (row 2 at
# step 9).
#
# Tasks band128 and band256 run the same harness on a group of two and of
# four arrays, chained into one ring as the chain switch does, with array a
# at position a and the one sequencer leading. The chosen PE is any PE of
# the group, so the rules also hold at each seam, where PE 0 of an array
# reads the last PE of the array before it. The same invariants make both
# inductive at depth 3, and tasks band128_rules and band256_rules show the
# rules from them. Task band128_cover reaches the cells of band_cover. Task
# band_seam_cover reaches a computed cell at PE 0 below a computed cell at
# PE 63, which needs row 64 and so 65 anti-diagonals or more, and task
# band128_seam_cover reaches the same at PE 0 of the second array.
#
# Tasks band256, band256_rules and band128_seam_cover are left out of the
# test list to keep continuous integration short, and must be run by hand
# after a change to the sequencer or the array. The induction of band256
# took 78 minutes and band128_seam_cover 29 minutes on an otherwise busy
# machine.

[tasks]
bnd_lane seq restart
bnd_lane_product seq restart
bnd_lane_identities restart
bnd_lane_exact seq restart
bnd_lane_cover seq
array_lane array restart
array_lane_cover array
array_wiring wiring
band pair
band_rules pair
band_cover pair
band128 pair
band128_rules pair
band128_cover pair
band_seam_cover pair
band128_seam_cover pair
band256 pair
band256_rules pair

[options]
bnd_lane: mode prove
bnd_lane: depth 1
bnd_lane_product: mode prove
bnd_lane_product: depth 1
bnd_lane_identities: mode prove
bnd_lane_identities: depth 1
bnd_lane_exact: mode prove
bnd_lane_exact: depth 1
bnd_lane_cover: mode cover
bnd_lane_cover: depth 14
array_lane: mode prove
array_lane: depth 1
array_lane_cover: mode cover
array_lane_cover: depth 10
array_wiring: mode prove
array_wiring: depth 1
band: mode prove
band: depth 3
band_rules: mode prove
band_rules: depth 1
band_cover: mode cover
band_cover: depth 12
band128: mode prove
band128: depth 3
band128_rules: mode prove
band128_rules: depth 1
band128_cover: mode cover
band128_cover: depth 12
band_seam_cover: mode cover
band_seam_cover: depth 80
band_seam_cover: vcd_sim on
band128_seam_cover: mode cover
band128_seam_cover: depth 80
band128_seam_cover: vcd_sim on
band256: mode prove
band256: depth 3
band256_rules: mode prove
band256_rules: depth 1

[engines]
~restart: smtbmc bitwuzla
restart: smtbmc bitwuzla -- --noincr

[script]
bnd_lane: read_slang rds_defs.vh rds_core_defs.vh rds_seq.v rds_seq_lane_prop.sv --top rds_seq_lane_prop
bnd_lane_product: read_slang -D RDS_SEQ_LANE_PRODUCT rds_defs.vh rds_core_defs.vh rds_seq.v rds_seq_lane_prop.sv --top rds_seq_lane_prop
bnd_lane_identities: read_slang rds_defs.vh rds_lane_identities.sv --top rds_lane_identities
bnd_lane_identities: prep -top rds_lane_identities
bnd_lane_exact: read_slang -D RDS_SEQ_LANE_EXACT rds_defs.vh rds_core_defs.vh rds_seq.v rds_seq_lane_prop.sv --top rds_seq_lane_prop
bnd_lane_cover: read_slang -D RDS_SEQ_LANE_COVER rds_defs.vh rds_core_defs.vh rds_seq.v rds_seq_lane_prop.sv --top rds_seq_lane_prop
seq: prep -top rds_seq_lane_prop
array_lane: read_slang rds_defs.vh rds_core_defs.vh rds_pe.v rds_max4.v rds_array.v rds_array_lane_prop.sv --top rds_array_lane_prop
array_lane_cover: read_slang -D RDS_ARRAY_LANE_COVER rds_defs.vh rds_core_defs.vh rds_pe.v rds_max4.v rds_array.v rds_array_lane_prop.sv --top rds_array_lane_prop
array: prep -top rds_array_lane_prop
wiring: read_slang rds_defs.vh rds_core_defs.vh rds_pe.v rds_max4.v rds_array.v rds_array_wiring_prop.sv --top rds_array_wiring_prop
wiring: prep -top rds_array_wiring_prop
band: read_slang rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band_rules: read_slang -D RDS_BAND_RULES rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band_cover: read_slang -D RDS_BAND_RULES -D RDS_BAND_COVER rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band128: read_slang -G WIDTH=128 rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band128_rules: read_slang -G WIDTH=128 -D RDS_BAND_RULES rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band128_cover: read_slang -G WIDTH=128 -D RDS_BAND_RULES -D RDS_BAND_COVER rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band_seam_cover: read_slang -D RDS_BAND_RULES -D RDS_BAND_SEAM_COVER rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band128_seam_cover: read_slang -G WIDTH=128 -D RDS_BAND_RULES -D RDS_BAND_SEAM_COVER rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band256: read_slang -G WIDTH=256 rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
band256_rules: read_slang -G WIDTH=256 -D RDS_BAND_RULES rds_defs.vh rds_core_defs.vh rds_seq.v rds_pe.v rds_max4.v rds_array.v rds_band_prop.sv --top rds_band_prop
pair: prep -top rds_band_prop
array: flatten
wiring: flatten
pair: flatten
# Keep only the cone of the properties, which leaves out the PEs
wiring: select -set cone t:$assert t:$check %u %ci*
array: select -set cone t:$assert t:$assume %u t:$cover %u t:$check %u %ci*
pair: select -set cone t:$assert t:$assume %u t:$cover %u t:$check %u %ci*
array: delete @cone %n
wiring: delete @cone %n
pair: delete @cone %n
array: opt_clean
wiring: opt_clean
pair: opt_clean

[files]
../../rtl/rds_defs.vh
../../rtl/rds_core_defs.vh
../../rtl/rds_seq.v
../../rtl/rds_pe.v
../../rtl/rds_max4.v
../../rtl/rds_array.v
rds_lane_fn.svh
rds_seq_lane_prop.sv
rds_lane_identities.sv
rds_array_lane_prop.sv
rds_array_wiring_prop.sv
rds_band_prop.sv
