# SIGN-OFF FIGURES
# One line per figure, read by syn/pnr/summary.py. Slacks and power come from the extracted
# parasitics that the final report has just read.
set block [ord::get_db_block]
set die [$block getDieArea]
set core [$block getCoreArea]
set dbu [expr {double([$block getDbUnitsPerMicron])}]

proc box_area {box dbu} {
  return [expr {[$box dx] / $dbu * [$box dy] / $dbu}]
}

set cells 0
set taps 0
set macros 0
set macro_area 0.0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {[$master getWidth] / $dbu * [$master getHeight] / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    if {[$master getType] eq "CORE_WELLTAP"} {
      incr taps
    }
    set cell_area [expr {$cell_area + $area}]
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted. The first of them are listed.
set routed_nets 0
set unrouted_nets 0
set unrouted_list [open $::env(REPORTS_DIR)/unrouted_nets.rpt w]
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    if {$unrouted_nets < 100} {
      puts $unrouted_list [$net getName]
    }
    incr unrouted_nets
  } else {
    incr routed_nets
  }
}
close $unrouted_list

set core_area [box_area $core $dbu]
set out [open $::env(REPORTS_DIR)/signoff.rpt w]
puts $out [format "die_area_um2 %.1f" [box_area $die $dbu]]
puts $out [format "die_size_um %.2f %.2f" [expr {[$die dx] / $dbu}] [expr {[$die dy] / $dbu}]]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "utilization_percent %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $out "cells $cells"
puts $out "tap_cells $taps"
puts $out [format "cell_area_um2 %.1f" $cell_area]
puts $out "macros $macros"
puts $out [format "setup_worst_slack_wc_ps %.1f" [worst_slack -max -corner WC]]
puts $out [format "setup_total_negative_slack_wc_ps %.1f" [total_negative_slack -max -corner WC]]
puts $out [format "hold_worst_slack_bc_ps %.1f" [worst_slack -min -corner BC]]
puts $out [format "setup_worst_slack_bc_ps %.1f" [worst_slack -max -corner BC]]
puts $out [format "hold_worst_slack_wc_ps %.1f" [worst_slack -min -corner WC]]
puts $out "routed_nets $routed_nets"
puts $out "unrouted_nets $unrouted_nets"

# PORT TO PORT
# Outputs that an input reaches with no register between them, one path end each, as late
# paths at WC and early paths at BC. Unconstrained paths count too.
foreach {corner delay} {WC max BC min} {
  set port_ends [find_timing_paths -path_delay $delay -corner $corner -from [all_inputs] \
    -to [all_outputs] -unconstrained -group_path_count 1000000 -endpoint_path_count 1]
  puts $out "port_paths_[string tolower $corner] [llength $port_ends]"
  report_checks -path_delay $delay -corner $corner -from [all_inputs] -to [all_outputs] \
    -unconstrained -group_path_count 1000000 -format end \
    > $::env(REPORTS_DIR)/port_paths_[string tolower $corner].rpt
}
close $out

report_power -corner WC > $::env(REPORTS_DIR)/power_wc.rpt
report_checks -path_delay max -corner WC -group_path_count 10 -format end \
  > $::env(REPORTS_DIR)/setup_ends_wc.rpt
report_checks -path_delay min -corner BC -group_path_count 10 -format end \
  > $::env(REPORTS_DIR)/hold_ends_bc.rpt
report_checks -path_delay max -corner BC -group_path_count 10 -format end \
  > $::env(REPORTS_DIR)/setup_ends_bc.rpt
report_checks -path_delay min -corner WC -group_path_count 10 -format end \
  > $::env(REPORTS_DIR)/hold_ends_wc.rpt
report_checks -path_delay max -corner WC > $::env(REPORTS_DIR)/setup_path_wc.rpt
report_checks -path_delay max -corner WC -from [all_inputs] \
  > $::env(REPORTS_DIR)/input_path_wc.rpt
report_checks -path_delay min -corner BC -from [all_inputs] \
  > $::env(REPORTS_DIR)/input_hold_path_bc.rpt
report_checks -path_delay min -corner BC > $::env(REPORTS_DIR)/hold_path_bc.rpt
report_checks -path_delay min -corner WC > $::env(REPORTS_DIR)/hold_path_wc.rpt
report_checks -path_delay max -corner BC > $::env(REPORTS_DIR)/setup_path_bc.rpt
