// Simulation models of the PDK macros. Synthesis and layout take the macros from their libraries.
rtl/common/fakeram7_256x32.sv
rtl/common/fakeram_256x64.sv
rtl/common/fakeram_512x8.sv
rtl/common/fakeregfile_128x64.sv
