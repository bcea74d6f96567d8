// INIT flits with sender-is-UP set, as they left each TX lane
class gfl_init_log;
  longint up_cycles[2][8][$];  // sender, TX lane
  longint total[2];
endclass

// Logs every INIT the lanes carry and otherwise spoils as gfl_hook_select
class gfl_hook_init_log extends gfl_hook_select;
  gfl_init_log log;

  function new(int dir, gfl_init_log log);
    super.new(dir);
    this.log = log;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_INIT) begin
        log.total[lane.dir]++;
        if (flits[k].payload[GFL_INIT_SENDER_UP_BIT]) log.up_cycles[lane.dir][lane.lane].push_back(lane.env.cycle);
      end
    end
    return super.want_destroy(lane, flits);
  endfunction
endclass

// Top-level tests for state left by a flush and for the INIT schedule
class gfl_mutkill2_tests extends gfl_mutkill_tests;
  longint settled_from[$];  // both ends UP long enough that no INIT is left to answer
  longint settled_to[$];

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_reinit_traffic": test_reinit_traffic();
      "top_nak_queue_reinit": test_nak_queue_reinit();
      default: found = 1'b0;
    endcase
  endtask

  // INIT SCHEDULE
  // An UP side sends INIT only to answer a side in INIT, at most once per
  // INIT_PERIOD. The lane queue and the codeword position move a flit by up
  // to a codeword, so a lane may show five answers in four periods. Once
  // both ends have been UP for 2000 cycles no side is left in INIT and no
  // INIT from an UP side is sent at all.
  function void settle_start();
    settled_from.push_back(env.cycle + 2000);
  endfunction

  function void settle_end();
    if (settled_to.size() < settled_from.size()) settled_to.push_back(env.cycle);
  endfunction

  function void check_init_schedule(gfl_init_log log);
    longint span = 4 * longint'(env.init_period);
    settle_end();
    for (int d = 0; d < 2; d++) begin
      int sent = 0;
      int worst = 0;
      int settled = 0;
      for (int l = 0; l < 8; l++) begin
        longint times[$] = log.up_cycles[d][l];
        sent += times.size();
        foreach (times[i]) begin
          int count = 0;
          for (int j = i; j < times.size() && times[j] < times[i] + span; j++) count++;
          if (count > worst) worst = count;
          if (count > 5) begin
            env.error($sformatf("%s lane %0d: %0d INIT flits from an UP side within %0d cycles from %0d",
                                env.model[d].name, l, count, span, times[i]));
            break;
          end
        end
        foreach (times[i]) begin
          foreach (settled_from[s]) begin
            if (times[i] >= settled_from[s] && times[i] < settled_to[s]) begin
              if (settled < 5) begin
                env.error($sformatf("%s lane %0d: INIT from an UP side at %0d, both ends settled UP from %0d",
                                    env.model[d].name, l, times[i], settled_from[s]));
              end
              settled++;
            end
          end
        end
      end
      $display("INFO %s: %0d INIT flits, %0d from an UP side, at most %0d on one lane in %0d cycles, %0d with both ends settled UP",
               env.model[d].name, log.total[d], sent, worst, span, settled);
    end
    begin
      longint covered = 0;
      foreach (settled_from[s]) if (settled_to[s] > settled_from[s]) covered += settled_to[s] - settled_from[s];
      $display("INFO %0d cycles with both ends settled UP", covered);
      if (covered < 5000) env.error($sformatf("only %0d cycles with both ends settled UP", covered));
    end
  endfunction

  // TESTS
  // Full traffic with idle gaps, a link soft reset of A and later of B in the
  // middle of it, then an idle reset and a fresh session that the model
  // follows from number 0
  task test_reinit_traffic();
    gfl_init_log log = new();
    gfl_hook_init_log hook = new(0, log);
    env.watchdog_limit = 600000;
    env.hook = hook;
    random_skew(48);
    env.source[0].gap_pct = 30;
    env.source[1].gap_pct = 30;
    env.bring_up();
    env.clear_counters();
    settle_start();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    for (int round = 0; round < 2; round++) begin
      env.clocks(rng.range(5000, 7000));
      settle_end();
      reset_event();
      link_soft_reset(round, 300);
      wait_back_up();
      settle_start();
    end

    // traffic after both resets, then an idle link
    env.clocks(5000);
    stop_traffic();
    env.wait_delivered(200000);
    for (int d = 0; d < 2; d++) begin
      $display("INFO %s after two link soft resets: %0d accepted, %0d delivered, %0d lost at the resets",
               env.board[d].name, env.board[d].accepted, env.board[d].delivered, env.board[d].lost_at_reset);
      if (env.board[d].delivered == 0) env.error($sformatf("%s: nothing delivered", env.board[d].name));
    end
    env.clocks(3000);

    // fresh session
    settle_end();
    reset_event();
    link_soft_reset(1, 100);
    wait_back_up();
    env.clocks(1000);
    fresh_session();
    env.clear_counters();
    settle_start();
    start_traffic(5000, 5000);
    finish_traffic(1'b1, 200000);
    expect_no_naks();
    check_init_schedule(log);
  endtask

  // A's NAK record queue is worked hard in one session, then flushed by an
  // idle link soft reset, and filled again in the next session. The numbers
  // lost in the first session are outstanding but intact in the second one,
  // so a record left over from before the flush shows as their replay.
  task test_nak_queue_reinit();
    gfl_init_log log = new();
    gfl_hook_init_log hook = new(0, log);
    longint good_naks;
    longint deadline;
    int others = 0;
    env.watchdog_limit = 400000;
    // Far below the round trip, so every missing number is NAKed again every
    // few cycles until its replay arrives
    env.nak_period = 4;
    env.holdoff_period = 1;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    settle_start();

    // first session, losses among numbers 100 to 191
    for (int k = 0; k < 8; k++) hook.targets.push_back(100 + 13 * k);
    start_traffic(1500, 300);
    finish_traffic(1'b0, 100000);
    expect_spoiled(hook, 8, "first session");
    $display("INFO first session: B sent %0d NAK flits, A dropped %0d at a full queue", env.model[1].nak_tx,
             env.link_count[0][3]);
    if (env.model[1].nak_tx < 8) env.error("B sent too few NAKs in the first session to fill A's queue");
    env.clocks(1000);

    // idle link soft reset of A
    settle_end();
    reset_event();
    link_soft_reset(0, 100);
    wait_back_up();
    env.clocks(1000);
    fresh_session();
    hook = new(0, log);
    env.hook = hook;
    env.clear_counters();
    settle_start();

    // Second session with B's client stalled from the start, so E stays near
    // 0 and A's window runs to 1024. Losses at 400 and 700 fill both NAK
    // regions while the first session's numbers are outstanding.
    for (int k = 0; k < 8; k++) begin
      hook.targets.push_back(400 + 9 * k);
      hook.targets.push_back(700 + 9 * k);
    end
    env.sink[1].hold_low = 1'b1;
    start_traffic(3000, 300);
    deadline = env.cycle + 20000;
    while (env.model[0].highest_accepted < 800 && env.cycle < deadline) env.clocks(10);
    if (env.model[0].highest_accepted < 800) env.error("A's window did not reach number 800 with B's client stalled");
    env.clocks(1400);
    env.sink[1].hold_low = 1'b0;
    finish_traffic(1'b0, 150000);

    // replays against the losses of this session
    expect_spoiled(hook, 16, "second session");
    foreach (hook.spoiled[i]) begin
      if (!hook.replay_count.exists(hook.spoiled[i])) env.error($sformatf("lost flit %0d never replayed", hook.spoiled[i]));
    end
    foreach (hook.replay_count[index]) begin
      bit lost = 1'b0;
      foreach (hook.spoiled[i]) if (hook.spoiled[i] == index) lost = 1'b1;
      if (lost) continue;
      if (others < 5) begin
        env.error($sformatf("flit %0d replayed %0d times after the re-initialization, it was not lost in this session",
                            index, hook.replay_count[index]));
      end
      others++;
    end
    good_naks = env.model[1].nak_good_rx;
    $display("INFO second session: A took %0d NAK flits and dropped %0d of %0d that arrived intact, %0d replays",
             env.link_count[0][5], env.link_count[0][3], good_naks, env.model[0].replay_tx);
    env.compare(0, "CNT_NAK_DROP", env.link_count[0][3], 1, good_naks);
    env.compare(0, "CNT_REPLAY_FLITS", env.link_count[0][2], env.model[0].replay_tx, env.model[0].replay_tx);
    env.compare(1, "CNT_NAK_TX", env.link_count[1][4], env.model[1].nak_tx, env.model[1].nak_tx);
    for (int id = 0; id < 2; id++) begin
      longint dups = env.model[1-id].expected_dups();
      env.compare(id, "CNT_DUP", env.link_count[id][9], dups, dups);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_STALE", env.link_count[id][8], 0, 0);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
    end
    check_init_schedule(log);
  endtask
endclass
