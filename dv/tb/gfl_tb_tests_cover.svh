// Spoils the first transmission and the first replay of chosen flits
class gfl_hook_replay_lost extends gfl_tb_hook;
  int dir;
  longint targets[$];
  int spoiled[longint];

  function new(int dir);
    this.dir = dir;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir != dir) return 1'b0;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_DATA) begin
        longint index = longint'(flits[k].payload[31:0]);
        foreach (targets[t]) begin
          if (targets[t] == index && (!spoiled.exists(index) || spoiled[index] < 2)) begin
            spoiled[index] = spoiled.exists(index) ? spoiled[index] + 1 : 1;
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction
endclass

// Top-level tests that reach cover points and RTL branches the others leave
class gfl_cover_tests extends gfl_selective_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_cover_config_min": test_cover_config_min();
      "top_cover_w1c": test_cover_w1c();
      "top_cover_bad_markers": test_cover_bad_markers();
      "top_cover_linkdown": test_cover_linkdown();
      "top_cover_init_reorder": test_cover_init_reorder(8);
      "top_cover_init_skew": test_cover_init_reorder(32);
      "top_cover_holdoff_skip": test_cover_holdoff_skip();
      default: found = 1'b0;
    endcase
  endtask

  // Register values below their minimum, which act as the minimum
  task test_cover_config_min();
    env.watchdog_limit = 200000;
    env.window = 1;
    env.lock_good = 0;
    env.loss_bad = 0;
    env.loss_uncorr = 0;
    env.clocks(20);
    env.write(0, GFL_REG_MARKER_IVL, 0);
    env.write(0, GFL_REG_MARKER_IVL, env.marker_ivl);
    env.bring_up();
    env.clear_counters();
    start_traffic(300, 300);
    finish_traffic(1'b1, 100000);
    expect_no_naks();
  endtask

  // IRQ_STATUS cleared back to back on A while a lane soft reset of B takes
  // A's RX lane out of lock and back
  task test_cover_w1c();
    env.watchdog_limit = 200000;
    env.bring_up();
    unanchor();
    for (int round = 0; round < 3; round++) begin
      gfl_apb_req last;
      fork
        begin
          env.clocks(rng.range(5, 30));
          env.write(1, GFL_REG_LANE_RST, 32'h04);
          env.clocks(2500);
          env.write(1, GFL_REG_LANE_RST, 32'h00);
        end
        begin
          for (int i = 0; i < 4000; i++) last = env.apb[0].post(1'b1, GFL_REG_IRQ_STATUS, 32'hf);
          env.apb[0].wait_done(last);
        end
      join
      env.clocks(2000);
    end
    wait_back_up();
    env.write(0, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
    env.write(0, GFL_REG_IRQ_STATUS, 32'hff);
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 0, 1 << GFL_IRQ_LANE, "IRQ_STATUS with the lane bits clear");
    env.write(0, GFL_REG_LANE_RST, 32'h04);
    env.clocks(50);
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LANE, 1 << GFL_IRQ_LANE,
                            "IRQ_STATUS after a lane soft reset");
    env.write(0, GFL_REG_LANE_RST, 32'h00);
    wait_back_up();
  endtask

  // Marker bit errors on one lane until the far aligner drops it, then relock
  task test_cover_bad_markers();
    gfl_lane_model lane = env.lanes[0][3];
    env.watchdog_limit = 200000;
    env.bring_up();
    env.clear_counters();
    lane.marker_bit_errors = 40;
    lane.inject = 1'b1;
    lane.maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    env.clocks((env.loss_bad + 3) * 34 * env.marker_ivl * 2);
    lane.marker_bit_errors = 0;
    lane.inject = 1'b0;
    env.clocks((env.lock_good + 3) * 34 * env.marker_ivl * 2);
    lane.maybe_lost_until = env.cycle + 6 * (34 * env.marker_ivl + 1);
    env.lock_loss_low[1][3] = 1;
    env.lock_loss_high[1][3] = 1;
    start_traffic(600, 600);
    finish_traffic(1'b1, 100000);
  endtask

  // B's TX lanes fall silent until A leaves UP by the link-down timeout
  task test_cover_linkdown();
    env.watchdog_limit = 300000;
    env.linkdown_timeout = 3000;
    env.bring_up();
    env.clear_counters();
    start_traffic(500, 500);
    env.wait_delivered(50000);
    reset_event();
    for (int l = 0; l < 8; l++) begin
      env.lanes[1][l].mode = GFL_LANE_SILENT;
      env.lanes[1][l].maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    end
    env.clocks(env.nobeat_timeout + env.linkdown_timeout + 2000);
    for (int l = 0; l < 8; l++) begin
      env.lanes[1][l].mode = GFL_LANE_NORMAL;
      env.lanes[1][l].maybe_lost_until = env.cycle + 6 * (34 * env.marker_ivl + 1);
    end
    wait_back_up();
    start_traffic(500, 500);
    finish_traffic(1'b0, 100000);
    env.compare(0, "CNT_REINIT", longint'(env.link_count[0][12]), 1, 100);
  endtask

  // INITs sent closer together than one lane's skew arrive out of order, so
  // an INIT from before the peer stored our epoch lands in the UP guard.
  task test_cover_init_reorder(int period);
    env.watchdog_limit = 200000;
    env.init_period = period;
    for (int d = 0; d < 2; d++) env.lanes[d][6].skew = 48;
    env.bring_up();
    env.clear_counters();
    start_traffic(400, 400);
    finish_traffic(1'b1, 100000);
  endtask

  // The first replay of a flit is lost too, and the NAK repeated within the
  // holdoff period is ignored.
  task test_cover_holdoff_skip();
    gfl_hook_replay_lost hook = new(0);
    env.watchdog_limit = 300000;
    env.nak_period = 300;
    env.holdoff_period = 3000;
    env.ack_timeout = 40000;
    hook.targets.push_back(200);
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    start_traffic(1500, 300);
    finish_traffic(1'b1, 150000);
    if (!hook.spoiled.exists(200) || hook.spoiled[200] != 2) env.error("flit 200 and its first replay were not both spoiled");
  endtask

endclass
