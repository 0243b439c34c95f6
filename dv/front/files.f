dv/front/tb_front.sv
dv/model/bz_front_model.c
