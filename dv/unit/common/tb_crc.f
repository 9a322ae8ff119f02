+incdir+rtl/common
rtl/common/ksc_crc_pkg.sv
rtl/common/ksc_crc32.sv
dv/unit/common/tb_ksc_crc.sv
