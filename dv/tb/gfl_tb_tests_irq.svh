// Changes a chosen first transmission on its way by adding a valid codeword
// onto the one that carries it, so the far decoder sees a clean word: a CRC
// error, a well-formed replay 1536 numbers ahead (a window error) or the
// same flit with an ack past the far N-1. Logs like gfl_hook_select.
class gfl_hook_irq extends gfl_hook_select;
  gfl_tb_env env;
  gfl_hook_crc helper;
  longint crc_targets[$];
  longint seq_targets[$];
  longint ack_targets[$];
  bit [11:0] bad_ack;
  int crc_hits;
  int seq_hits;
  int ack_hits;

  function new(gfl_tb_env env, int dir);
    super.new(dir);
    this.env = env;
    helper = new(env, dir);
  endfunction

  function bit take(ref longint targets[$], input longint index);
    foreach (targets[t]) begin
      if (targets[t] != index) continue;
      targets.delete(t);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit add_delta(gfl_lane_model lane, int slot, bit [GFL_FLIT_W-1:0] delta);
    bit [GFL_MSG_W-1:0] message = '0;
    bit [GFL_CW_W-1:0] added;
    message[slot*GFL_FLIT_W+:GFL_FLIT_W] = delta;
    added = gfl_ref_rs_encode(message);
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

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir == dir) begin
      foreach (flits[k]) begin
        longint index;
        bit [GFL_FLIT_W-1:0] flit;
        bit [GFL_FLIT_W-1:0] changed;
        if (flits[k].ftype != GFL_TYPE_DATA || flits[k].replay || flits[k].payload[39:32] != 8'(dir + 1)) continue;
        index = longint'(flits[k].payload[31:0]);
        flit = lane.cw_bits[flits[k].slot*GFL_FLIT_W+:GFL_FLIT_W];
        changed = flit;
        if (take(crc_targets, index)) begin
          if (helper.add_codeword(lane, flits[k].slot)) begin
            crc_hits++;
            helper.mark_lost(lane, index);
            flits[k].crc_ok = 1'b0;
            flits[k].ftype = 3'd7;
          end
          return 1'b0;
        end
        if (take(seq_targets, index)) begin
          changed[11:0] = flit[11:0] + 12'd1536;
          changed[27] = 1'b1;
          changed[GFL_CRC_LSB+:GFL_CRC_W] = gfl_ref_crc32(changed[GFL_CRC_DATA_W-1:0]);
          if (add_delta(lane, flits[k].slot, flit ^ changed)) begin
            seq_hits++;
            helper.mark_lost(lane, index);
            flits[k].crc_ok = 1'b0;
            flits[k].ftype = 3'd7;
          end
          return 1'b0;
        end
        // The flit still arrives and is entered, only its ack is refused
        if (take(ack_targets, index)) begin
          changed[23:12] = bad_ack;
          changed[GFL_CRC_LSB+:GFL_CRC_W] = gfl_ref_crc32(changed[GFL_CRC_DATA_W-1:0]);
          if (add_delta(lane, flits[k].slot, flit ^ changed)) ack_hits++;
          return 1'b0;
        end
      end
    end
    return super.want_destroy(lane, flits);
  endfunction
endclass

// Interrupt causes, enables, W1C and resets at the top level
class gfl_irq_tests extends gfl_health_tests;
  gfl_tb_irq_model irqm[2];
  bit irq_seen[2][longint];  // irq by end and cycle, while monitored
  bit monitoring;

  function new(gfl_tb_env env);
    super.new(env);
    irqm[0] = new("A");
    irqm[1] = new("B");
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_irq_link_lane": test_irq_link_lane();
      "top_irq_errors": test_irq_errors();
      "top_irq_w1c_meet": test_irq_w1c_meet();
      "top_lock_loss_bad": test_lock_loss(1'b1);
      "top_lock_loss_uncorr": test_lock_loss(1'b0);
      "top_irq_w1c_last_bit": test_irq_w1c_last_bit();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  function string end_name(int id);
    return id == 0 ? "A" : "B";
  endfunction

  task set_enable(int id, bit [7:0] enable);
    env.write(id, GFL_REG_IRQ_ENABLE, enable);
    irqm[id].enable = enable;
  endtask

  task set_lane_enable(int id, bit [23:0] enable);
    env.write(id, GFL_REG_LANE_IRQ_ENABLE, enable);
    irqm[id].lane_enable = enable;
  endtask

  task clear_irq_all(int id);
    env.write(id, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
    env.write(id, GFL_REG_IRQ_STATUS, 32'hff);
  endtask

  task clear_irq_both();
    fork
      clear_irq_all(0);
      clear_irq_all(1);
    join
  endtask

  // IRQ_STATUS then LANE_IRQ_STATUS, back to back. irq in the setup cycle
  // of the first read must equal its enabled bits, and with nothing
  // changing in between bit 2 must equal the enabled lane bits.
  task read_irq(int id, output bit [7:0] status, output bit [23:0] lane_status, input bit quiet = 1'b1);
    gfl_apb_req req = env.apb[id].post(1'b0, GFL_REG_IRQ_STATUS, 0);
    gfl_apb_req lane_req = env.apb[id].post(1'b0, GFL_REG_LANE_IRQ_STATUS, 0);
    env.apb[id].wait_done(lane_req);
    status = req.rdata[7:0];
    lane_status = lane_req.rdata[23:0];
    if (req.rdata[31:8] != 0 || lane_req.rdata[31:24] != 0) begin
      env.error($sformatf("%s: unused interrupt bits set, IRQ_STATUS 0x%08h LANE_IRQ_STATUS 0x%08h", end_name(id),
                          req.rdata, lane_req.rdata));
    end
    if (req.setup_irq !== irqm[id].irq_level(status)) begin
      env.error($sformatf("%s: irq %b in the cycle IRQ_STATUS read 0x%02h with IRQ_ENABLE 0x%02h", end_name(id),
                          req.setup_irq, status, irqm[id].enable));
    end
    if (quiet && status[GFL_IRQ_LANE] != irqm[id].lane_cause(lane_status)) begin
      env.error($sformatf("%s: IRQ_STATUS bit 2 is %0d with LANE_IRQ_STATUS 0x%06h and LANE_IRQ_ENABLE 0x%06h",
                          end_name(id), status[GFL_IRQ_LANE], lane_status, irqm[id].lane_enable));
    end
    if ((status & ~irqm[id].enable) != 0) gfl_tb_cover_irq::get().cg_irq_masked.sample(0);
    if ((lane_status & ~irqm[id].lane_enable) != 0) gfl_tb_cover_irq::get().cg_irq_masked.sample(1);
    gfl_tb_cover_irq::sample_status(status, lane_status);
    $display("INFO %s IRQ_STATUS 0x%02h LANE_IRQ_STATUS 0x%06h irq %b at %0d", end_name(id), status, lane_status,
             req.setup_irq, req.setup_cycle);
  endtask

  task expect_irq_state(int id, bit [7:0] expected, bit [7:0] mask, bit [23:0] lane_expected, bit [23:0] lane_mask,
                        string what);
    bit [7:0] status;
    bit [23:0] lane_status;
    read_irq(id, status, lane_status);
    if ((status & mask) != (expected & mask)) begin
      env.error($sformatf("%s: IRQ_STATUS 0x%02h %s, expected 0x%02h under mask 0x%02h", end_name(id), status, what,
                          expected, mask));
    end
    if ((lane_status & lane_mask) != (lane_expected & lane_mask)) begin
      env.error($sformatf("%s: LANE_IRQ_STATUS 0x%06h %s, expected 0x%06h under mask 0x%06h", end_name(id),
                          lane_status, what, lane_expected, lane_mask));
    end
  endtask

  function bit counted(int counter);
    for (int cause = GFL_IRQ_PROTOCOL; cause <= GFL_IRQ_CRC_ERR; cause++) begin
      if (gfl_tb_irq_model::counts_for(cause, counter)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The counted causes and the counters behind them, cleared together with
  // nothing in flight
  task clear_causes(int id);
    clear_irq_all(id);
    for (int c = 0; c < GFL_TB_LINK_COUNTERS; c++) if (counted(c)) env.write(id, env.link_counter_addr(c), 0);
    for (int l = 0; l < 8; l++) env.write(id, env.lane_counter_addr(l, 1), 0);
  endtask

  // With nothing in flight since clear_causes, a counted cause is set
  // exactly when one of its counters moved
  task check_causes(int id, string what, output bit [7:0] status);
    bit [23:0] lane_status;
    bit [31:0] value;
    bit moved[8];
    read_irq(id, status, lane_status);
    for (int c = 0; c < GFL_TB_LINK_COUNTERS; c++) begin
      if (!counted(c)) continue;
      env.read(id, env.link_counter_addr(c), value);
      for (int cause = GFL_IRQ_PROTOCOL; cause <= GFL_IRQ_CRC_ERR; cause++) begin
        if (gfl_tb_irq_model::counts_for(cause, c) && value != 0) moved[cause] = 1'b1;
      end
    end
    for (int l = 0; l < 8; l++) begin
      env.read(id, env.lane_counter_addr(l, 1), value);
      if (value != 0) moved[GFL_IRQ_UNCORR] = 1'b1;
    end
    for (int cause = GFL_IRQ_PROTOCOL; cause <= GFL_IRQ_UNCORR; cause++) begin
      if (status[cause] != moved[cause]) begin
        env.error($sformatf("%s: IRQ_STATUS %s bit is %0d %s, and its counters %s", end_name(id),
                            gfl_tb_irq_model::cause_name(cause), status[cause], what,
                            moved[cause] ? "moved" : "did not move"));
      end
    end
  endtask

  task expect_cause(int id, int cause, string what);
    bit [7:0] status;
    check_causes(id, what, status);
    if (!status[cause]) begin
      env.error($sformatf("%s: %s not raised %s", end_name(id), gfl_tb_irq_model::cause_name(cause), what));
    end
  endtask

  // irq of both ends in every cycle, taken on the falling edge
  task start_irq_monitor();
    monitoring = 1'b1;
    fork
      while (monitoring) begin
        @(negedge env.vif[0].clk);
        irq_seen[0][env.cycle+1] = env.vif[0].irq === 1'b1;
        irq_seen[1][env.cycle+1] = env.vif[1].irq === 1'b1;
      end
    join_none
  endtask

  // Pulses of irq, and how many began in the cycle right after a W1C write
  // took effect, which only an event meeting that write can cause
  function void count_pulses(int id, longint from_cycle, longint write_done[$], output int pulses, output int meets);
    bit done_at[longint];
    bit last = 1'b0;
    pulses = 0;
    meets = 0;
    foreach (write_done[i]) done_at[write_done[i]] = 1'b1;
    foreach (irq_seen[id][c]) begin
      if (c < from_cycle) continue;
      if (irq_seen[id][c] && !last) begin
        pulses++;
        if (done_at.exists(c - 1)) meets++;
      end
      last = irq_seen[id][c];
    end
  endfunction

  // First cycle from from_cycle on with irq at level, -1 when none
  function longint irq_edge(int id, longint from_cycle, bit level);
    longint found = -1;
    foreach (irq_seen[id][c]) begin
      if (c >= from_cycle && irq_seen[id][c] == level && (found < 0 || c < found)) found = c;
    end
    return found;
  endfunction

  // Cycles in [from_cycle, to_cycle] with irq low
  function int irq_low_cycles(int id, longint from_cycle, longint to_cycle);
    int count = 0;
    for (longint c = from_cycle; c <= to_cycle; c++) begin
      if (!irq_seen[id].exists(c)) begin
        env.error($sformatf("%s: irq not monitored in cycle %0d", end_name(id), c));
        return to_cycle - from_cycle + 1;
      end
      if (!irq_seen[id][c]) count++;
    end
    return count;
  endfunction

  // Reads of the interrupt registers, the first set up in the first cycle
  // after rst_n
  task first_reads_after_rst_n(int id);
    gfl_apb_req reqs[4];
    bit [11:0] addrs[4] = '{GFL_REG_IRQ_STATUS, GFL_REG_LANE_IRQ_STATUS, GFL_REG_IRQ_ENABLE, GFL_REG_LANE_IRQ_ENABLE};
    bit [31:0] resets[4] = '{0, 0, 0, GFL_RST_LANE_IRQ_ENABLE};
    foreach (reqs[i]) begin
      reqs[i] = env.apb[id].post(1'b0, addrs[i], 0, i == 0 ? 64'h7fff_ffff_ffff_ffff : 0);
      reqs[i].at_release = i == 0;
    end
    env.assert_reset(id, 20);
    env.apb[id].wait_done(reqs[3]);
    if (reqs[0].setup_cycle != env.reset_release[id] + 2 || reqs[0].done_cycle != reqs[0].setup_cycle + 1) begin
      env.error($sformatf("%s: read after rst_n set up at %0d and done at %0d, first edge with rst_n high %0d",
                          end_name(id), reqs[0].setup_cycle, reqs[0].done_cycle, env.reset_release[id]));
    end else begin
      gfl_tb_cover_irq::get().cg_reset_first_access.sample(0);
    end
    foreach (reqs[i]) begin
      if (reqs[i].slverr || reqs[i].rdata != resets[i]) begin
        env.error($sformatf("%s: register 0x%03h read 0x%08h after rst_n, reset value 0x%08h", end_name(id), addrs[i],
                            reqs[i].rdata, resets[i]));
      end
    end
    if (reqs[0].setup_irq !== 1'b0) begin
      env.error($sformatf("%s: irq %b in the first cycle after rst_n", end_name(id), reqs[0].setup_irq));
    end
    irqm[id].enable = 8'h00;
    irqm[id].lane_enable = GFL_RST_LANE_IRQ_ENABLE;
  endtask

  // A write of LANE_RST or LINK_CTRL followed in the next cycle by a read
  // of LANE_IRQ_STATUS, which must complete without a wait state
  task write_then_read(int id, bit [11:0] addr, bit [31:0] data, int action, int arg, int kind,
                       output bit [31:0] lane_status);
    gfl_apb_req write_req = env.apb[id].post(1'b1, addr, data, 0, action, arg);
    gfl_apb_req read_req = env.apb[id].post(1'b0, GFL_REG_LANE_IRQ_STATUS, 0);
    env.apb[id].wait_done(read_req);
    lane_status = read_req.rdata;
    if (read_req.setup_cycle != write_req.done_cycle + 1 || read_req.done_cycle != read_req.setup_cycle + 1 ||
        read_req.slverr) begin
      env.error($sformatf("%s: read after the write of 0x%03h set up at %0d and done at %0d with pslverr %0d, the write done at %0d",
                          end_name(id), addr, read_req.setup_cycle, read_req.done_cycle, read_req.slverr,
                          write_req.done_cycle));
    end else begin
      gfl_tb_cover_irq::get().cg_reset_first_access.sample(kind);
    end
  endtask

  function bit [23:0] lane_bits(bit [7:0] gained, bit [7:0] lost, bit [7:0] health);
    return {health, lost, gained};
  endfunction

  // TESTS
  // Link up and down, and lock gained, lock lost and health changed on
  // every lane, with the enables, W1C, bit 2 and the first access after
  // each reset
  task test_irq_link_lane();
    bit [7:0] status;
    bit [31:0] value;
    bit [7:0] lost_before[2];
    int errors_before;
    env.watchdog_limit = 300000;
    env.health_window = 16;
    health_corr = 32;
    health_clean = 2;

    // RST_N
    fork
      first_reads_after_rst_n(0);
      first_reads_after_rst_n(1);
    join
    program_health();
    set_enable(0, 8'hff);
    env.bring_up();
    env.clocks(500);

    // BRING-UP: every lane gained lock and became healthy
    for (int id = 0; id < 2; id++) begin
      for (int l = 0; l < 8; l++) begin
        env.read(id, env.lane_counter_addr(l, 2), value);
        lost_before[id][l] = value != 0;
      end
      expect_irq_state(id, (1 << GFL_IRQ_LINK_UP) | (1 << GFL_IRQ_LANE), 8'hff,
                       lane_bits(8'hff, lost_before[id], 8'hff), 24'hff_ffff, "after bring-up");
      check_causes(id, "after bring-up", status);
    end
    if (env.vif[0].irq !== 1'b1 || env.vif[1].irq !== 1'b0) begin
      env.error($sformatf("irq %b at A (every cause enabled) and %b at B (none) after bring-up", env.vif[0].irq,
                          env.vif[1].irq));
    end

    // W1C: bit 2 stays while enabled lane bits are set and clears by itself
    env.write(0, GFL_REG_IRQ_STATUS, 32'hff);
    expect_irq_state(0, 1 << GFL_IRQ_LANE, 8'hff, lane_bits(8'hff, lost_before[0], 8'hff), 24'hff_ffff,
                     "after a W1C of every cause");
    env.write(0, GFL_REG_LANE_IRQ_STATUS, 32'h00_ffff);
    expect_irq_state(0, 1 << GFL_IRQ_LANE, 8'hff, lane_bits(8'h00, 8'h00, 8'hff), 24'hff_ffff,
                     "after a W1C of the lock bits");
    env.write(0, GFL_REG_LANE_IRQ_STATUS, 32'hff_0000);
    expect_irq_state(0, 0, 8'hff, 0, 24'hff_ffff, "after a W1C of the health bits");
    clear_irq_all(1);

    // LANE_IRQ_ENABLE MASKING
    // B's lane 5 goes through a lane soft reset, and B's LANE_IRQ_STATUS is
    // read in the first cycle after its release. A decodes the codeword the
    // reset cut, which may be uncorrectable or fail its CRC, so A's causes 6
    // and 7 are checked against the counters.
    clear_causes(0);
    set_lane_enable(0, 0);
    env.write(1, GFL_REG_LANE_RST, 32'h20);
    env.clocks(60);
    write_then_read(1, GFL_REG_LANE_RST, 0, GFL_APB_ACT_NONE, 0, 2, value);
    if (value != lane_bits(8'h00, 8'h20, 8'h20)) begin
      env.error($sformatf("B: LANE_IRQ_STATUS 0x%06h in the first cycle after a lane soft reset of lane 5", value));
    end
    wait_field(0, GFL_REG_LANE_LOCK, 32'h20, 32'h00, 5000, "A: lane 5 unlocked");
    expect_irq_state(0, 0, 8'h3f, lane_bits(8'h00, 8'h20, 8'h20), 24'hff_ffff, "with every lane bit disabled");
    wait_field(0, GFL_REG_LANE_LOCK, 32'h20, 32'h20, 40000, "A: lane 5 locked again");
    wait_field(0, GFL_REG_LOCAL_LANES, 32'h20, 32'h20, 20000, "A: lane 5 healthy again");
    expect_irq_state(0, 0, 8'h3f, lane_bits(8'h20, 8'h20, 8'h20), 24'hff_ffff, "after lane 5 came back");
    check_causes(0, "after lane 5 came back", status);
    set_lane_enable(0, 24'd1 << (GFL_LANE_IRQ_LOCK_LOST_LSB + 5));
    expect_irq_state(0, 1 << GFL_IRQ_LANE, 8'h3f, lane_bits(8'h20, 8'h20, 8'h20), 24'hff_ffff,
                     "with the lost-lock bit of lane 5 enabled");
    set_lane_enable(0, 24'hff_ffff);
    wait_field(1, GFL_REG_LOCAL_LANES, 32'h20, 32'h20, 40000, "B: lane 5 healthy again");
    expect_irq_state(1, 1 << GFL_IRQ_LANE, 8'hff, lane_bits(8'h20, 8'h20, 8'h20), 24'hff_ffff,
                     "after its own lane soft reset");

    // EVERY LANE: lane soft resets of B in two groups
    errors_before = env.error_count;
    for (int group = 0; group < 2; group++) begin
      bit [7:0] lanes = group == 0 ? 8'h55 : 8'haa;
      fork
        clear_causes(0);
        clear_causes(1);
      join
      env.write(1, GFL_REG_LANE_RST, lanes);
      env.clocks(60);
      write_then_read(1, GFL_REG_LANE_RST, 0, GFL_APB_ACT_NONE, 0, 2, value);
      // A's lanes unlock only at the next codeword count, so the relock is
      // awaited after the unlock
      wait_field(0, GFL_REG_LANE_LOCK, {24'd0, lanes}, 32'h00, 5000, "A: reset lanes unlocked");
      wait_field(0, GFL_REG_LANE_LOCK, 32'hff, 32'hff, 60000, "A: every lane locked again");
      wait_field(0, GFL_REG_LOCAL_LANES, 32'hff, 32'hff, 20000, "A: every lane healthy again");
      wait_field(1, GFL_REG_LOCAL_LANES, 32'hff, 32'hff, 60000, "B: every lane healthy again");
      for (int id = 0; id < 2; id++) begin
        expect_irq_state(id, 1 << GFL_IRQ_LANE, 8'h3f, lane_bits(lanes, lanes, lanes), 24'hff_ffff,
                         $sformatf("after lane soft resets of B's lanes 0x%02h", lanes));
        check_causes(id, $sformatf("after lane soft resets of B's lanes 0x%02h", lanes), status);
      end
    end
    if (env.error_count == errors_before) gfl_tb_cover_irq::get().cg_health_change.sample(2);

    // HEALTH ON EVERY LANE BY CORRECTED SYMBOLS
    clear_irq_both();
    for (int l = 0; l < 8; l++) begin
      env.lanes[0][l].every_cw_corr = 1'b1;
      env.lanes[0][l].inject = 1'b1;
    end
    wait_field(1, GFL_REG_LOCAL_LANES, 32'hff, 32'h00, 20000, "B: every lane unhealthy");
    expect_irq_state(1, 1 << GFL_IRQ_LANE, 8'hff, lane_bits(8'h00, 8'h00, 8'hff), 24'hff_ffff,
                     "with every lane past HEALTH_CORR");
    env.write(1, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
    for (int l = 0; l < 8; l++) env.lanes[0][l].inject = 1'b0;
    wait_field(1, GFL_REG_LOCAL_LANES, 32'hff, 32'hff, 20000, "B: every lane healthy again");
    expect_irq_state(1, 1 << GFL_IRQ_LANE, 8'hff, lane_bits(8'h00, 8'h00, 8'hff), 24'hff_ffff,
                     "after HEALTH_CLEAN clean windows");
    for (int l = 0; l < 8; l++) env.lanes[0][l].every_cw_corr = 1'b0;

    // LINK DOWN AND UP, read in the first cycle after a link soft reset
    clear_irq_both();
    reset_event();
    env.write(0, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    env.clocks(100);
    write_then_read(0, GFL_REG_LINK_CTRL, 0, GFL_APB_ACT_SOFT_RESET, 0, 1, value);
    if (value != 0) env.error($sformatf("A: LANE_IRQ_STATUS 0x%06h after a link soft reset", value));
    wait_back_up();
    env.clocks(500);
    expect_irq_state(0, (1 << GFL_IRQ_LINK_UP) | (1 << GFL_IRQ_LINK_DOWN), 8'hff, 0, 24'hff_ffff,
                     "after a link soft reset");
    expect_irq_state(1, (1 << GFL_IRQ_LINK_UP) | (1 << GFL_IRQ_LINK_DOWN), 8'hff, 0, 24'hff_ffff,
                     "after the peer's link soft reset");

    // IRQ FOLLOWS THE ENABLE
    set_enable(0, 1 << GFL_IRQ_LINK_DOWN);
    expect_irq_state(0, (1 << GFL_IRQ_LINK_UP) | (1 << GFL_IRQ_LINK_DOWN), 8'hff, 0, 24'hff_ffff,
                     "with link-down enabled");
    env.write(0, GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_LINK_DOWN);
    expect_irq_state(0, 1 << GFL_IRQ_LINK_UP, 8'hff, 0, 24'hff_ffff, "after link-down was cleared");
    set_enable(0, 0);
    expect_irq_state(0, 1 << GFL_IRQ_LINK_UP, 8'hff, 0, 24'hff_ffff, "with every cause disabled");

    start_traffic(500, 500);
    finish_traffic(1'b0, 60000);
  endtask

  // Each counted cause raised by its traffic condition, every cause enabled
  // at both ends
  task test_irq_errors();
    gfl_hook_irq hook = new(env, 0);
    bit [7:0] status;
    longint base;
    longint held_e;
    longint first_loss;
    env.watchdog_limit = 400000;
    env.ack_timeout = 3000;
    set_delay(80);
    env.hook = hook;
    env.bring_up();
    set_enable(0, 8'hff);
    set_enable(1, 8'hff);
    env.clocks(300);

    // PROTOCOL: a well-formed replay 1536 numbers ahead of E
    clear_causes(0);
    clear_causes(1);
    base = env.source[0].next_index;
    hook.seq_targets.push_back(base + 60);
    start_traffic(200, 0);
    env.wait_delivered(40000);
    env.clocks(2000);
    if (hook.seq_hits != 1) env.error("the flit with a window error was not sent");
    expect_cause(1, GFL_IRQ_PROTOCOL, "after a window error");
    check_causes(0, "at the sender of the window error", status);

    // PROTOCOL: an ack past B's N-1 on a DATA flit to B, with B idle
    clear_causes(1);
    base = env.source[0].next_index;
    hook.bad_ack = 12'(env.model[1].highest_accepted + 1 + 100);
    hook.ack_targets.push_back(base + 60);
    start_traffic(200, 0);
    env.wait_delivered(40000);
    env.clocks(2000);
    if (hook.ack_hits != 1) env.error("the flit with an ack past N-1 was not sent");
    expect_cause(1, GFL_IRQ_PROTOCOL, "after an ack past N-1");

    // CRC_ERR
    clear_causes(1);
    base = env.source[0].next_index;
    hook.crc_targets.push_back(base + 60);
    start_traffic(200, 0);
    env.wait_delivered(40000);
    env.clocks(2000);
    if (hook.crc_hits != 1) env.error("the flit with a bad CRC was not sent");
    expect_cause(1, GFL_IRQ_CRC_ERR, "after a CRC error");

    // UNCORR
    clear_causes(1);
    hook.data_quota[3] = 1;
    start_traffic(200, 0);
    env.wait_delivered(40000);
    env.clocks(2000);
    expect_cause(1, GFL_IRQ_UNCORR, "after an uncorrectable codeword");

    // ACK_TIMEOUT: a lost flit whose NAKs are all lost
    clear_causes(0);
    clear_causes(1);
    base = env.source[0].next_index;
    hook.targets.push_back(base + 30);
    hook.every_nak = 1'b1;
    start_traffic(100, 0);
    env.wait_delivered(60000);
    hook.every_nak = 1'b0;
    env.clocks(2000);
    expect_cause(0, GFL_IRQ_ACK_TIMEOUT, "after an ack timeout");

    // NAK_DROP: NAKs repeated every few cycles while B's client is stalled
    clear_causes(0);
    clear_causes(1);
    fork
      begin
        env.write(0, GFL_REG_NAK_PERIOD, 4);
        env.write(0, GFL_REG_HOLDOFF_PERIOD, 1);
      end
      begin
        env.write(1, GFL_REG_NAK_PERIOD, 4);
        env.write(1, GFL_REG_HOLDOFF_PERIOD, 1);
      end
    join
    full_load();
    base = env.board[0].delivered;
    start_traffic(5000, 0);
    wait_delivered_past(0, base + 1200, 20000);
    stall_far_client(held_e);
    first_loss = env.model[0].highest_accepted + 40;
    for (int k = 0; k < 8; k++) begin
      hook.targets.push_back(first_loss + 9 * k);
      hook.targets.push_back(first_loss + 560 + 9 * k);
    end
    env.clocks(1400);
    env.sink[1].hold_low = 1'b0;
    env.wait_delivered(100000);
    fork
      begin
        env.write(0, GFL_REG_NAK_PERIOD, env.nak_period);
        env.write(0, GFL_REG_HOLDOFF_PERIOD, env.holdoff_period);
      end
      begin
        env.write(1, GFL_REG_NAK_PERIOD, env.nak_period);
        env.write(1, GFL_REG_HOLDOFF_PERIOD, env.holdoff_period);
      end
    join
    env.clocks(3000);
    expect_cause(0, GFL_IRQ_NAK_DROP, "after NAKs met a full record queue");

    // IRQ FOLLOWS THE ENABLE
    check_causes(0, "before the enable changes", status);
    set_enable(0, 0);
    expect_irq_state(0, status, 8'hff, 0, 0, "with every cause disabled");
    set_enable(0, 1 << GFL_IRQ_NAK_DROP);
    expect_irq_state(0, status, 8'hff, 0, 0, "with NAK_DROP enabled");
    env.write(0, GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_NAK_DROP);
    status[GFL_IRQ_NAK_DROP] = 1'b0;
    expect_irq_state(0, status, 8'hff, 0, 0, "after NAK_DROP was cleared");
    if (hook.targets.size() != 0) env.error($sformatf("%0d chosen flits never sent", hook.targets.size()));
    finish_traffic(1'b0, 60000);
  endtask

  // A W1C write meeting the event that sets the same bit. Writes go back to
  // back, one every two cycles, and with one cause enabled irq shows the
  // bit in every cycle, so each event must give one pulse of irq. A pulse
  // that starts in the cycle right after a write took effect is a meet, and
  // a meet lost to the write would leave its event without a pulse.
  task test_irq_w1c_meet();
    gfl_hook_irq hook = new(env, 0);
    gfl_apb_req last;
    longint write_done[$];
    longint from_cycle;
    int pulses;
    int meets;
    bit [31:0] value;
    bit [31:0] losses_before;
    bit storming;
    int rounds = 6;
    env.watchdog_limit = 200000;
    set_delay(80);
    env.hook = hook;
    env.bring_up();
    clear_irq_both();
    start_irq_monitor();

    // IRQ_STATUS: sixteen CRC errors at B, about 90 cycles apart
    set_enable(1, 1 << GFL_IRQ_CRC_ERR);
    env.write(1, GFL_REG_CNT_CRC_ERR, 0);
    full_load();
    for (int k = 0; k < 16; k++) hook.crc_targets.push_back(env.source[0].next_index + 300 + 100 * k);
    from_cycle = env.cycle + 1;
    storming = 1'b1;
    fork
      while (storming) begin
        last = env.apb[1].post(1'b1, GFL_REG_IRQ_STATUS, 1 << GFL_IRQ_CRC_ERR);
        env.apb[1].wait_done(last);
        write_done.push_back(last.done_cycle);
      end
    join_none
    start_traffic(2200, 0);
    env.wait_delivered(40000);
    storming = 1'b0;
    env.clocks(10);
    count_pulses(1, from_cycle, write_done, pulses, meets);
    env.read(1, GFL_REG_CNT_CRC_ERR, value);
    $display("INFO B: %0d CRC errors, %0d irq pulses under back-to-back W1C writes, %0d meets", value, pulses, meets);
    if (value != hook.crc_hits || hook.crc_hits != 16) begin
      env.error($sformatf("%0d CRC errors counted, %0d of 16 sent", value, hook.crc_hits));
    end
    if (pulses != value) env.error($sformatf("B: %0d irq pulses for %0d CRC errors", pulses, value));
    if (meets == 0) env.error("no W1C write met a CRC error, the case is not reached");
    else gfl_tb_cover_irq::get().cg_irq_meet.sample(0);

    // LANE_IRQ_STATUS: A's RX lane 4 loses and regains lock while B's lane
    // 4 goes through short lane soft resets
    set_enable(1, 0);
    set_lane_enable(0, (24'd1 << 4) | (24'd1 << (GFL_LANE_IRQ_LOCK_LOST_LSB + 4)));
    set_enable(0, 1 << GFL_IRQ_LANE);
    clear_irq_all(0);
    env.read(0, env.lane_counter_addr(4, 2), losses_before);
    write_done.delete();
    from_cycle = env.cycle + 1;
    storming = 1'b1;
    fork
      while (storming) begin
        last = env.apb[0].post(1'b1, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
        env.apb[0].wait_done(last);
        write_done.push_back(last.done_cycle);
      end
    join_none
    for (int r = 0; r < rounds; r++) begin
      env.write(1, GFL_REG_LANE_RST, 32'h10);
      env.clocks(60);
      env.write(1, GFL_REG_LANE_RST, 32'h00);
      env.clocks(3000 + rng.range(0, 40));
    end
    storming = 1'b0;
    env.clocks(10);
    monitoring = 1'b0;
    count_pulses(0, from_cycle, write_done, pulses, meets);
    env.read(0, env.lane_counter_addr(4, 2), value);
    value -= losses_before;
    $display("INFO A: lane 4 lost lock %0d times, %0d irq pulses under back-to-back W1C writes, %0d meets", value,
             pulses, meets);
    env.apb[0].expect_value(GFL_REG_LANE_LOCK, 32'h10, 32'h10, "A: lane 4 locked at the end");
    if (value != rounds) env.error($sformatf("A: lane 4 lost lock %0d times in %0d rounds", value, rounds));
    if (pulses != 2 * value) begin
      env.error($sformatf("A: %0d irq pulses for %0d losses and gains of lock", pulses, 2 * value));
    end
    if (meets == 0) env.error("no W1C write met a lane event, the case is not reached");
    else gfl_tb_cover_irq::get().cg_irq_meet.sample(1);
    set_lane_enable(0, 24'hff_ffff);
    finish_traffic(1'b0, 60000);
  endtask
  // LOST LOCK UNDER TRAFFIC
  // B's RX lane 3 loses lock by LOSS_BAD missing markers or by LOSS_UNCORR
  // uncorrectable codewords in a row while traffic runs both ways. A run one
  // short of the limit comes first and must leave the lane locked. B's irq
  // has the lane's lost-lock bit alone enabled, so the lock gained and
  // health bits that follow must not raise it.
  task test_lock_loss(bit by_markers);
    int lane = 3;
    gfl_lane_model tx_lane = env.lanes[0][lane];
    bit [23:0] lost_bit = 24'd1 << (GFL_LANE_IRQ_LOCK_LOST_LSB + lane);
    bit [23:0] gained_bit = 24'd1 << (GFL_LANE_IRQ_LOCK_GAINED_LSB + lane);
    bit [23:0] health_bit = 24'd1 << (GFL_LANE_IRQ_HEALTH_LSB + lane);
    bit [7:0] causes;
    string rule = by_markers ? "LOSS_BAD" : "LOSS_UNCORR";
    int limit;
    longint from_cycle;
    longint event_rx;
    longint rise;
    longint cleared;
    longint deadline;
    bit [31:0] value;
    bit [31:0] tx_data[2];
    int low;
    env.watchdog_limit = 250000;
    env.loss_bad = 4;
    env.loss_uncorr = 5;
    env.health_window = 32;
    env.health_uncorr = 255;
    limit = by_markers ? env.loss_bad : env.loss_uncorr;
    causes = by_markers ? 8'h00 : 8'h01 << GFL_IRQ_UNCORR;
    env.bring_up();
    env.clear_counters();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    env.clocks(1000);
    set_lane_enable(1, lost_bit);
    set_enable(1, 1 << GFL_IRQ_LANE);
    clear_irq_all(1);
    start_irq_monitor();
    env.clocks(2);
    expect_irq_state(1, 0, 8'hff, 0, 24'hff_ffff, "before the lane events");

    // ONE SHORT OF THE LIMIT
    from_cycle = env.cycle;
    if (by_markers) tx_lane.markers_to_spoil = limit - 1;
    else tx_lane.uncorr_run = limit - 1;
    deadline = env.cycle + 20000;
    while ((tx_lane.markers_to_spoil > 0 || tx_lane.uncorr_run > 0) && env.cycle < deadline) env.clocks(10);
    event_rx = by_markers ? tx_lane.spoiled_marker_rx : tx_lane.uncorr_run_rx;
    while ((event_rx < from_cycle) && env.cycle < deadline) begin
      env.clocks(10);
      event_rx = by_markers ? tx_lane.spoiled_marker_rx : tx_lane.uncorr_run_rx;
    end
    if (event_rx < from_cycle) env.error($sformatf("%0d of the lane model's events did not reach B", limit - 1));
    env.clocks(34 * env.marker_ivl + 200);
    $display("INFO %s: %0d events on B's lane %0d, the last at %0d", rule, limit - 1, lane, event_rx);
    rise = irq_edge(1, from_cycle, 1'b1);
    if (rise >= 0) env.error($sformatf("B: irq rose at %0d after %0d events, one short of %s", rise, limit - 1, rule));
    expect_irq_state(1, causes, 8'hff, 0, 24'hff_ffff, $sformatf("after a run one short of %s", rule));
    env.apb[1].expect_value(GFL_REG_LANE_LOCK, 32'hff, 32'hff, "every lane locked after a run one short");

    // AT THE LIMIT
    tx_lane.maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    env.read(0, lane_tx_data_addr(lane), tx_data[0]);
    from_cycle = env.cycle;
    if (by_markers) tx_lane.markers_to_spoil = limit;
    else tx_lane.uncorr_run = limit;
    deadline = env.cycle + 20000;
    event_rx = -1;
    while (event_rx < from_cycle && env.cycle < deadline) begin
      env.clocks(2);
      if (tx_lane.markers_to_spoil == 0 && tx_lane.uncorr_run == 0) begin
        event_rx = by_markers ? tx_lane.spoiled_marker_rx : tx_lane.uncorr_run_rx;
      end
    end
    wait_field(1, GFL_REG_LANE_LOCK, 32'd1 << lane, 32'h0, 2000, $sformatf("B: lane %0d unlocked by %s", lane, rule));
    rise = irq_edge(1, from_cycle, 1'b1);
    $display("INFO %s: the last of %0d events reached B at %0d, irq rose at %0d", rule, limit, event_rx, rise);
    if (rise < 0 || rise <= event_rx || rise > event_rx + (by_markers ? 64 : 400)) begin
      env.error($sformatf("B: irq rose at %0d for a loss of lock by %s, the last event reached B at %0d", rise, rule,
                          event_rx));
    end
    expect_irq_state(1, causes | 8'(1 << GFL_IRQ_LANE), 8'hff, lost_bit | health_bit, 24'hff_ffff,
                     $sformatf("after the lane lost lock by %s", rule));

    // W1C
    env.write(1, GFL_REG_LANE_IRQ_STATUS, lost_bit);
    cleared = env.cycle;
    expect_irq_state(1, causes, 8'hff, health_bit, 24'hff_ffff, "after the lost-lock bit was cleared");

    // RECOVERY
    wait_field(1, GFL_REG_LANE_LOCK, 32'd1 << lane, 32'd1 << lane, 20000, $sformatf("B: lane %0d locked again", lane));
    tx_lane.maybe_lost_until = env.cycle + 200;
    wait_field(0, GFL_REG_FAR_LANES, 32'd1 << lane, 32'd1 << lane, 5000, $sformatf("A: FAR_LANES lane %0d locked again", lane));
    env.clocks(1000);
    env.read(0, lane_tx_data_addr(lane), tx_data[1]);
    wait_field(1, GFL_REG_LOCAL_LANES, 32'd1 << lane, 32'd1 << lane, 20000, $sformatf("B: lane %0d healthy again", lane));
    wait_field(0, GFL_REG_FAR_LANES, 32'h101 << lane, 32'h101 << lane, 5000,
               $sformatf("A: FAR_LANES lane %0d locked and healthy again", lane));
    expect_irq_state(1, causes, 8'hff, gained_bit | health_bit, 24'hff_ffff, "after the lane relocked and became healthy");
    low = irq_low_cycles(1, cleared + 2, env.cycle - 2);
    if (low != env.cycle - 3 - cleared) begin
      env.error($sformatf("B: irq high in %0d cycles after the lost-lock bit was cleared, with only that bit enabled",
                          env.cycle - 3 - cleared - low));
    end
    $display("INFO LANE_TX_DATA of A's lane %0d: %0d before the loss, %0d once FAR_LANES showed it again", lane,
             tx_data[0], tx_data[1]);
    if (tx_data[0] == 0) env.error($sformatf("A's lane %0d carried no DATA before the loss", lane));

    stop_traffic();
    finish_traffic(1'b0, 100000);
    if (env.lane_tx_data[0][lane] <= tx_data[1]) begin
      env.error($sformatf("A's lane %0d carried no DATA after it was locked again (LANE_TX_DATA %0d, then %0d)", lane,
                          tx_data[1], env.lane_tx_data[0][lane]));
    end
    for (int id = 0; id < 2; id++) begin
      for (int l = 0; l < 8; l++) begin
        longint losses = id == 1 && l == lane ? 1 : 0;
        env.compare(id, $sformatf("LANE%0d_LOCK_LOSS", l), env.lane_count[id][l][2], losses, losses);
      end
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
      env.compare(id, "CNT_NOT_UP_DROP", env.link_count[id][14], 0, 0);
    end
    env.compare(1, $sformatf("LANE%0d_UNCORR", lane), env.lane_count[1][lane][1], by_markers ? 0 : 2 * limit - 1,
                by_markers ? 0 : 2 * limit - 1);
    env.compare(1, $sformatf("LANE%0d_UNCORR", lane), env.lane_count[1][lane][1], env.model[0].uncorr_cw[lane],
                env.model[0].uncorr_cw[lane]);
    env.compare(0, "CNT_ACK_TIMEOUT", env.link_count[0][6], 0, 0);
    expect_no_stale();
  endtask

  // W1C OF THE LAST ENABLED LANE BIT
  // B's lost-lock bits of lanes 4 and 5 are the only enabled lane bits.
  // Lane 4 loses lock and its bit holds irq high. Lane 5's RX beats then
  // stop, and a W1C write of lane 4's bit alone is timed to take effect one
  // cycle before, in the same cycle as, and one cycle after NOBEAT_TIMEOUT
  // sets lane 5's bit, then a write of both bits in that cycle. The delays
  // from the last valid beat to irq and from a W1C write to irq are
  // measured on lane 4 first, so the meets land on the cycle.
  task test_irq_w1c_last_bit();
    bit [23:0] bit4 = 24'd1 << (GFL_LANE_IRQ_LOCK_LOST_LSB + 4);
    bit [23:0] bit5 = 24'd1 << (GFL_LANE_IRQ_LOCK_LOST_LSB + 5);
    int offsets[4] = '{-1, 0, 1, 0};
    bit [23:0] written[4] = '{bit4, bit4, bit4, bit4 | bit5};
    gfl_apb_req req;
    longint from_cycle;
    longint set_delay_cycles;
    longint clear_delay_cycles;
    longint rise;
    longint fall;
    bit [7:0] status;
    bit [23:0] lane_status;
    env.watchdog_limit = 150000;
    env.nobeat_timeout = 256;
    env.bring_up();
    set_lane_enable(1, bit4 | bit5);
    set_enable(1, 1 << GFL_IRQ_LANE);
    clear_irq_all(1);
    start_irq_monitor();
    env.clocks(2);
    expect_irq_state(1, 0, 8'hff, 0, 24'hff_ffff, "before the lane events");

    // DELAYS
    from_cycle = env.cycle;
    silence_rx_lane(4, 1'b1);
    wait_field(1, GFL_REG_LANE_LOCK, 32'h10, 32'h00, 2000, "B: lane 4 unlocked");
    env.clocks(4);
    rise = irq_edge(1, from_cycle, 1'b1);
    set_delay_cycles = rise - env.lanes[0][4].last_valid;
    req = env.apb[1].post(1'b1, GFL_REG_LANE_IRQ_STATUS, bit4);
    env.apb[1].wait_done(req);
    env.clocks(4);
    fall = irq_edge(1, req.done_cycle - 2, 1'b0);
    clear_delay_cycles = fall - req.done_cycle;
    $display("INFO B: irq rose %0d cycles after lane 4's last valid beat, fell %0d cycles after the W1C write completed",
             set_delay_cycles, clear_delay_cycles);
    if (rise < 0 || fall < 0 || set_delay_cycles < env.nobeat_timeout) begin
      env.error($sformatf("B: irq rose at %0d and fell at %0d, lane 4's last valid beat at %0d", rise, fall,
                          env.lanes[0][4].last_valid));
    end
    silence_rx_lane(4, 1'b0);
    wait_field(1, GFL_REG_LANE_LOCK, 32'h10, 32'h10, 20000, "B: lane 4 locked again");
    clear_irq_all(1);

    // MEETS
    foreach (offsets[round]) begin
      longint last_valid;
      longint set_cycle;
      longint write_cycle;
      int low;
      int expected_low = offsets[round] < 0 ? -offsets[round] : 0;
      silence_rx_lane(4, 1'b1);
      wait_field(1, GFL_REG_LANE_LOCK, 32'h10, 32'h00, 2000, "B: lane 4 unlocked");
      silence_rx_lane(4, 1'b0);
      env.clocks(4);
      silence_rx_lane(5, 1'b1);
      env.clocks(2);
      last_valid = env.lanes[0][5].last_valid;
      set_cycle = last_valid + set_delay_cycles;
      write_cycle = set_cycle + offsets[round] - clear_delay_cycles;
      req = env.apb[1].post(1'b1, GFL_REG_LANE_IRQ_STATUS, written[round], write_cycle - 1);
      env.apb[1].wait_done(req);
      wait_field(1, GFL_REG_LANE_LOCK, 32'h20, 32'h00, 2000, "B: lane 5 unlocked");
      env.clocks(10);
      low = irq_low_cycles(1, req.done_cycle - 4, set_cycle + 6);
      $display("INFO round %0d: W1C of 0x%06h done at %0d, lane 5's bit due at %0d, irq low in %0d cycles", round,
               written[round], req.done_cycle, set_cycle, low);
      if (req.done_cycle != write_cycle) begin
        env.error($sformatf("round %0d: W1C write done at %0d, %0d wanted", round, req.done_cycle, write_cycle));
      end
      if (low != expected_low) begin
        env.error($sformatf("B: irq low in %0d cycles around a W1C of 0x%06h taking effect %0d cycles from lane 5's lost-lock event, %0d expected",
                            low, written[round], offsets[round], expected_low));
      end
      read_irq(1, status, lane_status);
      if (status[GFL_IRQ_LANE] != 1'b1 || (lane_status & (bit4 | bit5)) != bit5) begin
        env.error($sformatf("B: IRQ_STATUS 0x%02h LANE_IRQ_STATUS 0x%06h after a W1C of 0x%06h met lane 5's lost lock, bit 2 and 0x%06h expected",
                            status, lane_status, written[round], bit5));
      end
      silence_rx_lane(5, 1'b0);
      wait_field(1, GFL_REG_LANE_LOCK, 32'h30, 32'h30, 20000, "B: lanes 4 and 5 locked again");
      clear_irq_all(1);
    end
    monitoring = 1'b0;
    set_lane_enable(1, 24'hff_ffff);
    start_traffic(500, 500);
    finish_traffic(1'b0, 60000);
  endtask

  // The beats of A's TX lane to B's RX lane stop or resume
  task silence_rx_lane(int lane, bit silent);
    env.lanes[0][lane].mode = silent ? GFL_LANE_SILENT : GFL_LANE_NORMAL;
    if (silent) env.lanes[0][lane].maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    else env.lanes[0][lane].maybe_lost_until = env.cycle + 6 * (34 * env.marker_ivl + 1);
  endtask
endclass
