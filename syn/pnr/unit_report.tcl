# Unit summary, run at the end of the flow's final report with the routed parasitics loaded
set report_file [open $::env(REPORTS_DIR)/6_unit.rpt w]
set block [ord::get_db_block]

# Cells, registers and macros
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set master_area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if { [$master isBlock] } {
    incr macros
    set area [expr {$area + $master_area}]
  } elseif { ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" && [$master getType] ne "ENDCAP" } {
    incr cells
    set area [expr {$area + $master_area}]
  }
}
puts $report_file "cells $cells"
puts $report_file "registers [llength [all_registers -cells]]"
puts $report_file "macros $macros"
puts $report_file "area_um2 [format %.1f $area]"
puts $report_file "die_um2 [format %.1f [expr {[ord::dbu_to_microns [[$block getDieArea] dx]] * [ord::dbu_to_microns [[$block getDieArea] dy]]}]]"

# Nets with pins but without wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report_file "unrouted_nets $unrouted"

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts $report_file "setup_slack_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report_file "hold_slack_$corner [format %.1f [worst_slack -min -corner $corner]]"
}
close $report_file
