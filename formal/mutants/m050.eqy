# Mutant m050 equivalence

[gold]
read_verilog -I gold gold/rds_reconf.v
prep -top rds_reconf

[gate]
read_verilog -I gate gate/rds_reconf.v
prep -top rds_reconf

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
