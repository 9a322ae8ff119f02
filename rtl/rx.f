// Receive build, top ksc_rx_top
-f rtl/common.f
