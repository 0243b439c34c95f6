// Full-size build of the top-level acquisition bench, run outside CI
`define TOP_ACQ_FULL
`include "tb_top_acq.sv"
