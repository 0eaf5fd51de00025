dv/models/rds_sim_sram.v
dv/models/rds_sim_regfile.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_2048x39.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
