# CLOCK
set clk_name core_clock
set clk_port_name clk
set clk_period 2778
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# PORT DELAYS
# Every port is budgeted 20% of the period (556 ps) outside the unit for the
# maximum delay, because unit ports meet registers of a neighbouring unit.
# The minimum input delay is 20 ps, counted from the clock pin of the unit's
# earliest flop once the unit has its own clock tree. Before that the clock is
# ideal and every flop has the clock of the port, so the port is the reference
# here, and syn/post_cts.tcl moves the reference and repairs hold after clock
# tree synthesis. Each hold check then counts its own flop's clock, so a flop
# that sits later in the tree than the earliest one gets its hold margin inside
# the unit. The budget between units that this assumes is in syn/README.rst
# (Settings).
source [file join [file dirname $::env(SDC_FILE)] port_delays.tcl]
gfl_port_delays [get_clocks $clk_name] ""

# RESET
# A unit's rst_n is rst_sync_n, a flop output of gfl_reset_sync, so it keeps
# the input delays above and its recovery and removal checks are timed.
# gfl_top's own rst_n is cut because it is asynchronous and reaches only the
# two synchronizer flops, whose second stage absorbs any metastability.
if { [current_design] == "gfl_top" } {
  set_false_path -from [get_ports rst_n]
}
