source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/pnr_summary.txt w]

# cells, macros and utilization, physical-only cells left out
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master getType] eq "BLOCK"} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif {[$master getType] eq "CORE" && ![regexp {^(TAPCELL|FILLER|DECAP)} $name]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

# setup at the slow corner and hold at the fast corner, reset paths included; each path is read
# before the next search, which frees it
foreach {key check scene} {setup_wns max WC hold_wns min BC} {
  set path [lindex [find_timing_paths -path_delay $check -scenes $scene -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack] 0]
  puts $out [format "%s %.1f %s %s" $key [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# hold at the register file pins, which fail before the clock tree by 2 ps
set macro_cells [get_cells -quiet -filter "ref_name =~ fakeregfile*" *]
if {[llength $macro_cells] > 0} {
  set macro_pins [get_pins -of_objects $macro_cells -filter "direction == input"]
  set macro_hold [lindex [find_timing_paths -path_delay min -scenes BC -to $macro_pins \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] 0]
  puts $out [format "macro_hold_wns %.1f" [get_property $macro_hold slack]]
} else {
  puts $out "macro_hold_wns none"
}
close $out

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/pnr_setup_wc.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $::env(REPORTS_DIR)/pnr_hold_bc.rpt
report_clock_latency -scenes {WC BC} > $::env(REPORTS_DIR)/pnr_clock_latency.rpt
