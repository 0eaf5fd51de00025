# Mutant m021 equivalence

[gold]
read_verilog -I gold gold/rds_maxz.v
prep -top rds_maxz

[gate]
read_verilog -I gate gate/rds_maxz.v
prep -top rds_maxz

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
