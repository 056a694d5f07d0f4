# CLOCK
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The ports are timed against the clock as the SoC delivers it to the neighbouring units, a virtual
# clock whose source latency stands for their own clock tree. The SoC balances that tree with the
# block's own (about 470 ps at the sinks after layout), so an input launched outside arrives no
# earlier than the block's registers are clocked. Timed against the ideal clock at the port, the
# 20 ps minimum input delay set hold checks that made layout add some 27,000 buffers. The latency is
# given with -source, because the clock tree step drops a virtual clock's network latency.
set soc_tree_latency 470
create_clock -name clk_soc -period $clock_period
set_clock_latency -source $soc_tree_latency [get_clocks clk_soc]

# The same figure stands for the block's own tree until the tree is built and the clock propagated.
set_clock_latency $soc_tree_latency [get_clocks clk]

# Each side of the block boundary keeps 30% of the period, as in synthesis. The minimum delays stand
# for the clock-to-output time of a fast-corner flop outside, and set the hold checks at the ports.
set input_max [expr {0.3 * $clock_period}]
set input_min 20
set output_max [expr {0.3 * $clock_period}]
set output_min 0

set_input_delay -clock clk_soc -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk_soc -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk_soc -max $output_max [all_outputs]
set_output_delay -clock clk_soc -min $output_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# RESET
# Until the reset net is buffered, its paths into asynchronous clear and preset pins are not timed,
# and its paths into data pins are. The clock tree step takes this exception back (reset_timed.tcl),
# so recovery and removal are timed from there to sign-off.
set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
