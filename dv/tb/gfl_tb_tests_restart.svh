// Spoils codewords whole, 40 symbol errors each: every codeword of one lane
// that starts within a window, and while armed every codeword on the watched
// lanes that carries a STATUS showing one of the restarted lanes unlocked
class gfl_hook_unlock_lost extends gfl_tb_hook;
  int dir;  // -1 for both directions
  int burst_lane;
  longint burst_from;
  longint burst_to;
  bit [7:0] restarted;
  bit [7:0] watched;
  bit armed;
  int burst_spoiled;
  int status_spoiled;

  function new(int dir);
    this.dir = dir;
    burst_lane = -1;
  endfunction

  static function longint first_beat_cycle(gfl_lane_model lane);
    foreach (lane.line[i]) begin
      if (lane.line[i].cw_id == lane.cur_cw_id && lane.line[i].beat_idx == 0) return lane.line[i].ready - lane.total_delay();
    end
    return lane.env.cycle - 37;
  endfunction

  // A plan over the whole codeword needs every beat still in the delay line,
  // otherwise the last two beats are spoiled as for any chosen codeword
  static function bit spoil_whole(gfl_lane_model lane);
    gfl_err_plan plan;
    int beats = 0;
    foreach (lane.line[i]) if (lane.line[i].cw_id == lane.cur_cw_id && lane.line[i].beat_idx >= 0) beats++;
    if (beats != 34) return 1'b0;
    plan = lane.random_symbols(40, 0);
    plan.uncorr = 1'b1;
    lane.plans[lane.cur_cw_id] = plan;
    return 1'b1;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    bit spoil = 1'b0;
    longint start;
    if (dir >= 0 && lane.dir != dir) return 1'b0;
    start = first_beat_cycle(lane);
    if (lane.lane == burst_lane && start >= burst_from && start < burst_to) begin
      spoil = 1'b1;
      burst_spoiled++;
    end else if (armed && watched[lane.lane]) begin
      foreach (flits[k]) begin
        bit [7:0] locked = flits[k].payload[GFL_STATUS_LOCKED_LSB+:8];
        if (flits[k].ftype == GFL_TYPE_STATUS && (locked & restarted) != restarted) spoil = 1'b1;
      end
      if (spoil) status_spoiled++;
    end
    if (!spoil) return 1'b0;
    return !spoil_whole(lane);
  endfunction
endclass

// Lanes stopped by LANE_RST or LANE_TX_EN and started again with the link
// UP and idle. Once the far RX has locked to the restarted stream, every
// restarted lane must take DATA again under full traffic, and every flit
// must be delivered once and in order.
class gfl_restart_tests extends gfl_lockloss_tests;
  bit [7:0] far_seen_clear[2];  // restarted lanes FAR_LANES read as unlocked

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_restart_rst_one_lane": test_restart_rst(1'b0);
      "top_restart_rst_all_lanes": test_restart_rst(1'b1);
      "top_restart_unlock_lost": test_restart_unlock_lost();
      "top_restart_tx_en_one_lane": test_restart_tx_en(1'b0);
      "top_restart_tx_en_all_lanes": test_restart_tx_en(1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // Both ends come UP on the given lanes, carry some traffic and drain it.
  // The model stays anchored but counts nothing until the restart is over.
  task restart_setup(bit [7:0] lanes, int ivl, longint flits);
    env.watchdog_limit = 90000;
    env.lane_mask = lanes;
    env.data_mask[0] = lanes;
    env.data_mask[1] = lanes;
    env.marker_ivl = ivl;
    env.lock_good = 2;
    env.status_period = 512;
    random_skew(16);
    full_load();
    env.bring_up(40000);
    env.clear_counters();
    env.model[0].counting = 1'b0;
    env.model[1].counting = 1'b0;
    start_traffic(flits, flits);
    env.wait_delivered(30000);

    // Acks of the last flits return on NULL flits within a loop
    env.clocks(600);
    fork
      env.write(0, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
      env.write(1, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
    join
    env.phase = "restart";
  endtask

  // One register written at both ends in the same cycle, then the other
  // value hold cycles later
  task write_both_twice(bit [11:0] addr, bit [7:0] first, bit [7:0] second, int hold);
    gfl_apb_req req[2];
    longint at = env.cycle + 2;
    for (int id = 0; id < 2; id++) req[id] = env.apb[id].post(1'b1, addr, first, at);
    env.apb[0].wait_done(req[0]);
    env.apb[1].wait_done(req[1]);
    $display("INFO 0x%03h written 0x%02h at both ends in cycle %0d and %0d", addr, first, req[0].done_cycle,
             req[1].done_cycle);
    at = req[0].done_cycle + hold - 1;
    for (int id = 0; id < 2; id++) req[id] = env.apb[id].post(1'b1, addr, second, at);
    env.apb[0].wait_done(req[0]);
    env.apb[1].wait_done(req[1]);
    $display("INFO 0x%03h written 0x%02h at both ends in cycle %0d and %0d", addr, second, req[0].done_cycle,
             req[1].done_cycle);
  endtask

  // Waits until every restarted lane has lost lock at both ends, as the
  // lost-lock bits of LANE_IRQ_STATUS show, and LANE_LOCK shows it locked
  // again, and logs whether FAR_LANES ever showed one of them unlocked. A far
  // RX notices a stopped TX lane only some codewords later.
  task wait_relock(bit [7:0] lanes, int timeout, output longint locked_at);
    longint deadline = env.cycle + timeout;
    bit [31:0] lane_irq[2];
    bit [31:0] lock[2];
    bit [31:0] far[2];
    bit [31:0] status[2];
    bit [31:0] reinit[2];
    bit [7:0] lost[2];
    far_seen_clear[0] = 8'h00;
    far_seen_clear[1] = 8'h00;
    lost[0] = 8'h00;
    lost[1] = 8'h00;
    locked_at = -1;
    while (env.cycle < deadline) begin
      fork
        begin
          env.read(0, GFL_REG_LANE_IRQ_STATUS, lane_irq[0]);
          env.read(0, GFL_REG_LANE_LOCK, lock[0]);
          env.read(0, GFL_REG_FAR_LANES, far[0]);
        end
        begin
          env.read(1, GFL_REG_LANE_IRQ_STATUS, lane_irq[1]);
          env.read(1, GFL_REG_LANE_LOCK, lock[1]);
          env.read(1, GFL_REG_FAR_LANES, far[1]);
        end
      join
      for (int id = 0; id < 2; id++) begin
        far_seen_clear[id] |= lanes & ~far[id][7:0];
        lost[id] |= lane_irq[id][15:8];
      end
      if ((lost[0] & lanes) == lanes && (lost[1] & lanes) == lanes && (lock[0][7:0] & lanes) == lanes &&
          (lock[1][7:0] & lanes) == lanes) begin
        locked_at = env.cycle;
        break;
      end
      env.clocks(6);
    end
    if (locked_at < 0) begin
      env.error($sformatf("restarted lanes 0x%02h not unlocked and locked again within %0d cycles (lost A 0x%02h B 0x%02h, LANE_LOCK A 0x%02h B 0x%02h)",
                          lanes, timeout, lost[0], lost[1], lock[0][7:0], lock[1][7:0]));
      env.finish();
      $finish;
    end
    fork
      begin
        env.read(0, GFL_REG_LINK_STATUS, status[0]);
        env.read(0, GFL_REG_CNT_REINIT, reinit[0]);
      end
      begin
        env.read(1, GFL_REG_LINK_STATUS, status[1]);
        env.read(1, GFL_REG_CNT_REINIT, reinit[1]);
      end
    join
    for (int id = 0; id < 2; id++) begin
      $display("INFO %s: far RX locked lanes 0x%02h again by cycle %0d, FAR_LANES 0x%04h, showed 0x%02h of them unlocked on the way",
               end_name(id), lanes, locked_at, far[id][15:0], far_seen_clear[id]);
      if (status[id][GFL_LS_STATE_LSB+:2] != GFL_LINK_UP) begin
        env.error($sformatf("%s: LINK_STATUS 0x%08h after the restart, link not UP", end_name(id), status[id]));
      end
      env.compare(id, "CNT_REINIT through the restart", reinit[id], 0, 0);
    end
  endtask

  // Every restarted lane of one end must count DATA in LANE_TX_DATA within
  // bound cycles of the far lock
  task expect_lanes_take_data(int id, bit [7:0] lanes, longint locked_at, int bound);
    bit [31:0] first[8];
    bit [31:0] value;
    bit [31:0] far;
    bit [7:0] waiting = lanes;
    for (int l = 0; l < 8; l++) if (lanes[l]) env.read(id, env.lane_tx_data_addr(l), first[l]);
    while (waiting != 0 && env.cycle < locked_at + bound) begin
      env.clocks(32);
      for (int l = 0; l < 8; l++) begin
        if (!waiting[l]) continue;
        env.read(id, env.lane_tx_data_addr(l), value);
        if (value != first[l]) begin
          waiting[l] = 1'b0;
          $display("INFO %s: lane %0d took DATA again by cycle %0d, %0d cycles after the far lock", end_name(id), l,
                   env.cycle, env.cycle - locked_at);
        end
      end
    end
    if (waiting == 0) return;
    env.read(id, GFL_REG_FAR_LANES, far);
    for (int l = 0; l < 8; l++) begin
      if (!waiting[l]) continue;
      env.error($sformatf("%s: LANE%0d_TX_DATA stayed at %0d for %0d cycles of full traffic after the far RX locked the restarted lane (by cycle %0d), FAR_LANES 0x%04h",
                          end_name(id), l, first[l], env.cycle - locked_at, locked_at, far[15:0]));
    end
  endtask

  // Full traffic after the restart, with counters, model and scoreboards
  // started afresh, since nothing was in flight
  task traffic_after_restart(bit [7:0] lanes, longint locked_at, longint flits);
    int bound = 4 * env.status_period + 1500;
    env.phase = "traffic after the restart";
    env.clear_counters();
    for (int d = 0; d < 2; d++) env.board[d] = new(d == 0 ? "A to B" : "B to A", d, env);
    start_traffic(flits, flits);
    fork
      expect_lanes_take_data(0, lanes, locked_at, bound);
      expect_lanes_take_data(1, lanes, locked_at, bound);
    join
    finish_traffic(1'b1, 20000);
    expect_no_naks();
  endtask

  // A STATUS formed before the last relock can still wait in a lane queue,
  // so the spoils go on until it has left and no DATA shares its codeword.
  // The counters are cleared only once the last spoiled codeword has been
  // decoded.
  task disarm(gfl_hook_unlock_lost hook);
    env.clocks(300);
    hook.armed = 1'b0;
    env.clocks(300);
  endtask

  // An RX lane that was held in lane soft reset hunts from offset 0 and can
  // miss the first marker of the restarted stream while the beats sent
  // before it pass, so it may slip through all 160 offsets. One that lost
  // lock by its receive rules hunts at the offset it had.
  function int relock_timeout(bit full_hunt);
    int periods = full_hunt ? 170 : 6;
    return periods * (34 * env.marker_ivl + 1) * 11 / 10 + 3000;
  endfunction

  // TESTS
  // LANE_RST of the only running lane, or of all eight, at both ends at
  // once. The unlock STATUS of each end can only go out on lanes the far
  // RX holds in reset, so it is lost.
  task test_restart_rst(bit all_lanes);
    bit [7:0] lanes = all_lanes ? 8'hff : 8'(1 << rng.range(0, 7));
    int hold = rng.range(20, 120);
    longint locked_at;
    restart_setup(lanes, 1, all_lanes ? 1000 : 200);
    $display("INFO LANE_RST 0x%02h at both ends for %0d cycles", lanes, hold);
    write_both_twice(GFL_REG_LANE_RST, lanes, 8'h00, hold);
    wait_relock(lanes, relock_timeout(1'b1), locked_at);
    traffic_after_restart(lanes, locked_at, all_lanes ? 4000 : 600);
  endtask

  // LANE_TX_EN cleared at both ends at once and set again, at MARKER_IVL 64,
  // so every far RX lane loses lock by its receive rules and relocks slowly.
  // Lanes relock at different times, and a STATUS that one end sends between
  // the relocks can still show a lane unlocked. Every such STATUS is spoiled
  // in both directions, so neither end sees a restarted lane unlocked.
  task test_restart_tx_en(bit all_lanes);
    bit [7:0] lanes = all_lanes ? 8'hff : 8'(1 << rng.range(0, 7));
    int hold = rng.range(20, 120);
    gfl_hook_unlock_lost hook = new(-1);
    longint locked_at;
    restart_setup(lanes, 64, all_lanes ? 1000 : 200);
    env.hook = hook;
    hook.restarted = lanes;
    hook.watched = lanes;
    hook.armed = 1'b1;
    $display("INFO LANE_TX_EN 0x00 at both ends for %0d cycles, then 0x%02h", hold, lanes);
    write_both_twice(GFL_REG_LANE_TX_EN, 8'h00, lanes, hold);
    wait_relock(lanes, relock_timeout(1'b0), locked_at);
    disarm(hook);
    $display("INFO %0d codewords carrying STATUS with a restarted lane unlocked spoiled", hook.status_spoiled);
    traffic_after_restart(lanes, locked_at, all_lanes ? 4000 : 600);
  endtask

  // Two running lanes a and o. LANE_RST of lane a at both ends, and in one
  // direction every codeword of lane o that starts within 87 cycles of a
  // point before the write is uncorrectable, so the STATUS that reports
  // lane a unlocked is lost on both lanes. Two or three codewords stay
  // below LOSS_UNCORR. Later STATUS copies with lane a unlocked are spoiled
  // too until the far RX has locked again, so the far end never sees it.
  task test_restart_unlock_lost();
    int reset_lane = rng.range(0, 7);
    int other_lane = (reset_lane + rng.range(1, 7)) % 8;
    bit [7:0] lanes = 8'(1 << reset_lane) | 8'(1 << other_lane);
    int dir = rng.range(0, 1);
    int lead = rng.range(36, 48);
    int hold = rng.range(36, 44);
    gfl_hook_unlock_lost hook = new(dir);
    gfl_apb_req req[2];
    longint access;
    longint locked_at;
    restart_setup(lanes, 1, 300);
    env.hook = hook;
    hook.burst_lane = other_lane;
    hook.restarted = 8'(1 << reset_lane);
    hook.watched = lanes;

    // Burst, then the write whose access cycle comes lead cycles after its start
    access = env.cycle + 20 + lead;
    hook.burst_from = access - lead;
    hook.burst_to = hook.burst_from + 87;
    hook.armed = 1'b1;
    $display("INFO %s lane %0d spoiled from cycle %0d to %0d, LANE_RST of lane %0d at both ends in cycle %0d for %0d cycles",
             env.model[dir].name, other_lane, hook.burst_from, hook.burst_to, reset_lane, access, hold);
    for (int id = 0; id < 2; id++) req[id] = env.apb[id].post(1'b1, GFL_REG_LANE_RST, 8'(1 << reset_lane), access - 1);
    env.apb[0].wait_done(req[0]);
    env.apb[1].wait_done(req[1]);
    if (req[0].done_cycle != access || req[1].done_cycle != access) begin
      env.error($sformatf("LANE_RST written in cycles %0d and %0d, planned for %0d", req[0].done_cycle,
                          req[1].done_cycle, access));
    end
    for (int id = 0; id < 2; id++) req[id] = env.apb[id].post(1'b1, GFL_REG_LANE_RST, 0, access + hold - 1);
    env.apb[0].wait_done(req[0]);
    env.apb[1].wait_done(req[1]);
    wait_relock(8'(1 << reset_lane), relock_timeout(1'b1), locked_at);
    disarm(hook);
    $display("INFO %0d codewords of lane %0d spoiled by the burst, %0d more carrying STATUS with lane %0d unlocked",
             hook.burst_spoiled, other_lane, hook.status_spoiled, reset_lane);
    if (hook.burst_spoiled < 2 || hook.burst_spoiled > 3) begin
      env.error($sformatf("the burst spoiled %0d codewords of lane %0d, expected two or three", hook.burst_spoiled,
                          other_lane));
    end
    traffic_after_restart(lanes, locked_at, 1500);
  endtask
endclass
