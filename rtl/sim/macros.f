rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
