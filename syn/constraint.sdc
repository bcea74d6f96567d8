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
set in_min 20
set out_min 0
set data_inputs [all_inputs -no_clocks]

# Input delays count from the clock at a flop that captures the input
# (-reference_pin), not from the clock port. The driving flop sits in a
# neighbouring unit on the same balanced tree, so its clock arrives with the
# capturing flop's clock. Counted from the port, every input path had to make
# up this unit's whole insertion delay in hold buffers, and gfl_fec_enc (190 to
# 350 ps at the slow corner) hit the resizer's buffer limit after 6,768 of
# them. The flop has no latency before clock tree synthesis, so synthesis
# timing is unchanged. A port that reaches no flop keeps the port clock.
# The 20 ps minimum is half the clock-to-Q of a flop at the fast corner (about
# 40 ps), and the other half is left for skew between the two flops.
foreach port $data_inputs {
  set ref_pin ""
  foreach end [get_fanout -from $port -endpoints_only -flat] {
    if { [catch { get_cells -of_objects $end } cell] } {
      continue
    }
    set ref_pin [get_pins -quiet -of_objects $cell -filter "is_register_clock"]
    if { [llength $ref_pin] == 1 } {
      break
    }
    set ref_pin ""
  }
  if { $ref_pin == "" } {
    set_input_delay -max $io_max -clock $clk_name $port
    set_input_delay -min $in_min -clock $clk_name $port
  } else {
    set_input_delay -max $io_max -clock $clk_name -reference_pin $ref_pin $port
    set_input_delay -min $in_min -clock $clk_name -reference_pin $ref_pin $port
  }
}

# Outputs keep a minimum delay of 0 from the port, because an output leaves a
# flop behind this unit's own clock tree, which delays it as much as the
# receiving flop's clock.
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $out_min -clock $clk_name [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESET
# A unit's rst_n is rst_sync_n, a flop output of gfl_reset_sync, so it keeps
# the input delays above and its recovery and removal checks are timed.
# gfl_top's own rst_n is cut because it is asynchronous and reaches only the
# two synchronizer flops, whose second stage absorbs any metastability.
if { [current_design] == "gfl_top" } {
  set_false_path -from [get_ports rst_n]
}
