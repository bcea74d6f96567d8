// Top-level tests for reset values, state left by a flush and lane shares
class gfl_mutkill_tests extends gfl_review3_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_irq_after_reset": test_irq_after_reset();
      "top_reinit_errors": test_reinit_errors();
      "top_lane_shares_mix": test_lane_shares_mix();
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
