# Mutant m028 equivalence

[gold]
read_verilog -I gold gold/rds_wrback_cpl.v
prep -top rds_wrback_cpl

[gate]
read_verilog -I gate gate/rds_wrback_cpl.v
prep -top rds_wrback_cpl

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
