[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS bz_pkg.sv bz_dma_pkg.sv bz_fifo.sv bz_dma_burst.sv dma_formal.sv --top dma_formal
prep -top dma_formal

[files]
../../rtl/pkg/bz_pkg.sv
../../rtl/dma/bz_dma_pkg.sv
../../rtl/common/bz_fifo.sv
../../rtl/dma/bz_dma_burst.sv
dma_formal.sv
