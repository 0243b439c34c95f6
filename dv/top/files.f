+incdir+dv/top
dv/common/bz_tb_axi_pkg.sv
dv/common/bz_tb_axi_mem.sv
dv/top/bz_tb_apb_driver.sv
dv/top/bz_tb_axi_responder.sv
dv/top/bz_tb_epoch_check.sv
dv/top/tb_top.sv
dv/model/bz_front_model.c
dv/top/regs_check.c
