+define+RDS_TB_DEPTH_LOG2=9
-f dv/tb/top/top.f
