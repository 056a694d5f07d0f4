set options [dict create effort medium threads 1 parameters {} period {}]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "not a NAME=VALUE setting: $word"
  }
  if {$key eq "parameter"} {
    dict lappend options parameters $value
  } else {
    dict set options $key $value
  }
}
dict for {key value} $options {
  set $key $value
}
set lib_dir $platform/lib/NLDM
file mkdir $out

# LIBRARIES
# The standard cells go first because the first library sets the time unit (ps). The macros come
# with a typical corner only, which stands in for their slow corner.
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set macro_names {}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  lappend macro_names [file rootname [file tail $lib]]
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
foreach name $macro_names {
  read_liberty $lib_dir/$name.lib
}

# WIRES
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach name $macro_names {
  read_lef $platform/lef/$name.lef
}
flow_source $platform/setRC.tcl
set_thread_count $threads

# SOURCES
proc read_file_list {path} {
  global includes sources
  set channel [open $path]
  set text [read $channel]
  close $channel
  foreach word [regsub -all -line {(//|#).*$} $text ""] {
    if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
      lappend includes {*}[split [string trimright $folders +] +]
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      read_file_list $word
    } else {
      lappend sources $word
    }
  }
}

set includes {}
set sources {}
read_file_list $files

set read_options [list -top $top -define MZ_ASAP7_MACROS]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[lsort -unique $sources]

# Registers keep their polarity so that the netlist can be proved against the RTL.
set_design_rules -same_polarity

# CONSTRAINTS
# Synthesis comes before placement, where the constraints leave the reset untimed.
set ::env(MZ_BEFORE_PLACEMENT) 1
read_sdc $sdc

# A period below the SDC's builds the netlist with a margin for the loads that layout buffers. The
# reports still time against the SDC.
if {$period ne ""} {
  synthesize -effort $effort -period $period
} else {
  synthesize -effort $effort
}

# REPORTS
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 5000 -format end > $out/endpoints.txt
report_check_types > $out/design_rules.txt
write_netlist $out/netlist.v

# FAILING PATHS
# One full path for each group of failing endpoints whose names differ only in their indices
set failing_endpoints 0
set groups {}
close [open $out/failing_paths.txt w]
set channel [open $out/endpoints.txt]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end slack start] ||
      $slack >= 0} {
    continue
  }
  incr failing_endpoints
  set group [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
  if {[lsearch -exact $groups $group] < 0} {
    lappend groups $group
    set target [get_ports -quiet $end]
    if {$target eq ""} {
      set target [get_pins $end]
    }
    report_checks -to $target >> $out/failing_paths.txt
  }
}
close $channel

# SUMMARY
# The section of the top times the whole design under the estimate of the layout. Sections of
# modules that are built apart follow it, with their own port budgets.
set estimate_slack {}
set section ""
set channel [open $out/estimate.txt]
foreach line [split [read $channel] "\n"] {
  regexp {^Module ([^:]+):} $line -> section
  if {$section eq $top && [regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  }
}
close $channel
if {$estimate_slack eq ""} {
  error "no timed path in $out/estimate.txt"
}

set cells [get_cells *]
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    incr macros
    set macro_area [expr {$macro_area + [get_property $cell area]}]
  } else {
    set cell_area [expr {$cell_area + [get_property $cell area]}]
  }
}

set netlist_slack [worst_slack -max]
if {$netlist_slack > 1e29} {
  error "no timed path in the netlist"
}

set channel [open $out/summary.txt w]
puts $channel [format "%-22s %s" top $top]
puts $channel [format "%-22s %s" parameters [join $parameters " "]]
puts $channel [format "%-22s %d" cells [expr {[llength $cells] - $macros}]]
puts $channel [format "%-22s %d" registers [expr {[llength [all_registers -cells]] - $macros}]]
puts $channel [format "%-22s %d" macros $macros]
puts $channel [format "%-22s %.1f" cell_area_um2 $cell_area]
puts $channel [format "%-22s %.1f" macro_area_um2 $macro_area]
puts $channel [format "%-22s %.1f" netlist_wns_ps $netlist_slack]
puts $channel [format "%-22s %.1f" netlist_tns_ps [total_negative_slack -max]]
puts $channel [format "%-22s %.1f" estimate_wns_ps $estimate_slack]
puts $channel [format "%-22s %d" failing_endpoints $failing_endpoints]
puts $channel [format "%-22s %d" failing_groups [llength $groups]]
close $channel
