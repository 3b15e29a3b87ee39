source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] port_paths.tcl]
load_design 1_synth.odb 1_synth.sdc

# the reset net is buffered only during placement, so before that only data pins are timed
set_false_path -from [get_ports i_rst_n]

set out $::env(SYN_OUT)
file mkdir $out

# cells and area
set cells [get_cells *]
set macros [get_cells -quiet -filter "ref_name =~ fakeregfile*" *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
}

# setup at the slow corner, with the path ends read before any other timing query
set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd [sta::find_scene WC] max]]
set worst {}
foreach path [find_timing_paths -path_delay max -scenes WC -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack] {
  lappend worst [format "path %.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
set worst [lrange $worst 0 9]

# hold at the fast corner, every violating endpoint counted
set hold_worst [lindex [find_timing_paths -path_delay min -scenes BC -group_path_count 1 \
  -endpoint_path_count 1 -sort_by_slack] 0]
set hold_wns [get_property $hold_worst slack]
set hold_failing {}
foreach path [find_timing_paths -path_delay min -scenes BC -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0.0] {
  lappend hold_failing [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
set hold_violations [llength $hold_failing]

set summary [open $out/summary.txt w]
puts $summary "cells [llength $cells]"
puts $summary "macros [llength $macros]"
puts $summary [format "area %.2f" $area]
puts $summary "wns [lindex [lindex $worst 0] 1]"
puts $summary [format "tns %.1f" $tns]
puts $summary [format "hold_wns %.1f" $hold_wns]
puts $summary "hold_violations $hold_violations"
puts $summary [join $worst "\n"]
close $summary

# full reports
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $out/setup_wc.rpt
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -digits 1 > $out/hold_bc.rpt
set hold_list [open $out/hold_bc_violations.rpt w]
puts $hold_list [join $hold_failing "\n"]
close $hold_list
check_setup -verbose > $out/check_setup.rpt
sta::redirect_file_begin $out/cells.rpt
report_cell_usage
sta::redirect_file_end

# share of the period each port takes inside this netlist, for the port budgets of the
# constraints: the delay from the clock or input to the end of the worst path, and what the end
# takes beyond it (setup of a flop, or the output delay where the path crosses to an output); the
# full block has no neighbours, so its report stays empty
set period [get_property [get_clocks clk] period]
set ports_rpt [open $out/ports.rpt w]
set budget_ports {}
if {$::env(DESIGN_NAME) ne "fw_ddg"} {
  set budget_ports [get_ports -quiet *]
}
foreach port $budget_ports {
  set name [get_full_name $port]
  if {$name eq "i_clk"} {
    continue
  }
  set path [worst_port_path $port]
  if {$path eq ""} {
    puts $ports_rpt "$name none"
    continue
  }
  set points [get_property $path points]
  set start 0.0
  if {[get_property $port direction] eq "input"} {
    set start [get_property [lindex $points 0] arrival]
  }
  set arrival [get_property [lindex $points end] arrival]
  set tail [expr {$period - $arrival - [get_property $path slack]}]
  puts $ports_rpt [format "%s %.1f %.1f %s %s" $name [expr {$arrival - $start}] $tail \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $ports_rpt
