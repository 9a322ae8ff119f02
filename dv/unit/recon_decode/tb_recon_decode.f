-f dv/unit/recon_decode/recon_decode.f
dv/tb/tb_ksc_common_pkg.sv
dv/unit/recon_decode/tb_ksc_rx_recon_decode.sv
