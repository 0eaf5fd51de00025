+incdir+rtl
-f dv/models/models.f
rtl/rds_ram_sp.v
rtl/rds_tbstore.v
rtl/rds_tballoc.v
dv/checkers/rds_tbstore_chk.sv
dv/checkers/rds_tballoc_chk.sv
dv/tb/tbstore/tb_tbstore.sv
