# CLOCK
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# Every block port faces a register of a neighbouring unit on the same clock, which keeps 30% of the
# period on each side of the boundary. The minimum delays stand for the clock-to-output time of a
# fast-corner flop outside, for the hold checks of layout.
set input_max [expr {0.3 * $clock_period}]
set input_min 20
set output_max [expr {0.3 * $clock_period}]
set output_min 0

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# EXCEPTIONS
# Reset recovery and removal are left untimed before placement because the reset net has no buffers
# until then. Only the paths into asynchronous clear and preset pins are dropped, so the paths from
# rst_n into data pins and outputs stay timed. Layout must drop this exception once the reset tree is
# built.
if {[info exists ::env(MZ_BEFORE_PLACEMENT)]} {
  set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
}
