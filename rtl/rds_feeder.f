+incdir+rtl
rtl/rds_ram_1r1w.v
rtl/rds_fifo.v
rtl/rds_feeder_stream.v
rtl/rds_feeder_residues.v
rtl/rds_feeder_verdicts.v
rtl/rds_feeder_slots.v
rtl/rds_feeder_dispatch.v
rtl/rds_feeder_screen_reads.v
rtl/rds_prefilter_rows.v
rtl/rds_prefilter_runs.v
rtl/rds_prefilter_landing.v
rtl/rds_prefilter.v
rtl/rds_feeder_screen.v
rtl/rds_feeder.v
