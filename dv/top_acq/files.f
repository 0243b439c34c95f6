+incdir+dv/top_acq
+incdir+dv/acq
dv/common/bz_tb_axi_pkg.sv
dv/common/bz_tb_axi_mem.sv
dv/track/bz_tb_track_apb.sv
dv/top_acq/tb_top_acq.sv
dv/model/bz_acq_model.c
dv/model/bz_siggen.c
dv/model/bz_track_model.c
dv/model/bz_loop_model.c
