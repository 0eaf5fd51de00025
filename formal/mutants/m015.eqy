# Mutant m015 equivalence

# The mutant reads bank copy A of the staging matrix in every cycle. Its read
# data can then differ from the original's in any cycle but the first of a
# register read response, which is the only cycle in which the register slave
# takes it. The proof therefore runs on the slave and the profile unit joined
# as in the block (m015_pair.v). The bank A read registers, the read
# handshake between the two blocks and the read source and response state are
# left unmatched, so that their partitions merge and PDR proves the merged one
# over the states reachable from reset. The staging memories are mapped to
# registers, so that both sides read the same matched words, and the slave's
# accept stays with its users. The row stores are black boxes on both sides.

[gold]
read_verilog -lib gold/models/fakeregfile_32x46.v gold/models/fakeregfile_64x64.v gold/models/fakeregfile_128x64.v gold/models/fakeram7_256x256.v gold/models/fakeram7_2048x39.v
read_verilog -I gold gold/rds_ram_1r1w.v gold/rds_profile.v gold/rds_qmgr_regs.v gold/m015_pair.v
prep -top m015_pair
memory_map
flatten

[gate]
read_verilog -lib gate/models/fakeregfile_32x46.v gate/models/fakeregfile_64x64.v gate/models/fakeregfile_128x64.v gate/models/fakeram7_256x256.v gate/models/fakeram7_2048x39.v
read_verilog -I gate gate/rds_ram_1r1w.v gate/rds_profile.v gate/rds_qmgr_regs.v gate/m015_pair.v
prep -top m015_pair
memory_map
flatten

[match m015_pair]
gold-nomatch u_profile.read_a_en
gate-nomatch u_profile.read_a_en
gold-nomatch u_profile.g_bank*.u_stage_a.re
gate-nomatch u_profile.g_bank*.u_stage_a.re
gold-nomatch u_profile.g_bank*.u_stage_a.g_flops.rdata_reg
gate-nomatch u_profile.g_bank*.u_stage_a.g_flops.rdata_reg
gold-nomatch u_profile.g_bank*.u_stage_a.rdata
gate-nomatch u_profile.g_bank*.u_stage_a.rdata
gold-nomatch u_profile.bank_a_rdata
gate-nomatch u_profile.bank_a_rdata
gold-nomatch u_profile.read_word*
gate-nomatch u_profile.read_word*
gold-nomatch u_profile.rdata
gate-nomatch u_profile.rdata
gold-nomatch u_profile.cfg_rdata_o
gate-nomatch u_profile.cfg_rdata_o
gold-nomatch u_regs.cfg_rdata_i
gate-nomatch u_regs.cfg_rdata_i
gold-nomatch cfg_rdata
gate-nomatch cfg_rdata
gold-nomatch u_profile.read_src_*
gate-nomatch u_profile.read_src_*
gold-nomatch u_profile.read_bank_*
gate-nomatch u_profile.read_bank_*
gold-nomatch u_regs.profile_read_reg
gate-nomatch u_regs.profile_read_reg
gold-nomatch cfg_rd_*
gate-nomatch cfg_rd_*
gold-nomatch u_regs.cfg_rd_*
gate-nomatch u_regs.cfg_rd_*
gold-nomatch u_profile.cfg_rd_*
gate-nomatch u_profile.cfg_rd_*
gold-nomatch u_regs.read_*
gate-nomatch u_regs.read_*
gold-nomatch u_profile.rd_matrix
gate-nomatch u_profile.rd_matrix
gold-nomatch u_profile.rd_gaps
gate-nomatch u_profile.rd_gaps
gold-nomatch u_profile.rd_publish
gate-nomatch u_profile.rd_publish
gold-nomatch u_profile.rd_status*
gate-nomatch u_profile.rd_status*

[partition m015_pair]
sticky s_axil_arready
sticky u_regs.s_axil_arready

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
