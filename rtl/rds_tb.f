+incdir+rtl
rtl/rds_ram_1r1w.v
rtl/rds_tballoc.v
rtl/rds_tbwalk.v
rtl/rds_tbpack.v
rtl/rds_tbeng.v
rtl/rds_tb.v
