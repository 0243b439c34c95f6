[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bz_pkg.sv bz_si_block_form.sv block_count_formal.sv --top block_count_formal
prep -top block_count_formal

[files]
../../rtl/pkg/bz_pkg.sv
../../rtl/sample_in/bz_si_block_form.sv
block_count_formal.sv
