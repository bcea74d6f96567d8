# Port delays of a unit, set by syn/constraint.sdc with the clock port as
# reference and again after clock tree synthesis (syn/post_cts.tcl) with the
# clock pin of the unit's earliest flop.
proc gfl_port_delays { clock reference } {
  set io_max [expr { [get_property $clock period] * 0.2 }]
  set in_min 20
  set out_min 0
  set data_inputs [all_inputs -no_clocks]

  unset_input_delay -clock $clock $data_inputs
  if { $reference == "" } {
    set_input_delay -max $io_max -clock $clock $data_inputs
    set_input_delay -min $in_min -clock $clock $data_inputs
  } else {
    set_input_delay -max $io_max -clock $clock -reference_pin $reference $data_inputs
    set_input_delay -min $in_min -clock $clock -reference_pin $reference $data_inputs
  }

  set_output_delay -max $io_max -clock $clock [all_outputs]
  set_output_delay -min $out_min -clock $clock [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 3.9 [all_outputs]
}
