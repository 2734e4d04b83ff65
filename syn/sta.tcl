# Slow-corner timing of the synthesized netlist, without wires and after a rough placement
#
# The environment gives STA_LEFS, STA_LIBS (RAM macros last), STA_NETLIST, STA_TOP, STA_SDC, STA_DONT_USE,
# STA_RC (wire values), STA_SITE and STA_OUT. Clocks are ideal in both views.

foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
set_dont_use $::env(STA_DONT_USE)

set out $::env(STA_OUT)
set summary [open $out/summary.txt w]

proc note {channel text} {
  puts $channel $text
  puts $text
}

# Netlist as written
note $summary [format "%-9s setup %8.1f ps, tns %12.1f ps" written [sta::worst_slack -max] \
  [sta::total_negative_slack -max]]
report_checks -path_delay max -path_group clk -group_path_count 5 -fields {slew cap fanout} -digits 1 \
  > $out/raw_paths.rpt

# The netlist drives macro pins and wide selects without buffers, which slows those nets by nanoseconds. Layout
# always buffers them, so we buffer by fanout here and time the rest.
repair_design -pre_placement
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/hold_paths.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# Reset recovery is listed apart, because the reset port fans out unbuffered until layout builds its tree
report_checks -path_delay max -path_group asynchronous -group_path_count 1 -digits 1 > $out/recovery.rpt

# Worst setup path into each unit, charged to the unit of its endpoint. Units are the first level of the flat
# register and macro names (u_map.u_cache... is u_map); the cells that synthesis named by number belong to none.
proc report_units {out view} {
  array set unit_cells {}
  foreach cell [get_cells *] {
    set parts [split [get_full_name $cell] .]
    if {[llength $parts] > 1} {
      lappend unit_cells([lindex $parts 0]) $cell
    }
  }

  set table [open $out/units_$view.txt w]
  puts $table [format "%-10s %9s %8s  %s" unit slack_ps failing worst_path]
  set detail $out/unit_paths_$view.rpt
  close [open $detail w]
  foreach unit [lsort [array names unit_cells]] {
    set cells $unit_cells($unit)
    set paths [find_timing_paths -path_delay max -path_group clk -to $cells -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $table [format "%-10s %9s %8s  %s" $unit - - "no timed endpoint"]
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    set failing [llength [find_timing_paths -path_delay max -path_group clk -to $cells \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
    puts $table [format "%-10s %9.1f %8d  %s -> %s" $unit $slack $failing $from $to]

    set channel [open $detail a]
    puts $channel "==== $unit"
    close $channel
    report_checks -path_delay max -path_group clk -to $cells -group_path_count 3 -endpoint_path_count 1 \
      -fields {fanout cap} -digits 1 >> $detail
  }
  close $table
}

proc report_view {out view summary} {
  note $summary [format "%-9s setup %8.1f ps, tns %12.1f ps, hold %6.1f ps" $view \
    [sta::worst_slack -max] [sta::total_negative_slack -max] [sta::worst_slack -min]]
  report_checks -path_delay max -path_group clk -group_path_count 20 -fields {slew cap fanout} -digits 1 \
    > $out/worst_paths_$view.rpt
  report_units $out $view
}

report_view $out buffered $summary

# Rough placement for wire loads. Macros are left where global placement puts them, and there is no timing repair
# beyond buffering, so this view is pessimistic where the first one is optimistic.
source $::env(STA_RC)
initialize_floorplan -utilization 45 -aspect_ratio 1 -core_space 2 -site $::env(STA_SITE)
make_tracks
global_placement -density 0.55 -skip_io
estimate_parasitics -placement
repair_design
estimate_parasitics -placement
report_view $out placed $summary
close $summary

if {[sta::worst_slack -max] < 0} {
  puts "setup missed: see $out/units_placed.txt"
  exit 1
}
