source [file join [file dirname [info script]] port_delays.tcl]

# EARLIEST FLOP
# The clock arrival of each flop is its earliest over both corners, which is
# the fast corner, where hold is tightest.
set_propagated_clock [all_clocks]
set reference ""
set earliest ""
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if { ![string is double -strict $arrival] } {
    continue
  }
  if { $reference == "" || $arrival < $earliest } {
    set reference $pin
    set earliest $arrival
  }
}
if { $reference == "" } {
  error "no flop has a clock arrival, so the input delays have no reference"
}
puts [format "Input delays count from %s, clock arrival %.1f ps" \
  [get_full_name $reference] $earliest]
gfl_port_delays [get_clocks core_clock] $reference
report_clock_latency

# TIMING REPAIR
# This replaces the flow's repair after clock tree synthesis, which is skipped
# (SKIP_CTS_REPAIR_TIMING), because with the port as reference it would add
# hold buffers for the whole insertion delay of every flop an input reaches.
repair_timing_helper
detailed_placement
check_placement -verbose
