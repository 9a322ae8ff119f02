// Reconstruction decoder alone, for its unit testbench and its own synthesis
+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
