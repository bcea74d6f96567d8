// Records the NAK flits one end puts on its lanes
class gfl_hook_nak_watch extends gfl_tb_hook;
  int dir;
  gfl_tb_env env;
  longint nak_cycle[$];
  bit [1:0] nak_epoch[$];
  bit [11:0] nak_base[$];
  bit [511:0] nak_map[$];

  function new(int dir, gfl_tb_env env);
    this.dir = dir;
    this.env = env;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir != dir) return 1'b0;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_NAK) begin
        nak_cycle.push_back(env.cycle);
        nak_epoch.push_back(flits[k].epoch);
        nak_base.push_back(flits[k].payload[11:0]);
        nak_map.push_back(flits[k].payload[543:32]);
      end
    end
    return 1'b0;
  endfunction
endclass

// Goodput at the lane round trips and resets of one end
class gfl_model2_tests extends gfl_cover_tests;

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
      "top_rst_n_no_false_loss": test_rst_n_no_false_loss();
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

  // ONE-SIDED RST_N
  // A's traffic is delivered and A is reset alone, so its epoch stays 0, the
  // epoch B holds for it. B stays UP until it takes A's INIT. Every number A
  // sent was delivered, so B must find none lost and NAK none, in either
  // session, and the new session must deliver exactly once, in order.
  task test_rst_n_no_false_loss();
    gfl_hook_nak_watch naks = new(1, env);
    longint a_flits = 3500;
    longint release_cycle;
    longint b_down = -1;
    longint first_init = -1;
    bit [31:0] status;
    bit [31:0] b_lost;
    env.watchdog_limit = 400000;
    env.hook = naks;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();

    // E at B is left at 3500, so that B's window runs past 4095 and a mark
    // of 4095 passes about 600 numbers that A never sent.
    start_traffic(a_flits, 9000);
    wait_delivered_past(0, a_flits, 20000);
    env.clocks(500);
    env.read(1, GFL_REG_CNT_LOST, b_lost);
    env.compare(1, "CNT_LOST before rst_n", b_lost, 0, 0);
    env.read(1, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_STATE_LSB+:2] != GFL_LINK_UP || status[GFL_LS_PEER_VALID_BIT] != 1'b1 ||
        status[GFL_LS_PEER_EPOCH_LSB+:2] != 2'd0) begin
      env.error($sformatf("B LINK_STATUS 0x%08h before rst_n: not UP with peer epoch 0", status));
    end
    $display("INFO A to B delivered %0d flits, rst_n of A at cycle %0d", env.board[0].delivered, env.cycle);

    // RST_N OF A ALONE
    reset_event();
    env.assert_reset(0, 20);
    release_cycle = env.reset_release[0];
    env.read(0, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_EPOCH_LSB+:2] != 2'd0) env.error($sformatf("A epoch after rst_n is %0d", status[5:4]));
    fork
      begin
        env.set_rates();
        env.program_end(0);
      end
      begin
        longint deadline = env.cycle + 20000;
        while (b_down < 0 && env.cycle < deadline) begin
          env.read(1, GFL_REG_LINK_STATUS, status);
          if (status[GFL_LS_STATE_LSB+:2] != GFL_LINK_UP) b_down = env.cycle;
          else env.clocks(2);
        end
      end
    join
    foreach (env.model[0].init_cycle[i]) begin
      if (env.model[0].init_cycle[i] >= release_cycle) begin
        first_init = env.model[0].init_cycle[i];
        break;
      end
    end
    $display("INFO A released at %0d, first INIT left A at %0d, B left UP by %0d", release_cycle, first_init, b_down);
    if (b_down < 0) env.error("B did not leave UP within 20000 cycles of the rst_n of A");
    else if (first_init < 0 || b_down < first_init) begin
      env.error($sformatf("B left UP by cycle %0d, before any INIT of A after rst_n (first at %0d)", b_down, first_init));
    end
    wait_back_up();

    // TRAFFIC IN THE NEW SESSION
    // B's flits lost at the reset are only passed over once later ones
    // arrive, so B keeps sending from the old session's count.
    env.source[0].start(3000);
    finish_traffic(1'b0, 150000);

    // B'S COUNTS OVER BOTH SESSIONS
    env.compare(1, "CNT_LOST", env.link_count[1][13], 0, 0);
    env.compare(1, "CNT_NAK_TX", env.link_count[1][4], 0, 0);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1);
    $display("INFO B put %0d NAK flits on its lanes", naks.nak_cycle.size());
    foreach (naks.nak_cycle[i]) begin
      if (i >= 5) break;
      env.error($sformatf("B sent a NAK at cycle %0d, epoch %0d, base %0d, %0d numbers, and A lost none",
                          naks.nak_cycle[i], naks.nak_epoch[i], naks.nak_base[i], $countones(naks.nak_map[i])));
    end
  endtask

endclass
