// Simulation models of the ASAP7 RAM macros
macros/fakeram7_64x256.sv
macros/fakeram7_128x64.sv
macros/fakeram7_256x256.sv
macros/fakeram7_256x32.sv
macros/fakeram7_2048x39.sv
