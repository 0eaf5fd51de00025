-f rtl/rds_core.f
-f dv/models/models.f
+incdir+rtl
dv/checkers/rds_part_pkg.sv
dv/checkers/rds_lane_pkg.sv
dv/checkers/rds_pe_chk.sv
dv/checkers/rds_array_chk.sv
dv/checkers/rds_seq_chk.sv
dv/checkers/rds_chain_chk.sv
dv/checkers/rds_maxz_chk.sv
dv/model/rds_ref_pkg.sv
dv/tb/core/core_tb_pkg.sv
dv/tb/core/tb_core.sv
