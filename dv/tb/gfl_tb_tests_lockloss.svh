// Raises the codeword count in the lane field of the next codeword of one
// lane and encodes it again with the reference encoder, then adds symbol
// errors in its last two beats that the far decoder corrects
class gfl_hook_lane_count extends gfl_tb_hook;
  gfl_tb_env env;
  int dir;
  int lane;
  int raise;
  int symbols;
  bit armed;
  int hits;
  longint hit_cycle;
  bit [11:0] hit_count;

  function new(gfl_tb_env env, int dir, int lane);
    this.env = env;
    this.dir = dir;
    this.lane = lane;
    raise = 3;
    symbols = 4;
    hit_cycle = -1;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane_model, ref gfl_ref_flit_t flits[$]);
    bit [GFL_MSG_W-1:0] message = '0;
    bit [GFL_CW_W-1:0] added;
    bit [11:0] count;
    int field = 5 * GFL_FLIT_W + 8;
    gfl_err_plan plan;
    if (!armed || lane_model.dir != dir || lane_model.lane != lane) return 1'b0;
    armed = 1'b0;
    count = lane_model.cw_bits[field+:12];
    message[field+:12] = count ^ (count + 12'(raise));
    added = gfl_ref_rs_encode(message);
    for (int b = 0; b < 34; b++) begin
      bit placed = 1'b0;
      if (added[b*160+:160] == '0) continue;
      foreach (lane_model.line[i]) begin
        if (lane_model.line[i].cw_id == lane_model.cur_cw_id && lane_model.line[i].beat_idx == b) begin
          lane_model.line[i].beat = lane_model.line[i].beat ^ added[b*160+:160];
          placed = 1'b1;
        end
      end
      if (!placed) begin
        env.error($sformatf("%s: beat %0d of the codeword left before its count could be changed", lane_model.name, b));
        return 1'b0;
      end
    end
    plan = lane_model.random_symbols(symbols, 32);
    lane_model.plans[lane_model.cur_cw_id] = plan;
    hits++;
    hit_cycle = env.cycle;
    hit_count = count;
    return 1'b0;
  endfunction
endclass

// Checks the ack and mark of every INIT sent by a side that is not UP, and
// logs when they left
class gfl_hook_init_ack extends gfl_tb_hook;
  gfl_tb_env env;
  longint sent_at[2][$];  // cycle of the flit's last beat
  bit [11:0] sent_ack[2][$];
  int wrong[2];

  function new(gfl_tb_env env);
    this.env = env;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    foreach (flits[k]) begin
      if (flits[k].ftype != GFL_TYPE_INIT || flits[k].payload[GFL_INIT_SENDER_UP_BIT]) continue;
      sent_at[lane.dir].push_back(flits[k].cycle);
      sent_ack[lane.dir].push_back(flits[k].ack);
      if (flits[k].ack != GFL_SEQ_NONE || flits[k].seq != GFL_SEQ_NONE) begin
        wrong[lane.dir]++;
        env.error($sformatf("%s: lane %0d slot %0d sent an INIT of a side not UP with ack %0d and mark %0d (epoch %0d, fields 0x%02h), expected 4095 for both",
                            lane.dir == 0 ? "A" : "B", lane.lane, flits[k].slot, flits[k].ack, flits[k].seq,
                            flits[k].epoch, flits[k].payload[5:0]));
      end
    end
    return 1'b0;
  endfunction

  function int count_between(int dir, longint from_cycle, longint to_cycle);
    int count = 0;
    foreach (sent_at[dir][i]) if (sent_at[dir][i] >= from_cycle && sent_at[dir][i] <= to_cycle) count++;
    return count;
  endfunction

  function string list_between(int dir, longint from_cycle, longint to_cycle);
    string text = "";
    foreach (sent_at[dir][i]) begin
      if (sent_at[dir][i] >= from_cycle && sent_at[dir][i] <= to_cycle) text = {text, $sformatf(" %0d:%0d", sent_at[dir][i], sent_ack[dir][i])};
    end
    return text;
  endfunction
endclass

// Lock loss with a quick relock, INIT of a DOWN side and short lane resets
class gfl_lockloss_tests extends gfl_irq_tests;
  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_lock_loss_once_uncorr": test_lock_loss_once(1'b0);
      "top_lock_loss_once_count": test_lock_loss_once(1'b1);
      "top_down_init_ack": test_down_init_ack();
      "top_lane_rst_pulse": test_lane_rst_pulse();
      default: found = 1'b0;
    endcase
  endtask

  // LOCK LOST ONCE
  // Short marker interval and lock and loss limits, chosen by the seed.
  // One of A's lanes to B carries either a run of LOSS_UNCORR uncorrectable
  // codewords (at least one) or one correctable codeword whose count is 3
  // too high. B's RX lane must lose lock once, relock and stay locked.
  task test_lock_loss_once(bit by_count);
    int lane = rng.range(0, 7);
    gfl_lane_model tx_lane = env.lanes[0][lane];
    gfl_hook_lane_count hook = new(env, 0, lane);
    bit [31:0] lane_bit = 32'd1 << lane;
    bit [31:0] lock;
    bit [31:0] losses;
    longint deadline;
    longint lost_at;
    longint relocked_at;
    int run;
    env.watchdog_limit = 120000;
    env.marker_ivl = rng.range(1, 2);
    env.lock_good = rng.range(1, 2);
    // LOSS_UNCORR follows the seed, so that seeds 1 to 4 cover 0 (acting as 1) to 3
    env.loss_uncorr = env.seed % 4;
    env.health_uncorr = 255;
    run = env.loss_uncorr == 0 ? 1 : env.loss_uncorr;
    env.hook = hook;
    $display("INFO lane %0d, MARKER_IVL %0d, LOCK_GOOD %0d, LOSS_UNCORR %0d, %s", lane, env.marker_ivl, env.lock_good,
             env.loss_uncorr, by_count ? "count 3 too high with 4 symbol errors" :
             $sformatf("%0d uncorrectable codewords of 40 symbol errors", run));
    env.bring_up();
    env.clear_counters();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    env.clocks(1000);

    // LOSS
    tx_lane.maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    if (by_count) begin
      hook.armed = 1'b1;
    end else begin
      tx_lane.uncorr_symbols = 40;
      tx_lane.uncorr_run = run;
    end
    deadline = env.cycle + 5000;
    losses = 0;
    while (losses == 0 && env.cycle < deadline) env.read(1, env.lane_counter_addr(lane, 2), losses);
    lost_at = env.cycle;
    if (losses == 0) begin
      env.error($sformatf("B: RX lane %0d did not lose lock within 5000 cycles", lane));
      env.finish();
      $finish;
    end
    if (by_count) $display("INFO count %0d sent as %0d at %0d", hook.hit_count, hook.hit_count + 12'(hook.raise),
                           hook.hit_cycle);
    else $display("INFO last uncorrectable codeword reached B at %0d", tx_lane.uncorr_run_rx);
    wait_field(1, GFL_REG_LANE_LOCK, lane_bit, lane_bit, 5000, $sformatf("B: RX lane %0d locked again", lane));
    relocked_at = env.cycle;
    $display("INFO B: RX lane %0d lost lock by %0d, locked again by %0d", lane, lost_at, relocked_at);

    // HOLD
    // The lock and the loss count are polled about every 6 cycles
    deadline = env.cycle + 3000;
    while (env.cycle < deadline) begin
      env.read(1, GFL_REG_LANE_LOCK, lock);
      env.read(1, env.lane_counter_addr(lane, 2), losses);
      if (!lock[lane] || losses != 1) begin
        string state = "locked";
        if (!lock[lane]) state = "unlocked";
        env.error($sformatf("B: RX lane %0d %s with LANE_CNT_LOCK_LOSS %0d at %0d, expected locked after one loss (relocked by %0d)",
                            lane, state, losses, env.cycle, relocked_at));
        break;
      end
    end
    wait_field(1, GFL_REG_LANE_LOCK, lane_bit, lane_bit, 5000, $sformatf("B: RX lane %0d locked at the end", lane));
    tx_lane.maybe_lost_until = env.cycle + 200;
    wait_field(0, GFL_REG_FAR_LANES, lane_bit, lane_bit, 5000, $sformatf("A: FAR_LANES lane %0d locked again", lane));

    stop_traffic();
    finish_traffic(1'b0, 100000);
    if (by_count && hook.hits != 1) env.error($sformatf("count changed in %0d codewords, 1 wanted", hook.hits));
    for (int id = 0; id < 2; id++) begin
      for (int l = 0; l < 8; l++) begin
        longint expected = id == 1 && l == lane ? 1 : 0;
        env.compare(id, $sformatf("LANE%0d_LOCK_LOSS", l), env.lane_count[id][l][2], expected, expected);
      end
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
    end
    env.compare(1, $sformatf("LANE%0d_UNCORR", lane), env.lane_count[1][lane][1], by_count ? 0 : run,
                by_count ? 0 : run);
    env.compare(1, $sformatf("LANE%0d_CORRECTED", lane), env.lane_count[1][lane][0], by_count ? hook.symbols : 0,
                by_count ? hook.symbols : 0);
    expect_no_stale();
  endtask

  // INIT ACK WHILE DOWN
  // Link soft resets of A at full load, each released 30 to 130 cycles
  // after it was set. B takes A's first INIT of the new epoch after its UP
  // guard and re-initializes on it. Every INIT either side sends while not
  // UP must carry ack and mark 4095. The lanes of one rate form their slots
  // in step, 6 to 10 beats apart, so the write that sets LINK_CTRL is placed
  // 0 to 7 cycles after A's lane 0 takes beat 2 of a codeword, one offset
  // per round, and the first DOWN cycles of A meet a slot in some rounds
  // whatever the delay to DOWN.
  task test_down_init_ack();
    gfl_hook_init_ack hook = new(env);
    int rounds = 8;
    bit [31:0] reinit_before;
    bit [31:0] reinit_after;
    env.watchdog_limit = 120000;
    env.init_guard = 800;
    env.hook = hook;
    random_skew(16);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    env.clocks(2000);

    for (int round = 0; round < rounds; round++) begin
      int hold = rng.range(28, 128);
      bit [31:0] status;
      gfl_apb_req set_req;
      gfl_apb_req clear_req;
      longint deadline;
      longint set_at;
      int early;
      int from_a;
      int from_b;
      env.read(1, GFL_REG_CNT_REINIT, reinit_before);
      env.read(0, GFL_REG_LINK_STATUS, status);
      reset_event();

      // SET, timed from A's lane 0
      deadline = env.cycle + 200;
      while (!(env.lanes[0][0].tracking && env.lanes[0][0].pos > 0 && (env.lanes[0][0].pos - 1) % 34 == 2) &&
             env.cycle < deadline)
        env.clocks(1);
      set_req = env.apb[0].post(1'b1, GFL_REG_LINK_CTRL, 1, env.cycle + 1 + round, GFL_APB_ACT_SOFT_RESET, 1);
      env.apb[0].wait_done(set_req);
      set_at = set_req.done_cycle;
      note_down(0, set_at, status[GFL_LS_EPOCH_LSB+:2] + 2'd1);

      // CLEAR
      env.clocks(hold);
      clear_req = env.apb[0].post(1'b1, GFL_REG_LINK_CTRL, 0, 0, GFL_APB_ACT_SOFT_RESET, 0);
      env.apb[0].wait_done(clear_req);
      note_up(0, clear_req.done_cycle + 2);
      wait_back_up();

      env.read(1, GFL_REG_CNT_REINIT, reinit_after);
      early = hook.count_between(0, set_at, set_at + 40);
      from_a = hook.count_between(0, set_at, env.cycle);
      from_b = hook.count_between(1, set_at, env.cycle);
      $display("INFO round %0d: LINK_CTRL set at %0d and cleared at %0d, INIT flits of A %0d (%0d within 40 cycles), of B %0d",
               round, set_at, clear_req.done_cycle, from_a, early, from_b);
      $display("INFO round %0d: A's first INIT flits (last beat:ack)%s", round, hook.list_between(0, set_at, set_at + 20));
      if (early == 0) env.error($sformatf("round %0d: no INIT of A within 40 cycles of LINK_CTRL set, the case was not reached", round));
      if (from_b == 0) env.error($sformatf("round %0d: B sent no INIT while not UP", round));
      if (reinit_after != reinit_before + 1) begin
        env.error($sformatf("round %0d: B's CNT_REINIT went from %0d to %0d, one re-initialization by A's INIT expected",
                            round, reinit_before, reinit_after));
      end
      env.clocks(env.init_guard + 300);
    end

    stop_traffic();
    finish_traffic(1'b0, 100000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], rounds, rounds);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], rounds, rounds);
    expect_no_stale();
    $display("INFO INIT flits of a side not UP: A %0d (%0d wrong), B %0d (%0d wrong)", hook.sent_at[0].size(),
             hook.wrong[0], hook.sent_at[1].size(), hook.wrong[1]);
  endtask

  // LANE_RST PULSES
  // Each round picks one of A's TX lanes and sets its LANE_RST bit with one
  // write and clears it with the next, 2 to 4 cycles later, two to four
  // times, each pulse after 2 to 49 cycles of run. Two cycles is the
  // shortest run, since the write that sets the bit cannot have its setup
  // cycle before the access cycle of the write that cleared it has ended.
  task test_lane_rst_pulse();
    int rounds = 8;
    env.watchdog_limit = 150000;
    env.marker_ivl = 4;
    random_skew(16);
    env.bring_up();
    env.clear_counters();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    env.clocks(1500);
    // Cut codewords are not seen by the lane decoder, so NAK contents are
    // not checked from here on
    unanchor();

    for (int round = 0; round < rounds; round++) begin
      int lane = rng.range(0, 7);
      int pulses = rng.range(2, 4);
      bit [31:0] lane_bit = 32'd1 << lane;
      bit [31:0] losses_before;
      bit [31:0] losses;
      longint started;
      longint setup;
      longint deadline;
      int runs[$];
      int held[$];
      gfl_apb_req set_reqs[$];
      gfl_apb_req clear_reqs[$];
      string plan = "";
      env.read(1, env.lane_counter_addr(lane, 2), losses_before);

      // Every write is posted ahead with its setup cycle, so that the port
      // idles exactly as long as the runs and pulses need
      setup = env.cycle + 4;
      for (int p = 0; p < pulses; p++) begin
        runs.push_back(rng.range(2, 49));
        held.push_back(rng.range(2, 4));
        if (p > 0) setup += held[p-1] + runs[p];
        set_reqs.push_back(env.apb[0].post(1'b1, GFL_REG_LANE_RST, lane_bit, setup));
        clear_reqs.push_back(env.apb[0].post(1'b1, GFL_REG_LANE_RST, 0, setup + held[p]));
        plan = {plan, $sformatf(" %0d/%0d", p == 0 ? -1 : runs[p], held[p])};
      end
      $display("INFO round %0d: A's lane %0d, pulses (run/held)%s, the first write set up at %0d", round, lane, plan,
               set_reqs[0].start_cycle);
      env.apb[0].wait_done(clear_reqs[pulses-1]);
      for (int p = 0; p < pulses; p++) begin
        longint run = p == 0 ? -1 : set_reqs[p].done_cycle - clear_reqs[p-1].done_cycle;
        if (p > 0 && run != runs[p]) begin
          env.error($sformatf("LANE_RST set after %0d cycles of run, %0d wanted", run, runs[p]));
        end
        if (clear_reqs[p].done_cycle - set_reqs[p].done_cycle != held[p]) begin
          env.error($sformatf("LANE_RST held for %0d cycles, %0d wanted", clear_reqs[p].done_cycle - set_reqs[p].done_cycle,
                              held[p]));
        end
      end
      started = clear_reqs[pulses-1].done_cycle + 1;
      $display("INFO round %0d: lane running again from %0d", round, started);

      deadline = env.cycle + 5000;
      losses = losses_before;
      while (losses == losses_before && env.cycle < deadline) begin
        env.read(1, env.lane_counter_addr(lane, 2), losses);
        env.clocks(8);
      end
      if (losses == losses_before) env.error($sformatf("round %0d: B's RX lane %0d did not lose lock", round, lane));
      wait_field(1, GFL_REG_LANE_LOCK, lane_bit, lane_bit, 10000, $sformatf("B: RX lane %0d locked again", lane));
      wait_field(0, GFL_REG_FAR_LANES, lane_bit, lane_bit, 5000, $sformatf("A: FAR_LANES lane %0d locked again", lane));
      env.clocks(rng.range(200, 600));
    end

    stop_traffic();
    finish_traffic(1'b0, 100000);
    env.apb[1].expect_value(GFL_REG_LANE_LOCK, 32'hff, 32'hff, "B: every lane locked at the end");
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 0, 0);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 0, 0);
    expect_no_stale();
  endtask
endclass
