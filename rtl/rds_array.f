+incdir+rtl
rtl/rds_pe.v
rtl/rds_max4.v
rtl/rds_array.v
