dv/window_handoff/tb_window_handoff.sv
