dv/ram_models/fakeram7_256x32.sv
dv/ram_models/fakeram7_2048x39.sv
dv/ram_models/fakeregfile_64x64.sv
dv/ram_models/fakeregfile_128x64.sv
