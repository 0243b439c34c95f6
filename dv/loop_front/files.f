dv/loop_front/tb_loop_front.sv
