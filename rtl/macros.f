// Simulation models of the ASAP7 macros, for runs with KSC_ASAP7_MACROS defined
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
