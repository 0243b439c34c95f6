+incdir+dv/loop_proc
dv/loop_proc/tb_loop_proc.sv
dv/model/bz_loop_model.c
