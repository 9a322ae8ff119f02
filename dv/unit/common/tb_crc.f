+incdir+rtl/common
rtl/common/ksc_crc_pkg.sv
rtl/common/ksc_crc32.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/common/tb_ksc_crc.sv
