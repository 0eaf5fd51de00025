-f rtl/rds_prefilter.f
-f dv/models/models.f
+incdir+dv/checkers
dv/checkers/rds_prefilter_chk.sv
dv/model/rds_ref_pkg.sv
dv/tb/prefilter/tb_prefilter.sv
