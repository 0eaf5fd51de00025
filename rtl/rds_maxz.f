+incdir+rtl
rtl/rds_maxz.v
