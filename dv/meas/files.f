+incdir+dv/meas
rtl/dma/bz_reported_index.sv
rtl/meas/bz_meas_pkg.sv
rtl/meas/bz_meas_regs.sv
rtl/meas/bz_meas_status.sv
rtl/meas/bz_meas_sync.sv
rtl/meas/bz_meas.sv
dv/common/bz_tb_apb_master.sv
dv/meas/tb_meas.sv
