# Next job after a termination
#
# The sequencer, the merge, the maximum and Z-drop unit and the feeder's job
# slots of the group led by array 0 in the 4x64 partition, from reset, with
# two queues and a traceback store of 16 anti-diagonals (RDS_NUM_QUEUES,
# RDS_QUEUE_W and RDS_TB_DEPTH_LOG2 below). The array is reduced to its
# pipeline stages with free cell values (see the harness).
#
# Environment: residues are always waiting, the traceback store never holds
# a job or a write, the writer takes every completion at once, dispatch
# traps are left out and the partition stays 4x64. Jobs, squashes, stream
# events and cell values are free, and job lengths lie within the
# specification's limits.
#
# One anti-diagonal of a job that has not yet ended is watched, chosen freely
# among those whose direction bytes leave while the next job waits in a slot.
# If the job ends there (last anti-diagonal, Z-drop, trap or abort), the
# direction bytes of the next job's anti-diagonal 0 leave within 21 cycles,
# unless a squash cuts that job from its slot or aborts it after the end. The
# summary of the watched anti-diagonal is committed 11 cycles after its bytes
# leave, so a job that has not ended 12 cycles after them went on past it and
# the watch ends.
#
# Task proof shows this for every cycle from reset by k-induction at depth
# 10. Invariants on the commands and summaries in flight, the commit point,
# the termination reports, the sequencer, the feeder slots and the watch
# itself (RDS_DRAIN_BOUND_PROOF in the harness) make it inductive, and each
# is proved with it.
# Task bmc checks the property alone to depth 40. It runs bmc3 on CaDiCaL,
# which took about 60% of the CPU time of the default SAT solver. Task cover
# reaches an end on each reason, an abort, and a next anti-diagonal 0 exactly
# 21 cycles after the end. Its model is not unrolled into the solver, which
# saves about 40% of the CPU time on yices.

[tasks]
bmc
cover
proof

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 34
proof: mode prove
proof: depth 10

[engines]
bmc: abc bmc3 -c
cover: smtbmc --nounroll yices
proof: smtbmc yices

[script]
bmc: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -D RDS_TB_DEPTH_LOG2=4 -I . rds_defs.vh rds_core_defs.vh rds_fifo.v rds_feeder_verdicts.v rds_feeder_slots.v rds_seq.v rds_max4.v rds_merge.v rds_maxz.v rds_drain_bound_prop.sv --top rds_drain_bound_prop
cover: read_slang -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -D RDS_TB_DEPTH_LOG2=4 -I . rds_defs.vh rds_core_defs.vh rds_fifo.v rds_feeder_verdicts.v rds_feeder_slots.v rds_seq.v rds_max4.v rds_merge.v rds_maxz.v rds_drain_bound_prop.sv --top rds_drain_bound_prop
proof: read_slang -D RDS_DRAIN_BOUND_PROOF -D RDS_NUM_QUEUES=2 -D RDS_QUEUE_W=1 -D RDS_TB_DEPTH_LOG2=4 -I . rds_defs.vh rds_core_defs.vh rds_fifo.v rds_feeder_verdicts.v rds_feeder_slots.v rds_seq.v rds_max4.v rds_merge.v rds_maxz.v rds_drain_bound_prop.sv --top rds_drain_bound_prop
prep -top rds_drain_bound_prop
flatten
memory_map
opt_clean
select -set cone t:$assert t:$assume %u t:$cover %u t:$check %u %ci*
delete @cone %n
opt_clean
techmap
async2sync
formalff -clk2ff -ff2anyinit
setundef -anyseq
select -set cone t:$assert t:$assume %u t:$cover %u %ci*
delete @cone %n
opt -fast

[files]
../../rtl/rds_defs.vh
../../rtl/rds_core_defs.vh
../../rtl/rds_fifo.v
../../rtl/rds_feeder_verdicts.v
../../rtl/rds_feeder_slots.v
../../rtl/rds_seq.v
../../rtl/rds_max4.v
../../rtl/rds_merge.v
../../rtl/rds_maxz.v
rds_drain_bound_prop.sv
