-f rtl/rds_tbeng.f
-f dv/models/models.f
dv/tb/tbeng/tbeng_tb_pkg.sv
dv/tb/tbeng/tb_tbeng.sv
