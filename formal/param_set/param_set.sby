# No parameter set written while held
#
# rds_profile with one release port and every other input free: register
# writes and reads of the staging, publishes, acquires from all four leaders
# and row reads come in any order and any cycle. The RAMs are replaced by a
# model whose read data is free, because the property depends on none of
# their contents. The one assumption is that only a holder releases a set,
# so a release always meets a nonzero count. The property is that no row of
# a set is written while its count is nonzero. PDR proves it unbounded; the
# BMC task checks the first 48 cycles, longer than a publish copy.

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 48

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -I . rds_defs.vh rds_ram_free.v rds_profile.v rds_param_set_prop.sv --top rds_profile
prep -top rds_profile

[files]
../../rtl/rds_defs.vh
../../rtl/rds_profile.v
rds_ram_free.v
rds_param_set_prop.sv
