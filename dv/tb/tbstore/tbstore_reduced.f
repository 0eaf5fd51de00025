+define+RDS_TB_DEPTH_LOG2=9
-f dv/tb/tbstore/tbstore.f
