# Landing step of the prefilter
#
# rds_prefilter_landing with a cap of 4 and groups of 4 columns takes one
# group step from any state that the walk can enter a group in: no verdict
# yet, the count at most E, and an entry point from 0 to the cap less one
# columns into the group. The per-column run lengths (0 to the cap), bad
# flags, end conditions and E are free and held. A reference beside it walks
# the same group one stop a cycle, in the order of the walk's steps, and after
# GROUP + 2 cycles both must agree on the landing point, the count, and
# whether the walk ended, stopped early or ended incomplete.
#
# Task prove is k-induction at depth 8, which is unbounded: the phase counter
# saturates at GROUP + 2, after which neither side moves. Task cover reaches
# an early stop, an incomplete end, an end, four charged stops in one step
# and a cap stop.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang rds_prefilter_landing.v rds_prefilter_landing_prop.sv --top rds_prefilter_landing_prop
prep -top rds_prefilter_landing_prop
flatten
async2sync
formalff -clk2ff -ff2anyinit
opt_clean

[files]
../../rtl/rds_prefilter_landing.v
rds_prefilter_landing_prop.sv
