+incdir+rtl
rtl/rds_ram_1r1w.v
rtl/rds_fifo.v
rtl/rds_feeder_stream.v
rtl/rds_feeder_residues.v
rtl/rds_feeder_slots.v
rtl/rds_feeder_dispatch.v
rtl/rds_feeder_screen_reads.v
rtl/rds_feeder.v
