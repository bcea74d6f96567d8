# CLOCK
set clk_name core_clock
set clk_port_name clk
set clk_period 2778
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# PORT DELAYS
# Every port is budgeted 20% of the period (556 ps) outside the block for the
# maximum delay. Unit ports meet registers of a neighbouring unit, so the same
# budget applies when a unit is synthesized or laid out on its own.
set io_max [expr {$clk_period * 0.2}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock $clk_name $data_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]

# Inputs get a minimum delay of 50 ps for hold. The flop that drives an input
# sits in a neighbouring unit on the same clock tree, so its clock arrives no
# earlier than the tree's insertion delay, 59 ps at the fast corner in the
# smallest routed unit (gfl_link_ctrl), and its clock-to-Q comes on top. With
# 0, hold repair had to build the whole insertion delay out of buffers on
# every input path (gfl_rs_roots hit the resizer's buffer limit). Outputs keep
# a minimum delay of 0, because an output leaves a flop behind this unit's own
# clock tree, which delays it as much as the receiving flop's clock.
set in_min 50
set out_min 0
set_input_delay -min $in_min -clock $clk_name $data_inputs
set_output_delay -min $out_min -clock $clk_name [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESET
# At gfl_top, rst_n is asynchronous and enters only through gfl_reset_sync. A
# unit synthesized or laid out on its own sees rst_sync_n on this port, a flop
# output of gfl_reset_sync, and that net is timed only when gfl_top is one
# design.
set_false_path -from [get_ports rst_n]
