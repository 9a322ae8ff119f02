// Files shared by both builds
+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_crc_pkg.sv
rtl/common/ksc_rst_sync.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_crc32.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/common/ksc_lane_align.sv
