[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bz_pkg.sv bz_ram_1r1w.sv bz_update_table.sv update_table_formal.sv --top update_table_formal
prep -top update_table_formal

[files]
../../rtl/pkg/bz_pkg.sv
../../rtl/common/bz_ram_1r1w.sv
../../rtl/chan_sched/bz_update_table.sv
update_table_formal.sv
