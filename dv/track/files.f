+incdir+dv/track
dv/track/bz_tb_track_apb.sv
dv/track/tb_track.sv
dv/model/bz_track_model.c
dv/model/bz_loop_model.c
dv/model/bz_siggen.c
