# Mutant m003 equivalence

# The mutant's pipeline valids differ from the original's for up to five cycles
# after reset, so they, the ok bits and the front pointers are left unmatched
# and the partitions that use them are merged. PDR then proves the merged
# partition over every reachable state, which a register-by-register check
# cannot.

[gold]
read_verilog -I gold gold/rds_maxz.v
prep -top rds_maxz

[gate]
read_verilog -I gate gate/rds_maxz.v
prep -top rds_maxz

[match rds_maxz]
gold-nomatch s?_valid_reg
gate-nomatch s?_valid_reg
gold-nomatch s?_ok_reg
gate-nomatch s?_ok_reg
gold-nomatch s2_ok_next
gate-nomatch s2_ok_next
gold-nomatch front_*
gate-nomatch front_*
gold-nomatch write_ptr_reg
gate-nomatch write_ptr_reg

# Slot memories cut their address nets, so keep those with their users
[partition rds_maxz]
sticky write_slot
sticky front_take_slot
sticky front_job_slot

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
