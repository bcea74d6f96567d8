// Spoils whole codewords carrying a STATUS that B sent back before a cut-off
// cycle, 40 symbol errors each
class gfl_hook_many_locks extends gfl_tb_hook;
  bit armed;
  longint cutoff;  // last bit of the STATUS flit before this cycle
  int status_spoiled;

  function new();
    cutoff = 64'h7fff_ffff_ffff_ffff;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    bit spoil = 1'b0;
    if (lane.dir != 1 || !armed) return 1'b0;
    foreach (flits[k]) if (flits[k].ftype == GFL_TYPE_STATUS && flits[k].cycle < cutoff) spoil = 1'b1;
    if (!spoil) return 1'b0;
    status_spoiled++;
    return !gfl_hook_unlock_lost::spoil_whole(lane);
  endfunction
endclass

// A's TX lanes stopped and started again sixteen times with the link UP and
// idle, each start as soon as B's RX has lost the lanes, so B locks them
// sixteen times while A takes no STATUS from B. The restarted lanes must
// take DATA again once B's STATUS that reports the last lock reaches A.
class gfl_restart_many_tests extends gfl_restart_kept_tests;
  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_restart_many_tx_en_one_lane": test_restart_many(1'b0, 1'b0);
      "top_restart_many_rst_one_lane": test_restart_many(1'b1, 1'b0);
      "top_restart_many_tx_en_all_lanes": test_restart_many(1'b0, 1'b1);
      "top_restart_many_rst_all_lanes": test_restart_many(1'b1, 1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // Polls B's LANE_LOCK until every given lane reads the given level
  task wait_far_lock(bit [7:0] lanes, bit level, int timeout, string what, output longint seen_at);
    longint deadline = env.cycle + timeout;
    bit [31:0] lock;
    bit [7:0] want = level ? lanes : 8'h00;
    seen_at = -1;
    while (env.cycle < deadline) begin
      env.read(1, GFL_REG_LANE_LOCK, lock);
      if ((lock[7:0] & lanes) == want) begin
        seen_at = env.cycle;
        return;
      end
    end
    env.error($sformatf("%s: B's LANE_LOCK 0x%02h, lanes 0x%02h not %s within %0d cycles", what, lock[7:0], lanes,
                        level ? "locked" : "unlocked", timeout));
    env.finish();
    $finish;
  endtask

  task write_a(bit [11:0] addr, bit [7:0] value, output longint done_at);
    gfl_apb_req req = env.apb[0].post(1'b1, addr, value);
    env.apb[0].wait_done(req);
    done_at = req.done_cycle;
  endtask

  task read_far_counter(bit [7:0] lanes, int index, output bit [31:0] value[8]);
    for (int l = 0; l < 8; l++) begin
      value[l] = 0;
      if (lanes[l]) env.read(1, env.lane_counter_addr(l, index), value[l]);
    end
  endtask

  // Cycles for one codeword at PAM4 with a marker before every MARKER_IVL
  function int codeword_cycles();
    return gfl_tb_beats_to_cycles(34 * env.marker_ivl + 1, GFL_TB_PAM4) + 1;
  endfunction

  // One way from a STATUS formed at B to its flits taken at A: the queue
  // wait and the codeword on the lane, the lane delay with skew, and the
  // decoder
  function int one_way_cycles();
    int longest = 0;
    for (int l = 0; l < 8; l++) if (env.lanes[1][l].total_delay() > longest) longest = env.lanes[1][l].total_delay();
    return longest + 3 * codeword_cycles();
  endfunction

  // TESTS
  // A runs only the chosen TX lanes and B all eight. Each stop is a write
  // of LANE_TX_EN or LANE_RST at A. The first codeword of each of the first
  // fifteen streams locks B's RX lane (LOCK_GOOD 1), the next six carry 40
  // symbol errors (below LOSS_UNCORR), and the stop cuts the eighth, so the
  // zero stream unlocks B's lane again. Every STATUS flit that B sends from
  // the first stop until 20 cycles after its sixteenth lock is seen is
  // spoiled on all its lanes. Its STATUS that reports that lock leaves at
  // least a codeword after the lock, and the copies of the STATUS that
  // reported the loss before it have left by then.
  // A's lanes reach B in 8 cycles without skew. After a loss B's RX looks
  // for the marker at its old offset for only one marker period, and the
  // marker of the new stream must arrive within it, else the hunt slips
  // through every offset.
  task test_restart_many(bit by_reset, bit all_lanes);
    bit [7:0] lanes = all_lanes ? 8'hff : 8'(1 << rng.range(0, 7));
    bit [11:0] addr = by_reset ? GFL_REG_LANE_RST : GFL_REG_LANE_TX_EN;
    bit [7:0] run_value = by_reset ? 8'h00 : lanes;
    bit [7:0] stop_value = by_reset ? lanes : 8'h00;
    string reg_name = by_reset ? "LANE_RST" : "LANE_TX_EN";
    gfl_hook_many_locks hook = new();
    int first_cw[8];
    bit [31:0] loss_before[8];
    bit [31:0] loss_after[8];
    bit [31:0] uncorr_before[8];
    bit [31:0] uncorr_after[8];
    bit [31:0] value;
    longint first_stop;
    longint last_start;
    longint run_at;
    longint stop_at;
    longint seen_at;
    longint locked_at;
    int rises = 0;
    int bound;
    int taken = 0;
    longint first_locked_status = -1;

    // Setup
    env.watchdog_limit = 120000;
    env.lane_mask = 8'hff;
    env.data_mask[0] = lanes;
    env.data_mask[1] = 8'hff;
    env.marker_ivl = 1;
    env.lock_good = 1;
    env.status_period = 1000000;
    random_skew(16);
    for (int l = 0; l < 8; l++) begin
      env.lanes[0][l].delay = 8;
      env.lanes[0][l].skew = 0;
    end
    full_load();
    env.bring_up(40000);
    env.clear_counters();
    env.model[0].counting = 1'b0;
    env.model[1].counting = 1'b0;
    start_traffic(200, 200);
    env.wait_delivered(30000);
    if (!all_lanes) begin
      env.write(0, GFL_REG_LANE_TX_EN, lanes);
      wait_far_lock(~lanes, 1'b0, 3000, "A's other lanes stopped", seen_at);
    end

    // Acks and the STATUS of B's lost lanes settle
    env.clocks(1500);
    env.read(0, GFL_REG_FAR_LANES, value);
    if ((value[7:0] & lanes) != lanes) begin
      env.error($sformatf("A's FAR_LANES 0x%04h does not show lanes 0x%02h locked before the stops", value[15:0], lanes));
    end
    read_far_counter(lanes, 2, loss_before);
    read_far_counter(lanes, 1, uncorr_before);
    env.hook = hook;
    hook.armed = 1'b1;
    env.phase = "restarts";

    // Sixteen starts, each followed by a far lock
    write_a(addr, stop_value, first_stop);
    $display("INFO %s 0x%02h at A in cycle %0d, lanes 0x%02h stopped", reg_name, stop_value, first_stop, lanes);
    for (int round = 1; round <= 16; round++) begin
      wait_far_lock(lanes, 1'b0, 3000, $sformatf("stop %0d", round), seen_at);
      write_a(addr, run_value, run_at);
      for (int l = 0; l < 8; l++) first_cw[l] = env.lanes[0][l].cw_id_next;

      // Codewords 1 to 6 of the stream uncorrectable, planned once codeword 0 has begun
      if (round < 16) begin
        bit [7:0] planned = 8'h00;
        forever begin
          for (int l = 0; l < 8; l++) begin
            if (lanes[l] && !planned[l] && env.lanes[0][l].cw_id_next > first_cw[l]) begin
              env.lanes[0][l].uncorr_symbols = 40;
              env.lanes[0][l].uncorr_run = 6;
              planned[l] = 1'b1;
            end
          end
          if (planned == lanes) break;
          if (env.cycle > run_at + 1000) begin
            env.error($sformatf("start %0d: no codeword of the new stream by cycle %0d", round, env.cycle));
            env.finish();
            $finish;
          end
          env.clocks(1);
        end
      end
      wait_far_lock(lanes, 1'b1, 1000, $sformatf("start %0d", round), locked_at);
      rises++;
      if (round == 16) begin
        hook.cutoff = locked_at + 20;
        last_start = run_at;
        $display("INFO start 16 in cycle %0d, B locked by cycle %0d", run_at, locked_at);
        break;
      end

      // Stop in the eighth codeword of every restarted lane
      forever begin
        bit all_in = 1'b1;
        for (int l = 0; l < 8; l++) if (lanes[l] && env.lanes[0][l].cw_id_next < first_cw[l] + 8) all_in = 1'b0;
        if (all_in) break;
        if (env.cycle > run_at + 1000) begin
          env.error($sformatf("start %0d: eighth codeword not reached by cycle %0d", round, env.cycle));
          env.finish();
          $finish;
        end
        env.clocks(1);
      end
      write_a(addr, stop_value, stop_at);
      for (int l = 0; l < 8; l++) begin
        if (lanes[l] && env.lanes[0][l].cw_id_next != first_cw[l] + 8) begin
          env.error($sformatf("start %0d: lane %0d stopped in codeword %0d of its stream, not the eighth", round, l,
                              env.lanes[0][l].cw_id_next - first_cw[l]));
        end
      end
      $display("INFO start %0d in cycle %0d, B locked by cycle %0d, stop in cycle %0d", round, run_at, locked_at,
               stop_at);
    end

    // Sixteen far locks and no STATUS showing the lanes locked taken between
    read_far_counter(lanes, 2, loss_after);
    read_far_counter(lanes, 1, uncorr_after);
    for (int l = 0; l < 8; l++) begin
      if (!lanes[l]) continue;
      if (loss_after[l] - loss_before[l] != 16) begin
        env.error($sformatf("B's LANE%0d_CNT_LOCK_LOSS moved by %0d over the sixteen stops, expected 16", l,
                            loss_after[l] - loss_before[l]));
      end
      if (uncorr_after[l] - uncorr_before[l] < 90) begin
        env.error($sformatf("B's LANE%0d_CNT_UNCORR moved by %0d over fifteen bursts of six", l,
                            uncorr_after[l] - uncorr_before[l]));
      end
    end
    if (rises != 16) env.error($sformatf("%0d far locks seen, expected 16", rises));
    foreach (env.model[1].status_rx[i]) begin
      gfl_tb_status_rx_t entry = env.model[1].status_rx[i];
      if (entry.rx_cycle < first_stop) continue;
      if (entry.rx_cycle <= last_start) begin
        taken++;
        if ((entry.masks[7:0] & lanes) != 0) begin
          env.error($sformatf("STATUS %0d with locked mask 0x%02h reached A intact in cycle %0d, between the stops",
                              entry.number, entry.masks[7:0], entry.rx_cycle));
        end
      end
    end
    $display("INFO %0d codewords carrying STATUS spoiled, %0d STATUS reached A between the stops", hook.status_spoiled,
             taken);

    // An RX lane of A that was held in lane soft reset hunts from offset 0
    if (by_reset) begin
      longint deadline = env.cycle + relock_timeout(1'b1);
      forever begin
        env.read(0, GFL_REG_LANE_LOCK, value);
        if ((value[7:0] & lanes) == lanes) break;
        if (env.cycle > deadline) begin
          env.error($sformatf("A's LANE_LOCK 0x%02h, RX lanes 0x%02h not locked again after the lane soft reset",
                              value[7:0], lanes));
          break;
        end
      end
      $display("INFO A's RX lanes 0x%02h locked again by cycle %0d", lanes, env.cycle);
    end

    // The counters are cleared once the last spoiled codeword has reached A
    while (env.cycle < locked_at + 300) env.clocks(1);
    hook.armed = 1'b0;
    env.clocks(100);

    // The STATUS that B forms once it has decoded the first codeword of the
    // last stream releases the lanes, so they take DATA within one codeword
    // and one way of the lock, with two round trips more.
    bound = codeword_cycles() + 5 * one_way_cycles();
    env.phase = "traffic after the restarts";
    env.clear_counters();
    for (int d = 0; d < 2; d++) env.board[d] = new(d == 0 ? "A to B" : "B to A", d, env);
    start_traffic(all_lanes ? 2000 : 600, 0);
    expect_lanes_take_data(0, lanes, locked_at, bound);
    foreach (env.model[1].status_rx[i]) begin
      if (env.model[1].status_rx[i].rx_cycle > last_start && (env.model[1].status_rx[i].masks[7:0] & lanes) == lanes) begin
        first_locked_status = env.model[1].status_rx[i].rx_cycle;
        break;
      end
    end
    if (first_locked_status < 0) begin
      env.error($sformatf("no STATUS showing lanes 0x%02h locked reached A after the last start", lanes));
    end else begin
      $display("INFO first STATUS showing lanes 0x%02h locked reached A in cycle %0d", lanes, first_locked_status);
    end
    finish_traffic(1'b1, 20000);
    expect_no_naks();
  endtask
endclass
