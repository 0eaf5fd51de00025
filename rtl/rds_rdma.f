+incdir+rtl
rtl/rds_ram_1r1w.v
rtl/rds_rdma.v
