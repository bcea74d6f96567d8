# PORT DELAYS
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

# EARLIEST FLOP
# The clock arrival of each flop is taken as its earliest over both corners,
# which is the fast corner, where hold is tightest.
proc gfl_earliest_clock_pin { } {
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
  return $reference
}
