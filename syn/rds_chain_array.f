+incdir+rtl
rtl/rds_pe.v
rtl/rds_max4.v
rtl/rds_array.v
rtl/rds_seq.v
rtl/rds_merge.v
rtl/rds_chain.v
syn/rds_chain_array.v
