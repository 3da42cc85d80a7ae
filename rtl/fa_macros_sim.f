// Simulation models of the ASAP7 memory macros
macros/fakeram7_256x256.sv
macros/fakeram7_2048x39.sv
macros/fakeram7_64x256.sv
macros/fakeregfile_128x64.sv
