+incdir+rtl
rtl/rds_prefilter_rows.v
rtl/rds_prefilter_runs.v
rtl/rds_prefilter_landing.v
rtl/rds_prefilter.v
