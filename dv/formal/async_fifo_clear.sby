[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS bz_cdc_sync_jitter.sv bz_async_fifo_clear.sv bz_async_fifo.sv async_fifo_clear_formal.sv --top async_fifo_clear_formal
setundef -undriven -anyseq
prep -top async_fifo_clear_formal

[files]
bz_cdc_sync_jitter.sv
../../rtl/common/bz_async_fifo_clear.sv
../../rtl/common/bz_async_fifo.sv
async_fifo_clear_formal.sv
