dv/code_port/tb_code_port_env.sv
dv/code_port/tb_code_port.sv
