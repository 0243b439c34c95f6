dv/ram/tb_ram_env.sv
dv/ram/tb_ram.sv
