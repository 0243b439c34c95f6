+incdir+dv/dma
rtl/dma/bz_dma_pkg.sv
rtl/dma/bz_reported_index.sv
rtl/dma/bz_dma_regs.sv
rtl/dma/bz_dma_dump.sv
rtl/dma/bz_dma_burst.sv
rtl/dma/bz_dma_wdata.sv
rtl/dma/bz_dma.sv
dv/common/bz_tb_axi_pkg.sv
dv/common/bz_tb_axi_mem.sv
dv/common/bz_tb_apb_master.sv
dv/dma/tb_dma.sv
