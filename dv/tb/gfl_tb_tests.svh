// Top-level tests, selected with +test=NAME
class gfl_top_tests;
  gfl_tb_env env;
  gfl_tb_rng rng;

  // LINK SOFT RESETS
  longint down_from[2][$];
  longint down_to[2][$];
  longint back_up_at;

  function new(gfl_tb_env env);
    this.env = env;
    rng = new(env.seed, 3);
  endfunction

  task run();
    $display("INFO test %s seed %0d", env.test_name, env.seed);
    case (env.test_name)
      "top_traffic_pam4x8": test_traffic_pam4x8();
      "top_slot_positions": test_slot_positions();
      "top_no_nak_under_load": test_no_nak_under_load();
      "top_ctrl_ahead_of_data": test_ctrl_ahead_of_data();
      "top_random_errors": test_random_errors();
      "top_seq_wrap_replay": test_seq_wrap_replay();
      "top_uncorr_oldest": test_uncorr_oldest();
      "top_nak_lost": test_nak_lost();
      "top_marker_boundary": test_marker_boundary();
      "top_rst_n_traffic": test_rst_n_traffic();
      "top_link_soft_reset": test_link_soft_reset();
      "top_lane_soft_reset": test_lane_soft_reset();
      "top_rst_equal_epoch": test_rst_equal_epoch();
      "top_init_lost": test_init_lost();
      "top_soft_reset_wrap": test_soft_reset_wrap();
      "top_rx_hold_reinit": test_rx_hold_reinit();
      "top_holdoff_alias": test_holdoff_alias();
      "top_lane_removal": test_lane_removal();
      "top_one_lane_relock": test_one_lane_relock();
      "top_backpressure_long": test_backpressure_long();
      "top_latency": test_latency();
      "top_goodput": test_goodput();
      "top_goodput_mix": test_goodput_mix();
      "top_apb_regs": test_apb_regs();
      "top_rst_n_during_init": test_rst_n_during_init();
      "top_init_guard_round_trip": test_init_guard_round_trip();
      "top_reinit_during_init": test_reinit_during_init();
      "top_dup_small_window": test_dup_small_window();
      "top_mark_wrap_idle_lane": test_mark_wrap_idle_lane();
      default: begin
        bit found;
        run_more(found);
        if (!found) env.error($sformatf("unknown test %s", env.test_name));
      end
    endcase
    env.finish();
  endtask

  // Tests of later releases live in subclasses, which add their names here
  virtual task automatic run_more(output bit found);
    found = 1'b0;
  endtask

  // HELPERS
  function void random_skew(int max_beats);
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) env.lanes[d][l].skew = rng.range(0, max_beats);
  endfunction

  function void set_delay(int cycles);
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) env.lanes[d][l].delay = cycles;
  endfunction

  function void set_errors(int dir, int lane, int p_corr, int p_uncorr, int p_burst);
    env.lanes[dir][lane].p_corr = p_corr;
    env.lanes[dir][lane].p_uncorr = p_uncorr;
    env.lanes[dir][lane].p_burst = p_burst;
    env.lanes[dir][lane].burst_max_bits = 120;
  endfunction

  function void full_load();
    for (int id = 0; id < 2; id++) begin
      env.source[id].gap_pct = 0;
      env.source[id].weight_both = 1;
      env.source[id].weight_low = 0;
      env.source[id].weight_high = 0;
      env.source[id].weight_none = 0;
      env.sink[id].ready_pct = 100;
    end
  endfunction

  function void unanchor();
    env.model[0].anchored = 1'b0;
    env.model[1].anchored = 1'b0;
  endfunction

  function void reset_event();
    env.board[0].reset_event(env.cycle);
    env.board[1].reset_event(env.cycle);
    unanchor();
  endfunction

  task start_traffic(longint flits_a, longint flits_b);
    env.phase = "traffic";
    env.source[0].start(flits_a);
    env.source[1].start(flits_b);
  endtask

  task stop_traffic();
    env.source[0].remaining = 0;
    env.source[1].remaining = 0;
  endtask

  // Ends every traffic test: deliver, settle, read and compare counters
  task finish_traffic(bit strict, int timeout);
    env.wait_delivered(timeout);
    env.set_injection(1'b0);
    env.phase = "drain";
    env.clocks(3000);
    env.read_counters();
    env.check_counters(strict);
    if (strict) begin
      for (int d = 0; d < 2; d++) begin
        void'(env.model[d].check_replayed());
        void'(env.model[d].check_naked());
      end
    end
  endtask

  function void expect_no_stale();
    env.compare(0, "CNT_STALE", env.link_count[0][8], 0, 0);
    env.compare(1, "CNT_STALE", env.link_count[1][8], 0, 0);
  endfunction

  task expect_no_naks();
    for (int d = 0; d < 2; d++) begin
      if (env.model[d].nak_tx != 0 || env.model[d].replay_tx != 0) begin
        env.error($sformatf("%s: %0d NAK flits and %0d replays with no codeword lost", env.model[d].name,
                            env.model[d].nak_tx, env.model[d].replay_tx));
      end
    end
  endtask

  task wait_back_up(int timeout = 80000);
    longint up_cycle;
    env.phase = "re-initialization";
    env.wait_up(timeout, up_cycle);
    env.board[0].link_back_up(env.cycle);
    env.board[1].link_back_up(env.cycle);
    back_up_at = env.cycle;
    $display("INFO link back up at cycle %0d", env.cycle);
    env.phase = "traffic";
  endtask

  // Link soft reset of one end; the write that ends it is followed in the
  // next cycle by an APB read.
  task link_soft_reset(int id, int hold);
    gfl_apb_req release_req;
    gfl_apb_req first_req;
    bit [31:0] status;
    longint from_cycle;
    env.read(id, GFL_REG_LINK_STATUS, status);
    env.write(id, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    from_cycle = env.cycle;
    note_down(id, from_cycle, status[GFL_LS_EPOCH_LSB+:2] + 2'd1);
    env.clocks(hold);
    release_req = env.apb[id].post(1'b1, GFL_REG_LINK_CTRL, 0, 0, GFL_APB_ACT_SOFT_RESET, 0);
    first_req = env.apb[id].post(1'b0, GFL_REG_ID, 0);
    env.apb[id].wait_done(first_req);
    check_first_access(release_req, first_req, "link soft reset");
    note_up(id, release_req.done_cycle + 2);
  endtask

  // The spell is open until the release, so flits are checked as they leave
  function void note_down(int id, longint from_cycle, bit [1:0] epoch);
    down_from[id].push_back(from_cycle);
    down_to[id].push_back(64'h7fff_ffff_ffff_ffff);
    env.model[id].note_down(from_cycle, 64'h7fff_ffff_ffff_ffff, epoch);
  endfunction

  function void note_up(int id, longint to_cycle);
    down_to[id][down_to[id].size()-1] = to_cycle;
    env.model[id].down_to[env.model[id].down_to.size()-1] = to_cycle;
  endfunction

  // Counts a link soft reset of one end fixes. Its DOWN slots are INIT, so
  // neither end drops a flit as stale, and the peer drops as not UP only
  // what the reset end sent before its DOWN spell or after it came UP again.
  // The reset end drops every plain flit it takes while DOWN. Decode and
  // merge latency move a flit's classification by up to 150 cycles.
  function void expect_link_drops(int id);
    longint first = down_from[id][0];
    longint lower = 0;
    longint upper_reset = env.model[1-id].plain_between(first - 200, back_up_at);
    longint upper_peer = env.model[id].plain_between(first - 200, back_up_at);
    foreach (down_from[id][i]) begin
      lower += env.model[1-id].plain_between(down_from[id][i] + 3, down_to[id][i] - 150);
      $display("INFO DOWN spell %0d to %0d: %0d INIT flits left the reset end, %0d plain flits from the peer",
               down_from[id][i], down_to[id][i], env.model[id].inits_between(down_from[id][i], down_to[id][i], 6'h00, 6'h00),
               env.model[1-id].plain_between(down_from[id][i], down_to[id][i]));
    end
    $display("INFO %0d DOWN flits checked, %0d plain flits reached the reset end while DOWN",
             env.model[id].down_flits, lower);
    if (env.model[id].down_flits == 0) env.error("no flit left the reset end while DOWN");
    env.compare(id, "CNT_STALE", env.link_count[id][8], 0, 0);
    env.compare(1 - id, "CNT_STALE", env.link_count[1-id][8], 0, 0);
    env.compare(id, "CNT_NOT_UP_DROP", env.link_count[id][14], lower, upper_reset);
    env.compare(1 - id, "CNT_NOT_UP_DROP", env.link_count[1-id][14], 0, upper_peer);
  endfunction

  function void check_first_access(gfl_apb_req release_req, gfl_apb_req first_req, string what);
    if (first_req.setup_cycle != release_req.done_cycle + 1 || first_req.done_cycle != first_req.setup_cycle + 1) begin
      env.error($sformatf("APB access after %s: setup %0d, done %0d, release written at %0d", what,
                          first_req.setup_cycle, first_req.done_cycle, release_req.done_cycle));
    end
    if (first_req.slverr || first_req.rdata != GFL_ID_VALUE) begin
      env.error($sformatf("APB read of ID in the first cycle after %s returned 0x%08h slverr %0d",
                          what, first_req.rdata, first_req.slverr));
    end
  endfunction

  // rst_n of one end mid-traffic: an APB read starts in the first cycle
  // after the release, the source keeps its beat on offer, and the end is
  // programmed again.
  task reset_mid_traffic(int id, int hold);
    gfl_apb_req first_req;
    reset_event();
    first_req = env.apb[id].post(1'b0, GFL_REG_ID, 0, 64'h7fff_ffff_ffff_ffff);
    first_req.at_release = 1'b1;
    env.assert_reset(id, hold);
    if (!env.source[id].offering) env.error("source had no beat on offer when rst_n was released");
    env.apb[id].wait_done(first_req);
    if (first_req.setup_cycle != env.reset_release[id] + 2 || first_req.done_cycle != first_req.setup_cycle + 1) begin
      env.error($sformatf("APB access after rst_n: setup %0d, done %0d, first edge with rst_n high %0d",
                          first_req.setup_cycle, first_req.done_cycle, env.reset_release[id]));
    end
    if (first_req.slverr || first_req.rdata != GFL_ID_VALUE) begin
      env.error($sformatf("APB read of ID after rst_n returned 0x%08h slverr %0d", first_req.rdata,
                          first_req.slverr));
    end
    $display("INFO first APB access after rst_n: setup %0d, done %0d", first_req.setup_cycle,
             first_req.done_cycle);
    env.set_rates();
    env.program_end(id);
  endtask

  // GOODPUT MEASUREMENT
  // Flits delivered per cycle at each RX client over a window, with each
  // lane's share of first transmissions checked against the model
  task measure_rate(int cycles, output real rate_ab, output real rate_ba);
    longint start_delivered[2];
    longint start_uncorr[2];
    longint start_first[2][8];
    longint start_other[2][8];
    longint start_cycle = env.cycle;
    for (int d = 0; d < 2; d++) begin
      start_delivered[d] = env.board[d].delivered;
      start_uncorr[d] = uncorr_total(d);
      for (int l = 0; l < 8; l++) begin
        start_first[d][l] = env.model[d].data_per_lane[l];
        start_other[d][l] = env.model[d].replay_per_lane[l] + env.model[d].other_per_lane[l];
      end
    end
    env.clocks(cycles);
    rate_ab = real'(env.board[0].delivered - start_delivered[0]) / real'(env.cycle - start_cycle);
    rate_ba = real'(env.board[1].delivered - start_delivered[1]) / real'(env.cycle - start_cycle);
    for (int d = 0; d < 2; d++) begin
      longint first[8];
      longint other[8];
      for (int l = 0; l < 8; l++) begin
        first[l] = env.model[d].data_per_lane[l] - start_first[d][l];
        other[l] = env.model[d].replay_per_lane[l] + env.model[d].other_per_lane[l] - start_other[d][l];
      end
      window_uncorr[d] = uncorr_total(d) - start_uncorr[d];
      check_shares(d, first, other);
    end
  endtask

  longint window_uncorr[2];  // uncorrectable codewords in the last window

  function longint uncorr_total(int dir);
    longint total = 0;
    for (int r = 0; r < 8; r++) total += env.model[dir].uncorr_cw[r];
    return total;
  endfunction

  // Lane shares of first transmissions by the weighted deficit rule. A
  // replay, NAK or STATUS takes a slot a first transmission would have had,
  // so each lane is allowed its own such flits, 2% of its share and two
  // codewords at the window edges.
  function void check_shares(int dir, longint first[8], longint other[8]);
    int eligible = env.lane_mask & env.data_mask[dir];
    int weight_sum = 0;
    longint total = 0;
    string line = "";
    for (int l = 0; l < 8; l++) begin
      if (eligible[l]) weight_sum += env.rate[l] == GFL_TB_NRZ ? 1 : 2;
      total += first[l];
    end
    if (weight_sum == 0) return;
    for (int l = 0; l < 8; l++) begin
      real expected = eligible[l] ? real'(total) * real'(env.rate[l] == GFL_TB_NRZ ? 1 : 2) / real'(weight_sum) : 0.0;
      real tolerance = 0.02 * expected + real'(other[l]) + 10.0;
      real deviation = real'(first[l]) - expected;
      if (!eligible[l]) continue;
      line = {line, $sformatf(" %0d:%0d/%0.0f", l, first[l], expected)};
      if (deviation > tolerance || -deviation > tolerance) begin
        line = {line, "(out)"};
        env.error($sformatf("%s: lane %0d carried %0d first transmissions of %0d, model expects %0.0f within %0.0f",
                            env.model[dir].name, l, first[l], total, expected, tolerance));
      end
    end
    $display("INFO %s lane shares (lane:seen/expected)%s", env.model[dir].name, line);
  endfunction

  // Complete flit loop: with a window of 2 at A, tready falls when a lone
  // flit is taken and rises again once its ack has retired it. Samples whose
  // flit was replayed are left out, and the loop is their mean.
  task measure_loop(int samples, output int loop);
    int values[$];
    longint deadline;
    longint index;
    int total = 0;
    env.write(0, GFL_REG_WINDOW, 2);
    env.source[0].lone = 1'b0;
    env.source[0].gap_pct = 0;
    env.clocks(200);
    for (int i = 0; i < samples; i++) begin
      deadline = env.cycle + 40000;
      while ((env.source[0].offering || env.source[0].remaining > 0 || env.vif[0].s_axis_tready !== 1'b1 ||
              env.outstanding(0) != 0) && env.cycle < deadline) begin
        env.clocks(1);
      end
      env.clocks(rng.range(200, 400));
      env.probe_accept = -1;
      env.probe_ready = -1;
      index = env.source[0].next_index;
      env.source[0].start(1);
      while ((env.probe_accept < 0 || env.probe_ready < 0) && env.cycle < deadline) env.clocks(1);
      if (env.probe_ready < 0) begin
        env.error("no ack came back for the loop probe");
        break;
      end
      if (env.model[0].replays.exists(index)) continue;
      values.push_back(int'(env.probe_ready - env.probe_accept));
    end
    loop = -1;
    foreach (values[i]) total += values[i];
    if (values.size() > 0) loop = total / values.size();
    if (values.size() > 0) begin
      string line = "";
      foreach (values[i]) line = {line, $sformatf(" %0d", values[i])};
      $display("INFO loop probe samples:%s, mean %0d cycles", line, loop);
    end
    if (loop < 0) env.error("no loop probe sample without a replay");
    env.write(0, GFL_REG_WINDOW, env.window);
    env.clocks(200);
  endtask

  function real lane_capacity(int mask);
    real total = 0.0;
    for (int l = 0; l < 8; l++) begin
      if (mask[l]) total += 5.0 / (34.0 + 1.0 / real'(env.marker_ivl)) * 59.0 / real'(gfl_tb_rate_den(env.rate[l]));
    end
    return total;
  endfunction

  task set_rates_live(int nrz_mask);
    for (int l = 0; l < 8; l++) env.rate[l] = nrz_mask[l] ? GFL_TB_NRZ : GFL_TB_PAM4;
    env.set_rates();
    fork
      env.write(0, GFL_REG_LANE_RATE, nrz_mask);
      env.write(1, GFL_REG_LANE_RATE, nrz_mask);
    join
  endtask

  task set_data_lanes(int mask);
    fork
      env.write(0, GFL_REG_LANE_DATA_EN, mask, GFL_APB_ACT_DATA_EN, mask);
      env.write(1, GFL_REG_LANE_DATA_EN, mask, GFL_APB_ACT_DATA_EN, mask);
    join
  endtask

  // TESTS
  task test_traffic_pam4x8();
    env.watchdog_limit = 200000;
    random_skew(48);
    env.sink[0].ready_pct = 70;
    env.sink[1].ready_pct = 70;
    env.bring_up();
    env.clear_counters();
    start_traffic(6000, 6000);
    finish_traffic(1'b1, 100000);
    expect_no_naks();
  endtask

  task test_slot_positions();
    env.watchdog_limit = 200000;
    random_skew(4);
    env.bring_up();
    env.clear_counters();
    env.measure_latency = 1'b1;
    env.source[0].lone = 1'b1;
    env.source[1].lone = 1'b1;
    env.source[0].lone_gap_max = 90;
    env.source[1].lone_gap_max = 90;
    start_traffic(150, 150);
    env.wait_delivered(60000);
    for (int s = 0; s < 5; s++) begin
      $display("INFO lone flits in slot %0d: %0d", s, env.latency_count[s]);
      if (env.latency_count[s] == 0) env.error($sformatf("no lone flit went out in slot %0d", s));
    end
    env.source[0].lone = 1'b0;
    env.source[1].lone = 1'b0;
    env.source[0].gap_pct = 85;
    env.source[1].gap_pct = 85;
    start_traffic(800, 800);
    finish_traffic(1'b1, 60000);
    expect_no_naks();
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < 8; l++) begin
        for (int slot = 0; slot < 5; slot++) begin
          if (env.cover_slot_type[d][l][slot][GFL_TYPE_DATA] == 0 || env.cover_slot_type[d][l][slot][GFL_TYPE_NULL] == 0) begin
            env.error($sformatf("%s lane %0d slot %0d never carried both DATA and NULL", env.model[d].name, l, slot));
          end
        end
      end
    end
  endtask

  task test_no_nak_under_load();
    env.watchdog_limit = 200000;
    env.status_period = 32;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(6000, 6000);
    finish_traffic(1'b1, 100000);
    expect_no_naks();
  endtask

  task test_ctrl_ahead_of_data();
    env.watchdog_limit = 250000;
    env.lane_mask = 8'h01;
    env.data_mask[0] = 8'h01;
    env.data_mask[1] = 8'h01;
    env.status_period = 16;
    env.source[0].gap_pct = 30;
    env.source[1].gap_pct = 30;
    env.bring_up();
    env.clear_counters();
    start_traffic(1200, 1200);
    finish_traffic(1'b1, 150000);
    expect_no_naks();
  endtask

  task test_random_errors();
    int perm[8];
    env.watchdog_limit = 300000;
    random_skew(16);
    for (int d = 0; d < 2; d++) begin
      foreach (perm[l]) perm[l] = l;
      perm.shuffle();
      for (int l = 0; l < 8; l++) begin
        // lane crossing: TX lane l lands on RX lane perm[l]
        env.lanes[d][l].rx_lane = perm[l];
        set_errors(d, l, 20000, 1500, 1000);
      end
    end
    env.bring_up();
    env.clear_counters();
    env.set_injection(1'b1);
    start_traffic(5000, 5000);
    finish_traffic(1'b1, 200000);
    for (int d = 0; d < 2; d++) begin
      $display("INFO %s: %0d DATA copies lost on the lanes, %0d replays, %0d NAKs", env.model[d].name,
               env.model[d].destroyed_data, env.model[d].replay_tx, env.model[d].nak_tx);
      if (env.model[d].destroyed_data == 0) env.error($sformatf("%s: no DATA was lost, the test proves nothing", env.model[d].name));
    end
  endtask

  // Flits 4093 and 4098 (number 2 of the next lap) are lost, so one NAK map
  // and the replays it asks for straddle the wrap.
  task test_seq_wrap_replay();
    gfl_hook_first_tx hook = new(0);
    env.watchdog_limit = 250000;
    hook.targets.push_back(4093);
    hook.targets.push_back(4098);
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(5600, 1500);
    finish_traffic(1'b1, 150000);
    if (hook.hit.size() != 2) env.error($sformatf("%0d of the two codewords were spoiled", hook.hit.size()));
    if (!env.model[0].replays.exists(4093)) env.error("flit 4093 was not replayed");
    if (!env.model[0].replays.exists(4098)) env.error("flit 4098, number 2 after the wrap, was not replayed");
  endtask

  task test_uncorr_oldest();
    gfl_hook_first_tx hook = new(0);
    env.watchdog_limit = 250000;
    hook.targets.push_back(8);
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    for (int burst = 0; burst < 10; burst++) begin
      env.source[0].start(4);
      env.wait_delivered(30000);
      env.clocks(rng.range(200, 500));
    end
    finish_traffic(1'b1, 30000);
    if (hook.hit.size() != 1) env.error("the codeword carrying flit 8 was not spoiled");
    if (!env.model[0].replays.exists(8)) env.error("flit 8 was not replayed");
    if (env.link_count[0][6] != 0) env.error("A needed an ack timeout to recover the oldest flit");
  endtask

  task test_nak_lost();
    gfl_hook_nak hook = new(0);
    env.watchdog_limit = 250000;
    env.nak_period = 1024;
    env.ack_timeout = 4096;
    hook.targets.push_back(300);
    // Every NAK goes out twice, so both copies of the first one are spoiled
    hook.naks_to_spoil = 2;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    start_traffic(2500, 600);
    finish_traffic(1'b1, 100000);
    if (hook.hit.size() != 1 || hook.naks_spoiled != 2) begin
      env.error($sformatf("expected flit 300 and two NAK copies spoiled, got %0d and %0d", hook.hit.size(),
                          hook.naks_spoiled));
    end
    if (env.link_count[1][4] < 4 && env.link_count[0][6] == 0) begin
      env.error("the lost NAK was neither sent again nor covered by an ack timeout");
    end
  endtask

  task test_marker_boundary();
    env.watchdog_limit = 400000;
    env.marker_ivl = 4;
    random_skew(8);
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < 8; l++) begin
        env.lanes[d][l].bit_offset = rng.range(1, 159);
        env.lanes[d][l].jitter_den = 6;
        env.lanes[d][l].marker_bit_errors = GFL_MARKER_MAX_ERR;
      end
    end
    env.bring_up(80000);
    env.clear_counters();
    env.set_injection(1'b1);
    start_traffic(2000, 2000);
    finish_traffic(1'b1, 100000);
    expect_no_naks();
  endtask

  task test_rst_n_traffic();
    env.watchdog_limit = 400000;
    random_skew(48);
    env.lanes[0][0].skew = 48;
    env.lanes[1][0].skew = 48;
    env.lanes[0][7].skew = 0;
    env.lanes[1][7].skew = 0;
    full_load();
    env.sink[0].ready_pct = 90;
    env.sink[1].ready_pct = 90;
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 9000);
    env.clocks(3000);
    reset_mid_traffic(0, 20);
    wait_back_up();
    finish_traffic(1'b0, 200000);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1000);
    expect_no_stale();
  endtask

  task test_link_soft_reset();
    env.watchdog_limit = 400000;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 9000);
    env.clocks(3000);
    reset_event();
    link_soft_reset(0, 300);
    wait_back_up();
    finish_traffic(1'b0, 200000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 1, 1000);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1000);
    expect_link_drops(0);
  endtask

  task test_lane_soft_reset();
    gfl_apb_req release_req;
    gfl_apb_req first_req;
    env.watchdog_limit = 400000;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 9000);
    env.clocks(3000);
    // Codewords cut by the lane reset are not seen by the lane decoder, so
    // the NAK contents are not checked from here on.
    unanchor();
    env.write(0, GFL_REG_LANE_RST, 8'h08);
    env.clocks(400);
    release_req = env.apb[0].post(1'b1, GFL_REG_LANE_RST, 0);
    first_req = env.apb[0].post(1'b0, GFL_REG_ID, 0);
    env.apb[0].wait_done(first_req);
    check_first_access(release_req, first_req, "lane soft reset");
    if (!env.source[0].offering) env.error("source had no beat on offer after the lane soft reset");
    finish_traffic(1'b0, 200000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 0, 0);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 0, 0);
  endtask

  task test_rst_equal_epoch();
    bit [31:0] status;
    env.watchdog_limit = 400000;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    env.read(1, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_PEER_VALID_BIT] != 1'b1 || status[GFL_LS_PEER_EPOCH_LSB+:2] != 2'd0) begin
      env.error($sformatf("B LINK_STATUS 0x%08h: peer epoch 0 not stored", status));
    end
    start_traffic(9000, 9000);
    env.clocks(env.init_guard + 2000);
    reset_mid_traffic(0, 20);
    env.read(0, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_EPOCH_LSB+:2] != 2'd0) env.error($sformatf("A epoch after rst_n is %0d", status[5:4]));
    wait_back_up();
    finish_traffic(1'b0, 200000);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1000);
    expect_no_stale();
  endtask

  task test_init_lost();
    gfl_hook_init hook = new(env.seed);
    env.watchdog_limit = 300000;
    random_skew(48);
    hook.percent = 60;
    hook.armed = 1'b1;
    env.hook = hook;
    env.bring_up(150000);
    hook.armed = 1'b0;
    env.clocks(500);
    $display("INFO codewords with INIT spoiled during bring-up: %0d", hook.spoiled);
    if (hook.spoiled == 0) env.error("no INIT was lost during bring-up");
    env.clear_counters();
    start_traffic(1500, 1500);
    finish_traffic(1'b1, 100000);
  endtask

  task test_soft_reset_wrap();
    bit [31:0] status;
    int epoch_before;
    env.watchdog_limit = 400000;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 9000);
    env.clocks(2000);
    env.read(0, GFL_REG_LINK_STATUS, status);
    epoch_before = status[GFL_LS_EPOCH_LSB+:2];
    reset_event();
    for (int i = 0; i < 4; i++) begin
      link_soft_reset(0, 40);
      env.clocks(rng.range(60, 200));
    end
    env.read(0, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_EPOCH_LSB+:2] != 2'(epoch_before)) begin
      env.error($sformatf("A epoch %0d after four link soft resets, %0d before", status[5:4], epoch_before));
    end
    wait_back_up();
    finish_traffic(1'b0, 200000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 4, 1000);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1000);
    expect_link_drops(0);
  endtask

  task test_rx_hold_reinit();
    bit [1919:0] held;
    env.watchdog_limit = 400000;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 2000);
    env.clocks(2000);
    env.sink[1].hold_low = 1'b1;
    env.clocks(100);
    if (env.vif[1].m_axis_tvalid !== 1'b1) env.error("B offered no beat while its client held tready low");
    held = env.vif[1].m_axis_tdata;
    reset_event();
    link_soft_reset(0, 300);
    env.clocks(3000);
    if (env.vif[1].m_axis_tvalid !== 1'b1 || env.vif[1].m_axis_tdata !== held) begin
      env.error("B's offered beat did not survive the re-initialization");
    end
    env.sink[1].hold_low = 1'b0;
    wait_back_up();
    finish_traffic(1'b0, 200000);
    expect_link_drops(0);
  endtask

  task test_holdoff_alias();
    gfl_hook_first_tx hook = new(0);
    gfl_tb_dir_model ab;
    env.watchdog_limit = 250000;
    env.holdoff_period = 8000;
    env.nak_period = 6000;
    env.ack_timeout = 30000;
    hook.targets.push_back(100);
    hook.targets.push_back(1124);
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(3000, 300);
    finish_traffic(1'b1, 150000);
    ab = env.model[0];
    if (hook.hit.size() != 2) env.error($sformatf("%0d of the two chosen flits were spoiled", hook.hit.size()));
    foreach (hook.hit[i]) begin
      longint index = hook.hit[i];
      int count = ab.replays.exists(index) ? ab.replays[index] : 0;
      // One replay, placed twice
      if (count != 2) env.error($sformatf("flit %0d replayed %0d times, one replay is two copies", index, count));
      if (ab.first_good_replay_rx.exists(index) && ab.destroyed_first_rx.exists(index)) begin
        longint wait_cycles = ab.first_good_replay_rx[index] - ab.destroyed_first_rx[index];
        $display("INFO flit %0d recovered %0d cycles after it was lost", index, wait_cycles);
        if (wait_cycles > env.nak_period / 2) env.error($sformatf("flit %0d waited %0d cycles for its replay", index, wait_cycles));
      end
    end
    if (env.link_count[0][6] != 0) env.error("A needed an ack timeout");
  endtask

  task test_lane_removal();
    env.watchdog_limit = 400000;
    random_skew(48);
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) if (l != 5) set_errors(d, l, 10000, 800, 0);
    env.bring_up();
    env.clear_counters();
    env.set_injection(1'b1);
    start_traffic(9000, 9000);
    env.clocks(2500);
    set_data_lanes(8'hdf);
    env.clocks(1500);
    env.lane_mask = 8'hdf;
    fork
      env.write(0, GFL_REG_LANE_TX_EN, 8'hdf);
      env.write(1, GFL_REG_LANE_TX_EN, 8'hdf);
    join
    finish_traffic(1'b0, 200000);
    for (int id = 0; id < 2; id++) begin
      env.compare(id, "CNT_ACK_TIMEOUT", env.link_count[id][6], 0, 0);
      env.compare(id, "CNT_LOST", env.link_count[id][13], 1, 100000);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
    end
  endtask

  task test_one_lane_relock();
    env.watchdog_limit = 300000;
    env.lane_mask = 8'h01;
    env.data_mask[0] = 8'h01;
    env.data_mask[1] = 8'h01;
    env.bring_up();
    env.clear_counters();
    env.source[1].gap_pct = 20;
    start_traffic(400, 3000);
    while (env.source[0].remaining > 0 || env.source[0].offering || env.outstanding(0) > 0) env.clocks(20);
    env.lanes[0][0].mode = GFL_LANE_SILENT;
    env.lanes[0][0].maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    env.clocks(env.nobeat_timeout + env.status_period + 800);
    env.lanes[0][0].mode = GFL_LANE_NORMAL;
    env.lanes[0][0].maybe_lost_until = env.cycle + 6 * (34 * env.marker_ivl + 1);
    env.source[0].start(1500);
    env.lock_loss_low[1][0] = 1;
    env.lock_loss_high[1][0] = 1;
    finish_traffic(1'b1, 200000);
    expect_no_naks();
  endtask

  task test_backpressure_long();
    env.watchdog_limit = 400000;
    env.ack_timeout = 40000;
    full_load();
    env.sink[1].ready_pct = 90;
    env.sink[1].stall_per_100k = 40;
    env.sink[1].stall_min = 3000;
    env.sink[1].stall_max = 6000;
    env.sink[0].stall_per_100k = 10;
    env.sink[0].stall_min = 1000;
    env.sink[0].stall_max = 2000;
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 2000);
    // Two stalls of B's client are placed for certain; the random ones come
    // on top.
    env.clocks(1500);
    env.sink[1].stall_until = env.cycle + 4000;
    env.clocks(5000);
    env.sink[1].stall_until = env.cycle + 5000;
    finish_traffic(1'b1, 300000);
    expect_no_naks();
    $display("INFO longest run of A's source blocked: %0d cycles", env.source[0].blocked_run_max);
    if (env.source[0].blocked_run_max < 1000) env.error("B's stalls never throttled A");
  endtask

  task latency_round(string mode);
    longint worst = 0;
    for (int s = 0; s < 5; s++) begin
      env.latency_max[s] = 0;
      env.latency_count[s] = 0;
    end
    env.source[0].lone = 1'b1;
    env.source[0].lone_gap_max = 90;
    env.source[0].start(200);
    env.wait_delivered(100000);
    for (int s = 0; s < 5; s++) begin
      $display("MEASURE top_latency_%s_slot%0d %0d cycles", mode, s, env.latency_max[s]);
      if (env.latency_count[s] == 0) env.error($sformatf("%s: no lone flit went out in slot %0d", mode, s));
      if (env.latency_max[s] > worst) worst = env.latency_max[s];
    end
    $display("MEASURE top_latency_%s_max %0d cycles", mode, worst);
    if (mode != "pam4_correcting" && worst > 150) begin
      env.error($sformatf("%s latency %0d cycles is over the 150-cycle target", mode, worst));
    end
  endtask

  // One full codeword per lane at once, so the flits of every lane meet at
  // the merge
  task latency_burst(string mode);
    longint worst = 0;
    for (int s = 0; s < 5; s++) begin
      env.latency_max[s] = 0;
      env.latency_count[s] = 0;
    end
    env.source[0].lone = 1'b0;
    env.source[0].gap_pct = 0;
    env.source[0].weight_both = 1;
    env.source[0].weight_low = 0;
    env.source[0].weight_high = 0;
    env.source[0].weight_none = 0;
    for (int round = 0; round < 12; round++) begin
      env.source[0].start(40);
      env.wait_delivered(20000);
      env.clocks(rng.range(100, 300));
    end
    for (int s = 0; s < 5; s++) if (env.latency_max[s] > worst) worst = env.latency_max[s];
    $display("MEASURE top_latency_%s_max %0d cycles", mode, worst);
    if (worst > 150) env.error($sformatf("%s latency %0d cycles is over the 150-cycle target", mode, worst));
  endtask

  task test_latency();
    env.watchdog_limit = 300000;
    set_delay(1);
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) env.lanes[d][l].jitter_den = 0;
    env.sink[0].ready_pct = 100;
    env.sink[1].ready_pct = 100;
    env.bring_up();
    env.clear_counters();
    env.measure_latency = 1'b1;
    latency_round("pam4");
    latency_burst("pam4_burst40");
    set_rates_live(8'hff);
    env.clocks(1000);
    latency_round("nrz");
    set_rates_live(8'h00);
    for (int l = 0; l < 8; l++) env.lanes[0][l].every_cw_corr = 1'b1;
    env.set_injection(1'b1);
    env.clocks(300);
    latency_round("pam4_correcting");
    finish_traffic(1'b1, 30000);
  endtask

  // Sets the lane delay and waits until every delay line holds just that
  // delay, which after a cut takes thousands of cycles
  task change_delay(int delay);
    longint deadline = env.cycle + 20000;
    bit settled = 1'b0;
    set_delay(delay);
    while (!settled && env.cycle < deadline) begin
      env.clocks(50);
      settled = 1'b1;
      for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) if (!env.lanes[d][l].settled()) settled = 1'b0;
    end
    if (!settled) env.error($sformatf("lane delay lines not settled at %0d cycles", delay));
    env.clocks(2 * delay + 400);
  endtask

  // Lane delay that gives the wanted complete loop. The loop grows by two
  // lane delays, so a few corrections settle it.
  task find_delay(int target, int first_guess, output int delay, output int loop);
    delay = first_guess;
    for (int step = 0; step < 4; step++) begin
      change_delay(delay);
      measure_loop(9, loop);
      $display("INFO loop %0d cycles at a lane delay of %0d", loop, delay);
      if (loop <= 0 || (loop >= target - 4 && loop <= target + 4)) break;
      if (delay == 1 && loop > target) break;
      delay = delay + (target - loop) / 2;
      if (delay < 1) delay = 1;
    end
  endtask

  // Run lengths of top_goodput, chosen from the simulator's speed
  int goodput_error_cycles = 90000;
  int goodput_clean_cycles = 20000;

  // Goodput at one lane delay under full load, with errors when asked and
  // then error-free. Within the specified loops the error-free figure must
  // reach 98% of the summed lane capacity in both directions.
  task goodput_point(string label, int delay, int loop, bit with_errors, bit in_range, bit check_target);
    real errors_ab, errors_ba, clean_ab, clean_ba;
    real capacity = lane_capacity(env.lane_mask);
    int nak_period = loop + 600 > 1024 ? 2048 : 1024;
    change_delay(delay);
    // NAK_PERIOD must exceed the loop with room for twice the holdoff
    if (nak_period != env.nak_period) begin
      env.nak_period = nak_period;
      fork
        env.write(0, GFL_REG_NAK_PERIOD, nak_period);
        env.write(1, GFL_REG_NAK_PERIOD, nak_period);
      join
    end
    if (with_errors) begin
      env.set_injection(1'b1);
      env.clocks(4 * loop + 4000);
      measure_rate(goodput_error_cycles, errors_ab, errors_ba);
      $display("MEASURE top_goodput_%s_with_errors %0.4f flits/cycle (B to A %0.4f, %0d and %0d uncorrectable codewords in %0d cycles)",
               label, errors_ab, errors_ba, window_uncorr[0], window_uncorr[1], goodput_error_cycles);
      for (int d = 0; d < 2; d++) env.model[d].recovery_report(label, env.cycle - longint'(goodput_error_cycles), env.cycle - 3000);
    end
    // Recovery of the last losses and the lane delay change settle first
    env.set_injection(1'b0);
    env.clocks(4 * loop + 3 * env.nak_period + 2000);
    measure_rate(goodput_clean_cycles, clean_ab, clean_ba);
    $display("MEASURE top_goodput_%s_error_free %0.4f flits/cycle (B to A %0.4f, capacity %0.4f)", label, clean_ab,
             clean_ba, capacity);
    if (in_range && (clean_ab < 0.98 * capacity || clean_ba < 0.98 * capacity)) begin
      env.error($sformatf("%s: error-free goodput %0.4f and %0.4f (A to B, B to A) below 98%% of the lane capacity %0.4f",
                          label, clean_ab, clean_ba, capacity));
    end
    if (!with_errors) return;
    $display("MEASURE top_goodput_%s_ratio %0.2f %%", label, 100.0 * errors_ab / clean_ab);
    $display("MEASURE top_goodput_%s_ratio_b_to_a %0.2f %%", label, 100.0 * errors_ba / clean_ba);
    if (check_target && (errors_ab < 0.98 * clean_ab || errors_ba < 0.98 * clean_ba)) begin
      env.error($sformatf("%s: goodput with errors %0.2f %% and %0.2f %% (A to B, B to A) of the error-free figure, target 98 %%",
                          label, 100.0 * errors_ab / clean_ab, 100.0 * errors_ba / clean_ba));
    end
  endtask

  // Bring-up shared by top_goodput and its lane round trip parts
  task goodput_setup(output longint start_cycle);
    env.watchdog_limit = 2000000;
    // STATUS on every lane every 256 cycles, the testbench's usual period,
    // would take 2.9% of the slots. 1024 is the earlier reset value, kept
    // because it leaves the goodput target less room than the present one.
    env.status_period = 1024;
    random_skew(8);
    // A symbol error rate of 1.40% leaves one codeword in 200 with more
    // than 15 wrong symbols. Nearly every codeword is then corrected, which
    // a window of 256 codewords would count past the reset HEALTH_CORR, so
    // the health windows are short and allow every uncorrectable codeword.
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) env.lanes[d][l].symbol_ppm = 14000;
    env.health_window = 16;
    env.health_uncorr = 255;
    set_delay(60);
    env.bring_up();
    env.clear_counters();
    env.set_injection(1'b1);
    start_cycle = env.cycle;
  endtask

  task test_goodput();
    int delay_1us, delay_2us, delay_min;
    int loop_1us, loop_2us, loop_min;
    real capacity;
    longint start_cycle;
    goodput_setup(start_cycle);

    // LOOPS UNDER THE TEST'S ERRORS
    // Delays only grow from here on, because a cut delay takes thousands of
    // cycles to drain from the lane models.
    find_delay(72, 1, delay_min, loop_min);
    find_delay(360, 1 + (360 - loop_min) / 2, delay_1us, loop_1us);
    find_delay(720, delay_1us + (720 - loop_1us) / 2, delay_2us, loop_2us);
    capacity = lane_capacity(env.lane_mask);
    $display("MEASURE top_goodput_loop %0d cycles", loop_1us);
    $display("MEASURE top_goodput_lane_delay %0d cycles", delay_1us);
    $display("MEASURE top_goodput_loop_2us_loop %0d cycles at a lane delay of %0d", loop_2us, delay_2us);
    $display("MEASURE top_goodput_loop_min_loop %0d cycles at a lane delay of %0d", loop_min, delay_min);
    $display("MEASURE top_goodput_capacity %0.4f flits/cycle", capacity);

    // GOODPUT UNDER FULL LOAD
    full_load();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    goodput_point("loop_min", delay_min, loop_min, 1'b0, 1'b1, 1'b0);
    goodput_point("loop_1us", delay_1us, loop_1us, 1'b1, 1'b1, 1'b1);
    goodput_point("loop_2us", delay_2us, loop_2us, 1'b0, 1'b1, 1'b0);
    stop_traffic();
    finish_traffic(1'b1, 100000);
    $display("INFO top_goodput ran %0d cycles after bring-up", env.cycle - start_cycle);
  endtask

  task test_goodput_mix();
    int masks[4] = '{8'h01, 8'h03, 8'h0f, 8'hff};
    int mixes[3] = '{8'h00, 8'hff, 8'haa};
    string mix_names[3] = '{"pam4", "nrz", "mixed"};
    env.watchdog_limit = 800000;
    random_skew(48);
    full_load();
    env.bring_up();
    fork
      env.write(0, GFL_REG_STATUS_PERIOD, 8192);
      env.write(1, GFL_REG_STATUS_PERIOD, 8192);
    join
    env.clear_counters();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    foreach (masks[c]) begin
      foreach (mixes[m]) begin
        real rate_ab, rate_ba, capacity;
        if (masks[c] == 8'h01 && m == 2) continue;
        set_rates_live(mixes[m] & masks[c]);
        set_data_lanes(masks[c]);
        env.clocks(2000);
        measure_rate(5000, rate_ab, rate_ba);
        capacity = lane_capacity(masks[c]);
        $display("MEASURE top_goodput_mix_%0d_lanes_%s %0.2f %% (%0.4f of %0.4f flits/cycle, B to A %0.4f)",
                 $countones(masks[c]), mix_names[m], 100.0 * rate_ab / capacity, rate_ab, capacity, rate_ba);
        if (rate_ab < 0.98 * capacity) begin
          env.error($sformatf("%0d lanes %s: goodput %0.4f below 98%% of %0.4f", $countones(masks[c]),
                              mix_names[m], rate_ab, capacity));
        end
      end
    end
    stop_traffic();
    finish_traffic(1'b1, 100000);
  endtask

  // HANDSHAKE CASES FROM THE PROTOCOL MODEL
  // Polls a LINK_STATUS or LANE_LOCK field of one end every few cycles
  task wait_field(int id, bit [11:0] addr, bit [31:0] mask, bit [31:0] value, int timeout, string what);
    bit [31:0] data;
    longint deadline = env.cycle + timeout;
    while (env.cycle < deadline) begin
      env.read(id, addr, data);
      if ((data & mask) == value) return;
      env.clocks(4);
    end
    env.error($sformatf("%s not seen within %0d cycles", what, timeout));
    env.finish();
    $finish;
  endtask

  // The case is reached only if such INITs left the sender within one lane
  // delay of the event, so they are still on the lanes.
  function void expect_inits_in_flight(int sender, bit [5:0] mask, bit [5:0] value, string what);
    int count = env.model[sender].inits_between(env.cycle - env.lanes[sender][0].delay, env.cycle, mask, value);
    $display("INFO %0d of %s on the lanes", count, what);
    if (count == 0) env.error($sformatf("none of %s on the lanes, the case was not reached", what));
  endfunction

  // Long lanes keep INITs in flight across the event. The round trip stays
  // under the reset value of INIT_GUARD, which is what A runs with right
  // after rst_n.
  task handshake_setup();
    env.watchdog_limit = 200000;
    set_delay(300);
    random_skew(16);
    while (env.reset_hold[0] > 0 || env.reset_hold[1] > 0) env.clocks(1);
    env.clocks(4);
    env.phase = "bring-up";
    env.program_both();
  endtask

  // After the event the link must come up once, and traffic must then be
  // delivered exactly once with every counter as the model predicts.
  task handshake_finish();
    longint up_cycle;
    env.phase = "bring-up";
    env.wait_up(80000, up_cycle);
    $display("INFO link up at cycle %0d", up_cycle);
    env.clocks(3000);
    env.clear_counters();
    start_traffic(2000, 2000);
    finish_traffic(1'b1, 100000);
    expect_no_naks();
  endtask

  task test_rst_n_during_init();
    handshake_setup();
    // B has stored A's epoch 0, so its INITs in flight now echo it
    wait_field(1, GFL_REG_LINK_STATUS, 32'h0000_0400, 32'h0000_0400, 40000, "B storing A's epoch");
    for (int i = 0; i < 200; i++) begin
      if (env.model[1].inits_between(env.cycle - 100, env.cycle, 6'b011100, 6'b000100) > 0) break;
      env.clocks(1);
    end
    $display("INFO rst_n of A at cycle %0d with B's echoing INITs on the lanes", env.cycle);
    expect_inits_in_flight(1, 6'b011100, 6'b000100, "B's INITs echoing epoch 0");
    env.assert_reset(0, 10);
    env.set_rates();
    env.program_end(0);
    handshake_finish();
  endtask

  task test_init_guard_round_trip();
    handshake_setup();
    // B's receive lanes have locked, so A's next INIT reaches B after A is reset
    wait_field(1, GFL_REG_LANE_LOCK, 32'h0000_00ff, 32'h0000_00ff, 40000, "B locking A's lanes");
    env.clocks(env.init_period + 20);
    $display("INFO rst_n of A at cycle %0d with its own INITs on the lanes", env.cycle);
    expect_inits_in_flight(0, 6'b000011, 6'b000000, "A's INITs of epoch 0");
    env.assert_reset(0, 10);
    env.set_rates();
    env.program_end(0);
    handshake_finish();
  endtask

  task test_reinit_during_init();
    bit [31:0] status;
    handshake_setup();
    // One lane from B to A is slow, so B's epoch 0 INIT can still be on it
    // after B has moved to epoch 1.
    env.lanes[1][3].skew = 48;
    wait_field(0, GFL_REG_LINK_STATUS, 32'h0000_0400, 32'h0000_0400, 40000, "A storing B's epoch");
    $display("INFO link soft reset of B at cycle %0d during the handshake", env.cycle);
    expect_inits_in_flight(1, 6'b000011, 6'b000000, "B's INITs of epoch 0");
    env.write(1, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    note_down(1, env.cycle, 2'd1);
    env.clocks(20);
    env.write(1, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0);
    note_up(1, env.cycle + 2);
    env.read(1, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_EPOCH_LSB+:2] != 2'd1) env.error($sformatf("B epoch %0d after one link soft reset", status[5:4]));
    handshake_finish();
  endtask

  // A tiny window and an ack timeout far below the loop make every flit go
  // back several times, so replays reach the far RX after E has moved past
  // them by more than the window. They must count as duplicates.
  task test_dup_small_window();
    env.watchdog_limit = 300000;
    env.window = 4;
    env.ack_timeout = 40;
    random_skew(48);
    env.bring_up();
    env.clear_counters();
    start_traffic(400, 400);
    finish_traffic(1'b0, 200000);
    for (int id = 0; id < 2; id++) begin
      longint dups = env.model[1-id].expected_dups();
      env.compare(id, "CNT_DUP", env.link_count[id][9], dups, dups);
      env.compare(id, "CNT_ACK_TIMEOUT", env.link_count[id][6], 1, 1000000);
      env.compare(id, "CNT_REPLAY_FLITS", env.link_count[id][2], env.model[id].replay_tx, env.model[id].replay_tx);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_LOST", env.link_count[id][13], 0, 0);
    end
  endtask

  // Lane 7 carries no data while more than half the sequence space goes
  // by on the other lanes. Its NULL marks must keep up, so that DATA on it
  // afterwards is never compared against a mark from the other half.
  task test_mark_wrap_idle_lane();
    env.watchdog_limit = 250000;
    env.data_mask[0] = 8'h7f;
    env.data_mask[1] = 8'h7f;
    random_skew(48);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(6000, 6000);
    while (env.board[0].delivered < 4500 && env.cycle < env.watchdog_limit) env.clocks(100);
    set_data_lanes(8'hff);
    finish_traffic(1'b1, 100000);
    expect_no_naks();
    for (int d = 0; d < 2; d++) begin
      $display("INFO %s: lane 7 mark fell at most %0d behind the newest first transmission", env.model[d].name,
               env.model[d].mark_lag_max[7]);
      if (env.model[d].mark_lag_max[7] >= 1024) env.error($sformatf("%s: lane 7 mark fell %0d behind", env.model[d].name,
                                                               env.model[d].mark_lag_max[7]));
      if (env.model[d].data_per_lane[7] == 0) env.error($sformatf("%s: lane 7 never carried data after its return", env.model[d].name));
    end
  endtask

  // APB REGISTER TEST
  task access(int id, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr);
    gfl_apb_req req = env.apb[id].post(write, addr, wdata);
    env.apb[id].wait_done(req);
    rdata = req.rdata;
    slverr = req.slverr;
  endtask

  task check_rw(int id, bit [11:0] addr, int width, bit [31:0] reset_value, string name);
    bit [31:0] mask = width >= 32 ? 32'hffff_ffff : (32'd1 << width) - 1;
    bit [31:0] value;
    bit slverr;
    bit [31:0] patterns[3];
    patterns[0] = rng.next32();
    patterns[1] = ~patterns[0];
    patterns[2] = reset_value;
    foreach (patterns[p]) begin
      access(id, 1'b1, addr, patterns[p], value, slverr);
      if (slverr) env.error($sformatf("%s: pslverr on write", name));
      access(id, 1'b0, addr, 0, value, slverr);
      if (slverr || value != (patterns[p] & mask)) begin
        env.error($sformatf("%s: wrote 0x%08h, read 0x%08h (field mask 0x%08h)", name, patterns[p], value, mask));
      end
    end
  endtask

  task check_ro(int id, bit [11:0] addr, string name);
    bit [31:0] first_value, second_value, unused;
    bit slverr;
    access(id, 1'b0, addr, 0, first_value, slverr);
    if (slverr) env.error($sformatf("%s: pslverr on read", name));
    access(id, 1'b1, addr, ~first_value, unused, slverr);
    if (!slverr) env.error($sformatf("%s: no pslverr on a write to a read-only register", name));
    if (addr == GFL_REG_ID) begin
      access(id, 1'b0, addr, 0, second_value, slverr);
      if (second_value != first_value) env.error($sformatf("%s: write changed it to 0x%08h", name, second_value));
    end
  endtask

  // irq follows IRQ_STATUS and IRQ_ENABLE in the same cycle
  task expect_irq(int id, bit level, string what);
    env.clocks(1);
    if (env.vif[id].irq !== level) env.error($sformatf("irq is %b after %s", env.vif[id].irq, what));
  endtask

  task test_apb_regs();
    bit [31:0] value;
    bit slverr;
    bit [11:0] unmapped[7] = '{12'h05c, 12'h07c, 12'h094, 12'h0d0, 12'h13c, 12'h280, 12'hffc};
    env.watchdog_limit = 200000;
    while (env.reset_hold[0] > 0 || env.reset_hold[1] > 0) env.clocks(1);
    env.clocks(4);

    // RESET VALUES
    for (int id = 0; id < 2; id++) begin
      env.apb[id].expect_value(GFL_REG_ID, GFL_ID_VALUE, 32'hffff_ffff, "ID");
      env.apb[id].expect_value(GFL_REG_LINK_CTRL, 0, 32'hffff_ffff, "LINK_CTRL reset");
      env.apb[id].expect_value(GFL_REG_LANE_TX_EN, GFL_RST_LANE_TX_EN, 32'hffff_ffff, "LANE_TX_EN reset");
      env.apb[id].expect_value(GFL_REG_LANE_DATA_EN, GFL_RST_LANE_DATA_EN, 32'hffff_ffff, "LANE_DATA_EN reset");
      env.apb[id].expect_value(GFL_REG_LANE_RATE, GFL_RST_LANE_RATE, 32'hffff_ffff, "LANE_RATE reset");
      env.apb[id].expect_value(GFL_REG_LANE_RST, 0, 32'hffff_ffff, "LANE_RST reset");
      env.apb[id].expect_value(GFL_REG_WINDOW, GFL_RST_WINDOW, 32'hffff_ffff, "WINDOW reset");
      env.apb[id].expect_value(GFL_REG_MARKER_IVL, GFL_RST_MARKER_IVL, 32'hffff_ffff, "MARKER_IVL reset");
      env.apb[id].expect_value(GFL_REG_LOCK_GOOD, GFL_RST_LOCK_GOOD, 32'hffff_ffff, "LOCK_GOOD reset");
      env.apb[id].expect_value(GFL_REG_LOSS_BAD, GFL_RST_LOSS_BAD, 32'hffff_ffff, "LOSS_BAD reset");
      env.apb[id].expect_value(GFL_REG_LOSS_UNCORR, GFL_RST_LOSS_UNCORR, 32'hffff_ffff, "LOSS_UNCORR reset");
      env.apb[id].expect_value(GFL_REG_NOBEAT_TIMEOUT, GFL_RST_NOBEAT_TIMEOUT, 32'hffff_ffff, "NOBEAT_TIMEOUT reset");
      env.apb[id].expect_value(GFL_REG_NAK_PERIOD, GFL_RST_NAK_PERIOD, 32'hffff_ffff, "NAK_PERIOD reset");
      env.apb[id].expect_value(GFL_REG_HOLDOFF_PERIOD, GFL_RST_HOLDOFF_PERIOD, 32'hffff_ffff, "HOLDOFF_PERIOD reset");
      env.apb[id].expect_value(GFL_REG_ACK_TIMEOUT, GFL_RST_ACK_TIMEOUT, 32'hffff_ffff, "ACK_TIMEOUT reset");
      env.apb[id].expect_value(GFL_REG_STATUS_PERIOD, GFL_RST_STATUS_PERIOD, 32'hffff_ffff, "STATUS_PERIOD reset");
      env.apb[id].expect_value(GFL_REG_INIT_PERIOD, GFL_RST_INIT_PERIOD, 32'hffff_ffff, "INIT_PERIOD reset");
      env.apb[id].expect_value(GFL_REG_LINKDOWN_TIMEOUT, GFL_RST_LINKDOWN_TIMEOUT, 32'hffff_ffff, "LINKDOWN_TIMEOUT reset");
      env.apb[id].expect_value(GFL_REG_INIT_GUARD, GFL_RST_INIT_GUARD, 32'hffff_ffff, "INIT_GUARD reset");
      env.apb[id].expect_value(GFL_REG_HEALTH_WINDOW, GFL_RST_HEALTH_WINDOW, 32'hffff_ffff, "HEALTH_WINDOW reset");
      env.apb[id].expect_value(GFL_REG_HEALTH_UNCORR, GFL_RST_HEALTH_UNCORR, 32'hffff_ffff, "HEALTH_UNCORR reset");
      env.apb[id].expect_value(GFL_REG_HEALTH_CORR, GFL_RST_HEALTH_CORR, 32'hffff_ffff, "HEALTH_CORR reset");
      env.apb[id].expect_value(GFL_REG_HEALTH_CLEAN, GFL_RST_HEALTH_CLEAN, 32'hffff_ffff, "HEALTH_CLEAN reset");
      env.apb[id].expect_value(GFL_REG_IRQ_ENABLE, 0, 32'hffff_ffff, "IRQ_ENABLE reset");
      env.apb[id].expect_value(GFL_REG_IRQ_STATUS, 0, 32'hffff_ffff, "IRQ_STATUS reset");
      env.apb[id].expect_value(GFL_REG_LANE_IRQ_ENABLE, GFL_RST_LANE_IRQ_ENABLE, 32'hffff_ffff, "LANE_IRQ_ENABLE reset");
      env.apb[id].expect_value(GFL_REG_LANE_IRQ_STATUS, 0, 32'hffff_ffff, "LANE_IRQ_STATUS reset");
      env.apb[id].expect_value(GFL_REG_LOCAL_LANES, 0, 32'hffff_ffff, "LOCAL_LANES after reset");
      env.apb[id].expect_value(GFL_REG_LANE_LOCK, 0, 32'hffff_ffff, "LANE_LOCK after reset");
      env.apb[id].expect_value(GFL_REG_FAR_LANES, 0, 32'hffff_ffff, "FAR_LANES after reset");
      env.apb[id].expect_value(GFL_REG_LINK_STATUS, GFL_LINK_INIT, 32'h0000_0733, "LINK_STATUS after reset");
      for (int c = 0; c < GFL_TB_LINK_COUNTERS; c++) begin
        env.apb[id].expect_value(env.link_counter_addr(c), 0, 32'hffff_ffff, {env.counter_name(c), " after reset"});
      end
      for (int l = 0; l < 8; l++) for (int c = 0; c < 4; c++) begin
        env.apb[id].expect_value(env.lane_counter_addr(l, c), 0, 32'hffff_ffff, $sformatf("lane %0d counter %0d after reset", l, c));
      end
      if (env.vif[id].irq !== 1'b0) env.error("irq high after reset");
    end

    // ADDRESS DECODE
    access(0, 1'b0, GFL_REG_ID | 12'h003, 0, value, slverr);
    if (slverr || value != GFL_ID_VALUE) env.error($sformatf("ID at offset 3 read 0x%08h slverr %0d", value, slverr));
    foreach (unmapped[i]) begin
      access(0, 1'b0, unmapped[i], 0, value, slverr);
      if (!slverr || value != 0) env.error($sformatf("unmapped 0x%03h read 0x%08h slverr %0d", unmapped[i], value, slverr));
      access(0, 1'b1, unmapped[i], 32'hffff_ffff, value, slverr);
      if (!slverr) env.error($sformatf("unmapped 0x%03h write without pslverr", unmapped[i]));
    end

    // READ-ONLY REGISTERS
    check_ro(0, GFL_REG_ID, "ID");
    check_ro(0, GFL_REG_LANE_LOCK, "LANE_LOCK");
    check_ro(0, GFL_REG_LINK_STATUS, "LINK_STATUS");
    check_ro(0, GFL_REG_FAR_LANES, "FAR_LANES");
    check_ro(0, GFL_REG_LOCAL_LANES, "LOCAL_LANES");
    check_ro(0, GFL_REG_LANE_ID, "LANE_ID");

    // READ-WRITE REGISTERS
    // The lanes are stopped first, so a marker interval written on the way
    // never reaches a running framer.
    env.write(0, GFL_REG_LANE_TX_EN, 0);
    check_rw(0, GFL_REG_LANE_RATE, 8, GFL_RST_LANE_RATE, "LANE_RATE");
    check_rw(0, GFL_REG_LANE_DATA_EN, 8, GFL_RST_LANE_DATA_EN, "LANE_DATA_EN");
    check_rw(0, GFL_REG_WINDOW, 11, GFL_RST_WINDOW, "WINDOW");
    check_rw(0, GFL_REG_MARKER_IVL, 12, GFL_RST_MARKER_IVL, "MARKER_IVL");
    check_rw(0, GFL_REG_LOCK_GOOD, 4, GFL_RST_LOCK_GOOD, "LOCK_GOOD");
    check_rw(0, GFL_REG_LOSS_BAD, 4, GFL_RST_LOSS_BAD, "LOSS_BAD");
    check_rw(0, GFL_REG_LOSS_UNCORR, 8, GFL_RST_LOSS_UNCORR, "LOSS_UNCORR");
    check_rw(0, GFL_REG_NOBEAT_TIMEOUT, 20, GFL_RST_NOBEAT_TIMEOUT, "NOBEAT_TIMEOUT");
    check_rw(0, GFL_REG_NAK_PERIOD, 20, GFL_RST_NAK_PERIOD, "NAK_PERIOD");
    check_rw(0, GFL_REG_HOLDOFF_PERIOD, 20, GFL_RST_HOLDOFF_PERIOD, "HOLDOFF_PERIOD");
    check_rw(0, GFL_REG_ACK_TIMEOUT, 20, GFL_RST_ACK_TIMEOUT, "ACK_TIMEOUT");
    check_rw(0, GFL_REG_STATUS_PERIOD, 20, GFL_RST_STATUS_PERIOD, "STATUS_PERIOD");
    check_rw(0, GFL_REG_INIT_PERIOD, 20, GFL_RST_INIT_PERIOD, "INIT_PERIOD");
    check_rw(0, GFL_REG_LINKDOWN_TIMEOUT, 20, GFL_RST_LINKDOWN_TIMEOUT, "LINKDOWN_TIMEOUT");
    check_rw(0, GFL_REG_INIT_GUARD, 20, GFL_RST_INIT_GUARD, "INIT_GUARD");
    check_rw(0, GFL_REG_HEALTH_WINDOW, 12, GFL_RST_HEALTH_WINDOW, "HEALTH_WINDOW");
    check_rw(0, GFL_REG_HEALTH_UNCORR, 8, GFL_RST_HEALTH_UNCORR, "HEALTH_UNCORR");
    check_rw(0, GFL_REG_HEALTH_CORR, 16, GFL_RST_HEALTH_CORR, "HEALTH_CORR");
    check_rw(0, GFL_REG_HEALTH_CLEAN, 4, GFL_RST_HEALTH_CLEAN, "HEALTH_CLEAN");
    check_rw(0, GFL_REG_IRQ_ENABLE, GFL_IRQ_W, 0, "IRQ_ENABLE");
    check_rw(0, GFL_REG_LANE_IRQ_ENABLE, GFL_LANE_IRQ_W, GFL_RST_LANE_IRQ_ENABLE, "LANE_IRQ_ENABLE");
    check_rw(0, GFL_REG_LANE_RST, 8, 0, "LANE_RST");
    check_rw(0, GFL_REG_LINK_CTRL, 1, 0, "LINK_CTRL");
    check_rw(0, GFL_REG_LANE_TX_EN, 8, GFL_RST_LANE_TX_EN, "LANE_TX_EN");

    // LINK UP, COUNTERS AND INTERRUPTS
    env.bring_up();
    env.source[0].start(20);
    env.wait_delivered(20000);
    env.clocks(500);
    env.apb[0].expect_value(GFL_REG_CNT_TX_FLITS, 20, 32'hffff_ffff, "CNT_TX_FLITS after 20 flits");
    env.apb[1].expect_value(GFL_REG_CNT_RX_FLITS, 20, 32'hffff_ffff, "CNT_RX_FLITS after 20 flits");
    env.write(0, GFL_REG_CNT_TX_FLITS, 32'h1234_5678);
    env.apb[0].expect_value(GFL_REG_CNT_TX_FLITS, 0, 32'hffff_ffff, "CNT_TX_FLITS after a clear");
    env.write(1, GFL_REG_CNT_RX_FLITS, 0);
    env.apb[1].expect_value(GFL_REG_CNT_RX_FLITS, 0, 32'hffff_ffff, "CNT_RX_FLITS after a clear");
    env.apb[0].expect_value(GFL_REG_LANE_LOCK, 32'h0000_00ff, 32'hffff_ffff, "LANE_LOCK with the link up");
    env.apb[0].expect_value(GFL_REG_LINK_STATUS, GFL_LINK_UP | (1 << GFL_LS_PEER_VALID_BIT), 32'h0000_0403,
                            "LINK_STATUS with the link up");

    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, (1 << GFL_IRQ_LINK_UP) | (1 << GFL_IRQ_LANE),
                            (1 << GFL_IRQ_LINK_UP) | (1 << GFL_IRQ_LANE), "IRQ_STATUS after bring-up");
    expect_irq(0, 1'b0, "bring-up with every interrupt disabled");

    // Bit 2 is read-only and follows the lane bits, which a W1C write of
    // LANE_IRQ_STATUS clears without pslverr
    env.write(0, GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LANE);
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LANE, 1 << GFL_IRQ_LANE, "IRQ_STATUS bit 2 after a W1C");
    env.apb[0].expect_value(GFL_REG_LANE_IRQ_STATUS, 32'hff_00ff, 32'hffff_00ff, "LANE_IRQ_STATUS after bring-up");
    env.write(0, GFL_REG_LANE_IRQ_STATUS, 32'hffff_ffff);
    env.apb[0].expect_value(GFL_REG_LANE_IRQ_STATUS, 0, 32'hffff_ffff, "LANE_IRQ_STATUS after a W1C");
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 0, 1 << GFL_IRQ_LANE, "IRQ_STATUS bit 2 with the lane bits clear");
    env.write(0, GFL_REG_IRQ_ENABLE, 1 << GFL_IRQ_LINK_UP);
    expect_irq(0, 1'b1, "enabling the link-up interrupt");
    env.write(0, GFL_REG_IRQ_STATUS, 0);
    expect_irq(0, 1'b1, "writing zero to IRQ_STATUS");
    env.write(0, GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LINK_UP);
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 0, 1 << GFL_IRQ_LINK_UP, "IRQ_STATUS link-up bit after W1C");
    expect_irq(0, 1'b0, "clearing the link-up bit");
    env.write(0, GFL_REG_IRQ_STATUS, 32'hff);
    env.write(0, GFL_REG_IRQ_ENABLE, 1 << GFL_IRQ_LINK_DOWN);
    expect_irq(0, 1'b0, "enabling link-down with the bit clear");
    reset_event();
    env.write(0, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    env.clocks(20);
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LINK_DOWN, 1 << GFL_IRQ_LINK_DOWN, "IRQ_STATUS after link soft reset");
    env.apb[0].expect_value(GFL_REG_LINK_STATUS, GFL_LINK_DOWN, 32'h3, "LINK_STATUS during link soft reset");
    expect_irq(0, 1'b1, "the link going down");
    env.write(0, GFL_REG_IRQ_ENABLE, 0);
    expect_irq(0, 1'b0, "disabling every interrupt");
    env.write(0, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0);
    wait_back_up();
    env.apb[0].expect_value(GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LINK_UP, 1 << GFL_IRQ_LINK_UP, "IRQ_STATUS after the link came back");

    // COUNTER CLEAR UNDER INCREMENTS
    // While B is held in link soft reset it drops every flit A sends as not
    // UP, so CNT_NOT_UP_DROP moves almost every cycle. A read right after the
    // clearing write returns at most the increment of the clearing cycle.
    env.write(1, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    env.clocks(200);
    for (int i = 0; i < 16; i++) begin
      gfl_apb_req clear_req = env.apb[1].post(1'b1, GFL_REG_CNT_NOT_UP_DROP, rng.next32());
      gfl_apb_req read_req = env.apb[1].post(1'b0, GFL_REG_CNT_NOT_UP_DROP, 0);
      env.apb[1].wait_done(read_req);
      if (read_req.rdata > 2) env.error($sformatf("CNT_NOT_UP_DROP read %0d in the cycle after a clear", read_req.rdata));
      env.clocks(rng.range(1, 9));
    end
    env.read(1, GFL_REG_CNT_NOT_UP_DROP, value);
    if (value == 0) env.error("CNT_NOT_UP_DROP did not count during the link soft reset");
    env.write(1, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0);

    // ACCESS ACROSS RST_N
    // A read left waiting in its access phase when rst_n is asserted
    // completes only after the register file has left reset. Its data is
    // not specified, since the transfer started before the release.
    begin
      gfl_apb_req pending = env.apb[0].post(1'b0, GFL_REG_WINDOW, 0);
      env.assert_reset(0, 12);
      env.apb[0].wait_done(pending);
      if (pending.done_cycle < env.reset_release[0] + 2) begin
        env.error($sformatf("APB read completed at %0d, rst_n released at %0d", pending.done_cycle, env.reset_release[0]));
      end
    end
  endtask
endclass
