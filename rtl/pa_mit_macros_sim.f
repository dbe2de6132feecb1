// Simulation models of the ASAP7 macros that the mitigation front end uses
rtl/macros/fakeregfile_32x46.sv
