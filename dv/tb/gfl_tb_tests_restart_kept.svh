// Stops A's running TX lanes with one write in codeword 4095, once the beat
// shown in the first stopped cycle is cut_beat of that codeword, and starts
// them again stop_cycles later with a second write. Both writes are posted
// from here when the lanes finish codeword 4094, so that they land on the
// planned edges. Also keeps the lane field count of the first codeword each
// lane sends after the restart.
class gfl_hook_kept_cut extends gfl_tb_hook;
  gfl_tb_env env;
  bit [7:0] lanes;
  int last_lane;
  bit [11:0] addr;
  bit [7:0] stop_value;
  bit [7:0] run_value;
  int cut_beat;
  int stop_cycles;

  bit fired;
  longint done_4094[8];
  longint first_stopped;  // s
  longint first_running;  // r
  gfl_apb_req stop_req;
  gfl_apb_req run_req;
  bit [7:0] restarted_seen;
  bit [11:0] first_count[8];
  longint first_done[8];

  function new(gfl_tb_env env, bit [7:0] lanes);
    this.env = env;
    this.lanes = lanes;
    for (int l = 0; l < 8; l++) if (lanes[l]) last_lane = l;
    foreach (done_4094[l]) done_4094[l] = -1;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    bit [11:0] count = lane.cw_bits[GFL_LF_LSB+GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W];
    if (lane.dir != 0 || !lanes[lane.lane]) return 1'b0;
    if (!fired) begin
      if (count == 12'd4094) done_4094[lane.lane] = env.cycle;
      if (count == 12'd4094 && lane.lane == last_lane) plan_cut();
    end else if (env.cycle > first_stopped && !restarted_seen[lane.lane]) begin
      restarted_seen[lane.lane] = 1'b1;
      first_count[lane.lane] = count;
      first_done[lane.lane] = env.cycle;
    end
    return 1'b0;
  endfunction

  // Codeword 4094 ends in this cycle c, its marker follows in c+1 and beat b
  // of codeword 4095 in c+2+b, one beat per cycle. A write takes effect at
  // the edge that ends its access cycle, which comes one cycle after the
  // setup cycle it is posted for.
  function void plan_cut();
    longint ended = env.cycle;
    fired = 1'b1;
    for (int l = 0; l < 8; l++) begin
      if (lanes[l] && done_4094[l] != ended) begin
        env.error($sformatf("A lane %0d ended codeword 4094 in cycle %0d, lane %0d in cycle %0d", l, done_4094[l],
                            last_lane, ended));
      end
    end
    if (cut_beat < 31) spoil_next();
    first_stopped = ended + 2 + cut_beat;
    first_running = first_stopped + stop_cycles;
    if (env.apb[0].active != null || env.apb[0].queue.size() != 0) env.error("A's APB busy at the planned cut");
    stop_req = env.apb[0].post(1'b1, addr, stop_value, first_stopped - 2);
    run_req = env.apb[0].post(1'b1, addr, run_value, first_running - 2);
    $display("INFO codeword 4094 ended in cycle %0d, 0x%03h written 0x%02h for the first stopped cycle %0d (beat %0d of codeword 4095) and 0x%02h for the first running cycle %0d",
             ended, addr, stop_value, first_stopped, cut_beat, run_value, first_running);
  endfunction

  // Idle flits hold few symbols other than zero, so a codeword cut early can
  // lie within 15 symbols of the all-zero codeword and decode as count 0.
  // Forty symbol errors in beats 0 to 10 keep it uncorrectable.
  function void spoil_next();
    for (int l = 0; l < 8; l++) begin
      gfl_lane_model lane = env.lanes[0][l];
      gfl_err_plan plan = new();
      if (!lanes[l]) continue;
      while (plan.symbols < 40) begin
        int symbol = lane.rng.range(0, 11 * 16 - 1);
        if (plan.mask[symbol/16][(symbol%16)*10+:10] == 10'd0) plan.add_symbol(symbol, 10'(lane.rng.range(1, 1023)));
      end
      plan.uncorr = 1'b1;
      lane.plans[lane.cw_id_next] = plan;
    end
  endfunction
endclass

// A's TX lanes stopped in codeword 4095 and started again after a stop so
// short that B's RX finds the restarted marker where it expects a marker.
// MARKER_IVL 1 and a TX strobe in every cycle at A, every TX lane of B
// running, so that STATUS keeps reaching A. The restarted lanes must take
// DATA again within the release bound and every flit must be delivered.
class gfl_restart_kept_tests extends gfl_restart_tests;
  bit [31:0] far_loss_before[8];
  bit [31:0] own_loss_before[8];

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_restart_kept_tx_en_one_lane": test_restart_kept(1'b0, 1'b0, 1'b0);
      "top_restart_kept_rst_one_lane": test_restart_kept(1'b0, 1'b1, 1'b0);
      "top_restart_kept_tx_en_all_lanes": test_restart_kept(1'b1, 1'b0, 1'b0);
      "top_restart_kept_rst_all_lanes": test_restart_kept(1'b1, 1'b1, 1'b0);
      "top_restart_kept_late_cut": test_restart_kept(1'b0, 1'b0, 1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // Both ends UP with A running only the given TX lanes, all started by one
  // write so that their counts run in step, then some traffic drained
  task kept_setup(bit [7:0] lanes);
    longint up_cycle;
    env.watchdog_limit = 240000;
    env.lane_mask = 8'hff;
    env.data_mask[0] = lanes;
    env.data_mask[1] = 8'hff;
    env.marker_ivl = 1;
    env.lock_good = 2;
    env.status_period = 512;
    random_skew(16);
    full_load();

    // The RX side must keep up with a beat in every cycle, so it never skips one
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

  // Reference values for the lock loss checks, read well before the cut
  task read_losses(output bit [31:0] far_loss[8], output bit [31:0] own_loss[8]);
    fork
      for (int l = 0; l < 8; l++) env.read(1, env.lane_counter_addr(l, 2), far_loss[l]);
      for (int l = 0; l < 8; l++) env.read(0, env.lane_counter_addr(l, 2), own_loss[l]);
    join
  endtask

  // Beats that A's TX lanes show from the first stopped cycle s to the
  // restarted marker, sampled on the falling edge, where pma_tx_data holds
  // the beat taken at the next rising edge
  task check_cut_stream(gfl_hook_kept_cut hook);
    longint taken;
    while (!hook.fired) @(negedge env.vif[0].clk);
    do begin
      @(negedge env.vif[0].clk);
      taken = env.cycle + 1;
      for (int l = 0; l < 8; l++) begin
        bit [159:0] beat = env.vif[0].pma_tx_data[l*160+:160];
        if (!hook.lanes[l]) continue;
        if (taken > hook.first_stopped && taken <= hook.first_running + 4 && beat != '0) begin
          env.error($sformatf("A lane %0d shows a beat other than zero in cycle %0d, between the first stopped cycle %0d and the restarted marker",
                              l, taken, hook.first_stopped));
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

  // A restarted lane that the far RX keeps locked is released by a periodic
  // STATUS, and one that it unlocks by the STATUS of its relock. We allow
  // six marker periods for a relock, a STATUS period, and three round trips,
  // each of both lane delays and, each way, three codeword periods for the
  // slot wait, the codeword and the decode.
  function int release_bound();
    int period = (34 * env.marker_ivl + 1) * 64 / 59 + 1;
    int delay = 0;
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) if (env.lanes[d][l].total_delay() > delay) delay = env.lanes[d][l].total_delay();
    return 6 * period + env.status_period + 3 * 2 * (delay + 3 * period);
  endfunction

  task expect_release(bit [7:0] lanes, longint restart, int bound);
    bit [31:0] first[8];
    bit [31:0] value;
    bit [31:0] far;
    bit [7:0] waiting = lanes;
    for (int l = 0; l < 8; l++) if (lanes[l]) env.read(0, env.lane_tx_data_addr(l), first[l]);
    while (waiting != 0 && env.cycle < restart + bound) begin
      env.clocks(32);
      for (int l = 0; l < 8; l++) begin
        if (!waiting[l]) continue;
        env.read(0, env.lane_tx_data_addr(l), value);
        if (value != first[l]) begin
          waiting[l] = 1'b0;
          $display("INFO A: lane %0d took DATA again by cycle %0d, %0d cycles after the restart", l, env.cycle,
                   env.cycle - restart);
        end
      end
    end
    if (waiting == 0) return;
    env.read(0, GFL_REG_FAR_LANES, far);
    for (int l = 0; l < 8; l++) begin
      if (!waiting[l]) continue;
      env.error($sformatf("A: LANE%0d_TX_DATA stayed at %0d for %0d cycles of traffic after the restart in cycle %0d (bound %0d), FAR_LANES 0x%04h",
                          l, first[l], env.cycle - restart, restart, bound, far[15:0]));
    end
  endtask

  // TESTS
  // An early cut leaves beats k to 33 of codeword 4095 to the zeros, k from
  // 12 to 28, and the restarted stream starts with count 4095, which breaks
  // B's count rule once. A late cut shows beat 31, 32 or 33 in the first
  // stopped cycle and fills the rest of codeword 4095 and one whole marker
  // period with zeros. B takes the zero codeword at its expected count 0,
  // and the restarted stream starts with count 0, one below the count B
  // expects next.
  task test_restart_kept(bit all_lanes, bit by_reset, bit late);
    bit [7:0] lanes = all_lanes ? 8'hff : 8'(1 << rng.range(0, 7));
    int taken = late ? rng.range(32, 34) : rng.range(12, 28);
    gfl_hook_kept_cut hook = new(env, lanes);
    bit [11:0] first_expected = late ? 12'd0 : 12'd4095;
    bit [31:0] far_loss[8];
    bit [31:0] own_loss[8];
    bit [31:0] far_lock;
    bit [31:0] own_lock;
    bit [31:0] far;
    bit [31:0] status;
    int bound;

    kept_setup(lanes);
    read_losses(far_loss_before, own_loss_before);
    hook.addr = by_reset ? GFL_REG_LANE_RST : GFL_REG_LANE_TX_EN;
    hook.stop_value = by_reset ? lanes : 8'h00;
    hook.run_value = by_reset ? 8'h00 : lanes;
    hook.cut_beat = taken - 1;
    hook.stop_cycles = late ? 64 - hook.cut_beat : 30 - taken;
    env.hook = hook;
    $display("INFO %s of A's lanes 0x%02h planned with beat %0d of codeword 4095 in the first stopped cycle, %0d cycles stopped",
             by_reset ? "LANE_RST" : "LANE_TX_EN", lanes, hook.cut_beat, hook.stop_cycles);

    env.phase = "waiting for codeword 4095";
    check_cut_stream(hook);

    env.phase = "traffic after the restart";
    bound = release_bound();
    for (int d = 0; d < 2; d++) env.board[d] = new(d == 0 ? "A to B" : "B to A", d, env);
    start_traffic(all_lanes ? 2000 : 600, 0);
    expect_release(lanes, hook.first_running, bound);
    finish_traffic(1'b0, 20000);

    // Restarted streams and lock
    for (int l = 0; l < 8; l++) begin
      if (!lanes[l]) continue;
      if (!hook.restarted_seen[l]) begin
        env.error($sformatf("A lane %0d sent no codeword after the restart", l));
      end else begin
        $display("INFO A lane %0d: first restarted codeword count %0d, ended in cycle %0d", l, hook.first_count[l],
                 hook.first_done[l]);
        if (hook.first_count[l] != first_expected || hook.first_done[l] != hook.first_running + 39) begin
          env.error($sformatf("A lane %0d: first codeword after the restart has count %0d and ended in cycle %0d, expected count %0d ending in cycle %0d",
                              l, hook.first_count[l], hook.first_done[l], first_expected, hook.first_running + 39));
        end
      end
    end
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
      if (lanes[l]) env.compare(1, $sformatf("LANE%0d_LOCK_LOSS over the restart", l), far_loss[l] - far_loss_before[l], 1, 1);
      env.compare(0, $sformatf("LANE%0d_LOCK_LOSS over the restart", l), own_loss[l] - own_loss_before[l], 0, 0);
    end
    env.compare(1, "LANE_LOCK of the restarted lanes", far_lock[7:0] & lanes, lanes, lanes);
    env.compare(0, "LANE_LOCK", own_lock[7:0], 8'hff, 8'hff);
    env.compare(0, "FAR_LANES locked bits of the restarted lanes", far[7:0] & lanes, lanes, lanes);
    if (status[GFL_LS_STATE_LSB+:2] != GFL_LINK_UP) env.error($sformatf("B: LINK_STATUS 0x%08h, link not UP", status));
  endtask
endclass
