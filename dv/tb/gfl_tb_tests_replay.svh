// Adds a valid nonzero codeword onto the codeword that carries a chosen first
// transmission, so the far decoder sees a clean word and only that flit fails
// its CRC
class gfl_hook_crc extends gfl_tb_hook;
  int dir;
  gfl_tb_env env;
  longint targets[$];
  longint hit[$];
  int hit_slot[longint];
  int flit_bit;  // bit of the target flit that the added codeword flips

  function new(gfl_tb_env env, int dir);
    this.env = env;
    this.dir = dir;
    flit_bit = 32 + 600;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir != dir) return 1'b0;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_DATA && !flits[k].replay && flits[k].payload[39:32] == 8'(dir + 1)) begin
        longint index = longint'(flits[k].payload[31:0]);
        foreach (targets[t]) begin
          if (targets[t] != index) continue;
          targets.delete(t);
          if (add_codeword(lane, flits[k].slot)) begin
            hit.push_back(index);
            hit_slot[index] = flits[k].slot;
            mark_lost(lane, index);
            // The far RX drops the flit, so the model must not see it arrive
            flits[k].crc_ok = 1'b0;
            flits[k].ftype = 3'd7;
          end
          return 1'b0;
        end
      end
    end
    return 1'b0;
  endfunction

  // The added word has a single message bit set in the flit and its lane
  // field clear, so the lane keeps its ID, slot bits and count.
  function bit add_codeword(gfl_lane_model lane, int slot);
    bit [GFL_MSG_W-1:0] message = '0;
    bit [GFL_CW_W-1:0] added;
    bit [GFL_CW_W-1:0] received;
    bit [GFL_CW_W-1:0] corrected;
    bit [GFL_FLIT_W-1:0] flit;
    int result;
    message[slot*GFL_FLIT_W+flit_bit] = 1'b1;
    added = gfl_ref_rs_encode(message);
    if (added[GFL_MSG_W-1:0] != message || added == '0 || !gfl_ref_rs_is_codeword(added)) begin
      env.error($sformatf("%s: the added word is not a valid systematic codeword", lane.name));
      return 1'b0;
    end

    received = lane.cw_bits ^ added;
    result = gfl_ref_rs_decode(received, corrected);
    flit = received[slot*GFL_FLIT_W+:GFL_FLIT_W];
    if (result != 0 || corrected != received) begin
      env.error($sformatf("%s: the sum codeword decodes with %0d corrections", lane.name, result));
      return 1'b0;
    end
    if (gfl_ref_crc32(flit[GFL_CRC_DATA_W-1:0]) == flit[GFL_CRC_LSB+:GFL_CRC_W]) begin
      env.error($sformatf("%s: slot %0d still passes its CRC", lane.name, slot));
      return 1'b0;
    end

    // Every changed beat must still be in the delay line
    for (int b = 0; b < 34; b++) begin
      bit placed = 1'b0;
      if (added[b*160+:160] == '0) continue;
      foreach (lane.line[i]) begin
        if (lane.line[i].cw_id == lane.cur_cw_id && lane.line[i].beat_idx == b) begin
          lane.line[i].beat = lane.line[i].beat ^ added[b*160+:160];
          placed = 1'b1;
        end
      end
      if (!placed) begin
        env.error($sformatf("%s: beat %0d of the codeword left before the word could be added", lane.name, b));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The model learns of the drop here, as it would of a lost codeword
  function void mark_lost(gfl_lane_model lane, longint index);
    gfl_tb_dir_model model = env.model[dir];
    model.destroyed_copies[index] = model.destroyed_copies.exists(index) ? model.destroyed_copies[index] + 1 : 1;
    if (model.counting && env.cycle >= model.window_start) model.destroyed_data++;
    model.destroyed_first[index] = 1'b1;
    model.destroyed_first_rx[index] = env.cycle + lane.total_delay();
  endfunction
endclass

// Spoils chosen first transmissions and counts the NAK flits that carry, in
// their own ack field, a number their bitmap names
class gfl_hook_ack_in_nak extends gfl_hook_select;
  int self_acked;
  int naks_seen;

  function new(int dir);
    super.new(dir);
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir != dir) begin
      foreach (flits[k]) begin
        if (flits[k].ftype == GFL_TYPE_NAK) begin
          bit [11:0] offset = flits[k].ack - flits[k].payload[11:0];
          naks_seen++;
          if (offset < 12'd512 && flits[k].payload[32+int'(offset)]) self_acked++;
        end
      end
    end
    return super.want_destroy(lane, flits);
  endfunction
endclass

// Replay pipeline cases: CRC errors, acks meeting NAKs, ack timeouts and
// the rechecks of waiting reads (Design review, rows 31 to 34)
class gfl_replay_tests extends gfl_goodput_tests;
  // Cycle each number of A's direction was accepted and first covered by an
  // ack arriving at A, from the monitor
  longint accept_at[longint];
  longint acked_at[longint];
  bit monitor_on;
  int window_limit;  // WINDOW in use at A, 0 when not checked
  longint window_worst;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_crc_error_replay": test_crc_error_replay();
      "top_meet_ack_nak": test_meet_ack_nak();
      "top_timeout_meets_nak": test_timeout_meets_nak();
      "top_timeout_first_flit": test_timeout_first_flit();
      "top_recheck_waiting": test_recheck_waiting();
      "top_ready_sees_beat": test_ready_sees_beat();
      "top_clear_delayed": test_clear_delayed();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // Follows A's numbering and the acks A receives, cycle by cycle. With a
  // window limit set it also checks N - O <= W, taking O from the acks as
  // they reach A's pins, which is never behind the O that A uses.
  task start_monitor();
    monitor_on = 1'b1;
    fork
      begin
        gfl_tb_dir_model model = env.model[0];
        longint accepted = -1;
        longint acked = -1;
        while (monitor_on) begin
          env.clocks(1);
          while (accepted < model.highest_accepted) begin
            accepted++;
            accept_at[accepted] = env.cycle;
          end
          while (model.anchored && acked < model.acked) begin
            acked++;
            acked_at[acked] = env.cycle;
          end
          if (window_limit > 0 && model.anchored) begin
            longint span = model.highest_accepted - model.acked;
            if (span > window_worst) window_worst = span;
            if (span > window_limit) begin
              env.error($sformatf("A holds %0d numbers past its newest ack, WINDOW is %0d", span, window_limit));
            end
          end
        end
      end
    join_none
  endtask

  task wait_acked(longint index, int timeout);
    longint deadline = env.cycle + timeout;
    while (env.model[0].acked < index && env.cycle < deadline) env.clocks(5);
    if (env.model[0].acked < index) env.error($sformatf("flit %0d not acked within %0d cycles", index, timeout));
  endtask

  // Ack timeouts at A must match the replays only they explain; a timeout
  // whose read an ack overtook leaves no replay, hence the slack.
  function void expect_timeouts(longint slack);
    longint pairs = env.model[0].timeout_replays;
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], pairs, pairs + slack);
  endfunction

  // Counters that hold in every test of this file
  function void expect_clean_counters();
    for (int id = 0; id < 2; id++) begin
      longint dups = env.model[1-id].expected_dups();
      env.compare(id, "CNT_DUP", env.link_count[id][9], dups, dups);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_SEQ_ERR", env.link_count[id][10], 0, 0);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
      env.compare(id, "CNT_STALE", env.link_count[id][8], 0, 0);
      env.compare(id, "CNT_NOT_UP_DROP", env.link_count[id][14], 0, 0);
      env.compare(id, "CNT_TX_FLITS", env.link_count[id][0], env.board[id].accepted, env.board[id].accepted);
      env.compare(id, "CNT_RX_FLITS", env.link_count[id][1], env.board[1-id].delivered, env.board[1-id].delivered);
      env.compare(id, "CNT_REPLAY_FLITS", env.link_count[id][2], env.model[id].replay_tx, env.model[id].replay_tx);
      env.compare(id, "CNT_NAK_TX", env.link_count[id][4], env.model[id].nak_tx, env.model[id].nak_tx);
    end
  endfunction

  function void expect_crc_errors(int id, longint count);
    env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], count, count);
  endfunction

  function void expect_no_late_replay(gfl_hook_select hook, longint slack);
    longint worst = 0;
    foreach (hook.replays[r]) begin
      longint index = hook.replays[r].index;
      longint lag;
      if (!acked_at.exists(index)) continue;
      lag = hook.replays[r].cycle - acked_at[index];
      if (lag > worst) worst = lag;
      if (lag > slack) begin
        env.error($sformatf("replay of %0d left lane %0d at %0d, %0d cycles after its ack reached A", index,
                            hook.replays[r].lane, hook.replays[r].cycle, lag));
      end
    end
    $display("INFO latest replay %0d cycles after the ack of its number reached A", worst);
  endfunction

  // CRC ERROR
  // A valid codeword added onto a lane's codeword decodes clean, and the one
  // flit it changes fails its CRC, is dropped and counted, and is recovered
  // by replay.
  task test_crc_error_replay();
    gfl_hook_crc hook = new(env, 0);
    bit [GFL_MSG_W-1:0] message = '0;
    bit [GFL_CW_W-1:0] codeword;
    env.watchdog_limit = 200000;

    // Encoder against the specification's worked example
    message[GFL_LF_LSB] = 1'b1;
    codeword = gfl_ref_rs_encode(message);
    if (codeword[GFL_MSG_W+:10] != 10'h266 || codeword[GFL_CW_W-1-:10] != 10'h061) begin
      env.error($sformatf("encoder parity %03h ... %03h, the worked example gives 266 ... 061",
                          codeword[GFL_MSG_W+:10], codeword[GFL_CW_W-1-:10]));
    end

    set_delay(80);
    for (int k = 0; k < 6; k++) hook.targets.push_back(300 + 211 * k);
    env.hook = hook;
    env.crc_err_expected[1] = 6;
    env.bring_up();
    env.clear_counters();
    start_traffic(2000, 400);
    finish_traffic(1'b1, 100000);
    $display("INFO %0d flits changed by an added codeword", hook.hit.size());
    if (hook.hit.size() != 6 || hook.targets.size() != 0) begin
      env.error($sformatf("%0d of six flits changed, %0d never sent", hook.hit.size(), hook.targets.size()));
    end
    foreach (hook.hit[i]) begin
      longint index = hook.hit[i];
      int count = env.model[0].replays.exists(index) ? env.model[0].replays[index] : 0;
      $display("INFO flit %0d in slot %0d replayed %0d times", index, hook.hit_slot[index], count);
      if (count != 2) env.error($sformatf("flit %0d dropped for its CRC and replayed %0d times, expected two copies",
                                          index, count));
    end
  endtask

  // ACK AND NAK FOR ONE NUMBER
  // NAK_PERIOD 1 keeps B's one data lane, which alone carries its NAKs, full
  // of NAKs naming the last flit of a burst until its replay is entered.
  // NAKs still queued then take, at slot forming, the delivered ack of that
  // very number.
  task test_meet_ack_nak();
    gfl_hook_ack_in_nak hook = new(0);
    longint last;
    longint good_naks;
    env.watchdog_limit = 200000;
    env.data_mask[1] = 8'h01;
    env.nak_period = 1;
    env.holdoff_period = 4096;
    env.ack_timeout = 60000;
    env.hook = hook;
    env.sink[1].ready_pct = 100;
    env.bring_up();
    env.clear_counters();
    for (int round = 0; round < 3; round++) begin
      longint first = env.model[0].highest_accepted + 1;
      last = first + 40 + 7 * round;
      hook.targets.push_back(last);
      env.source[0].start(last - first + 1);
      wait_delivered_past(0, last + 1, 20000);
      env.clocks(3000);
      $display("INFO round %0d: flits %0d to %0d, %0d NAK flits from B so far, %0d carrying their own number",
               round, first, last, hook.naks_seen, hook.self_acked);
    end
    finish_traffic(1'b0, 50000);
    expect_spoiled(hook, 3, "last flit of each burst");
    expect_clean_counters();
    expect_crc_errors(0, 0);
    expect_crc_errors(1, 0);
    expect_timeouts(0);
    void'(env.model[0].check_replayed());
    foreach (hook.spoiled[i]) begin
      int count = hook.replay_count.exists(hook.spoiled[i]) ? hook.replay_count[hook.spoiled[i]] : 0;
      if (count != 2) env.error($sformatf("lost flit %0d replayed %0d times, holdoff allows one round", hook.spoiled[i],
                                          count));
    end
    good_naks = env.model[1].nak_good_rx;
    $display("INFO A took %0d NAK flits and dropped %0d of %0d that arrived intact", env.link_count[0][5],
             env.link_count[0][3], good_naks);
    env.compare(0, "CNT_NAK_DROP", env.link_count[0][3], 0, good_naks);
    env.compare(0, "CNT_NAK_RX", env.link_count[0][5], good_naks - env.link_count[0][3], good_naks);
    if (hook.self_acked == 0) env.error("no NAK flit from B carried the number it names as its ack");
  endtask

  // ACK TIMEOUT MEETING A NAK RECORD
  // B's client stalls, so A's O stays put and a short ACK_TIMEOUT fires
  // every few tens of cycles, while a NAK naming about forty numbers is
  // scanned one number per cycle.
  task test_timeout_meets_nak();
    gfl_hook_select hook = new(0);
    longint held_e;
    longint first_loss;
    env.watchdog_limit = 200000;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_traffic(5000, 0);
    wait_delivered_past(0, 800, 20000);
    for (int round = 0; round < 2; round++) begin
      stall_far_client(held_e);
      env.write(0, GFL_REG_ACK_TIMEOUT, 30);
      env.model[0].ack_timeout = 30;
      first_loss = env.model[0].highest_accepted + 60;
      for (int k = 0; k < 8; k++) hook.targets.push_back(first_loss + k);
      env.clocks(2500);
      env.sink[1].hold_low = 1'b0;
      env.clocks(300);
      // Replays of reads made before the write are still on their way
      env.write(0, GFL_REG_ACK_TIMEOUT, env.ack_timeout);
      env.clocks(300);
      env.model[0].ack_timeout = env.ack_timeout;
      $display("INFO round %0d: losses from %0d, E held at most %0d", round, first_loss, held_e);
      wait_delivered_past(0, first_loss + 200, 40000);
    end
    finish_traffic(1'b0, 100000);
    expect_spoiled(hook, 16, "sixteen chosen flits");
    expect_clean_counters();
    expect_crc_errors(0, 0);
    expect_crc_errors(1, 0);
    expect_timeouts(4);
    env.compare(0, "CNT_NAK_DROP", env.link_count[0][3], 0, 0);
    if (env.link_count[0][6] < 40) env.error($sformatf("%0d ack timeouts at A, the stalls should give many",
                                                       env.link_count[0][6]));
    void'(env.model[0].check_replayed());
    env.compare(0, "CNT_NAK_RX", env.link_count[0][5], env.model[1].nak_good_rx, env.model[1].nak_good_rx);
  endtask

  // ROW 31
  // The ack timer must not run while N = O. Lone flits follow idle spells
  // far longer than ACK_TIMEOUT, the first of them flit 0 of the session,
  // and each replay by the timeout must come a full timeout after its flit
  // was placed.
  task test_timeout_first_flit();
    gfl_hook_select hook = new(0);
    longint earliest = 64'h7fff_ffff_ffff_ffff;
    env.watchdog_limit = 200000;
    env.ack_timeout = 150;
    env.hook = hook;
    env.sink[1].ready_pct = 100;
    env.source[0].gap_pct = 0;
    env.bring_up();
    env.clear_counters();
    env.clocks(3000);
    for (int round = 0; round < 12; round++) begin
      longint flits = round % 3 == 2 ? 2 : 1;
      longint last = env.model[0].highest_accepted + flits;
      env.source[0].weight_both = 1;
      env.source[0].weight_low = 0;
      env.source[0].weight_high = 0;
      env.source[0].weight_none = 0;
      env.source[0].start(flits);
      wait_acked(last, 20000);
      env.clocks(400 + 150 * round);
    end
    finish_traffic(1'b0, 20000);
    foreach (hook.replays[r]) begin
      longint index = hook.replays[r].index;
      longint after = hook.replays[r].cycle - hook.first_cycle[index];
      if (after < earliest) earliest = after;
      if (after < env.ack_timeout - 60) begin
        env.error($sformatf("replay of %0d on lane %0d left %0d cycles after the flit, ACK_TIMEOUT is %0d", index,
                            hook.replays[r].lane, after, env.ack_timeout));
      end
    end
    $display("INFO %0d replays by the ack timeout, the earliest %0d cycles after its flit", hook.replays.size(),
             earliest);
    if (hook.replays.size() == 0) env.error("no ack timeout replay; the round trip is shorter than ACK_TIMEOUT");
    expect_clean_counters();
    expect_crc_errors(0, 0);
    expect_crc_errors(1, 0);
    expect_timeouts(12);
    env.compare(0, "CNT_NAK_RX", env.link_count[0][5], 0, 0);
  endtask

  // ROW 32
  // Replays leave on four of A's lanes only, so read candidates wait for
  // room. NAK_PERIOD 4 has B NAK every missing number every few cycles until
  // its replay is entered, and once the holdoff of the first read has run
  // out, about half a round trip later, a second read of the number can wait
  // while the ack that retires it arrives. The holdoff outlasts the time from
  // a read to its replay on the lanes, as the model's replay prediction
  // requires.
  task test_recheck_waiting();
    gfl_hook_select hook = new(0);
    longint good_naks;
    env.watchdog_limit = 250000;
    env.data_mask[0] = 8'h0f;
    env.nak_period = 4;
    env.holdoff_period = 160;
    env.hook = hook;
    full_load();
    env.bring_up();
    env.clear_counters();
    start_monitor();
    for (int k = 0; k < 8; k++) begin
      hook.targets.push_back(300 + k);
      hook.targets.push_back(900 + k);
      hook.targets.push_back(1200 + k);
    end
    start_traffic(1500, 300);
    finish_traffic(1'b0, 150000);
    monitor_on = 1'b0;
    expect_spoiled(hook, 24, "three runs of eight flits");
    expect_clean_counters();
    expect_crc_errors(0, 0);
    expect_crc_errors(1, 0);
    expect_timeouts(0);
    void'(env.model[0].check_replayed());
    good_naks = env.model[1].nak_good_rx;
    $display("INFO %0d replays on the lanes, A took %0d NAK flits and dropped %0d of %0d", hook.replays.size(),
             env.link_count[0][5], env.link_count[0][3], good_naks);
    env.compare(0, "CNT_NAK_DROP", env.link_count[0][3], 0, good_naks);
    env.compare(0, "CNT_NAK_RX", env.link_count[0][5], good_naks - env.link_count[0][3], good_naks);
    foreach (hook.replays[r]) begin
      if (hook.replays[r].lane > 3) begin
        env.error($sformatf("replay of %0d on lane %0d, which has LANE_DATA_EN clear", hook.replays[r].index,
                            hook.replays[r].lane));
      end
    end
    // Output queue, lane queue and codeword of a replay read just before
    // the ack, and the ack's own decode at A
    expect_no_late_replay(hook, 250);
  endtask

  // ROW 33
  // Beats of one and two flits back to back at full rate into small
  // windows; N - O must never pass W.
  task test_ready_sees_beat();
    int windows[4] = '{2, 3, 4, 5};
    env.watchdog_limit = 200000;
    full_load();
    env.source[0].weight_both = 2;
    env.source[0].weight_low = 1;
    env.source[0].weight_high = 1;
    env.bring_up();
    env.clear_counters();
    start_monitor();
    foreach (windows[w]) begin
      longint last;
      env.write(0, GFL_REG_WINDOW, windows[w]);
      env.clocks(4);
      window_limit = windows[w];
      window_worst = 0;
      last = env.model[0].highest_accepted + 40 * windows[w];
      env.source[0].start(40 * windows[w]);
      wait_delivered_past(0, last + 1, 40000);
      wait_acked(last, 5000);
      $display("INFO WINDOW %0d: at most %0d numbers past the newest ack", windows[w], window_worst);
      if (window_worst < windows[w] - 1) env.error($sformatf("WINDOW %0d never came close to full", windows[w]));
      window_limit = 0;
    end
    monitor_on = 1'b0;
    finish_traffic(1'b1, 20000);
  endtask

  // ROW 34
  // A lone flit S is replayed by an ACK_TIMEOUT swept across its round trip,
  // so that in some rounds the timeout's read of S meets the ack that
  // retires S. S + 1024 is lost later, inside one holdoff period, and must
  // still be replayed at its first NAK.
  task test_clear_delayed();
    gfl_hook_select hook = new(0);
    longint singles[$];
    longint round_trip = 0;
    int fired = 0;
    int overtaken = 0;
    env.watchdog_limit = 400000;
    env.holdoff_period = 150000;
    env.nak_period = 400000;
    env.ack_timeout = 300000;
    env.loss_uncorr = 255;
    env.health_uncorr = 255;
    env.hook = hook;
    env.sink[1].ready_pct = 100;
    env.source[0].gap_pct = 0;
    env.bring_up();
    env.clear_counters();
    start_monitor();

    // Round trip of a lone flit, acceptance to its ack at A's pins
    for (int round = 0; round < 4; round++) begin
      longint index = env.model[0].highest_accepted + 1;
      env.source[0].start(1);
      wait_acked(index, 20000);
      singles.push_back(index);
      env.clocks(2);
      if (!acked_at.exists(index) || !accept_at.exists(index)) begin
        env.error($sformatf("round trip of flit %0d not measured", index));
        return;
      end
      round_trip += acked_at[index] - accept_at[index];
      env.clocks(200);
    end
    round_trip /= 4;
    $display("INFO lone flit acked %0d cycles after acceptance", round_trip);
    if (round_trip < 100) begin
      env.error($sformatf("round trip of %0d cycles is too short to sweep", round_trip));
      return;
    end

    // A timeout whose read the ack overtook counts without a replay
    for (int offset = -10; offset < 50; offset++) begin
      longint index = env.model[0].highest_accepted + 1;
      int replays_before = hook.replays.size();
      bit [31:0] timeouts_before;
      bit [31:0] timeouts_after;
      env.write(0, GFL_REG_ACK_TIMEOUT, 32'(round_trip + offset));
      env.model[0].ack_timeout = round_trip + offset;
      env.read(0, GFL_REG_CNT_ACK_TIMEOUT, timeouts_before);
      env.clocks(10);
      env.source[0].start(1);
      wait_acked(index, 20000);
      singles.push_back(index);
      env.clocks(250);
      env.read(0, GFL_REG_CNT_ACK_TIMEOUT, timeouts_after);
      if (hook.replays.size() != replays_before) fired++;
      else if (timeouts_after != timeouts_before) overtaken++;
    end
    env.write(0, GFL_REG_ACK_TIMEOUT, env.ack_timeout);
    env.clocks(10);
    env.model[0].ack_timeout = env.ack_timeout;
    $display("INFO %0d of 60 swept rounds replayed their flit by the ack timeout, in %0d the ack overtook the read",
             fired, overtaken);
    if (fired == 0 || fired == 60) env.error("the sweep did not cross the round trip");

    // Each S + 1024 lost once, at moderate load
    foreach (singles[i]) hook.targets.push_back(singles[i] + 1024);
    env.source[0].gap_pct = 50;
    start_traffic(singles[singles.size()-1] + 1100 - env.model[0].highest_accepted, 0);
    finish_traffic(1'b0, 40000);
    monitor_on = 1'b0;
    expect_spoiled(hook, singles.size(), "S + 1024 of each lone flit");
    foreach (singles[i]) begin
      longint index = singles[i] + 1024;
      int count = hook.replay_count.exists(index) ? hook.replay_count[index] : 0;
      gfl_tb_dir_model ab = env.model[0];
      if (count != 2) env.error($sformatf("flit %0d replayed %0d times, expected one round of two copies", index, count));
      if (ab.first_good_replay_rx.exists(index) && ab.destroyed_first_rx.exists(index)) begin
        longint wait_cycles = ab.first_good_replay_rx[index] - ab.destroyed_first_rx[index];
        if (wait_cycles > 3000) env.error($sformatf("flit %0d waited %0d cycles for its replay", index, wait_cycles));
      end
    end
    expect_clean_counters();
    expect_crc_errors(0, 0);
    expect_crc_errors(1, 0);
    expect_timeouts(64);
    void'(env.model[0].check_replayed());
  endtask

endclass
