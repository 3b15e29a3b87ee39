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

# Setup and hold at both corners, reset paths included. Each path is read before the next search,
# because the search frees it.
foreach {key check scene} {setup_wc max WC hold_wc min WC setup_bc max BC hold_bc min BC} {
  set path [lindex [find_timing_paths -path_delay $check -scenes $scene -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack] 0]
  puts $out [format "%s %.1f %s %s" $key [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# The register-file library holds one typical corner, and both corners read it, so the macro pins
# keep the same setup and hold times at WC and BC. Their hold is written apart for that reason.
set macro_cells [get_cells -quiet -filter "ref_name =~ fakeregfile*" *]
foreach {key scene} {macro_hold_wc WC macro_hold_bc BC} {
  if {[llength $macro_cells] == 0} {
    puts $out "$key none"
    continue
  }
  set macro_pins [get_pins -of_objects $macro_cells -filter "direction == input"]
  set path [lindex [find_timing_paths -path_delay min -scenes $scene -to $macro_pins \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] 0]
  puts $out [format "%s %.1f %s %s" $key [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $out

# path reports
foreach {name check scene} {setup_wc max WC hold_wc min WC setup_bc max BC hold_bc min BC} {
  set fields {}
  if {$check eq "max"} {
    set fields {-fields {slew cap fanout}}
  }
  report_checks -path_delay $check -scenes $scene -group_path_count 5 -endpoint_path_count 1 \
    {*}$fields -digits 1 > [file join $::env(REPORTS_DIR) pnr_$name.rpt]
}
report_clock_latency -scenes {WC BC} > $::env(REPORTS_DIR)/pnr_clock_latency.rpt
