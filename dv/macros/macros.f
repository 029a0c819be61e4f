dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_128x64.sv
