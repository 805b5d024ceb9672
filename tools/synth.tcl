proc setting {name} {
  if {![info exists ::env($name)]} {
    error "synthesis setting $name is not given"
  }
  return $::env($name)
}

set out [setting SYN_OUT]
file mkdir $out

# LIBRARIES
# The first library sets the time unit, so the cells come first and the macros last.
foreach lib [concat [setting SYN_LIBS] [setting SYN_MACRO_LIBS]] {
  read_liberty $lib
}
read_lef -tech [setting SYN_TECH_LEF]
set_dont_use [setting SYN_DONT_USE]

# SOURCES
set rtl_options [list -top [setting SYN_TOP] -ignore_assertions]
foreach dir [setting SYN_INCLUDES] {
  lappend rtl_options -include $dir
}
foreach {name value} [setting SYN_PARAMS] {
  lappend rtl_options -parameter $name=$value
}
read_rtl {*}$rtl_options [setting SYN_SOURCES]

set_design_rules -same_polarity
set_thread_count [setting SYN_THREADS]
read_sdc [setting SYN_SDC]

# BUILD
# The inner stages guide equivalence checking, where a run asks for them.
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}
write_netlist $out/netlist.v

# REPORTS
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage -flat > $out/cells.rpt
report_checks -path_count 10 -format end > $out/ends.rpt
report_checks -path_count 10 > $out/paths.rpt
report_checks -path_count 100000 -slack_max 100 -format end > $out/near.rpt
report_estimate > $out/estimate.rpt

# PORT TO PORT
# One line for each output that an input reaches with no register between them.
report_checks -from [all_inputs] -to [all_outputs] -path_count 1000000 -format end \
  > $out/port_paths.rpt

# MARGIN
# Every endpoint within a tenth of the shortest clock period, and the full path into the worst
# endpoint of each unit among them. The unit is the instance below the tile or the top, else the
# tile or the top itself.
set period {}
foreach clock [all_clocks] {
  set clock_period [get_property $clock period]
  if {$period eq {} || $clock_period < $period} {
    set period $clock_period
  }
}
set margin [expr {0.1 * $period}]
report_checks -path_count 1000000 -slack_max $margin -format end > $out/margin.rpt

set unit_ends [dict create]
set unit_slacks [dict create]
set margin_file [open $out/margin.rpt r]
foreach line [split [read $margin_file] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+),} $line -> end slack]} {
    continue
  }
  if {![regexp {u_tile\.u_(\w+)} $end -> unit] && ![regexp {^u_(\w+)} $end -> unit]} {
    set unit [expr {[string first u_tile. $end] >= 0 ? "tile" : "top"}]
  }
  if {![dict exists $unit_slacks $unit] || $slack < [dict get $unit_slacks $unit]} {
    dict set unit_slacks $unit $slack
    dict set unit_ends $unit $end
  }
}
close $margin_file

set units_file [open $out/units.rpt w]
close $units_file
dict for {unit end} $unit_ends {
  if {[string first / $end] >= 0} {
    report_checks -to [get_pins $end] -path_count 1 >> $out/units.rpt
  } else {
    report_checks -to [get_ports $end] -path_count 1 >> $out/units.rpt
  }
}

set macros [get_cells -filter is_macro==true]
set macro_file [open $out/macros.rpt w]
puts $macro_file "macros [llength $macros]"
foreach cell $macros {
  puts $macro_file "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macro_file
