
// Checks that no lane sends two flits of one kind in consecutive slots, the
// kinds being DATA of each bank and NAK, and spoils like its parent. INIT is
// counted but may repeat, because a side in INIT fills every empty slot with
// one and the RX merge pairs INIT flits.
class gfl_hook_alternation extends gfl_hook_select;
  int last_kind[2][8];
  int last_count[2][8];
  int repeats;
  longint kinds_seen[2][6];

  function new(int dir);
    super.new(dir);
    foreach (last_kind[d, l]) begin
      last_kind[d][l] = -1;
      last_count[d][l] = -1;
    end
  endfunction

  static function int kind_of(gfl_ref_flit_t flit);
    case (flit.ftype)
      GFL_TYPE_DATA: return int'(flit.seq[1:0]);
      GFL_TYPE_NAK: return 4;
      GFL_TYPE_INIT: return 5;
      default: return -1;
    endcase
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    int d = lane.dir;
    int l = lane.lane;
    if (flits.size() == 0) return super.want_destroy(lane, flits);

    // A restarted lane begins a new slot sequence
    if (flits[0].cw_count != (last_count[d][l] + 1) % 4096) last_kind[d][l] = -1;
    last_count[d][l] = flits[0].cw_count;
    foreach (flits[k]) begin
      int kind = kind_of(flits[k]);
      if (kind >= 0) kinds_seen[d][kind]++;
      if (kind >= 0 && kind != 5 && kind == last_kind[d][l]) begin
        repeats++;
        if (repeats <= 5) begin
          lane.env.error($sformatf("%s: count %0d slot %0d repeats the kind of the slot before (type %0d seq %0d)",
                                   lane.name, flits[k].cw_count, flits[k].slot, flits[k].ftype, flits[k].seq));
        end
      end
      last_kind[d][l] = kind;
    end
    return super.want_destroy(lane, flits);
  endfunction
endclass

// RX lane queues under unpaired flits and lane shares by lane rate
class gfl_lane_tests extends gfl_replay_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_rx_queue_stress": test_rx_queue_stress();
      "top_lane_shares_mix": test_lane_shares_mix();
      default: found = 1'b0;
    endcase
  endtask

  // RX LANE QUEUES
  // Flits the merge cannot pair, on every lane and under 48 beats of skew:
  // INIT at INIT_PERIOD 1 through a long bring-up, then NAK bursts and
  // replays of numbers lost on one lane. a_no_overflow in the extractor's
  // checker watches the queues.
  task test_rx_queue_stress();
    gfl_hook_alternation hook = new(0);
    longint held_e;
    longint first_loss;
    longint up_cycle;
    env.watchdog_limit = 300000;
    env.init_period = 1;
    env.init_guard = 5000;
    random_skew(48);
    env.hook = hook;

    // Both ends are held DOWN while they are programmed, so that INIT_PERIOD
    // 1 applies from the first INIT of the bring-up
    env.phase = "bring-up";
    while (env.reset_hold[0] > 0 || env.reset_hold[1] > 0) env.clocks(1);
    env.clocks(4);
    fork
      env.write(0, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
      env.write(1, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    join
    env.program_both();
    fork
      env.write(0, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0);
      env.write(1, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0);
    join
    env.wait_up(80000, up_cycle);
    $display("INFO link up at cycle %0d", up_cycle);
    for (int d = 0; d < 2; d++) begin
      $display("INFO %s: %0d INIT flits during bring-up", env.model[d].name, hook.kinds_seen[d][5]);
      if (hook.kinds_seen[d][5] < 500) env.error($sformatf("%s: only %0d INIT flits during bring-up",
                                                            env.model[d].name, hook.kinds_seen[d][5]));
    end

    env.nak_period = 4;
    fork
      env.write(0, GFL_REG_NAK_PERIOD, env.nak_period);
      env.write(1, GFL_REG_NAK_PERIOD, env.nak_period);
    join
    env.clear_counters();
    full_load();
    hook.data_quota[3] = 6;
    start_traffic(6000, 2000);
    wait_delivered_past(0, 1500, 30000);
    stall_far_client(held_e);
    first_loss = env.model[0].highest_accepted + 40;
    for (int k = 0; k < 8; k++) begin
      hook.targets.push_back(first_loss + 9 * k);
      hook.targets.push_back(first_loss + 300 + 9 * k);
    end
    env.clocks(1500);
    env.sink[1].hold_low = 1'b0;
    finish_traffic(1'b0, 150000);
    expect_spoiled(hook, 16, "sixteen chosen flits and six codewords of lane 3");
    $display("INFO NAK flits on the lanes: %0d from B, %0d from A", hook.kinds_seen[1][4], hook.kinds_seen[0][4]);
    if (hook.kinds_seen[1][4] < 100) env.error($sformatf("only %0d NAK flits from B", hook.kinds_seen[1][4]));
    void'(env.model[0].check_replayed());
    for (int id = 0; id < 2; id++) begin
      longint dups = env.model[1-id].expected_dups();
      env.compare(id, "CNT_DUP", env.link_count[id][9], dups, dups);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
    end
  endtask

  // LANE_TX_DATA of every lane over one window, both ends, with the model's
  // placements at the same moments
  task read_lane_tx_data(output longint counts[2][8], output longint predicted[2][2][8]);
    bit [31:0] value;
    for (int id = 0; id < 2; id++) begin
      for (int l = 0; l < 8; l++) begin
        env.read(id, env.lane_tx_data_addr(l), value);
        counts[id][l] = longint'(value);
        for (int v = 0; v < 2; v++) predicted[id][v][l] = env.share[id][v].placed[l];
      end
    end
  endtask

  task clear_one_end(int id, output longint placed[2][8]);
    for (int l = 0; l < 8; l++) begin
      env.write(id, env.lane_tx_data_addr(l), 0);
      for (int v = 0; v < 2; v++) placed[v][l] = env.share[id][v].placed[l];
    end
  endtask

  task clear_lane_tx_data(output longint placed[2][2][8]);
    longint at_a[2][8];
    longint at_b[2][8];
    fork
      clear_one_end(0, at_a);
      clear_one_end(1, at_b);
    join
    placed[0] = at_a;
    placed[1] = at_b;
  endtask

  // New DATA by weighted deficit round robin, PAM4 weight 2 and NRZ weight 1,
  // with a lane whose slot is due with an empty queue served first. The
  // model places every flit the client gave by these rules, from the slot
  // requests that the lane streams show, and each lane's LANE_TX_DATA must be
  // within 4% of the model's count plus 12 flits. The slack covers the STATUS
  // flits the model leaves out and the cycle or two by which the counters are
  // cleared and read apart from the model's snapshots. No codeword is
  // spoiled, so there is no replay. The lanes carry about 0.81 flits per
  // cycle, and the source offers 2, 0.8, 0.5 and 0.3, so the lower loads
  // leave the lanes room and the dispatch rule rather than back-pressure
  // sets the shares. The same model with equal weights stands for plain
  // rotation, and at least one window must put a lane of it outside the
  // tolerance, or the test could not tell the two apart.
  task test_lane_shares_mix();
    int gaps[4] = '{0, 60, 75, 85};
    int nrz = 32'haa;
    real widest = 0.0;
    env.watchdog_limit = 400000;
    random_skew(48);
    full_load();
    for (int l = 0; l < 8; l++) env.rate[l] = nrz[l] ? GFL_TB_NRZ : GFL_TB_PAM4;
    env.start_share_models();
    env.bring_up();
    fork
      env.write(0, GFL_REG_STATUS_PERIOD, 8192);
      env.write(1, GFL_REG_STATUS_PERIOD, 8192);
    join
    env.clear_counters();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    foreach (gaps[g]) begin
      longint counts[2][8];
      longint first[2][2][8];
      longint last[2][2][8];
      env.source[0].gap_pct = gaps[g];
      env.source[1].gap_pct = gaps[g];
      env.clocks(2000);
      clear_lane_tx_data(first);
      env.clocks(8000);
      read_lane_tx_data(counts, last);
      for (int d = 0; d < 2; d++) begin
        longint total = 0;
        real margin = 0.0;
        string line = "";
        foreach (counts[d][l]) total += counts[d][l];
        for (int l = 0; l < 8; l++) begin
          real expected = real'(last[d][0][l] - first[d][0][l]);
          real rotation = real'(last[d][1][l] - first[d][1][l]);
          real weighted = real'(total) * real'(env.rate[l] == GFL_TB_NRZ ? 1 : 2) / 12.0;
          real tolerance = 0.04 * expected + 12.0;
          real deviation = real'(counts[d][l]) - expected;
          real apart = rotation > expected ? rotation - expected : expected - rotation;
          if (apart - tolerance > margin) margin = apart - tolerance;
          line = {line, $sformatf(" %0d:%0d/%0.0f/%0.0f/%0.0f", l, counts[d][l], expected, rotation, weighted)};
          if (deviation > tolerance || -deviation > tolerance) begin
            env.error($sformatf("%s gap %0d%%: LANE%0d_TX_DATA %0d of %0d, model %0.0f within %0.0f",
                                env.model[d].name, gaps[g], l, counts[d][l], total, expected, tolerance));
          end
        end
        $display("INFO %s gap %0d%% LANE_TX_DATA (lane:read/model/rotation/weighted)%s", env.model[d].name, gaps[g],
                 line);
        $display("INFO %s gap %0d%% rotation lies %0.0f flits beyond the tolerance on its farthest lane, %0d urgent and %0d deficit picks in all",
                 env.model[d].name, gaps[g], margin, env.share[d][0].urgent_picks, env.share[d][0].deficit_picks);
        if (margin > widest) widest = margin;
        if (total == 0) env.error($sformatf("%s gap %0d%%: no DATA counted", env.model[d].name, gaps[g]));
      end
    end
    if (widest <= 0.0) env.error("plain rotation stays within the tolerance at every load, the test proves nothing");
    // LANE_TX_DATA was cleared in the middle of traffic, so the counters are
    // not compared with the model here.
    stop_traffic();
    finish_traffic(1'b0, 100000);
  endtask

endclass
