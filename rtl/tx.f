// Transmit build, top ksc_tx_top
-f rtl/common.f
