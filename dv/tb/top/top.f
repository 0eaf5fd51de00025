-f rtl/rds_top.f
-f dv/models/models.f
+incdir+dv/checkers
dv/checkers/rds_part_pkg.sv
dv/checkers/rds_lane_pkg.sv
dv/checkers/rds_pe_chk.sv
dv/checkers/rds_array_chk.sv
dv/checkers/rds_seq_chk.sv
dv/checkers/rds_chain_chk.sv
dv/checkers/rds_maxz_chk.sv
dv/checkers/rds_feeder_chk.sv
dv/checkers/rds_feeder_slots_chk.sv
dv/checkers/rds_feeder_residues_chk.sv
dv/checkers/rds_prefilter_chk.sv
dv/checkers/rds_fifo_chk.sv
dv/checkers/rds_profile_chk.sv
dv/checkers/rds_rdma_chk.sv
dv/checkers/rds_qmgr_chk.sv
dv/checkers/rds_qmgr_dispatch_chk.sv
dv/checkers/rds_qmgr_pick_chk.sv
dv/checkers/rds_trap_chk.sv
dv/checkers/rds_reconf_chk.sv
dv/checkers/rds_wrback_chk.sv
dv/checkers/rds_tbstore_chk.sv
dv/checkers/rds_tballoc_chk.sv
dv/checkers/rds_tbeng_chk.sv
dv/checkers/rds_tbwalk_chk.sv
dv/checkers/rds_tbpack_chk.sv
-f dv/tb/top/tb_top.f
