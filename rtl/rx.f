// Receive build, top ksc_rx_top
-f rtl/common.f
rtl/rx/ksc_rx_control_pkg.sv
rtl/rx/ksc_rx_release_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_forward.sv
rtl/rx/ksc_rx_map.sv
rtl/rx/ksc_rx_counters.sv
rtl/rx/ksc_rx_control.sv
rtl/rx/ksc_rx_lane.sv
rtl/rx/ksc_rx_segment_candidate.sv
rtl/rx/ksc_rx_segment_parse.sv
rtl/rx/ksc_rx_segment_window.sv
rtl/rx/ksc_rx_segbuf.sv
rtl/rx/ksc_rx_segment.sv
rtl/rx/ksc_rx_return_tx.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
rtl/rx/ksc_rx_recon_pack.sv
rtl/rx/ksc_rx_recon_ref.sv
rtl/rx/ksc_rx_recon_pair.sv
rtl/rx/ksc_rx_recon_feed.sv
rtl/rx/ksc_rx_recon_bitmap.sv
rtl/rx/ksc_rx_recon.sv
rtl/rx/ksc_rx_voq.sv
rtl/rx/ksc_rx_xbar.sv
rtl/rx/ksc_rx_release_table.sv
rtl/rx/ksc_rx_release_free.sv
rtl/rx/ksc_rx_release_sched.sv
rtl/rx/ksc_rx_release_port.sv
rtl/rx/ksc_rx_release.sv
rtl/rx/ksc_rx_top.sv
