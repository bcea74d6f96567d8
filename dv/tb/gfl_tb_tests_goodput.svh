// Goodput at 1 us and 2 us of lane round trip
class gfl_goodput_tests extends gfl_cover_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_goodput_rt1": test_goodput_lane_rt(1);
      "top_goodput_rt2": test_goodput_lane_rt(2);
      default: found = 1'b0;
    endcase
  endtask

  // GOODPUT AT THE LANE ROUND TRIPS
  // Lane delays of 180 and 360 cycles give 1 us and 2 us of lane round trip.
  // The figures are reported beside the window bound and not checked.
  task test_goodput_lane_rt(int microseconds);
    string label = $sformatf("lane_rt_%0dus", microseconds);
    int delay = 180 * microseconds;
    int loop;
    real capacity;
    real bound;
    longint start_cycle;
    goodput_setup(start_cycle);
    change_delay(delay);
    measure_loop(9, loop);
    capacity = lane_capacity(env.lane_mask);
    bound = real'(env.window) / real'(loop) < capacity ? real'(env.window) / real'(loop) : capacity;
    $display("MEASURE top_goodput_%s_loop %0d cycles at a lane delay of %0d", label, loop, delay);
    $display("MEASURE top_goodput_%s_window_bound %0.4f flits/cycle", label, bound);

    full_load();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    goodput_point(label, delay, loop, 1'b1, 1'b0, 1'b0);
    stop_traffic();
    finish_traffic(1'b1, 100000);
    $display("INFO %s ran %0d cycles after bring-up", env.test_name, env.cycle - start_cycle);
  endtask

endclass
