# Dispatch across a partition change
#
# rds_qmgr at full size (16 queues, four group leaders, the partition change
# controller) from reset. Register writes are free but limited to CTRL,
# PARTITION and the rings and enables of queues 0 and 1, with no queue command
# and no steering. Descriptor reads return in order, in four beats, with free
# data and latency. Traps are left out: the trap unit's halt inputs stay low,
# no read returns an error and every descriptor has a legal band width.
#
# A model of the four group leaders stands in for the feeders, the cores and
# the traceback engines. A leader takes one offered job at a time and answers
# its dispatch from the band width of its group in the partition that picks,
# parking a job of another width. It holds a dispatched job in one slot,
# starts it only on the partition in force for its array and at the width of
# its group, and runs one job at a time. A squash seen in a cycle keeps a job
# in the slot from starting from the next cycle on and aborts a running job.
# Every job leaves through the done port. A forward pass and walk ends within
# PASS_CYCLES (8) cycles. The only internal signal read is PENDING, the
# pending_o port of rds_reconf.
#
# One job (queue, sequence number) is chosen freely and held. The properties:
#   - the job is offered to a leader only when no leader holds a copy of it
#   - once started, it is offered again only after a squash has covered it
#   - after a squash covers it or it is parked, the next offer of its queue
#     that no squash covers is at or before it, so it is picked again
#   - PENDING stays set for at most PASS_CYCLES + DRAIN_SLACK (8 + 8) cycles
#
# Task bmc runs these from reset to depth 24 with the bit-level engine, which
# is bounded. Task cover reaches, within the same depth, a squash-back of the
# job while a leader holds it, a drain with a pass still running, and a
# partition change that takes effect. A new offer of a job after its
# squash-back needs a second descriptor fetch and lies beyond this depth, so
# the properties are checked up to the squash-back and not through the new
# pick. A drain with a pass running starts no earlier than cycle 18, so only
# its first six cycles fall within the depth.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . rds_defs.vh rds_reconf.v rds_qmgr_regs.v rds_qmgr_queue.v rds_qmgr_pick.v rds_qmgr.v rds_reconf_dispatch_prop.sv --top rds_reconf_dispatch_prop
prep -top rds_reconf_dispatch_prop
flatten
memory_map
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
rds_reconf_dispatch_prop.sv
