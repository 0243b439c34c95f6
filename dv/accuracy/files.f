+incdir+dv/accuracy
dv/common/bz_tb_axi_pkg.sv
dv/common/bz_tb_axi_mem.sv
dv/top/bz_tb_apb_driver.sv
dv/accuracy/tb_accuracy.sv
dv/model/bz_siggen.c
dv/model/bz_loop_model.c
dv/model/bz_dp_rx.c
