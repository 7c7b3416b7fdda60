// Simulation models of the ASAP7 RAM macros
macros/fakeram_64x20.sv
macros/fakeram7_64x21.sv
macros/fakeram_64x22.sv
macros/fakeram7_64x25.sv
macros/fakeram7_64x28.sv
macros/fakeram7_64x256.sv
macros/fakeram_32x46.sv
macros/fakeram7_128x64.sv
macros/fakeram7_256x32.sv
macros/fakeram7_256x34.sv
macros/fakeram_256x64.sv
macros/fakeram_256x128.sv
macros/fakeram7_256x256.sv
macros/fakeram_512x8.sv
macros/fakeram7_2048x39.sv
macros/fakeregfile_32x46.sv
macros/fakeregfile_64x64.sv
macros/fakeregfile_128x64.sv
