# CLOCK
set clk_name core_clock
set clk_port_name clk
set clk_period 2778
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# PORT DELAYS
# Every port is budgeted 20% of the period (556 ps) outside the block for the
# maximum delay. Unit ports meet registers of a neighbouring unit, so the same
# budget applies when a unit is synthesized or laid out on its own. The
# minimum delay of 0 assumes nothing of the outside for hold.
set io_max [expr {$clk_period * 0.2}]
set io_min 0
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock $clk_name $data_inputs
set_input_delay -min $io_min -clock $clk_name $data_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESET
# At gfl_top, rst_n is asynchronous and enters only through gfl_reset_sync. A
# unit synthesized or laid out on its own sees rst_sync_n on this port, a flop
# output of gfl_reset_sync, and that net is timed only when gfl_top is one
# design.
set_false_path -from [get_ports rst_n]
