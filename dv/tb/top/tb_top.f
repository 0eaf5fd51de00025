+incdir+rtl
+incdir+dv/tb/top
dv/tb/top/tb_axil_if.sv
dv/tb/top/top_tb_pkg.sv
dv/tb/top/tb_axi_mem.sv
dv/tb/top/tb_top.sv
