source [file join [file dirname [info script]] port_delays.tcl]

# EARLIEST FLOP
set_propagated_clock [all_clocks]
gfl_port_delays [get_clocks core_clock] [gfl_earliest_clock_pin]
report_clock_latency

# TIMING REPAIR
# This replaces the flow's repair after clock tree synthesis, which is skipped
# (SKIP_CTS_REPAIR_TIMING), because with the port as reference it would add
# hold buffers for the whole insertion delay of every flop an input reaches.
repair_timing_helper
detailed_placement
check_placement -verbose
