rtl/pkg/bz_pkg.sv
rtl/common/bz_fifo.sv
rtl/common/bz_ram_1r1w.sv
rtl/dma/bz_dma_pkg.sv
rtl/dma/bz_reported_index.sv
rtl/dma/bz_dma_regs.sv
rtl/dma/bz_dma_dump.sv
rtl/dma/bz_dma_burst.sv
rtl/dma/bz_dma_wdata.sv
rtl/dma/bz_dma.sv
rtl/meas/bz_meas_pkg.sv
rtl/meas/bz_meas_status.sv
rtl/meas/bz_meas_sync.sv
rtl/meas/bz_meas_regs.sv
rtl/meas/bz_meas.sv
-f dv/ram_models/files.f
dv/dma_smoke/tb_meas_smoke.sv
