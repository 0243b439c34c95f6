+incdir+dv/meas
dv/common/bz_tb_apb_master.sv
dv/meas/tb_meas.sv
