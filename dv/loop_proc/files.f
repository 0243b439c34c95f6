+incdir+dv/loop_proc
-y rtl/loop
rtl/loop/bz_loop_norm.sv
rtl/loop/bz_loop_cordic.sv
rtl/loop/bz_loop_div.sv
rtl/loop/bz_loop_fll.sv
rtl/loop/bz_loop_front.sv
rtl/loop/bz_loop_proc.sv
dv/loop_proc/tb_loop_proc.sv
dv/model/bz_loop_model.c
