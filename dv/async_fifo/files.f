+define+BZ_SYNC_JITTER
dv/async_fifo/tb_async_fifo_env.sv
dv/async_fifo/tb_async_fifo.sv
