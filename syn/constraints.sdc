# Timing constraints for both builds, in the units of the ASAP7 libraries (ps, fF)

set clk_period 2780
set clk_port [get_ports clk_i]
set reset_port [get_ports rst_ni]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

create_clock -name clk_i -period $clk_period $clk_port

# Port budgets
# The PHY, the readout chain, the decoders and the APB requester sit on the
# same word clock. They launch late and capture early, so a quarter of the
# period goes to the outside world at the slow end and a twentieth at the fast end.
set_input_delay -clock clk_i -max [expr {0.25 * $clk_period}] $data_inputs
set_input_delay -clock clk_i -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk_i -max [expr {0.25 * $clk_period}] [all_outputs]
set_output_delay -clock clk_i -min [expr {-0.05 * $clk_period}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset
# The reset input is asserted asynchronously and released through the
# synchronizer, so no path from the port is timed.
set_false_path -from $reset_port

# The synchronized reset reaches every flop on one net that is buffered only
# during placement. Until then its recovery and removal checks are meaningless,
# so only data pins are timed here. The layout takes this exception out again
# before clock tree synthesis.
set_false_path -to [all_registers -async_pins]
