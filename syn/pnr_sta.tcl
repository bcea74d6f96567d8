source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set unit $::env(DESIGN_NAME)
set out_dir $::env(PNR_REPORT_DIR)
file mkdir $out_dir
set_propagated_clock [all_clocks]

# PARASITICS
# Extracted from the detailed routes with the platform's RCX rules, as the
# flow's final report does. One extraction serves both corners because the
# rules have a single model.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $out_dir/$unit.spef
file delete $unit.totCap
read_spef $out_dir/$unit.spef

# INPUT REFERENCE
# The routed clock tree can make another flop the earliest, so the input
# delays are moved to the earliest flop on the extracted parasitics.
source [file join [file dirname [info script]] port_delays.tcl]
set reference [gfl_earliest_clock_pin]
gfl_port_delays [get_clocks core_clock] $reference

# SIZE
# Fill, tap and other physical-only cells are left out of the cell count
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cell_count 0
set physical_count 0
foreach inst [$block getInsts] {
  if { [lsearch -exact $physical_only [[$inst getMaster] getName]] >= 0 } {
    incr physical_count
  } else {
    incr cell_count
  }
}
set area [expr { [rsz::design_area] * 1e12 }]
write_verilog -remove_cells $physical_only $out_dir/$unit.v

# ROUTING
# A signal or clock net with two or more pins and no wire is unrouted
set net_count 0
set unrouted_count 0
foreach net [$block getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set type [$net getSigType]
  if { $type != "SIGNAL" && $type != "CLOCK" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr net_count
  if { [$net getWire] == "NULL" } {
    incr unrouted_count
  }
}

# SLACK
# Path slacks are in the library unit, ps for ASAP7. The worst path of each
# path group is sorted by its check, so recovery and removal on the reset pins
# (the asynchronous group) stand apart from setup and hold.
proc worst_slacks { corner min_max } {
  set worst [dict create]
  foreach path_end [find_timing_paths -path_delay $min_max -corner $corner \
      -group_path_count 1 -sort_by_slack] {
    set role [$path_end check_role]
    if { [string match "*recovery*" $role] } {
      set check recovery
    } elseif { [string match "*removal*" $role] } {
      set check removal
    } elseif { $min_max == "max" } {
      set check setup
    } else {
      set check hold
    }
    set slack [get_property $path_end slack]
    if { [dict exists $worst $check] && [lindex [dict get $worst $check] 0] <= $slack } {
      continue
    }
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    dict set worst $check [list $slack $start $end]
  }
  return $worst
}

proc slack_line { worst check corner } {
  if { ![dict exists $worst $check] } {
    return "$check $corner none"
  }
  lassign [dict get $worst $check] slack start end
  return [format "%s %s %.1f %s %s" $check $corner $slack $start $end]
}

set summary [open $out_dir/summary.txt w]
puts $summary "unit $unit"
puts $summary "cells $cell_count"
puts $summary "physical $physical_count"
puts $summary [format "area %.1f" $area]
puts $summary "nets $net_count"
puts $summary "unrouted $unrouted_count"
foreach corner {WC BC} {
  set late [worst_slacks $corner max]
  set early [worst_slacks $corner min]
  puts $summary [slack_line $late setup $corner]
  puts $summary [slack_line $early hold $corner]
  puts $summary [slack_line $late recovery $corner]
  puts $summary [slack_line $early removal $corner]
}
puts $summary "end"
close $summary

# FULL REPORTS
# Each corner and check has a titled section, which syn/pnr_report.py requires
set report [open $out_dir/timing.rpt w]
puts $report "Unit $unit after detailed routing, RCX parasitics, clock 2778 ps"
close $report
foreach corner {WC BC} {
  foreach min_max {max min} {
    set report [open $out_dir/timing.rpt a]
    puts $report "\nSECTION $corner $min_max"
    close $report
    report_checks -path_delay $min_max -corner $corner -group_path_count 3 \
      -fields {fanout cap slew} -digits 1 >> $out_dir/timing.rpt
  }
}
set report [open $out_dir/timing.rpt a]
puts $report "\nSECTION design rules"
close $report
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  >> $out_dir/timing.rpt

# CLOCK LATENCY
# The earliest flop of each corner against the reference of the input delays
foreach corner {WC BC} {
  set report [open $out_dir/timing.rpt a]
  puts $report "\nSECTION clock latency $corner"
  puts $report "Input delays count from [get_full_name $reference]"
  close $report
  report_clock_latency -scenes $corner -digits 1 >> $out_dir/timing.rpt
}
