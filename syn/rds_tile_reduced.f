+define+RDS_TB_DEPTH_LOG2=9
+incdir+rtl
rtl/rds_ram_sp.v
rtl/rds_pe.v
rtl/rds_max4.v
rtl/rds_array.v
rtl/rds_tbstore.v
rtl/rds_tile.v
