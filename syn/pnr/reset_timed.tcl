# RESET RECOVERY AND REMOVAL
# Placement has buffered the reset net by now, so the exception of the constraints is taken back.
unset_path_exceptions -from [get_ports rst_n] -to [all_registers -async_pins]

set reset_paths [find_timing_paths -from [get_ports rst_n] -to [all_registers -async_pins] -path_delay min_max]
if {[llength $reset_paths] == 0} {
  error "no timed path from rst_n to an asynchronous pin after the exception was taken back"
}
