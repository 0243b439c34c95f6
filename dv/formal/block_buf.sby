[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bz_pkg.sv bz_ram_1r1w.sv bz_block_buf.sv block_buf_formal.sv --top block_buf_formal
prep -top block_buf_formal

[files]
../../rtl/pkg/bz_pkg.sv
../../rtl/common/bz_ram_1r1w.sv
../../rtl/block_buf/bz_block_buf.sv
block_buf_formal.sv
