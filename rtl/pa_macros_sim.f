// Simulation models of the ASAP7 macros that the RAM wrappers use
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeregfile_32x46.sv
