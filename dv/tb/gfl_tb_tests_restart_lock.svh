// Stops A's running TX lanes so that the first stopped cycle shows the
// marker after codeword c, holds their PHY strobes low from that cycle until
// the restarted marker is offered, and starts them again with a second
// write. Both writes are posted when the lanes finish codeword c-1. Also
// keeps the first count and the first DATA of every restarted stream.
class gfl_hook_lock_cut extends gfl_tb_hook;
  gfl_tb_env env;
  bit [7:0] lanes;
  int last_lane;
  int stop_cycles;

  bit armed;
  bit fired;
  longint done_at[8];
  bit [11:0] cut_count;  // c
  longint first_stopped;  // s
  longint first_running;  // r
  gfl_apb_req stop_req;
  gfl_apb_req run_req;
  bit [7:0] restarted_seen;
  bit [11:0] first_count[8];
  longint first_done[8];
  longint first_data[8];

  function new(gfl_tb_env env, bit [7:0] lanes);
    this.env = env;
    this.lanes = lanes;
    for (int l = 0; l < 8; l++) if (lanes[l]) last_lane = l;
    foreach (done_at[l]) begin
      done_at[l] = -1;
      first_data[l] = -1;
    end
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    bit [11:0] count = lane.cw_bits[GFL_LF_LSB+GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W];
    int l = lane.lane;
    if (lane.dir != 0 || !lanes[l] || !armed) return 1'b0;
    if (!fired) begin
      done_at[l] = env.cycle;
      if (l == last_lane) plan_cut(count);
      return 1'b0;
    end
    if (env.cycle <= first_stopped) return 1'b0;
    if (!restarted_seen[l]) begin
      restarted_seen[l] = 1'b1;
      first_count[l] = count;
      first_done[l] = env.cycle;
    end
    if (first_data[l] < 0) begin
      foreach (flits[k]) begin
        if (flits[k].ftype == GFL_TYPE_DATA) begin
          first_data[l] = flits[k].first_cycle;
          break;
        end
      end
    end
    return 1'b0;
  endfunction

  // Codeword c-1 ends in this cycle e with a strobe in every cycle, so
  // codeword c ends in e+35 and its marker is shown in e+36. A write takes
  // effect at the edge that ends its access cycle, one cycle after the
  // setup cycle it is posted for.
  function void plan_cut(bit [11:0] count);
    longint ended = env.cycle;
    fired = 1'b1;
    cut_count = count + 12'd1;
    for (int l = 0; l < 8; l++) begin
      if (lanes[l] && done_at[l] != ended) begin
        env.error($sformatf("A lane %0d ended codeword %0d in cycle %0d, lane %0d in cycle %0d", l, count, done_at[l],
                            last_lane, ended));
      end
    end
    first_stopped = ended + 36;
    first_running = first_stopped + stop_cycles;
    for (int l = 0; l < 8; l++) begin
      if (!lanes[l]) continue;
      env.lanes[0][l].strobe_off_from = first_stopped;
      env.lanes[0][l].strobe_off_to = first_running + 4;
    end
    if (env.apb[0].active != null || env.apb[0].queue.size() != 0) env.error("A's APB busy at the planned cut");
    stop_req = env.apb[0].post(1'b1, GFL_REG_LANE_TX_EN, 8'h00, first_stopped - 2);
    run_req = env.apb[0].post(1'b1, GFL_REG_LANE_TX_EN, lanes, first_running - 2);
    $display("INFO codeword %0d ended in cycle %0d, lanes 0x%02h stopped from cycle %0d on the marker after codeword %0d and running from cycle %0d, no strobe in cycles %0d to %0d",
             count, ended, lanes, first_stopped, cut_count, first_running, first_stopped, first_running + 4);
  endfunction
endclass

// A's TX lanes stopped on the marker after a codeword with MARKER_IVL 1 and
// restarted while the PHY takes no beat, so that B's RX reads the restarted
// marker in place of the old one and keeps lock. The lanes must wait for a
// periodic STATUS of B that reports the restarted stream and then take DATA.
class gfl_restart_lock_tests extends gfl_restart_edge_tests;
  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_restart_kept_lock": test_restart_lock(1'b0);
      "top_restart_kept_lock_all_lanes": test_restart_lock(1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // Both ends UP with A running only the given TX lanes, all started by one
  // write so that their counts run in step, then some traffic drained
  task lock_setup(bit [7:0] lanes);
    longint up_cycle;
    env.watchdog_limit = 120000;
    env.lane_mask = 8'hff;
    env.data_mask[0] = lanes;
    env.data_mask[1] = 8'hff;
    env.marker_ivl = 1;
    env.lock_good = 2;
    env.status_period = 2000;
    random_skew(16);
    full_load();
    for (int l = 0; l < 8; l++) begin
      env.lanes[0][l].full_rate = 1'b1;
      env.lanes[0][l].jitter_den = 0;
    end

    env.phase = "bring-up";
    while (env.reset_hold[0] > 0 || env.reset_hold[1] > 0) env.clocks(1);
    env.clocks(4);
    env.program_both();
    env.write(0, GFL_REG_LANE_TX_EN, lanes);
    env.wait_up(40000, up_cycle);
    $display("INFO link up at cycle %0d with A's TX lanes 0x%02h", up_cycle, lanes);

    env.clear_counters();
    env.model[0].counting = 1'b0;
    env.model[1].counting = 1'b0;
    start_traffic(200, 200);
    env.wait_delivered(30000);
    env.clocks(600);
  endtask

  // Beats that A's TX lanes show from the first stopped cycle to the
  // restarted marker, sampled on the falling edge for the next rising edge
  task check_lock_stream(gfl_hook_lock_cut hook);
    longint taken;
    while (!hook.fired) @(negedge env.vif[0].clk);
    do begin
      @(negedge env.vif[0].clk);
      taken = env.cycle + 1;
      for (int l = 0; l < 8; l++) begin
        bit [159:0] beat = env.vif[0].pma_tx_data[l*160+:160];
        if (!hook.lanes[l]) continue;
        if (taken == hook.first_stopped && beat != gfl_ref_marker_beat(l)) begin
          env.error($sformatf("A lane %0d shows no marker in the first stopped cycle %0d", l, taken));
        end
        if (taken > hook.first_stopped && taken <= hook.first_running + 4 && beat != '0) begin
          env.error($sformatf("A lane %0d shows a beat other than zero in cycle %0d, while stopped or before the restarted marker",
                              l, taken));
        end
        if (taken == hook.first_running + 5 && beat != gfl_ref_marker_beat(l)) begin
          env.error($sformatf("A lane %0d shows no marker in cycle %0d, five cycles after the first running cycle %0d", l,
                              taken, hook.first_running));
        end
      end
    end while (taken < hook.first_running + 5);
    if (hook.stop_req.done_cycle != hook.first_stopped - 1 || hook.run_req.done_cycle != hook.first_running - 1) begin
      env.error($sformatf("writes ended their access in cycles %0d and %0d, planned for %0d and %0d", hook.stop_req.done_cycle,
                          hook.run_req.done_cycle, hook.first_stopped - 1, hook.first_running - 1));
    end
  endtask

  // Copies of B's STATUS that reached A after the restart, up to a cycle,
  // and the last one before it
  task show_status_after(bit [7:0] lanes, longint restart, longint last_cycle);
    gfl_tb_status_rx_t previous;
    bit found = 1'b0;
    foreach (env.model[1].status_rx[i]) begin
      if (env.model[1].status_rx[i].rx_cycle > restart) break;
      previous = env.model[1].status_rx[i];
      found = 1'b1;
    end
    if (found) begin
      $display("INFO STATUS %0d of B reached A in cycle %0d, %0d before the restart", previous.number, previous.rx_cycle,
               restart - previous.rx_cycle);
    end
    foreach (env.model[1].status_rx[i]) begin
      gfl_tb_status_rx_t entry = env.model[1].status_rx[i];
      if (entry.rx_cycle <= restart || entry.rx_cycle > last_cycle) continue;
      for (int l = 0; l < 8; l++) begin
        bit [GFL_STATUS_LAST_W-1:0] last = entry.lasts[l*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W];
        if (!lanes[l]) continue;
        $display("INFO STATUS %0d of B reached A lane %0d in cycle %0d (%0d after the restart), lane %0d locked %0d, last count %0d valid %0d",
                 entry.number, entry.tx_lane, entry.rx_cycle, entry.rx_cycle - restart, l, entry.masks[l],
                 last[GFL_LF_COUNT_W-1:0], last[GFL_STATUS_LAST_VALID_BIT]);
      end
    end
  endtask

  // TESTS
  // The beat shown in the first stopped cycle is the marker after codeword
  // c, and the PHY takes nothing more until the restarted marker, so B's RX
  // sees codeword c, a marker where it expects one and then the restarted
  // stream from count c+1. B keeps lock, its masks do not change, and only
  // its next periodic STATUS can release the lanes.
  task test_restart_lock(bit all_lanes);
    bit [7:0] lanes = all_lanes ? 8'hff : 8'(1 << rng.range(0, 7));
    gfl_hook_lock_cut hook = new(env, lanes);
    bit [31:0] far_loss[8];
    bit [31:0] own_loss[8];
    bit [31:0] far_lock;
    bit [31:0] own_lock;
    bit [31:0] far;
    bit [31:0] status;
    int bound;
    int arrival;
    longint restart;

    lock_setup(lanes);
    read_losses(far_loss_before, own_loss_before);
    hook.stop_cycles = rng.range(2, 40);
    env.hook = hook;
    hook.armed = 1'b1;
    $display("INFO LANE_TX_EN of A's lanes 0x%02h cleared on a marker, %0d cycles stopped, STATUS_PERIOD %0d",
             lanes, hook.stop_cycles, env.status_period);

    env.phase = "waiting for the cut";
    check_lock_stream(hook);
    restart = hook.first_running;

    env.phase = "traffic after the restart";
    bound = release_bound();
    for (int d = 0; d < 2; d++) env.board[d] = new(d == 0 ? "A to B" : "B to A", d, env);
    start_traffic(all_lanes ? 2000 : 600, 0);
    expect_release(lanes, restart, bound);
    finish_traffic(1'b0, 20000);
    expect_no_naks();

    // Restarted streams, release and first DATA
    arrival = 0;
    for (int l = 0; l < 8; l++) if (lanes[l] && env.lanes[0][l].total_delay() > arrival) arrival = env.lanes[0][l].total_delay();
    for (int l = 0; l < 8; l++) begin
      longint released_at = env.model[0].lane_release[l];
      if (!lanes[l]) continue;
      if (!hook.restarted_seen[l]) begin
        env.error($sformatf("A lane %0d sent no codeword after the restart", l));
        continue;
      end
      $display("INFO A lane %0d: first restarted codeword count %0d ended in cycle %0d, released by a STATUS reaching A in cycle %0d, first DATA beat in cycle %0d",
               l, hook.first_count[l], hook.first_done[l], released_at, hook.first_data[l]);
      if (hook.first_count[l] != hook.cut_count + 12'd1 || hook.first_done[l] != restart + 39) begin
        env.error($sformatf("A lane %0d: first codeword after the restart has count %0d and ended in cycle %0d, expected count %0d ending in cycle %0d",
                            l, hook.first_count[l], hook.first_done[l], hook.cut_count + 12'd1, restart + 39));
      end
      if (released_at < 0) begin
        env.error($sformatf("A lane %0d: no STATUS taken released the lane", l));
      end else if (released_at < hook.first_done[l] + env.lanes[0][l].total_delay()) begin
        env.error($sformatf("A lane %0d released by a STATUS reaching A in cycle %0d, before B could decode the first restarted codeword (cycle %0d at the earliest)",
                            l, released_at, hook.first_done[l] + env.lanes[0][l].total_delay()));
      end
      if (hook.first_data[l] < 0) begin
        env.error($sformatf("A lane %0d carried no DATA after the restart", l));
      end else begin
        $display("INFO A lane %0d took DATA %0d cycles after the restart, %0d after the release, STATUS_PERIOD %0d, bound %0d",
                 l, hook.first_data[l] - restart, hook.first_data[l] - released_at, env.status_period, bound);
        if (hook.first_data[l] - restart > bound) begin
          env.error($sformatf("A lane %0d first took DATA %0d cycles after the restart, beyond %0d", l,
                              hook.first_data[l] - restart, bound));
        end
      end
    end
    show_status_after(lanes, restart, restart + bound);

    // B kept lock throughout
    read_losses(far_loss, own_loss);
    fork
      begin
        env.read(1, GFL_REG_LANE_LOCK, far_lock);
        env.read(1, GFL_REG_LINK_STATUS, status);
      end
      begin
        env.read(0, GFL_REG_LANE_LOCK, own_lock);
        env.read(0, GFL_REG_FAR_LANES, far);
      end
    join
    for (int l = 0; l < 8; l++) begin
      env.compare(1, $sformatf("LANE%0d_LOCK_LOSS over the restart", l), far_loss[l] - far_loss_before[l], 0, 0);
      env.compare(0, $sformatf("LANE%0d_LOCK_LOSS over the restart", l), own_loss[l] - own_loss_before[l], 0, 0);
    end
    env.compare(1, "LANE_LOCK of the restarted lanes", far_lock[7:0] & lanes, lanes, lanes);
    env.compare(0, "LANE_LOCK", own_lock[7:0], 8'hff, 8'hff);
    env.compare(0, "FAR_LANES locked bits of the restarted lanes", far[7:0] & lanes, lanes, lanes);
    if (status[GFL_LS_STATE_LSB+:2] != GFL_LINK_UP) env.error($sformatf("B: LINK_STATUS 0x%08h, link not UP", status));
  endtask
endclass
