# Mutant m056 equivalence

# The larger of the count and the length difference is the same whichever
# wins a tie, so the bound register takes the same value. The fault is in the
# prefilter's own module, so its three submodules are black boxes on both
# sides, fed by the same nets.
[gold]
read_verilog -lib -I gold gold/rds_prefilter_rows.v gold/rds_prefilter_runs.v gold/rds_prefilter_landing.v
read_verilog -I gold gold/rds_prefilter.v
prep -top rds_prefilter

[gate]
read_verilog -lib -I gate gate/rds_prefilter_rows.v gate/rds_prefilter_runs.v gate/rds_prefilter_landing.v
read_verilog -I gate gate/rds_prefilter.v
prep -top rds_prefilter

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
