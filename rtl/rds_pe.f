+incdir+rtl
rtl/rds_pe.v
