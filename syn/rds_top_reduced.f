+define+RDS_TB_DEPTH_LOG2=9
+incdir+rtl
rtl/rds_ram_sp.v
rtl/rds_ram_1r1w.v
rtl/rds_fifo.v
rtl/rds_pe.v
rtl/rds_max4.v
rtl/rds_array.v
rtl/rds_tbstore.v
rtl/rds_tile.v
rtl/rds_seq.v
rtl/rds_merge.v
rtl/rds_chain.v
rtl/rds_maxz.v
rtl/rds_core.v
rtl/rds_rdma.v
rtl/rds_feeder_stream.v
rtl/rds_feeder_residues.v
rtl/rds_feeder_verdicts.v
rtl/rds_feeder_slots.v
rtl/rds_feeder_screen_reads.v
rtl/rds_prefilter_rows.v
rtl/rds_prefilter_runs.v
rtl/rds_prefilter_landing.v
rtl/rds_prefilter.v
rtl/rds_feeder_screen.v
rtl/rds_feeder_dispatch.v
rtl/rds_feeder.v
rtl/rds_profile.v
rtl/rds_tballoc.v
rtl/rds_tbwalk.v
rtl/rds_tbpack.v
rtl/rds_tbeng.v
rtl/rds_tb.v
rtl/rds_qmgr_regs.v
rtl/rds_qmgr_queue.v
rtl/rds_qmgr_pick.v
rtl/rds_qmgr_marks.v
rtl/rds_reconf.v
rtl/rds_qmgr.v
rtl/rds_trap.v
rtl/rds_wrback_cpl.v
rtl/rds_wrback.v
rtl/rds_top.v
