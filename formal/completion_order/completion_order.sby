# Completion order of one queue
#
# One rds_qmgr_queue and the trap unit rds_trap at full size (16-bit sequence
# numbers and indices), with every input free: register writes, picks,
# dispatch answers, dispatch faults, trap commits from the eight sources, job
# starts, squash-backs for a partition change and completions from the result
# writer come in any order and in any cycle. The other fifteen queues of the
# trap unit stay idle. These ports carry a valid and no ready, so the
# interface gives them no handshake to assume, and a free input covers every
# order in which the rest of the block can present them.
# The properties are that the completion producer index moves by at most one
# per cycle (a queue reset aside), and that it passes a sequence number only
# after an OKAY completion of that number which no squash has covered since.
# A squash here is any of three: a halt on a trap, a halt on a failed
# completion record, or a squash-back. The sequence number is free and held.
# The screening marks unit (rds_qmgr_marks) is read with the queue, and the
# SCREENED and FILTERED bits of each completion are free too, a filtered one
# being screened and untrapped. A third property is that the cycle after the
# watched record is made visible, its marks are those of the completion that
# made it visible: the one in its turn, or the trap completion kept as the
# queue's early record.
#
# Task prove is k-induction at depth 4, which is unbounded. Task bmc also runs
# the first 24 cycles from reset. Task cover reaches, within 16 cycles, a
# squash of the watched record by each of the three causes alone, the record
# made visible again after each, an early trap record made visible, a
# filtered completion made visible, a screened early record made visible, and
# a filtered record made visible before a squash of the watched record, and a
# filtered completion whose record fires the coalesced interrupt.

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . rds_defs.vh rds_qmgr_queue.v rds_qmgr_marks.v rds_trap.v rds_completion_order_prop.sv --top rds_completion_order_prop
prep -top rds_completion_order_prop
# Flatten, so that the trap registers of the other fifteen queues are dropped
flatten
opt_clean

[files]
../../rtl/rds_defs.vh
../../rtl/rds_qmgr_queue.v
../../rtl/rds_qmgr_marks.v
../../rtl/rds_trap.v
rds_completion_order_prop.sv
