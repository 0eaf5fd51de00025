# No write past a trap point
#
# rds_wrback at full size (four engines, 16 queues, 16-bit sequence numbers,
# eight writes in flight) with every input free: headers, beats, completions,
# squashes, CPL_PROD, the ready signals and B responses come in any cycle
# with any value, except for three handshake rules:
#   - a completion keeps its queue and sequence number until it is taken
#   - a B response answers a write whose address was taken
#   - after an error response to a record write, the engine that issued it
#     offers no header of that job from the second cycle on, until the job's
#     completion has left it
# One job and one engine are chosen freely and held. The properties are:
#   - no header of the job is taken once its squash has been seen
#   - no header of the job from its engine is taken from an error response
#     to one of its writes until its completion leaves
#   - no completion of the job is taken for a record once its squash, or a
#     failed completion record of its queue at or before it, has been seen
#   - each completion record loaded on the address channel belongs to the
#     completion last taken for a record, and is loaded once
#   - no completion record is loaded once a squash or a failed record that
#     covers its job has been seen since its take
#   - such a record is dropped instead, only then, and in the next cycle its
#     job leaves through the done port as a squashed job with its set released
# The writer judges headers and completions a cycle ahead, so "seen" means
# shown in the previous cycle. A squash range starts one past the trapped
# job, so the trap record of the trapping job is never inside it.
#
# Task prove is k-induction at depth 1, which is unbounded. Invariants on the
# writer's list of issued writes and on the record path make it inductive.
# Task cover reaches every case that the properties guard. It runs on yices,
# which reaches all of them in under a tenth of the CPU time of bitwuzla.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 13

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I . rds_defs.vh rds_wrback_cpl.v rds_wrback.v rds_trap_point_prop.sv --top rds_wrback
prep -top rds_wrback
flatten
memory_map
opt_clean
# Map to gates, so that only the flop bits in the cone of the properties stay.
# Out-of-range selects map to x bits, which become free values.
techmap
async2sync
formalff -clk2ff -ff2anyinit
setundef -anyseq
select -set cone t:$assert t:$assume %u t:$cover %u %ci*
delete @cone %n
opt_clean

[files]
../../rtl/rds_defs.vh
../../rtl/rds_wrback_cpl.v
../../rtl/rds_wrback.v
rds_trap_point_prop.sv
