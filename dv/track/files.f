+incdir+dv/track
dv/common/bz_tb_axi_pkg.sv
dv/common/bz_tb_axi_mem.sv
dv/track/bz_tb_track_apb.sv
dv/track/tb_track.sv
dv/model/bz_track_model.c
dv/model/bz_loop_model.c
dv/model/bz_siggen.c
dv/model/bz_sync_model.c
