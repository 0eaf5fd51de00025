# Completion order of one queue
#
# One rds_qmgr_queue with every input free: register writes, picks,
# dispatch answers and completions from the result writer come in any
# order and in any cycle. The properties are that the completion producer
# index moves by at most one per cycle (a queue reset aside), and that it
# passes a sequence number only after an OKAY completion of that number
# which no squash has covered since. The sequence number is free and held.
# The proof task is k-induction at depth 4, which is unbounded. The bmc
# task also runs the first 24 cycles from reset.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24

[engines]
prove: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -I . rds_defs.vh rds_qmgr_queue.v rds_completion_order_prop.sv --top rds_completion_order_prop
prep -top rds_completion_order_prop

[files]
../../rtl/rds_defs.vh
../../rtl/rds_qmgr_queue.v
rds_completion_order_prop.sv
