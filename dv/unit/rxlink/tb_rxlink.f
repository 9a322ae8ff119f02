+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_crc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_lane_align.sv
rtl/rx/ksc_rx_lane.sv
rtl/rx/ksc_rx_segment_candidate.sv
rtl/rx/ksc_rx_segment_parse.sv
rtl/rx/ksc_rx_segment_window.sv
rtl/rx/ksc_rx_segbuf.sv
rtl/rx/ksc_rx_segment.sv
rtl/rx/ksc_rx_return_tx.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/rxlink/tb_rxlink.sv
