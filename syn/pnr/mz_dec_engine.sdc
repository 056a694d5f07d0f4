# CLOCK
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The SoC clocks the neighbouring units from a tree balanced with the block's own, so the ports are
# timed against the clock as it arrives at a register of the block, at each corner. A virtual clock
# with one source latency cannot follow the tree, which is about 490 ps long at WC and far shorter
# at BC. Set to the WC figure, it had every output padded for hold at BC. Timed against the clock
# at the port instead, the minimum input delay had layout add some 27,000 hold buffers.
set reference_pin [get_pins {u_dct.abort_in_q*/CLK}]
if {[llength $reference_pin] != 1} {
  error "the reference register of the port delays is not in the netlist"
}

# Each side of the block boundary keeps 30% of the period, as in synthesis. The minimum delays stand
# for the clock-to-output time of a fast-corner flop outside, and set the hold checks at the ports.
set input_max [expr {0.3 * $clock_period}]
set input_min 20
set output_max [expr {0.3 * $clock_period}]
set output_min 0

set_input_delay -clock clk -reference_pin $reference_pin -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference_pin -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $output_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# RESET
# Until the reset net is buffered, its paths into asynchronous clear and preset pins are not timed,
# and its paths into data pins are. The clock tree step takes this exception back (reset_timed.tcl),
# so recovery and removal are timed from there to sign-off.
set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
