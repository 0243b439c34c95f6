dv/chan_sched/tb_chan_sched.sv
