source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit $::env(DESIGN_NAME)
set out_dir $::env(SYN_REPORT_DIR)
set path_count 5
file mkdir $out_dir

# RESET PINS
# The reset nets have no buffer tree before placement, so their fanout would
# swamp the recovery and removal checks. We time data pins only here.
set_false_path -to [all_registers -async_pins]

# SIZE
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
array set macro_masters {}
foreach inst [$block getInsts] {
  incr cell_count
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
    set name [$master getName]
    if { [info exists macro_masters($name)] } {
      incr macro_masters($name)
    } else {
      set macro_masters($name) 1
    }
  }
}
set register_count [llength [all_registers -cells]]
set area [expr { [rsz::design_area] * 1e12 }]

# SLACK
set wns [expr { [sta::worst_slack_cmd max] * 1e12 }]
set tns [expr { [sta::total_negative_slack_cmd max] * 1e12 }]

# SUMMARY
set summary [open $out_dir/summary.txt w]
puts $summary "unit $unit"
puts $summary "cells $cell_count"
puts $summary "registers $register_count"
puts $summary [format "area %.1f" $area]
set macro_text -
if { $macro_count > 0 } {
  set macro_text {}
}
foreach name [lsort [array names macro_masters]] {
  lappend macro_text "$macro_masters($name)x$name"
}
puts $summary "macros $macro_count [join $macro_text ,]"

# WORST PATHS
# Each path is read before the next timing query, which frees the path ends.
set path_ends [find_timing_paths -path_delay max -corner WC \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
if { [llength $path_ends] == 0 } {
  set wns_text none
} else {
  set wns_text [format "%.1f" $wns]
}
puts $summary "wns $wns_text"
puts $summary [format "tns %.1f" $tns]

# Logic depth counts the cells between the launch and capture points
proc path_line { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set start_inst [file dirname $start]
  set depth 0
  foreach point [get_property $path_end points] {
    set pin_name [get_full_name [get_property $point pin]]
    set inst [file dirname $pin_name]
    if { [get_property [get_property $point pin] direction] == "output"
      && $inst != "." && $inst != $start_inst } {
      incr depth
    }
  }
  return [format "%.1f %d %s %s" $slack $depth $start $end]
}

set rank 0
foreach path_end $path_ends {
  incr rank
  puts $summary "path $rank [path_line $path_end]"
}

# A search from a list of start pins keeps a tag per pin and takes hours on
# the full-size block, so make synth-full turns these two off
set filtered [expr { ![info exists ::env(SYN_STA_FILTERED)] || $::env(SYN_STA_FILTERED) }]
if { !$filtered } {
  puts $summary "reg2reg skipped"
  puts $summary "in2out skipped"
} else {
  set reg_path_ends [find_timing_paths -path_delay max -corner WC \
    -from [all_registers] -to [all_registers] -group_path_count 1]
  if { [llength $reg_path_ends] == 0 } {
    puts $summary "reg2reg none"
  } else {
    puts $summary "reg2reg [path_line [lindex $reg_path_ends 0]]"
  }
  # Unit outputs should come from registers, so a port to port path is listed
  set through_path_ends [find_timing_paths -path_delay max -corner WC \
    -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 1]
  if { [llength $through_path_ends] == 0 } {
    puts $summary "in2out none"
  } else {
    puts $summary "in2out [path_line [lindex $through_path_ends 0]]"
  }
}
puts $summary "end"
close $summary

# FULL REPORTS
set report [open $out_dir/timing.rpt w]
puts $report "Unit $unit, slow corner (WC), clock 2778 ps, before placement"
puts $report ""
close $report
report_checks -path_delay max -corner WC -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
  >> $out_dir/timing.rpt
if { $filtered } {
  set report [open $out_dir/timing.rpt a]
  puts $report "Worst register to register path"
  close $report
  report_checks -path_delay max -corner WC -from [all_registers] -to [all_registers] \
    -group_path_count 1 -fields {fanout cap slew} -digits 1 >> $out_dir/timing.rpt
}
report_design_area >> $out_dir/timing.rpt
# The linked gfl_top of make synth-full has no synthesis run of its own
if { [file exists $::env(REPORTS_DIR)/synth_stat.txt] } {
  file copy -force $::env(REPORTS_DIR)/synth_stat.txt $out_dir/cell_usage.txt
}
