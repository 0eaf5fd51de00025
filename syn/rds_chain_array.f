+incdir+rtl
rtl/rds_ram_sp.v
rtl/rds_ram_1r1w.v
rtl/rds_pe.v
rtl/rds_max4.v
rtl/rds_array.v
rtl/rds_seq.v
rtl/rds_merge.v
rtl/rds_chain.v
rtl/rds_tbstore.v
rtl/rds_tile.v
rtl/rds_tballoc.v
rtl/rds_tbwalk.v
rtl/rds_tbpack.v
rtl/rds_tbeng.v
syn/rds_chain_array.v
