# Mutant m013 equivalence

# The reorder buffer is a black box on both sides
[gold]
read_verilog -lib -I gold gold/rds_ram_1r1w.v
read_verilog -I gold gold/rds_rdma.v
prep -top rds_rdma

[gate]
read_verilog -lib -I gate gate/rds_ram_1r1w.v
read_verilog -I gate gate/rds_rdma.v
prep -top rds_rdma

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
