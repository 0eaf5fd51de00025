# Mutant m019 equivalence

# The beat buffer is a black box on both sides
[gold]
read_verilog -lib -I gold gold/rds_ram_1r1w.v
read_verilog -I gold gold/rds_feeder_stream.v
prep -top rds_feeder_stream

[gate]
read_verilog -lib -I gate gate/rds_ram_1r1w.v
read_verilog -I gate gate/rds_feeder_stream.v
prep -top rds_feeder_stream

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
