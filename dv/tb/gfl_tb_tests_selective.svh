// Top-level tests of selective replay and live lane add and remove
class gfl_selective_tests extends gfl_top_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    found = 1'b1;
    case (env.test_name)
      "top_sel_one_codeword": test_sel_one_codeword();
      "top_sel_multi_loss": test_sel_multi_loss();
      "top_sel_nak_lost": test_sel_nak_lost();
      "top_sel_seq_wrap": test_sel_seq_wrap();
      "top_sel_oldest_other_lane": test_sel_oldest_other_lane();
      "top_lane_remove_inflight": test_lane_remove_inflight();
      "top_lane_add": test_lane_add();
      "top_lane_remove_sequence": test_lane_remove_sequence();
      "top_replay_unhealthy_lane": test_replay_unhealthy_lane();
      "top_nak_queue_full": test_nak_queue_full();
      "top_every_nak_lost": test_every_nak_lost();
      "top_ack_err_bringup": test_ack_err_bringup();
      "top_lane_cut_crc": test_lane_cut_crc();
      "top_apb_during_reset": test_apb_during_reset();
      "top_replay_lost_holdoff": test_replay_lost_holdoff();
      "top_lane_remove_nak": test_lane_remove_nak();
      "top_lane_readd_fast": test_lane_readd_fast();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  function bit [11:0] lane_tx_data_addr(int lane);
    return GFL_REG_LANE_TX_DATA_BASE + 12'(lane * GFL_REG_LANE_TX_DATA_STRIDE);
  endfunction

  // Every number of the list replayed in exactly one round, which places
  // two copies on two different lanes, and with only set, no number outside
  // the list replayed at all
  function void expect_replay_round(gfl_hook_select hook, longint numbers[$], bit only);
    int wanted[longint];
    foreach (numbers[i]) wanted[numbers[i]] = 1;
    foreach (numbers[i]) begin
      int count = hook.replay_count.exists(numbers[i]) ? hook.replay_count[numbers[i]] : 0;
      int lanes[$];
      foreach (hook.replays[r]) if (hook.replays[r].index == numbers[i]) lanes.push_back(hook.replays[r].lane);
      if (count != 2) env.error($sformatf("lost flit %0d replayed %0d times, expected two copies", numbers[i], count));
      else if (lanes[0] == lanes[1]) env.error($sformatf("both replays of flit %0d on lane %0d", numbers[i], lanes[0]));
    end
    if (only) begin
      int others = 0;
      foreach (hook.replay_count[index]) begin
        if (!wanted.exists(index)) begin
          if (others < 5) env.error($sformatf("flit %0d replayed %0d times, it was never lost", index,
                                              hook.replay_count[index]));
          others++;
        end
      end
      if (others > 0) $display("INFO %0d numbers replayed that were never lost", others);
    end
    $display("INFO %0d numbers lost, %0d replays on the lanes", numbers.size(), hook.replays.size());
  endfunction

  function void expect_spoiled(gfl_hook_select hook, int at_least, string what);
    $display("INFO %s: %0d first transmissions in spoiled codewords, %0d targets left", what,
             hook.spoiled.size(), hook.targets.size());
    if (hook.spoiled.size() < at_least || hook.targets.size() != 0) begin
      env.error($sformatf("%s: %0d first transmissions spoiled and %0d targets never sent", what,
                          hook.spoiled.size(), hook.targets.size()));
    end
  endfunction

  task wait_far_bit(int id, int bit_index, bit value, int timeout, string what, output longint seen);
    bit [31:0] far_lanes;
    longint deadline = env.cycle + timeout;
    seen = -1;
    while (env.cycle < deadline) begin
      env.read(id, GFL_REG_FAR_LANES, far_lanes);
      if (far_lanes[bit_index] == value) begin
        seen = env.cycle;
        return;
      end
      env.clocks(4);
    end
    env.error($sformatf("%s not seen in FAR_LANES within %0d cycles (0x%08h)", what, timeout, far_lanes));
  endtask

  task wait_spoiled_codewords(gfl_hook_select hook, int lane, int count, int timeout);
    longint deadline = env.cycle + timeout;
    while (hook.spoiled_codewords[lane] < count && env.cycle < deadline) env.clocks(10);
    if (hook.spoiled_codewords[lane] < count) begin
      env.error($sformatf("lane %0d: %0d of %0d codewords spoiled within %0d cycles", lane,
                          hook.spoiled_codewords[lane], count, timeout));
    end
  endtask

  task wait_delivered_past(int dir, longint count, int timeout);
    longint deadline = env.cycle + timeout;
    while (env.board[dir].delivered < count && env.cycle < deadline) env.clocks(20);
    if (env.board[dir].delivered < count) begin
      env.error($sformatf("%s: %0d flits delivered within %0d cycles, waiting for %0d", env.board[dir].name,
                          env.board[dir].delivered, timeout, count));
    end
  endtask

  // B's RX client stalls so that E stays put while A fills its window. The
  // numbers between the first lost one and E + 1024 then span both NAK
  // regions.
  task stall_far_client(output longint held_e);
    env.sink[1].hold_low = 1'b1;
    env.clocks(20);
    held_e = env.board[0].delivered + 8;
  endtask

  // SELECTIVE REPLAY
  task test_sel_one_codeword();
    gfl_hook_select hook = new(0);
    env.watchdog_limit = 150000;
    hook.targets.push_back(700);
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(2500, 500);
    finish_traffic(1'b1, 60000);
    expect_spoiled(hook, 1, "codeword of flit 700");
    expect_replay_round(hook, hook.spoiled, 1'b1);
    env.compare(0, "CNT_REPLAY_FLITS", env.link_count[0][2], 2 * hook.spoiled.size(), 2 * hook.spoiled.size());
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
  endtask

  task test_sel_multi_loss();
    gfl_hook_select hook = new(0);
    longint held_e;
    longint first_loss;
    longint stall_end;
    longint near_list[$];
    longint far_list[$];
    int shared = 0;
    env.watchdog_limit = 150000;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(6000, 500);
    wait_delivered_past(0, 1500, 20000);
    stall_far_client(held_e);
    first_loss = env.model[0].highest_accepted + 40;
    for (int k = 0; k < 3; k++) begin
      near_list.push_back(first_loss + 3 * k);
      far_list.push_back(first_loss + 560 + 5 * k);
    end
    $display("INFO B's client stalled at cycle %0d with E at most %0d, losses at %0d and %0d", env.cycle, held_e,
             first_loss, first_loss + 560);
    if (first_loss + 570 >= held_e + 1000) env.error("the far losses fall outside the window, the case is not reached");
    foreach (near_list[i]) hook.targets.push_back(near_list[i]);
    foreach (far_list[i]) hook.targets.push_back(far_list[i]);
    env.clocks(1400);
    stall_end = env.cycle;
    env.sink[1].hold_low = 1'b0;
    finish_traffic(1'b1, 100000);
    expect_spoiled(hook, 6, "six chosen flits");
    expect_replay_round(hook, hook.spoiled, 1'b1);
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);

    // region 1 in use while E was held below region 0's end
    foreach (far_list[i]) begin
      int nak = hook.nak_naming(far_list[i]);
      if (nak < 0 || hook.naks[nak].cycle >= stall_end) begin
        env.error($sformatf("flit %0d was not NAKed while B's client was stalled", far_list[i]));
      end
    end

    // two or more losses in one NAK map
    foreach (hook.naks[i]) begin
      int named = 0;
      foreach (hook.spoiled[j]) begin
        int offset = int'((12'(hook.spoiled[j]) - hook.naks[i].base) & 12'hfff);
        if (offset < 512 && hook.naks[i].map[offset]) named++;
      end
      if (named > shared) shared = named;
    end
    $display("INFO at most %0d lost numbers named by one NAK flit", shared);
    if (shared < 2) env.error("no NAK flit named two of the lost numbers");
  endtask

  task test_sel_nak_lost();
    gfl_hook_select hook = new(0);
    longint lost_at;
    int first_nak;
    int second_nak;
    env.watchdog_limit = 150000;
    env.nak_period = 1024;
    env.ack_timeout = 8192;
    hook.targets.push_back(300);
    // both copies of the first NAK, which leave within a few cycles
    hook.nak_quota = 1;
    hook.nak_window = 100;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    start_traffic(2500, 600);
    finish_traffic(1'b1, 100000);
    expect_spoiled(hook, 1, "codeword of flit 300");
    if (hook.naks_spoiled != 2) begin
      env.error($sformatf("%0d codewords carried the first NAK, expected its two copies", hook.naks_spoiled));
    end
    expect_replay_round(hook, hook.spoiled, 1'b1);
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
    env.compare(1, "CNT_NAK_TX", env.link_count[1][4], 4, 1000);

    // The repeat comes one to two NAK periods after the lost NAK
    first_nak = hook.nak_naming(300);
    if (first_nak < 0 || !hook.naks[first_nak].spoiled) begin
      env.error("the first NAK naming flit 300 was not the one spoiled");
    end else begin
      second_nak = -1;
      foreach (hook.naks[i]) begin
        int offset = int'((12'd300 - hook.naks[i].base) & 12'hfff);
        if (second_nak < 0 && !hook.naks[i].spoiled && offset < 512 && hook.naks[i].map[offset]) second_nak = i;
      end
      if (second_nak < 0) env.error("flit 300 was never NAKed again");
      else begin
        longint gap = hook.naks[second_nak].cycle - hook.naks[first_nak].cycle;
        $display("INFO flit 300 NAKed again %0d cycles after the lost NAK", gap);
        if (gap < env.nak_period - 100 || gap > 2 * env.nak_period + 100) begin
          env.error($sformatf("flit 300 NAKed again %0d cycles after the lost NAK, NAK_PERIOD %0d", gap,
                              env.nak_period));
        end
      end
    end
  endtask

  task test_sel_seq_wrap();
    gfl_hook_select hook = new(0);
    bit below = 1'b0;
    bit above = 1'b0;
    bit straddled = 1'b0;
    env.watchdog_limit = 200000;
    hook.targets.push_back(4094);
    hook.targets.push_back(4097);
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(5000, 600);
    finish_traffic(1'b1, 100000);
    expect_spoiled(hook, 2, "flits 4094 and 4097");
    expect_replay_round(hook, hook.spoiled, 1'b1);
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
    foreach (hook.spoiled[i]) begin
      if (hook.spoiled[i] < 4096) below = 1'b1;
      else above = 1'b1;
    end
    if (!below || !above) env.error("the lost numbers do not lie on both sides of the wrap");
    foreach (hook.naks[i]) begin
      int offset = 4097 - int'(hook.naks[i].base);
      if (hook.naks[i].base > 12'd3584 && offset < 512 && hook.naks[i].map[offset]) straddled = 1'b1;
    end
    $display("INFO a NAK map ran across 4095 to 0: %0d", straddled);
  endtask

  // The lane is made unhealthy at the far end first, so a replay may not go
  // back on it. New DATA still goes to it because the far RX has it locked.
  task test_sel_oldest_other_lane();
    gfl_hook_select hook = new(0);
    int lane = 3;
    longint seen;
    env.watchdog_limit = 150000;
    env.health_uncorr = 0;
    env.health_window = 1024;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    hook.any_quota[lane] = 1;
    wait_spoiled_codewords(hook, lane, 1, 2000);
    wait_far_bit(0, GFL_FAR_HEALTHY_LSB + lane, 1'b0, 3000, $sformatf("lane %0d unhealthy", lane), seen);
    wait_far_bit(0, GFL_FAR_LOCKED_LSB + lane, 1'b1, 10, $sformatf("lane %0d locked", lane), seen);
    hook.data_quota[lane] = 1;
    for (int burst = 0; burst < 12; burst++) begin
      env.source[0].start(4);
      env.wait_delivered(30000);
      env.clocks(rng.range(200, 500));
    end
    finish_traffic(1'b1, 30000);
    expect_spoiled(hook, 1, $sformatf("first DATA codeword of lane %0d", lane));
    expect_replay_round(hook, hook.spoiled, 1'b1);
    foreach (hook.replays[i]) begin
      if (hook.replays[i].lane == lane) begin
        env.error($sformatf("flit %0d replayed on lane %0d, which the far end reports unhealthy",
                            hook.replays[i].index, lane));
      end
    end
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
    if (env.model[0].data_per_lane[lane] == 0) env.error($sformatf("lane %0d carried no new DATA", lane));
  endtask

  // LANE ADD AND REMOVE
  task test_lane_remove_inflight();
    gfl_hook_select hook = new(0);
    int lane = 4;
    bit [31:0] tx_data[3];
    longint cut_cycle;
    longint seen;
    int cut = 0;
    int replayed = 0;
    int unreplayed = 0;
    env.watchdog_limit = 200000;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(8000, 2000);
    env.clocks(2500);
    env.read(0, lane_tx_data_addr(lane), tx_data[0]);

    // The cut codeword never completes in the lane tracker, so the NAK
    // contents are not checked against the model from here on.
    unanchor();
    env.write(0, GFL_REG_LANE_TX_EN, 8'hff & ~(1 << lane));
    cut_cycle = env.cycle;
    $display("INFO TX lane %0d of A cut at cycle %0d", lane, cut_cycle);
    env.clocks(10);
    env.read(0, lane_tx_data_addr(lane), tx_data[1]);
    wait_far_bit(0, GFL_FAR_LOCKED_LSB + lane, 1'b0, 4000, $sformatf("lane %0d far unlocked", lane), seen);
    if (seen >= 0) $display("INFO FAR_LANES bit %0d cleared %0d cycles after the cut", lane, seen - cut_cycle);
    finish_traffic(1'b0, 150000);
    env.read(0, lane_tx_data_addr(lane), tx_data[2]);

    $display("INFO LANE_TX_DATA of lane %0d: %0d before the cut, %0d just after, %0d at the end", lane,
             tx_data[0], tx_data[1], tx_data[2]);
    if (tx_data[0] == 0) env.error($sformatf("LANE_TX_DATA of lane %0d did not count before the cut", lane));
    if (tx_data[2] != tx_data[1]) env.error($sformatf("LANE_TX_DATA of lane %0d counted after the cut", lane));
    env.compare(1, $sformatf("LANE%0d_LOCK_LOSS", lane), env.lane_count[1][lane][2], 1, 1);
    env.compare(1, "CNT_CRC_ERR", env.link_count[1][7], 0, 0);
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 0, 0);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 0, 0);

    // Numbers that never left in a complete codeword went down with the
    // lane. The lane tracker stops at the edge of the write, so it can miss
    // the one codeword whose last beat the PHY takes on that edge, and up to
    // five such flits may be delivered without a replay.
    for (longint index = 0; index <= env.model[0].highest_accepted; index++) begin
      if (hook.first_lane.exists(index)) begin
        if (hook.first_lane[index] == lane && hook.first_cycle[index] > cut_cycle + 40) begin
          env.error($sformatf("flit %0d left on lane %0d after the cut", index, lane));
        end
        continue;
      end
      cut++;
      if (hook.replay_count.exists(index)) replayed++;
      else if (++unreplayed > 5) begin
        env.error($sformatf("flit %0d went down with lane %0d and was not replayed", index, lane));
      end
    end
    foreach (hook.replays[i]) begin
      if (hook.replays[i].lane == lane && hook.replays[i].cycle > cut_cycle + 40) begin
        env.error($sformatf("flit %0d replayed on lane %0d after the cut", hook.replays[i].index, lane));
      end
    end
    $display("INFO %0d flits went down with lane %0d, %0d of them replayed", cut, lane, replayed);
    if (replayed == 0) env.error("no flit in flight on the cut lane was replayed, the case is not reached");
  endtask

  task test_lane_add();
    gfl_hook_select hook = new(0);
    int lane = 7;
    real before_ab, before_ba, after_ab, after_ba, capacity_before, capacity_after;
    bit [31:0] far_lanes;
    bit [31:0] tx_data;
    bit [31:0] lock;
    longint add_cycle;
    longint far_cycle = -1;
    longint deadline;
    env.watchdog_limit = 200000;
    env.lane_mask = 8'h7f;
    env.data_mask[0] = 8'h7f;
    env.data_mask[1] = 8'h7f;
    env.status_period = 4096;
    // B's RX lane 7 hunts on the zero stream from bring-up on, slipping one
    // bit per marker period, so the lock can take up to 160 periods. An
    // interval of 1 keeps that within about 6000 cycles.
    env.marker_ivl = 1;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(64'd1 << 40, 3000);
    env.clocks(3000);
    measure_rate(6000, before_ab, before_ba);

    // ADD SEQUENCE
    env.write(0, GFL_REG_LANE_RATE, env.rate_mask());
    env.write(0, GFL_REG_LANE_DATA_EN, 8'hff, GFL_APB_ACT_DATA_EN, 8'hff);
    env.write(0, GFL_REG_LANE_TX_EN, 8'hff);
    add_cycle = env.cycle;
    $display("INFO TX lane %0d of A enabled at cycle %0d", lane, add_cycle);

    // FAR_LANES only moves from 0 to 1 here, so a clear bit read after the
    // counter means the lane was not yet far locked when the counter was read.
    deadline = env.cycle + 20000;
    while (env.cycle < deadline) begin
      env.read(0, lane_tx_data_addr(lane), tx_data);
      env.read(0, GFL_REG_FAR_LANES, far_lanes);
      if (far_lanes[GFL_FAR_LOCKED_LSB+lane]) begin
        far_cycle = env.cycle;
        break;
      end
      if (tx_data != 0) begin
        env.error($sformatf("LANE_TX_DATA of lane %0d read %0d before FAR_LANES showed the lane", lane, tx_data));
        break;
      end
    end
    if (far_cycle < 0) env.error($sformatf("FAR_LANES bit %0d not set within 20000 cycles of the add", lane));
    else $display("INFO FAR_LANES bit %0d set %0d cycles after the add", lane, far_cycle - add_cycle);
    env.read(1, GFL_REG_LANE_LOCK, lock);
    if (!lock[lane]) env.error($sformatf("B's RX lane %0d not locked while A's FAR_LANES shows it", lane));
    if (hook.first_data_cycle[lane] >= 0 && hook.first_data_cycle[lane] < far_cycle - 20) begin
      env.error($sformatf("new DATA left on lane %0d at %0d, FAR_LANES set at %0d", lane,
                          hook.first_data_cycle[lane], far_cycle));
    end

    // B counts lane 7 codewords from its lock on
    env.lane_mask = 8'hff;
    env.write(1, env.lane_counter_addr(lane, 3), 0);
    env.codeword_clear_cycle[1][lane] = env.cycle;
    env.clocks(3000);
    measure_rate(6000, after_ab, after_ba);
    env.read(0, lane_tx_data_addr(lane), tx_data);
    if (tx_data == 0) env.error($sformatf("LANE_TX_DATA of lane %0d did not count after the add", lane));

    capacity_before = lane_capacity(8'h7f);
    capacity_after = lane_capacity(8'hff);
    $display("MEASURE top_lane_add_before %0.2f %% (%0.4f of %0.4f flits/cycle)", 100.0 * before_ab / capacity_before,
             before_ab, capacity_before);
    $display("MEASURE top_lane_add_after %0.2f %% (%0.4f of %0.4f flits/cycle)", 100.0 * after_ab / capacity_after,
             after_ab, capacity_after);
    if (before_ab < 0.98 * capacity_before) env.error($sformatf("goodput %0.4f below 98%% of %0.4f before the add",
                                                                before_ab, capacity_before));
    if (after_ab < 0.98 * capacity_after) env.error($sformatf("goodput %0.4f below 98%% of %0.4f after the add",
                                                              after_ab, capacity_after));
    stop_traffic();
    finish_traffic(1'b1, 100000);
    expect_no_naks();
  endtask

  task test_lane_remove_sequence();
    int lane = 2;
    bit [7:0] mask = 8'hff & ~(8'd1 << lane);
    bit [31:0] tx_data[2];
    longint seen;
    env.watchdog_limit = 200000;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 3000);
    env.clocks(2500);

    // REMOVE SEQUENCE
    env.write(0, GFL_REG_LANE_DATA_EN, mask, GFL_APB_ACT_DATA_EN, mask);
    env.clocks(10);
    env.read(0, lane_tx_data_addr(lane), tx_data[0]);
    env.clocks(200);
    env.write(0, GFL_REG_LANE_TX_EN, mask);
    env.lock_loss_low[1][lane] = 1;
    env.lock_loss_high[1][lane] = 1;
    wait_far_bit(0, GFL_FAR_LOCKED_LSB + lane, 1'b0, 4000, $sformatf("lane %0d far unlocked", lane), seen);
    finish_traffic(1'b0, 150000);
    env.read(0, lane_tx_data_addr(lane), tx_data[1]);

    expect_no_naks();
    if (tx_data[1] != tx_data[0]) begin
      env.error($sformatf("LANE_TX_DATA of lane %0d went from %0d to %0d after LANE_DATA_EN cleared", lane,
                          tx_data[0], tx_data[1]));
    end
    for (int id = 0; id < 2; id++) begin
      env.compare(id, "CNT_REPLAY_FLITS", env.link_count[id][2], 0, 0);
      env.compare(id, "CNT_NAK_TX", env.link_count[id][4], 0, 0);
      env.compare(id, "CNT_LOST", env.link_count[id][13], 0, 0);
      env.compare(id, "CNT_ACK_TIMEOUT", env.link_count[id][6], 0, 0);
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_DUP", env.link_count[id][9], 0, 0);
    end
    env.compare(1, $sformatf("LANE%0d_LOCK_LOSS", lane), env.lane_count[1][lane][2], 1, 1);
  endtask

  // Replays are placed while the far end reports one lane unhealthy. Its
  // FAR_LANES bit is polled throughout, and a replay that left on the lane
  // after a poll showed it unhealthy, allowing for the flits already
  // queued, fails the test.
  task test_replay_unhealthy_lane();
    gfl_hook_select hook = new(0);
    int lane = 5;
    int others[6] = '{0, 1, 2, 3, 4, 6};
    longint poll_cycle[$];
    bit [31:0] poll_value[$];
    bit polling = 1'b1;
    longint seen;
    int checked = 0;
    env.watchdog_limit = 200000;
    env.health_window = 512;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(12000, 2000);
    env.clocks(2000);
    fork
      while (polling) begin
        bit [31:0] far_lanes;
        env.read(0, GFL_REG_FAR_LANES, far_lanes);
        poll_cycle.push_back(env.cycle);
        poll_value.push_back(far_lanes);
        env.clocks(12);
      end
    join_none

    // Five spoiled codewords, apart, on the chosen lane put three into one
    // health window wherever the window boundary falls.
    for (int k = 0; k < 5; k++) begin
      hook.data_quota[lane] = 1;
      wait_spoiled_codewords(hook, lane, k + 1, 2000);
      env.clocks(150);
    end
    wait_far_bit(0, GFL_FAR_HEALTHY_LSB + lane, 1'b0, 3000, $sformatf("lane %0d unhealthy", lane), seen);

    // two losses per other lane, which stays within HEALTH_UNCORR
    for (int k = 0; k < 12; k++) begin
      int other = others[k % 6];
      hook.data_quota[other] = 1;
      wait_spoiled_codewords(hook, other, k / 6 + 1, 2000);
      env.clocks(250);
    end
    env.clocks(600);
    polling = 1'b0;
    env.clocks(20);
    stop_traffic();
    finish_traffic(1'b1, 100000);

    // check each replay against the polls
    foreach (hook.replays[i]) begin
      int unhealthy_since = -1;
      for (int p = 0; p < poll_cycle.size() && poll_cycle[p] < hook.replays[i].cycle; p++) begin
        bit unhealthy = !poll_value[p][GFL_FAR_HEALTHY_LSB+lane] && poll_value[p][GFL_FAR_LOCKED_LSB+lane];
        bit other_healthy = (poll_value[p][GFL_FAR_HEALTHY_LSB+:8] & env.data_mask[0][7:0] & ~(8'd1 << lane)) != 0;
        if (unhealthy && other_healthy) begin
          if (unhealthy_since < 0) unhealthy_since = p;
        end else unhealthy_since = -1;
      end
      if (unhealthy_since < 0 || hook.replays[i].cycle < poll_cycle[unhealthy_since] + 150) continue;
      checked++;
      if (hook.replays[i].lane == lane) begin
        env.error($sformatf("flit %0d replayed on lane %0d at %0d, unhealthy at the far end since %0d",
                            hook.replays[i].index, lane, hook.replays[i].cycle, poll_cycle[unhealthy_since]));
      end
    end
    $display("INFO %0d replays placed while lane %0d was reported unhealthy", checked, lane);
    if (checked < 6) env.error($sformatf("only %0d replays while lane %0d was unhealthy, the case is not reached",
                                         checked, lane));
  endtask

  task test_nak_queue_full();
    gfl_hook_select hook = new(0);
    longint held_e;
    longint first_loss;
    longint good_naks;
    env.watchdog_limit = 200000;
    // Far below the round trip, so every missing number is NAKed again every
    // few cycles until its replay arrives
    env.nak_period = 4;
    env.holdoff_period = 1;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(7000, 1000);
    wait_delivered_past(0, 1500, 20000);
    stall_far_client(held_e);
    first_loss = env.model[0].highest_accepted + 40;
    for (int k = 0; k < 8; k++) begin
      hook.targets.push_back(first_loss + 9 * k);
      hook.targets.push_back(first_loss + 560 + 9 * k);
    end
    $display("INFO B's client stalled at cycle %0d with E at most %0d, losses from %0d and from %0d", env.cycle,
             held_e, first_loss, first_loss + 560);
    env.clocks(1400);
    env.sink[1].hold_low = 1'b0;
    finish_traffic(1'b0, 150000);
    expect_spoiled(hook, 16, "sixteen chosen flits");
    foreach (hook.spoiled[i]) begin
      if (!hook.replay_count.exists(hook.spoiled[i])) begin
        env.error($sformatf("lost flit %0d never replayed", hook.spoiled[i]));
      end
    end
    good_naks = env.model[1].nak_good_rx;
    $display("INFO A took %0d NAK flits and dropped %0d of %0d that arrived intact", env.link_count[0][5],
             env.link_count[0][3], good_naks);
    env.compare(0, "CNT_NAK_DROP", env.link_count[0][3], 1, good_naks);
    for (int id = 0; id < 2; id++) begin
      longint dups = env.model[1-id].expected_dups();
      env.compare(id, "CNT_DUP", env.link_count[id][9], dups, dups);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
    end
  endtask

  task test_every_nak_lost();
    gfl_hook_select hook = new(0);
    longint last = -1;
    env.watchdog_limit = 150000;
    env.ack_timeout = 3000;
    env.source[0].gap_pct = 60;
    hook.targets.push_back(200);
    hook.every_nak = 1'b1;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    start_traffic(1200, 0);
    finish_traffic(1'b1, 100000);
    expect_spoiled(hook, 1, "codeword of flit 200");
    expect_replay_round(hook, hook.spoiled, 1'b1);
    $display("INFO %0d codewords carrying a NAK spoiled", hook.naks_spoiled);
    if (hook.naks_spoiled == 0) env.error("B sent no NAK, the case is not reached");
    env.compare(0, "CNT_NAK_RX", env.link_count[0][5], 0, 0);
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], hook.spoiled.size(), hook.spoiled.size());
    env.compare(0, "CNT_REPLAY_FLITS", env.link_count[0][2], 2 * hook.spoiled.size(), 2 * hook.spoiled.size());

    // each timeout replays one number, so different numbers leave an ack
    // timeout apart
    foreach (hook.replays[i]) begin
      if (i > 0 && hook.replays[i].index != hook.replays[i-1].index) begin
        if (hook.replays[i].cycle - last < env.ack_timeout - 200) begin
          env.error($sformatf("replays of %0d and %0d at %0d and %0d, closer than one ack timeout",
                              hook.replays[i-1].index, hook.replays[i].index, last, hook.replays[i].cycle));
        end
      end
      if (i == 0 || hook.replays[i].index != hook.replays[i-1].index) last = hook.replays[i].cycle;
    end
  endtask

  // SETTLED BEHAVIOURS
  // B has sent more than half the sequence space when A is reset, so the
  // ack 4095 of A's NULL and STATUS flits lies past B's N-1 by the ack rule.
  task test_ack_err_bringup();
    bit [31:0] irq;
    env.watchdog_limit = 300000;
    random_skew(16);
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 9000);
    while ((env.board[1].delivered % 4096 < 2300 || env.board[1].delivered % 4096 > 2800) &&
           env.cycle < env.watchdog_limit)
      env.clocks(10);
    $display("INFO rst_n of A at cycle %0d with %0d flits of B delivered", env.cycle, env.board[1].delivered);
    reset_mid_traffic(0, 20);
    wait_back_up();
    finish_traffic(1'b0, 200000);
    for (int id = 0; id < 2; id++) begin
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_SEQ_ERR", env.link_count[id][10], 0, 0);
      env.read(id, GFL_REG_IRQ_STATUS, irq);
      if (irq[GFL_IRQ_PROTOCOL]) env.error($sformatf("%s: IRQ_STATUS protocol error bit set", id == 0 ? "A" : "B"));
    end
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1000);
  endtask

  task test_lane_cut_crc();
    int cut_lanes[3] = '{2, 5, 6};
    bit [7:0] mask = 8'hff;
    bit [31:0] lock;
    longint seen;
    env.watchdog_limit = 250000;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(14000, 3000);
    unanchor();
    foreach (cut_lanes[i]) begin
      env.clocks(rng.range(1500, 1700));
      mask[cut_lanes[i]] = 1'b0;
      env.write(0, GFL_REG_LANE_TX_EN, mask);
      $display("INFO TX lane %0d of A cut at cycle %0d", cut_lanes[i], env.cycle);
      wait_far_bit(0, GFL_FAR_LOCKED_LSB + cut_lanes[i], 1'b0, 4000,
                   $sformatf("lane %0d far unlocked", cut_lanes[i]), seen);
    end
    finish_traffic(1'b0, 150000);
    env.read(1, GFL_REG_LANE_LOCK, lock);
    env.compare(1, "CNT_CRC_ERR", env.link_count[1][7], 0, 0);
    env.compare(0, "CNT_CRC_ERR", env.link_count[0][7], 0, 0);
    foreach (cut_lanes[i]) begin
      int lane = cut_lanes[i];
      if (lock[lane]) env.error($sformatf("B's RX lane %0d still locked after the cut", lane));
      env.compare(1, $sformatf("LANE%0d_LOCK_LOSS", lane), env.lane_count[1][lane][2], 1, 1);
    end
  endtask

  // APB ACROSS RST_N
  // One transfer of A's APB per round, its setup cycle placed during rst_n
  // (offset below 0) or near the cycle in which rst_n rises. Until the
  // register file leaves reset pready must stay low, and prdata and pslverr
  // 0 while rst_n is low. A transfer that starts before then breaks the
  // rule that none may, so only its completion afterwards is checked, and
  // the cycle is reported.
  bit setup_seen[3];  // setup during rst_n, as it rises, one cycle after

  task apb_reset_round(int offset, bit write);
    gfl_apb_req req;
    bit [3:0] sample_q[$];  // rst_n, pready, prdata nonzero, pslverr
    bit sampling = 1'b1;
    int released = -1;
    longint relative;
    longint expected_done;
    string what;
    string kind;
    if (write) kind = "write";
    else kind = "read";
    fork
      env.assert_reset(0, 24);
      while (sampling) begin
        @(posedge env.vif[0].clk);
        sample_q.push_back({env.vif[0].rst_n === 1'b1, env.vif[0].pready === 1'b1, env.vif[0].prdata !== 32'h0,
                            env.vif[0].pslverr !== 1'b0});
      end
    join_none
    env.clocks(2);
    if (offset < 0) begin
      env.clocks(6);
      req = env.apb[0].post(write, GFL_REG_WINDOW, 32'd100);
    end else begin
      while (env.reset_hold[0] > 0) env.clocks(1);
      req = env.apb[0].post(write, GFL_REG_WINDOW, 32'd100, env.cycle + offset);
    end
    env.apb[0].wait_done(req);
    env.clocks(4);
    sampling = 1'b0;
    env.clocks(2);

    relative = req.setup_cycle - env.reset_release[0];
    expected_done = relative <= 1 ? env.reset_release[0] + 2 : req.setup_cycle + 1;
    what = $sformatf("%s with setup %0d cycles from the first with rst_n high", kind, relative);
    if (relative < 0) setup_seen[0] = 1'b1;
    else if (relative <= 1) setup_seen[relative+1] = 1'b1;
    $display("INFO %s: setup %0d, done %0d, rst_n released %0d", what, req.setup_cycle, req.done_cycle,
             env.reset_release[0]);
    if (relative <= 1 && req.done_cycle < expected_done) begin
      env.error($sformatf("%s: completed at %0d, before the register file left reset", what, req.done_cycle));
    end
    if (relative > 1 && req.done_cycle != expected_done) begin
      env.error($sformatf("%s: completed at %0d, expected %0d", what, req.done_cycle, expected_done));
    end
    if (req.slverr) env.error($sformatf("%s: pslverr", what));
    foreach (sample_q[i]) if (i > 0 && sample_q[i][3] && !sample_q[i-1][3] && released < 0) released = i;
    if (released < 0) env.error($sformatf("%s: rst_n never seen high", what));
    foreach (sample_q[i]) begin
      if (!sample_q[i][3] && sample_q[i][2:0] != 3'b000) begin
        env.error($sformatf("%s: pready %0d, prdata nonzero %0d, pslverr %0d with rst_n low", what, sample_q[i][2],
                            sample_q[i][1], sample_q[i][0]));
        break;
      end
      if (released >= 0 && (i == released || i == released + 1) && sample_q[i][2]) begin
        env.error($sformatf("%s: pready high in cycle %0d after rst_n rose", what, i - released));
      end
    end
  endtask

  task test_apb_during_reset();
    gfl_apb_req write_req;
    gfl_apb_req read_req;
    gfl_apb_req id_req;
    env.watchdog_limit = 100000;
    while (env.reset_hold[0] > 0 || env.reset_hold[1] > 0) env.clocks(1);
    env.clocks(4);
    for (int offset = -1; offset < 4; offset++) begin
      apb_reset_round(offset, 1'b0);
      apb_reset_round(offset, 1'b1);
    end
    if (!setup_seen[0] || !setup_seen[1] || !setup_seen[2]) begin
      env.error($sformatf("setup cycles reached: during rst_n %0d, as it rises %0d, one cycle after %0d",
                          setup_seen[0], setup_seen[1], setup_seen[2]));
    end

    // first cycle after reset: a write, its read-back and an ID read
    write_req = env.apb[0].post(1'b1, GFL_REG_HEALTH_UNCORR, 32'd7, 64'h7fff_ffff_ffff_ffff);
    write_req.at_release = 1'b1;
    read_req = env.apb[0].post(1'b0, GFL_REG_HEALTH_UNCORR, 0);
    id_req = env.apb[0].post(1'b0, GFL_REG_ID, 0);
    env.assert_reset(0, 24);
    env.apb[0].wait_done(id_req);
    if (write_req.setup_cycle != env.reset_release[0] + 2 || write_req.done_cycle != write_req.setup_cycle + 1) begin
      env.error($sformatf("write in the first cycle after reset: setup %0d, done %0d, rst_n released %0d",
                          write_req.setup_cycle, write_req.done_cycle, env.reset_release[0]));
    end
    if (write_req.slverr || read_req.slverr || read_req.rdata != 32'd7) begin
      env.error($sformatf("HEALTH_UNCORR written in the first cycle after reset read back 0x%08h (pslverr %0d %0d)",
                          read_req.rdata, write_req.slverr, read_req.slverr));
    end
    if (id_req.slverr || id_req.rdata != GFL_ID_VALUE) env.error($sformatf("ID read 0x%08h after reset", id_req.rdata));

    // the link still comes up and carries traffic
    env.bring_up();
    env.clear_counters();
    start_traffic(500, 500);
    finish_traffic(1'b1, 60000);
    expect_no_naks();
  endtask

  // REVIEW CASES
  // Both copies of the first replay round of six numbers are lost. Their
  // first NAKs fall at different points of the far NAK period, and the
  // repeated NAK must find the holdoff expired every time.
  task test_replay_lost_holdoff();
    gfl_hook_select hook = new(0);
    longint chosen[$];
    env.watchdog_limit = 200000;
    env.nak_period = 1024;
    env.holdoff_period = 256;
    env.ack_timeout = 8192;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(12000, 1000);
    env.clocks(1500);
    // A lost round stalls the window, so each number is kept clear of the
    // last one.
    for (int k = 0; k < 6; k++) begin
      longint number = env.model[0].highest_accepted + 40;
      if (chosen.size() > 0 && number < chosen[$] + 100) number = chosen[$] + 100;
      chosen.push_back(number);
      hook.targets.push_back(number);
      hook.first_round[number] = 1'b1;
      env.clocks(1190);
    end
    finish_traffic(1'b1, 100000);
    expect_spoiled(hook, 6, "six chosen flits");
    foreach (chosen[i]) begin
      int count = hook.replay_count.exists(chosen[i]) ? hook.replay_count[chosen[i]] : 0;
      int again = 0;
      foreach (hook.replays[r]) if (hook.replays[r].index == chosen[i] && !hook.replays[r].spoiled) again++;
      if (!hook.round_end.exists(chosen[i])) env.error($sformatf("flit %0d was never replayed", chosen[i]));
      else if (again == 0) env.error($sformatf("flit %0d was not replayed again on the repeated NAK", chosen[i]));
      if (count != 4) env.error($sformatf("flit %0d replayed %0d times, expected two rounds of two copies", chosen[i],
                                          count));
    end
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
  endtask

  // B's DATA is lost on every lane while A removes its lane 3, so A sends
  // NAKs throughout. None may go on lane 3 once LANE_DATA_EN is cleared, and
  // none may be lost in the codeword the removal cuts.
  task test_lane_remove_nak();
    gfl_hook_select hook = new(1);
    int lane = 3;
    bit [7:0] mask = 8'hff & ~(8'd1 << lane);
    longint data_off;
    longint tx_off;
    longint seen;
    int during = 0;
    env.watchdog_limit = 200000;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(9000, 9000);
    env.clocks(2000);

    // a loss every 50 cycles from 200 cycles before the removal to its end
    fork
      for (int k = 0; k < 16; k++) begin
        hook.data_quota[k%8] = 1;
        env.clocks(50);
      end
    join_none
    env.clocks(200);

    // REMOVE SEQUENCE
    env.write(0, GFL_REG_LANE_DATA_EN, mask, GFL_APB_ACT_DATA_EN, mask);
    data_off = env.cycle;
    env.clocks(400);
    env.write(0, GFL_REG_LANE_TX_EN, mask);
    tx_off = env.cycle;
    wait_far_bit(0, GFL_FAR_LOCKED_LSB + lane, 1'b0, 4000, $sformatf("lane %0d far unlocked", lane), seen);
    env.clocks(2000);
    finish_traffic(1'b0, 150000);

    // A NAK formed just before the clear may still leave in the next codeword
    foreach (hook.naks[i]) begin
      if (hook.naks[i].cycle > data_off && hook.naks[i].cycle <= tx_off) during++;
      if (hook.naks[i].lane == lane && hook.naks[i].cycle > data_off + 100) begin
        env.error($sformatf("NAK on lane %0d at %0d, LANE_DATA_EN cleared at %0d", lane, hook.naks[i].cycle, data_off));
      end
    end
    $display("INFO %0d NAK flits of A, %0d of them while lane %0d was being removed", hook.naks.size(), during, lane);
    if (during == 0) env.error("A sent no NAK while the lane was being removed, the case is not reached");
    env.compare(1, "CNT_NAK_RX", env.link_count[1][5], env.link_count[0][4], env.link_count[0][4]);
    env.compare(1, "CNT_ACK_TIMEOUT", env.link_count[1][6], 0, 0);
    env.compare(0, "CNT_CRC_ERR", env.link_count[0][7], 0, 0);
    env.compare(1, $sformatf("LANE%0d_LOCK_LOSS", lane), env.lane_count[1][lane][2], 1, 1);
  endtask

  // Stops A's TX lane by LANE_TX_EN or LANE_RST, starts it again after gap
  // cycles, and polls FAR_LANES until it has shown the lane unlocked and
  // then locked.
  task restart_lane(int lane, bit use_reset, int gap, output longint stop_cycle, output longint set_seen);
    bit [31:0] far_lanes;
    bit cleared = 1'b0;
    longint deadline;
    bit [11:0] addr = use_reset ? GFL_REG_LANE_RST : GFL_REG_LANE_TX_EN;
    bit [7:0] stopped = use_reset ? 8'd1 << lane : 8'hff & ~(8'd1 << lane);
    bit [7:0] running = use_reset ? 8'h00 : 8'hff;
    string how;
    if (use_reset) how = "LANE_RST";
    else how = "LANE_TX_EN";
    set_seen = -1;
    env.write(0, addr, stopped);
    stop_cycle = env.cycle;
    while (env.cycle < stop_cycle + gap) begin
      env.read(0, GFL_REG_FAR_LANES, far_lanes);
      if (!far_lanes[GFL_FAR_LOCKED_LSB+lane]) cleared = 1'b1;
    end
    env.write(0, addr, running);
    deadline = env.cycle + 20000;
    while (env.cycle < deadline) begin
      env.read(0, GFL_REG_FAR_LANES, far_lanes);
      if (!far_lanes[GFL_FAR_LOCKED_LSB+lane]) cleared = 1'b1;
      else if (cleared) begin
        set_seen = env.cycle;
        break;
      end
    end
    $display("INFO lane %0d stopped by %s at %0d, restarted after %0d cycles, FAR_LANES set again at %0d", lane,
             how, stop_cycle, gap, set_seen);
    if (set_seen < 0) env.error($sformatf("FAR_LANES did not show lane %0d unlocked and locked again", lane));
  endtask

  // DATA on the lane in a codeword completed before FAR_LANES showed it
  // locked again was placed too early
  function void expect_no_data_before(gfl_hook_select hook, int lane, longint from_cycle, longint until_cycle);
    int early = 0;
    foreach (hook.first_cycle[index]) begin
      if (hook.first_lane[index] == lane && hook.first_cycle[index] > from_cycle &&
          hook.first_cycle[index] < until_cycle - 10) begin
        if (early < 3) begin
          env.error($sformatf("flit %0d left on lane %0d at %0d, before FAR_LANES showed it locked at %0d", index,
                              lane, hook.first_cycle[index], until_cycle));
        end
        early++;
      end
    end
    foreach (hook.replays[i]) begin
      if (hook.replays[i].lane == lane && hook.replays[i].cycle > from_cycle &&
          hook.replays[i].cycle < until_cycle - 10) begin
        if (early < 3) begin
          env.error($sformatf("replay of %0d left on lane %0d at %0d, before FAR_LANES showed it locked at %0d",
                              hook.replays[i].index, lane, hook.replays[i].cycle, until_cycle));
        end
        early++;
      end
    end
    if (early > 0) $display("INFO %0d DATA flits on lane %0d before it was locked again", early, lane);
  endfunction

  task test_lane_readd_fast();
    gfl_hook_select hook = new(0);
    int lane = 2;
    longint stop_cycle;
    longint set_seen;
    longint last_set = -1;
    bit carried = 1'b0;
    env.watchdog_limit = 250000;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(14000, 2000);
    env.clocks(2500);

    // The cut codewords never complete in the lane tracker, so the NAK
    // contents are not checked against the model from here on.
    unanchor();
    restart_lane(lane, 1'b0, 200, stop_cycle, set_seen);
    if (set_seen >= 0) expect_no_data_before(hook, lane, stop_cycle, set_seen);
    env.clocks(1500);
    restart_lane(lane, 1'b1, 20, stop_cycle, set_seen);
    if (set_seen >= 0) expect_no_data_before(hook, lane, stop_cycle, set_seen);
    last_set = set_seen;
    finish_traffic(1'b0, 150000);
    foreach (hook.first_cycle[index]) begin
      if (hook.first_lane[index] == lane && hook.first_cycle[index] > last_set) carried = 1'b1;
    end
    if (!carried) env.error($sformatf("lane %0d carried no new DATA after it was locked again", lane));
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 0, 0);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 0, 0);
  endtask

endclass
