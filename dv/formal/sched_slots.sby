[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL_SLOTS bz_pkg.sv bz_fifo.sv bz_sched_seq.sv sched_formal.sv --top sched_formal
prep -top sched_formal

[files]
../../rtl/pkg/bz_pkg.sv
../../rtl/common/bz_fifo.sv
../../rtl/chan_sched/bz_sched_seq.sv
sched_formal.sv
