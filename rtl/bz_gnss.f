rtl/pkg/bz_pkg.sv
rtl/common/bz_sync.sv
rtl/common/bz_rst_sync.sv
rtl/common/bz_pulse_sync.sv
rtl/common/bz_fifo.sv
rtl/common/bz_ram_sp.sv
rtl/common/bz_ram_1r1w.sv
rtl/common/bz_async_fifo_clear.sv
rtl/common/bz_async_fifo.sv
rtl/sample_in/bz_si_write.sv
rtl/sample_in/bz_si_agc.sv
rtl/sample_in/bz_si_dc.sv
rtl/sample_in/bz_si_blank.sv
rtl/sample_in/bz_si_block_form.sv
rtl/sample_in/bz_sample_in.sv
rtl/block_buf/bz_block_buf.sv
rtl/host/bz_host_irq.sv
rtl/host/bz_host_regs.sv
rtl/host/bz_host.sv
rtl/top/bz_gnss_top.sv
