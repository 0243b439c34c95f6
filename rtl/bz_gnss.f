rtl/pkg/bz_pkg.sv
rtl/common/bz_cdc_sync.sv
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
rtl/chan_sched/bz_sched_pkg.sv
rtl/chan_sched/bz_sched_seq.sv
rtl/chan_sched/bz_sched_cmd.sv
rtl/chan_sched/bz_cmd_loader.sv
rtl/chan_sched/bz_update_table.sv
rtl/chan_sched/bz_ctx_store.sv
rtl/chan_sched/bz_chan_sched.sv
rtl/replica/bz_rep_carrier_nco.sv
rtl/replica/bz_rep_code_nco.sv
rtl/replica/bz_rep_code_ram.sv
rtl/replica/bz_rep_lfsr.sv
rtl/replica/bz_rep_code_window.sv
rtl/replica/bz_rep_noise.sv
rtl/replica/bz_rep_taps.sv
rtl/replica/bz_replica.sv
rtl/corr_slice/bz_corr_samples.sv
rtl/corr_slice/bz_corr_wipe.sv
rtl/corr_slice/bz_corr_taps.sv
rtl/corr_slice/bz_corr_split.sv
rtl/corr_slice/bz_corr_capture.sv
rtl/corr_slice/bz_corr_record.sv
rtl/corr_slice/bz_corr_slice.sv
rtl/integ/bz_integ_pkg.sv
rtl/integ/bz_integ_queue.sv
rtl/integ/bz_integ_chan.sv
rtl/integ/bz_integ_wipe.sv
rtl/integ/bz_integ_acc.sv
rtl/integ/bz_integ_pattern.sv
rtl/integ/bz_integ_power.sv
rtl/integ/bz_integ_dump.sv
rtl/integ/bz_integ.sv
rtl/loop/bz_loop_add.sv
rtl/loop/bz_loop_mul.sv
rtl/loop/bz_loop_norm.sv
rtl/loop/bz_loop_cordic.sv
rtl/loop/bz_loop_div.sv
rtl/loop/bz_loop_front_mac.sv
rtl/loop/bz_loop_fll.sv
rtl/loop/bz_loop_front.sv
rtl/loop/bz_loop_filter.sv
rtl/loop/bz_loop_power.sv
rtl/loop/bz_loop_lock.sv
rtl/loop/bz_loop_regs.sv
rtl/loop/bz_loop_proc.sv
rtl/sync/bz_sync_pkg.sv
rtl/sync/bz_sync_match.sv
rtl/sync/bz_sync_bit.sv
rtl/sync/bz_sync_pattern.sv
rtl/sync/bz_sync_symbol.sv
rtl/sync/bz_sync_prepare.sv
rtl/sync/bz_sync_step.sv
rtl/sync/bz_sync_regs.sv
rtl/sync/bz_sync.sv
rtl/sync/bz_sync_inject.sv
rtl/acq/bz_acq_pkg.sv
rtl/acq/bz_acq_fft_xbar.sv
rtl/acq/bz_acq_fft_twiddle.sv
rtl/acq/bz_acq_fft_cmul.sv
rtl/acq/bz_acq_fft_bfly.sv
rtl/acq/bz_acq_fft.sv
rtl/acq/bz_acq_mul_seq.sv
rtl/acq/bz_acq_div_seq.sv
rtl/acq/bz_acq_capture.sv
rtl/acq/bz_acq_code.sv
rtl/acq/bz_acq_search.sv
rtl/acq/bz_acq_peak_list.sv
rtl/acq/bz_acq_peak.sv
rtl/acq/bz_acq_lfsr_jump.sv
rtl/acq/bz_acq_handoff.sv
rtl/acq/bz_acq.sv
rtl/acq/bz_acq_code_port.sv
rtl/dma/bz_dma_pkg.sv
rtl/dma/bz_reported_index.sv
rtl/dma/bz_dma_regs.sv
rtl/dma/bz_dma_dump.sv
rtl/dma/bz_dma_symbol.sv
rtl/dma/bz_dma_burst.sv
rtl/dma/bz_dma_wdata.sv
rtl/dma/bz_dma.sv
rtl/meas/bz_meas_pkg.sv
rtl/meas/bz_meas_status.sv
rtl/meas/bz_meas_sync.sv
rtl/meas/bz_meas_regs.sv
rtl/meas/bz_meas.sv
rtl/host/bz_host_irq.sv
rtl/host/bz_host_regs.sv
rtl/host/bz_host_sched.sv
rtl/host/bz_host_handoff.sv
rtl/host/bz_host_chan.sv
rtl/host/bz_host.sv
rtl/top/bz_gnss_top.sv
