set block [ord::get_db_block]
set channel [open $::env(REPORTS_DIR)/signoff.txt w]

# CELLS AND AREA
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set dbu [$block getDbUnitsPerMicron]
set dbu_area [expr {double($dbu) * $dbu}]
set die [$block getDieArea]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu_area}]
puts $channel [format "%-20s %d" cells $cells]
puts $channel [format "%-20s %d" macros $macros]
puts $channel [format "%-20s %.2f" die_width_um [expr {double([$die dx]) / $dbu}]]
puts $channel [format "%-20s %.2f" die_height_um [expr {double([$die dy]) / $dbu}]]
puts $channel [format "%-20s %.1f" cell_area_um2 [expr {$cell_area / $dbu_area}]]
puts $channel [format "%-20s %.1f" macro_area_um2 [expr {$macro_area / $dbu_area}]]
puts $channel [format "%-20s %.1f" core_area_um2 $core_area]
puts $channel [format "%-20s %.1f" utilization_pct \
  [expr {100.0 * ($cell_area + $macro_area) / $dbu_area / $core_area}]]

# ROUTING
# A signal net with two or more pins and no wire is open.
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $channel [format "%-20s %d" nets [llength [$block getNets]]]
puts $channel [format "%-20s %d" open_nets $open_nets]

# TIMING
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set worst [worst_slack -$side -corner $corner]
    if {$worst > 1e29} {
      error "no timed $check path at corner $corner"
    }
    puts $channel [format "%-20s %.1f" ${corner}_${check}_wns_ps $worst]
    puts $channel [format "%-20s %.1f" ${corner}_${check}_tns_ps \
      [total_negative_slack -$side -corner $corner]]
  }
}

# The reset into the asynchronous pins must be timed at sign-off.
set reset_paths [find_timing_paths -from [get_ports rst_n] -to [all_registers -async_pins] \
  -path_delay min_max]
puts $channel [format "%-20s %d" reset_paths [llength $reset_paths]]
close $channel

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/signoff_setup.txt
report_checks -path_delay min -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/signoff_hold.txt
