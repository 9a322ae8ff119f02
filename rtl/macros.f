// Simulation model of the ASAP7 macro, for runs with KSC_ASAP7_MACROS defined
rtl/common/macros/fakeregfile_64x64.sv
