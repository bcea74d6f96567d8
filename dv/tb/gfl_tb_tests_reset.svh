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

// Resets of one end, interrupts after reset, state left by a flush and the
// INIT schedule around re-initializations
class gfl_reset_tests extends gfl_lane_tests;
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
      "top_rst_n_no_false_loss": test_rst_n_no_false_loss();
      "top_irq_after_reset": test_irq_after_reset();
      "top_reinit_errors": test_reinit_errors();
      "top_reinit_traffic": test_reinit_traffic();
      "top_nak_queue_reinit": test_nak_queue_reinit();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  task expect_irq(int id, bit [7:0] expected, bit [7:0] mask, string what);
    bit [31:0] value;
    env.read(id, GFL_REG_IRQ_STATUS, value);
    $display("INFO %s IRQ_STATUS 0x%02h %s", id == 0 ? "A" : "B", value[7:0], what);
    if (value[31:8] != 0 || (value[7:0] & mask) != (expected & mask)) begin
      env.error($sformatf("%s: IRQ_STATUS read 0x%08h %s, expected 0x%02h under mask 0x%02h",
                          id == 0 ? "A" : "B", value, what, expected, mask));
    end
  endtask

  task clear_irq(int id);
    env.write(id, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
    env.write(id, GFL_REG_IRQ_STATUS, 32'hff);
  endtask

  // A new session numbered from 0 for the model and the scoreboards, after a
  // re-initialization with nothing in flight
  function void fresh_session();
    for (int d = 0; d < 2; d++) begin
      env.board[d] = new(d == 0 ? "A to B" : "B to A", d, env);
      env.model[d] = new(d == 0 ? "A to B" : "B to A", d, env);
      env.source[d].next_index = 0;
    end
  endfunction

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

  // TESTS
  // IRQ_STATUS must read 0 from the first cycle after rst_n. No lane can lock
  // within the reads below, because a lock needs at least one marker period
  // of 34 x 1024 + 1 beats at the reset marker interval.
  task test_irq_after_reset();
    env.watchdog_limit = 400000;
    random_skew(16);
    for (int id = 0; id < 2; id++) begin
      gfl_apb_req first_req;
      gfl_apb_req next_req;
      first_req = env.apb[id].post(1'b0, GFL_REG_IRQ_STATUS, 0, 64'h7fff_ffff_ffff_ffff);
      first_req.at_release = 1'b1;
      next_req = env.apb[id].post(1'b0, GFL_REG_IRQ_STATUS, 0);
      env.assert_reset(id, 20);
      env.apb[id].wait_done(next_req);
      if (first_req.setup_cycle != env.reset_release[id] + 2) begin
        env.error($sformatf("IRQ_STATUS read after rst_n set up at %0d, first edge with rst_n high %0d",
                            first_req.setup_cycle, env.reset_release[id]));
      end
      if (first_req.slverr || first_req.rdata != 0 || next_req.slverr || next_req.rdata != 0) begin
        env.error($sformatf("%s: IRQ_STATUS read 0x%08h in the first cycle after rst_n and 0x%08h in the next access, reset value 0",
                            id == 0 ? "A" : "B", first_req.rdata, next_req.rdata));
      end
      $display("INFO %s IRQ_STATUS after rst_n: 0x%01h at %0d, 0x%01h at %0d", id == 0 ? "A" : "B",
               first_req.rdata[3:0], first_req.setup_cycle, next_req.rdata[3:0], next_req.setup_cycle);
      env.clocks(200);
      expect_irq(id, 8'h00, 8'hff, "200 cycles after rst_n");
    end

    // Link soft reset: the link leaves UP and every lane keeps lock
    env.bring_up();
    env.clocks(2000);
    fork
      clear_irq(0);
      clear_irq(1);
    join
    expect_irq(0, 8'h00, 8'hff, "with the link UP after a clear");
    env.write(0, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    env.clocks(300);
    expect_irq(0, 8'h02, 8'hff, "during a link soft reset");
    env.write(0, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0);
    wait_back_up();
    expect_irq(0, 8'h03, 8'hff, "after the link soft reset with the link UP again");
    env.clocks(2000);

    // Lane soft reset: the lane unlocks at this end and at the far end, and
    // the link stays UP
    fork
      clear_irq(0);
      clear_irq(1);
    join
    expect_irq(0, 8'h00, 8'hff, "before a lane soft reset");
    expect_irq(1, 8'h00, 8'hff, "before the peer's lane soft reset");
    env.write(0, GFL_REG_LANE_RST, 32'h08);
    env.clocks(3000);
    expect_irq(0, 8'h04, 8'hff, "during a lane soft reset");
    // B decodes the codeword the reset cut, which may be uncorrectable
    expect_irq(1, 8'h04, 8'h3f, "during the peer's lane soft reset");
    fork
      clear_irq(0);
      clear_irq(1);
    join
    expect_irq(0, 8'h00, 8'hff, "cleared during a lane soft reset");
    env.write(0, GFL_REG_LANE_RST, 0);
    wait_field(0, GFL_REG_LANE_LOCK, 32'h08, 32'h08, 200000, "A lane 3 locked again");
    expect_irq(0, 8'h04, 8'hff, "after lane 3 locked again");
  endtask

  // Uncorrectable codewords on every lane, two link soft resets in the middle
  // of traffic, then a session the model follows from number 0
  task test_reinit_errors();
    int perm[8];
    env.watchdog_limit = 900000;
    random_skew(16);
    for (int d = 0; d < 2; d++) begin
      foreach (perm[l]) perm[l] = l;
      perm.shuffle();
      for (int l = 0; l < 8; l++) begin
        env.lanes[d][l].rx_lane = perm[l];
        set_errors(d, l, 20000, 1500, 1000);
      end
    end
    env.bring_up();
    env.clear_counters();
    env.set_injection(1'b1);
    start_traffic(64'd1 << 40, 64'd1 << 40);
    for (int round = 0; round < 2; round++) begin
      env.clocks(rng.range(2500, 4000));
      reset_event();
      link_soft_reset(round, 300);
      wait_back_up();
    end

    // Traffic with losses in the session after the second re-initialization
    env.clocks(6000);
    stop_traffic();
    env.wait_delivered(200000);
    for (int d = 0; d < 2; d++) begin
      $display("INFO %s after two re-initializations: %0d accepted, %0d delivered, %0d lost at the resets",
               env.board[d].name, env.board[d].accepted, env.board[d].delivered, env.board[d].lost_at_reset);
    end

    // A third re-initialization with nothing in flight starts numbering at 0,
    // so the model can follow every NAK and replay from there on.
    env.set_injection(1'b0);
    env.clocks(3000);
    reset_event();
    link_soft_reset(1, 100);
    wait_back_up();
    env.clocks(1000);
    fresh_session();
    env.clear_counters();
    env.set_injection(1'b1);
    start_traffic(6000, 6000);
    finish_traffic(1'b1, 300000);
    for (int d = 0; d < 2; d++) begin
      $display("INFO %s after the re-initializations: %0d DATA copies lost on the lanes, %0d replays, %0d NAKs",
               env.model[d].name, env.model[d].destroyed_data, env.model[d].replay_tx, env.model[d].nak_tx);
      if (env.model[d].destroyed_data == 0 || env.model[d].nak_tx == 0) begin
        env.error($sformatf("%s: no DATA lost or no NAK sent after the re-initializations, the test proves nothing",
                            env.model[d].name));
      end
    end
  endtask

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
