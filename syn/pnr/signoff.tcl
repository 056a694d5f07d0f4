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

# CLOCK TREE
# Latency is the clock arrival at the register and macro clock pins at WC, and skew the largest
# between two registers joined by a path, over both corners.
set latency_report $::env(REPORTS_DIR)/signoff_clock_latency.txt
report_clock_latency -clock clk -corner WC -digits 1 > $latency_report
set latency_file [open $latency_report]
set latency_text [read $latency_file]
close $latency_file
if {![regexp {\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $latency_text -> latency_min latency_max]} {
  error "no latency line in $latency_report"
}
puts $channel [format "%-20s %.1f" clock_latency_min_ps $latency_min]
puts $channel [format "%-20s %.1f" clock_latency_max_ps $latency_max]
puts $channel [format "%-20s %.1f" clock_skew_setup_ps [sta::worst_clock_skew -setup]]
puts $channel [format "%-20s %.1f" clock_skew_hold_ps [sta::worst_clock_skew -hold]]

# HOLD BUFFERS
# The timing repair names each buffer that it adds for hold after the step.
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $channel [format "%-20s %d" hold_buffers $hold_buffers]

# XOR ARCS AT BC
# The fast-corner library gives each XOR2 and XNOR2 cell an unconditional input-to-output group
# beside the two conditional ones, and the slow-corner library does not. The timer maps the
# conditional groups alone onto the cell. Both inputs of some cells of each such master must then
# have a hold path through them at BC whenever they have one at WC. The mapping is made for each
# master, so a sample of its cells tells for all.
set xor_pins_checked 0
set xor_pins_untimed 0
set xor_cells_seen {}
foreach cell [get_cells -filter "ref_name =~ X*OR2*" *] {
  set master [get_property $cell ref_name]
  dict incr xor_cells_seen $master
  if {[dict get $xor_cells_seen $master] > 20} {
    continue
  }
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[llength [find_timing_paths -through $pin -path_delay min -corner WC]] == 0} {
      continue
    }
    incr xor_pins_checked
    if {[llength [find_timing_paths -through $pin -path_delay min -corner BC]] == 0} {
      incr xor_pins_untimed
      continue
    }

    # An arc that fell back on the slow-corner tables would show its WC delay at BC too. The fast
    # tables of these cells give less than half of the slow ones.
    set edges [get_timing_edges -from $pin -to [get_pins -of_objects $cell -filter "direction == output"]]
    if {[llength $edges] == 0} {
      incr xor_pins_untimed
    }
    foreach edge $edges {
      foreach transition {rise fall} {
        if {[get_property $edge delay_min_$transition] >= 0.75 * [get_property $edge delay_max_$transition]} {
          incr xor_pins_untimed
        }
      }
    }
  }
}
puts $channel [format "%-20s %d" bc_xor_pins_checked $xor_pins_checked]
puts $channel [format "%-20s %d" bc_xor_pins_untimed $xor_pins_untimed]

# The reset into the asynchronous pins must be timed at sign-off.
set reset_paths [find_timing_paths -from [get_ports rst_n] -to [all_registers -async_pins] \
  -path_delay min_max]
puts $channel [format "%-20s %d" reset_paths [llength $reset_paths]]
close $channel

# MACRO BOXES
# The summary places each router violation at the macro whose box it touches.
set channel [open $::env(REPORTS_DIR)/signoff_macros.txt w]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [$inst getBBox]
    puts $channel [format "%s %s %.3f %.3f %.3f %.3f" [$inst getName] [[$inst getMaster] getName] \
      [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
      [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}]]
  }
}
close $channel

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/signoff_setup.txt
report_checks -path_delay min -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/signoff_hold.txt
