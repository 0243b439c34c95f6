dv/block_buf/tb_block_buf.sv
