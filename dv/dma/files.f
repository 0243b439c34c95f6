+incdir+dv/dma
dv/common/bz_tb_axi_pkg.sv
dv/common/bz_tb_axi_mem.sv
dv/common/bz_tb_apb_master.sv
dv/dma/tb_dma.sv
