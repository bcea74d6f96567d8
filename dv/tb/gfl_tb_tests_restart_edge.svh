// Catches a STATUS of B as its copy on the slow lane leaves, spoils newer
// copies on B's other lanes while spoiling is on, and follows the restarted
// stream of A's TX lane
class gfl_hook_stale_status extends gfl_tb_hook;
  int lane;  // A's restarted TX lane
  int slow;  // B's slow TX lane
  bit catching;
  bit spoiling;
  longint caught_at;
  int number;
  int spoiled;
  longint restart_at;
  bit [4095:0] sent_since;  // counts of the restarted stream
  longint first_hold;  // first beat of the first DATA or NAK after the restart, -1 for none
  string first_hold_text;

  function new(int lane, int slow);
    this.lane = lane;
    this.slow = slow;
    caught_at = -1;
    restart_at = -1;
    first_hold = -1;
  endfunction

  function bit newer(int other);
    bit [15:0] ahead = 16'(other - number);
    return ahead != 0 && ahead < 16'd32768;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane_model, ref gfl_ref_flit_t flits[$]);
    bit spoil = 1'b0;

    // Restarted stream of A
    if (lane_model.dir == 0) begin
      if (lane_model.lane != lane || restart_at < 0 || flits.size() == 0) return 1'b0;
      sent_since[flits[0].cw_count] = 1'b1;
      foreach (flits[k]) begin
        if (first_hold >= 0 || !(flits[k].ftype inside {GFL_TYPE_DATA, GFL_TYPE_NAK})) continue;
        first_hold = flits[k].first_cycle;
        first_hold_text = $sformatf("%s %0d (count %0d slot %0d)", flits[k].ftype == GFL_TYPE_DATA ? "DATA" : "NAK",
                                    flits[k].seq, flits[k].cw_count, flits[k].slot);
      end
      return 1'b0;
    end

    // STATUS of B
    foreach (flits[k]) begin
      int n;
      if (flits[k].ftype != GFL_TYPE_STATUS) continue;
      n = int'(flits[k].payload[GFL_STATUS_NUM_LSB+:GFL_STATUS_NUM_W]);
      if (catching && lane_model.lane == slow) begin
        catching = 1'b0;
        caught_at = lane_model.env.cycle;
        number = n;
      end else if (spoiling && lane_model.lane != slow && newer(n)) begin
        spoil = 1'b1;
      end
    end
    if (spoil) spoiled++;
    return spoil;
  endfunction
endclass

// Restarted lanes at the edges of the release rule: a STATUS formed before
// the far RX saw the stop and taken after the restart, and a far RX that
// stays in lane soft reset for more than 2048 codewords of the restarted lane
class gfl_restart_edge_tests extends gfl_restart_many_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_restart_stale_status": test_restart_stale_status();
      "top_restart_long_wait": test_restart_long_wait();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  function bit [GFL_STATUS_LAST_W-1:0] last_of(gfl_tb_status_rx_t entry, int lane);
    return entry.lasts[lane*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W];
  endfunction

  function bit names_restarted(gfl_tb_status_rx_t entry, gfl_hook_stale_status hook);
    bit [GFL_STATUS_LAST_W-1:0] last = last_of(entry, hook.lane);
    return entry.masks[hook.lane] && last[GFL_STATUS_LAST_VALID_BIT] && hook.sent_since[last[GFL_LF_COUNT_W-1:0]];
  endfunction

  // The caught STATUS must reach A on the slow lane after the restart, show
  // the lane locked with an old count and have no newer STATUS ahead of it,
  // so that A takes it
  function void check_stale_taken(gfl_hook_stale_status hook, int arrival);
    gfl_tb_status_rx_t entry = env.model[1].status_rx[arrival];
    bit [GFL_STATUS_LAST_W-1:0] last = last_of(entry, hook.lane);
    string seen = $sformatf("STATUS %0d at A in cycle %0d, restart at %0d, mask 0x%04h, last count %0d valid %0d",
                            entry.number, entry.rx_cycle, hook.restart_at, entry.masks, last[GFL_LF_COUNT_W-1:0],
                            last[GFL_STATUS_LAST_VALID_BIT]);
    for (int i = 0; i < arrival; i++) begin
      if (hook.newer(env.model[1].status_rx[i].number)) begin
        env.error($sformatf("STATUS %0d reached A in cycle %0d, ahead of the stale %s", env.model[1].status_rx[i].number,
                            env.model[1].status_rx[i].rx_cycle, seen));
        return;
      end
    end
    if (entry.rx_cycle <= hook.restart_at || !entry.masks[hook.lane] || !last[GFL_STATUS_LAST_VALID_BIT] ||
        names_restarted(entry, hook)) begin
      env.error($sformatf("the stale STATUS did not arrive as planned: %s", seen));
      return;
    end
    $display("INFO stale %s", seen);
  endfunction

  // TESTS
  // Lanes l and o. B's TX lane o is slowed by hold plus 40 to 80 cycles.
  // A STATUS of B is caught as its copy leaves on lane o, A stops TX lane l
  // at once and runs it again hold cycles later, so that copy reaches A
  // after the restart still showing lane l locked with a count of the old
  // stream. Newer STATUS copies on B's lane l are spoiled until it has
  // arrived. A has traffic from the restart on, and lane l must carry no
  // DATA or NAK before a STATUS naming a codeword of its new stream.
  task test_restart_stale_status();
    int lane = rng.range(0, 7);
    int slow = (lane + rng.range(1, 7)) % 8;
    bit [7:0] lanes = 8'(1 << lane) | 8'(1 << slow);
    int hold = rng.range(10, 40);
    int lag = rng.range(40, 80);
    int bound;
    gfl_hook_stale_status hook = new(lane, slow);
    gfl_apb_req req;
    longint stop_at;
    longint deadline;
    longint qualify_at = -1;
    int arrival = -1;
    int first_entry;

    env.lanes[1][slow].delay = 40 + hold + lag;
    restart_setup(lanes, 1, 200);
    env.hook = hook;
    first_entry = env.model[1].status_rx.size();

    // Catch a STATUS, then stop and restart A's lane
    hook.catching = 1'b1;
    deadline = env.cycle + 4 * env.status_period;
    while (hook.caught_at < 0 && env.cycle < deadline) env.clocks(1);
    if (hook.caught_at < 0) begin
      env.error($sformatf("no STATUS of B left on lane %0d within %0d cycles", slow, 4 * env.status_period));
      env.finish();
      $finish;
    end
    hook.spoiling = 1'b1;
    req = env.apb[0].post(1'b1, GFL_REG_LANE_TX_EN, lanes & ~8'(1 << lane), env.cycle + 1);
    env.apb[0].wait_done(req);
    stop_at = req.done_cycle;
    req = env.apb[0].post(1'b1, GFL_REG_LANE_TX_EN, lanes, stop_at + hold - 1);
    env.apb[0].wait_done(req);
    hook.restart_at = req.done_cycle;
    $display("INFO STATUS %0d of B left on lane %0d at %0d, A's lane %0d stopped at %0d and restarted at %0d, lane %0d of B delayed %0d cycles",
             hook.number, slow, hook.caught_at, lane, stop_at, hook.restart_at, slow, env.lanes[1][slow].total_delay());
    start_traffic(3000, 0);

    // The stale copy arrives
    deadline = env.cycle + 2000;
    while (arrival < 0 && env.cycle < deadline) begin
      env.clocks(1);
      for (int i = first_entry; i < env.model[1].status_rx.size(); i++) begin
        if (env.model[1].status_rx[i].number == hook.number && env.model[1].status_rx[i].tx_lane == slow) arrival = i;
      end
    end
    if (arrival < 0) begin
      env.error($sformatf("STATUS %0d on lane %0d did not reach A within 2000 cycles", hook.number, slow));
    end else begin
      check_stale_taken(hook, arrival);
    end
    env.clocks(100);
    hook.spoiling = 1'b0;
    $display("INFO %0d codewords of B carrying a newer STATUS spoiled", hook.spoiled);

    // Release by a STATUS of the restarted stream, after a relock or a period
    bound = relock_timeout(1'b0) + env.status_period + 1500;
    deadline = hook.restart_at + bound;
    while (hook.first_hold < 0 && env.cycle < deadline) env.clocks(16);
    for (int i = first_entry; i < env.model[1].status_rx.size(); i++) begin
      if (env.model[1].status_rx[i].rx_cycle > hook.restart_at && names_restarted(env.model[1].status_rx[i], hook)) begin
        qualify_at = env.model[1].status_rx[i].rx_cycle;
        $display("INFO first STATUS naming the restarted stream of lane %0d: %0d, at A in cycle %0d",
                 lane, env.model[1].status_rx[i].number, qualify_at);
        break;
      end
    end
    if (hook.first_hold < 0) begin
      env.error($sformatf("A's lane %0d took no DATA within %0d cycles of its restart at %0d under traffic", lane, bound,
                          hook.restart_at));
    end else if (qualify_at < 0 || hook.first_hold <= qualify_at + 2) begin
      env.error($sformatf("A's lane %0d carried %s with its first beat at %0d, restarted at %0d, first STATUS naming the restarted stream at A in cycle %0d",
                          lane, hook.first_hold_text, hook.first_hold, hook.restart_at, qualify_at));
    end else begin
      $display("INFO A's lane %0d carried %s with its first beat at %0d", lane, hook.first_hold_text, hook.first_hold);
    end
    env.wait_delivered(30000);
    env.clocks(600);
    traffic_after_restart(8'(1 << lane), env.cycle, 600);
  endtask

  // Lanes l and o at MARKER_IVL 1. B holds lane l in lane soft reset while
  // A stops and restarts TX lane l, and releases it 2,200 to 2,250
  // codewords of the restarted lane later. Traffic runs both ways early in
  // the wait. A's lane must take DATA within 1,500 cycles of B's lock, and
  // both ends must take DATA on it once A has locked B's lane too.
  task test_restart_long_wait();
    int lane = rng.range(0, 7);
    int other = (lane + rng.range(1, 7)) % 8;
    bit [7:0] lanes = 8'(1 << lane) | 8'(1 << other);
    int hold = rng.range(20, 120);
    int codewords = 2200 + rng.range(0, 50);
    longint wait_cycles = longint'(codewords) * 35 * 64 / 59;
    int first_id;
    int sent;
    longint restart_at;
    longint locked_at;
    longint far_locked_at = -1;
    longint deadline;
    bit [31:0] lock;
    restart_setup(lanes, 1, 300);
    env.watchdog_limit = env.cycle + wait_cycles + 60000;

    // B in reset, A's lane stopped and restarted
    env.write(1, GFL_REG_LANE_RST, 8'(1 << lane));
    env.write(0, GFL_REG_LANE_TX_EN, lanes & ~8'(1 << lane));
    env.clocks(hold);
    env.write(0, GFL_REG_LANE_TX_EN, lanes);
    restart_at = env.cycle;
    first_id = env.lanes[0][lane].cw_id_next;
    $display("INFO B's lane %0d in lane soft reset, A's TX lane %0d restarted at %0d, waiting %0d cycles", lane, lane,
             restart_at, wait_cycles);
    start_traffic(1000, 1000);
    env.wait_delivered(30000);
    env.clocks(int'(restart_at + wait_cycles - env.cycle));

    // Release and relock
    sent = env.lanes[0][lane].cw_id_next - first_id;
    $display("INFO A's lane %0d sent %0d codewords while B held it in reset", lane, sent);
    if (sent <= 2048) env.error($sformatf("A's lane %0d sent only %0d codewords in the wait", lane, sent));
    env.write(1, GFL_REG_LANE_RST, 0);
    deadline = env.cycle + relock_timeout(1'b1);
    while (far_locked_at < 0 && env.cycle < deadline) begin
      env.read(1, GFL_REG_LANE_LOCK, lock);
      if (lock[lane]) far_locked_at = env.cycle;
    end
    if (far_locked_at < 0) begin
      env.error($sformatf("B did not lock lane %0d within %0d cycles of leaving lane soft reset", lane,
                          relock_timeout(1'b1)));
      env.finish();
      $finish;
    end

    // B's relock sends a STATUS at once, which must release A's lane
    start_traffic(1000, 0);
    expect_lanes_take_data(0, 8'(1 << lane), far_locked_at, 1500);
    env.wait_delivered(30000);
    wait_relock(8'(1 << lane), relock_timeout(1'b1), locked_at);
    traffic_after_restart(8'(1 << lane), locked_at, 600);
  endtask
endclass
