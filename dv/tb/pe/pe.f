+incdir+rtl
rtl/rds_pe.v
dv/checkers/rds_pe_chk.sv
dv/tb/pe/tb_pe.sv
