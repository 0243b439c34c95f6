+incdir+dv/acq
dv/common/bz_tb_apb_master.sv
dv/acq/tb_acq.sv
dv/model/bz_acq_model.c
