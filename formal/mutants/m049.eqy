# Mutant m049 equivalence

# The group tables differ in the leader of the joined partition, so they are
# left unmatched and only the arrays they mark as affected are compared.
[gold]
read_verilog -I gold gold/rds_reconf.v
prep -top rds_reconf

[gate]
read_verilog -I gate gate/rds_reconf.v
prep -top rds_reconf

[match rds_reconf]
gold-nomatch groups_*
gate-nomatch groups_*

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc yices
