# Dispatch across a partition change
#
# rds_qmgr with two queues (RDS_NUM_QUEUES 2, RDS_QUEUE_W 1, defined below)
# and full 16-bit sequence numbers, from reset. The partition change
# controller, the queues and the pick unit are the RTL. Register writes are
# CTRL, PARTITION and the ring registers and enables of both queues, with no
# queue command and no steering, except in the tasks named _traps. Descriptor
# requests are accepted at once and return in order, four beats from the
# cycle after the request. Traps are left out except in the tasks named
# _traps: no halt, no read error and every band width legal.
#
# A model of the four group leaders stands in for the feeders, cores and
# traceback engines (see the harness). A pass and walk ends within
# PASS_CYCLES (4) cycles. The harness reads one internal signal, PENDING, the
# pending_o port of rds_reconf.
#
# One job (queue, sequence number) is chosen freely and held. The properties:
#   - the job is offered to a leader only when no leader holds a copy of it
#   - once started, it is offered again only after a squash has covered it
#   - after a squash covers it or it is parked, the next offer of its queue
#     that no squash covers is at or before it
#   - once the affected arrays are idle with no job waiting, PENDING clears
#     within 3 cycles
#   - an accepted change ends its drain within PASS_CYCLES + 2 cycles of
#     PENDING being set
#   - from the third cycle of PENDING, no job starts on an affected array
#     found idle with no job waiting two cycles in a row, and once every
#     affected array has been so, none is busy again until the switch
#
# Task bmc checks all six with every input free. Task script checks them
# over a scripted run: queue 0, the block and queue 1 are set up in the first
# ten cycles, later writes are PARTITION, and DESC_PROD and CPL_CONS below 4,
# the leaders take, answer and start at once, every pass runs its full length
# and the job followed is one of the first four of its queue. Task cover
# reaches the guarded cases over the scripted run. A new offer of a job after
# its squash-back or park first comes at step 26, the last step of task bmc
# (depth 27 counts steps 0 to 26). Task drain proves the fourth property with
# PDR, every input free. With the sixth property as well PDR had not finished
# after 4 minutes, so task drain leaves it out.
#
# The tasks named _traps add the trap unit (rds_trap) and steering. A running
# job may end on a trap in any cycle, which the pass commits to the trap unit
# as its result is taken, and the completion record of any pass may fail to
# write. The trap unit's halts, roll-backs and squashes reach the queues, and
# register writes may also be STEER and the queue commands RESUME and SKIP
# (never RESET). Dispatch traps are left out. These tasks add a seventh
# property: a halt in the cycle in which a squash-back counts out leaves the
# fetch pointer at the halt's job. Task bmc_traps checks all seven
# properties with every input free, task script_traps over the scripted run
# with STEER and queue commands among the later writes, and task cover_traps
# reaches a halt during a change, a new offer after a halt and a halt in the
# cycle of a count-out.

[tasks]
bmc
script
cover
drain
bmc_traps
script_traps
cover_traps

[options]
bmc: mode bmc
bmc: depth 27
script: mode bmc
script: depth 32
cover: mode cover
cover: depth 30
drain: mode prove
bmc_traps: mode bmc
bmc_traps: depth 24
script_traps: mode bmc
script_traps: depth 32
cover_traps: mode cover
cover_traps: depth 29

[engines]
bmc: abc bmc3
script: abc bmc3
cover: smtbmc yices
drain: abc pdr
bmc_traps: abc bmc3
script_traps: abc bmc3
cover_traps: smtbmc yices

[script]
bmc: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
script: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -G SCRIPT=1 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
cover: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -G SCRIPT=1 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
drain: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -G CHECK_DISPATCH=0 -G CHECK_DRAIN=0 -G CHECK_RETURN=0 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
bmc_traps: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -G TRAPS=1 -G STEER=1 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_trap.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
script_traps: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -G SCRIPT=1 -G TRAPS=1 -G STEER=1 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_trap.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
cover_traps: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -G SCRIPT=1 -G TRAPS=1 -G STEER=1 -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_trap.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
prep -top rds_reconf_dispatch_prop
flatten
memory_map
# Drop what no property reads before mapping, which would otherwise take
# most of the run
opt_clean
select -set cone t:$assert t:$assume %u t:$cover %u t:$check %u %ci*
delete @cone %n
opt_clean
# Map to gates, so that out-of-range selects become x bits and then free values
techmap
async2sync
formalff -clk2ff -ff2anyinit
setundef -anyseq
select -set cone t:$assert t:$assume %u t:$cover %u %ci*
delete @cone %n
opt -fast

[files]
../../rtl/rds_defs.vh
../../rtl/rds_reconf.v
../../rtl/rds_qmgr_regs.v
../../rtl/rds_qmgr_queue.v
../../rtl/rds_qmgr_pick.v
../../rtl/rds_qmgr.v
../../rtl/rds_trap.v
rds_reconf_dispatch_prop.sv
