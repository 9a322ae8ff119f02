-f rtl/rx.f
rtl/tx/ksc_tx_regs.sv
dv/unit/control/regs_header_dpi.c
dv/unit/control/tb_regs_header.sv
