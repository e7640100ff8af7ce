// Simulation models of the PDK's RAM macros, hidden from synthesis, which
// takes the macros from their Liberty files
rtl/macros/nd_model_regfile.sv
rtl/macros/nd_model_sram.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x21.sv
