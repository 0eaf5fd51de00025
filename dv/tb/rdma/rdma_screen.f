+incdir+rtl
-f dv/models/models.f
rtl/rds_ram_1r1w.v
rtl/rds_rdma.v
dv/checkers/rds_rdma_chk.sv
dv/tb/rdma/tb_rdma.sv
dv/tb/rdma/tb_rdma_screen.sv
