+define+RDS_GATE_LEVEL
+incdir+rtl
-f dv/models/models.f
-f dv/tb/top/tb_top.f
