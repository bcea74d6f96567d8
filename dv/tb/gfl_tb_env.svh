// Hooks a test may override
class gfl_tb_hook;
  // Called when the TX side completes a codeword; true spoils it
  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    return 1'b0;
  endfunction
endclass

// LINK COUNTERS
localparam integer GFL_TB_LINK_COUNTERS = 15;

class gfl_tb_env;
  virtual gfl_tb_port_if vif[2];
  string test_name;
  int seed;
  longint cycle;
  longint watchdog_limit;
  string phase;
  string errors[$];
  int error_count;
  bit quiet;
  bit stop_on_error;  // +stop_on_error ends the run at the first error

  gfl_axis_source source[2];
  gfl_axis_sink sink[2];
  gfl_apb_master apb[2];
  gfl_lane_model lanes[2][8];
  gfl_tb_scoreboard board[2];
  gfl_tb_dir_model model[2];
  gfl_tb_share_model share[2][2];  // direction, then deficit rule or plain rotation
  gfl_tb_hook hook;

  // LINK CONFIGURATION (both ends programmed alike)
  int lane_mask;
  int data_mask[2];
  int rate[8];
  int marker_ivl;
  int window;
  int lock_good;
  int loss_bad;
  int loss_uncorr;
  int nobeat_timeout;
  int nak_period;
  int holdoff_period;
  int ack_timeout;
  int status_period;
  int init_period;
  int linkdown_timeout;
  int init_guard;
  int health_window;
  int health_uncorr;

  // RESET CONTROL
  int reset_hold[2];
  longint reset_release[2];
  bit soft_reset[2];
  longint soft_reset_since[2];
  longint data_mask_change[2];
  int data_mask_old[2];
  bit [7:0] tx_en_shadow[2];
  bit [7:0] lane_rst_shadow[2];
  int ivl_shadow[2];
  int window_shadow[2];
  longint reset_at;  // last rst_n or link soft reset of either end

  // MEASUREMENTS
  longint probe_accept;
  longint probe_ready;
  longint latency_max[5];
  longint latency_count[5];
  bit measure_latency;

  // COVERAGE
  longint cover_slot_type[2][8][5][8];  // direction, lane, slot, flit type
  longint cover_errors[2][17];  // symbol errors per codeword, 16 for uncorrectable
  longint cover_marker_straddle;  // marker across two RX beats with an invalid cycle between
  longint cover_rx_hold;

  // LOCK LOSSES A TEST CAUSES ON PURPOSE, by receiving end and RX lane
  int lock_loss_low[2][8];
  int lock_loss_high[2][8];

  // COUNTERS READ BACK
  bit [31:0] link_count[2][GFL_TB_LINK_COUNTERS];
  longint crc_err_expected[2];  // flits a test spoils so that only their CRC fails
  bit [31:0] lane_count[2][8][4];
  bit [31:0] lane_tx_data[2][8];
  longint clear_cycle[2];
  longint read_cycle[2];
  longint codeword_clear_cycle[2][8];
  longint codeword_read_cycle[2][8];

  function new(virtual gfl_tb_port_if port_a, virtual gfl_tb_port_if port_b);
    vif[0] = port_a;
    vif[1] = port_b;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_traffic_pam4x8";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stop_on_error = $test$plusargs("stop_on_error");
    watchdog_limit = 400000;
    phase = "start";
    hook = new();
    probe_accept = -1;
    probe_ready = -1;
    for (int id = 0; id < 2; id++) begin
      source[id] = new(id == 0 ? "A.s_axis" : "B.s_axis", id, vif[id], this, seed);
      sink[id] = new(id == 0 ? "A.m_axis" : "B.m_axis", id, vif[id], this, seed);
      apb[id] = new(id == 0 ? "A.apb" : "B.apb", id, vif[id], this);
      board[id] = new(id == 0 ? "A to B" : "B to A", id, this);
      model[id] = new(id == 0 ? "A to B" : "B to A", id, this);
      for (int l = 0; l < 8; l++) begin
        lanes[id][l] = new($sformatf("%s lane %0d", id == 0 ? "A to B" : "B to A", l), id, l,
                           vif[id], vif[1-id], this, seed);
        lanes[id][l].restart(GFL_RST_MARKER_IVL, 1'b1);
      end
    end
    begin
      longint trace;
      if ($value$plusargs("trace=%d", trace)) begin
        model[0].trace_index = trace;
        model[1].trace_index = trace;
      end
    end
    lane_mask = 8'hff;
    data_mask[0] = 8'hff;
    data_mask[1] = 8'hff;
    foreach (rate[l]) rate[l] = GFL_TB_PAM4;
    marker_ivl = 16;
    window = 1024;
    lock_good = 2;
    loss_bad = 3;
    loss_uncorr = 8;
    nobeat_timeout = 1024;
    nak_period = 1024;
    holdoff_period = 256;
    ack_timeout = 8192;
    status_period = 256;
    init_period = 64;
    linkdown_timeout = 65536;
    init_guard = 1024;
    health_window = 256;
    health_uncorr = 2;
    for (int id = 0; id < 2; id++) begin
      vif[id].rst_n = 1'b0;
      vif[id].s_axis_tvalid = 1'b0;
      vif[id].s_axis_tdata = '0;
      vif[id].s_axis_tuser = '0;
      vif[id].m_axis_tready = 1'b0;
      vif[id].pma_tx_strobe = '0;
      vif[id].pma_rx_data = '0;
      vif[id].pma_rx_valid = '0;
      vif[id].psel = 1'b0;
      vif[id].penable = 1'b0;
      vif[id].pwrite = 1'b0;
      vif[id].paddr = '0;
      vif[id].pwdata = '0;
      reset_hold[id] = 16;
      data_mask_change[id] = -1;
      tx_en_shadow[id] = GFL_RST_LANE_TX_EN;
      ivl_shadow[id] = GFL_RST_MARKER_IVL;
      window_shadow[id] = GFL_RST_WINDOW;
    end
  endfunction

  // ERRORS
  function void error(string message);
    error_count++;
    if (errors.size() < 1) errors.push_back($sformatf("cycle %0d: %s", cycle, message));
    if (error_count <= 30) $display("ERROR cycle %0d: %s", cycle, message);
    if (stop_on_error) begin
      $display("TEST FAILED: %s (stopped at the first error)", errors[0]);
      $finish;
    end
  endfunction

  function void report_state();
    for (int d = 0; d < 2; d++) begin
      $display("  %s: accepted %0d delivered %0d outstanding %0d lost at reset %0d", board[d].name,
               board[d].accepted, board[d].delivered, board[d].expected.size(), board[d].lost_at_reset);
    end
  endfunction

  // EDGES
  function void sample();
    cycle++;
    for (int id = 0; id < 2; id++) begin
      if (soft_reset[id] && vif[id].s_axis_tready === 1'b1) begin
        error($sformatf("%s: s_axis_tready high during link soft reset (set at %0d)", id == 0 ? "A" : "B",
                        soft_reset_since[id]));
      end
      if (soft_reset[id] && vif[id].m_axis_tvalid === 1'b1 &&
          (sink[id].offer_start < 0 || sink[id].offer_start > soft_reset_since[id])) begin
        error($sformatf("%s: m_axis beat offered during link soft reset (set at %0d)", id == 0 ? "A" : "B",
                        soft_reset_since[id]));
      end
      apb[id].sample(cycle);
      source[id].sample(cycle);
      if (id == 0) begin
        if (source[0].accepted_now) begin
          probe_accept = cycle;
          probe_ready = -1;
        end else if (probe_accept >= 0 && probe_ready < 0 && vif[0].s_axis_tready === 1'b1) begin
          probe_ready = cycle;
        end
      end
      sink[id].sample(cycle);
      for (int l = 0; l < 8; l++) lanes[id][l].capture(cycle, vif[id].pma_tx_strobe[l]);
    end
    for (int d = 0; d < 2; d++) foreach (share[d][v]) if (share[d][v] != null) share[d][v].step(cycle);
    check_progress();
    gfl_tb_cover::sample_cycle(this);
  endfunction

  // HELD LANES
  function void check_progress();
    bit quiet = !soft_reset[0] && !soft_reset[1] && reset_hold[0] == 0 && reset_hold[1] == 0;
    longint last_init = -1;
    for (int id = 0; id < 2; id++) begin
      int sent = model[id].init_cycle.size();
      if (sent > 0 && model[id].init_cycle[sent-1] > last_init) last_init = model[id].init_cycle[sent-1];
    end
    for (int d = 0; d < 2; d++) begin
      bit [7:0] data_lanes = tx_en_shadow[d] & ~lane_rst_shadow[d] & data_mask[d][7:0];
      bit settled = data_mask_change[d] < 0 || cycle > data_mask_change[d] + 200;
      longint last_reset = board[0].reset_cycle > board[1].reset_cycle ? board[0].reset_cycle : board[1].reset_cycle;
      if (reset_at > last_reset) last_reset = reset_at;
      model[d].check_progress(cycle, data_lanes, window_shadow[d], quiet && settled, last_init, last_reset);
    end
  endfunction

  function void lane_started(gfl_lane_model lane, bit from_reset);
    model[lane.dir].lane_started(lane.lane, from_reset, cycle);
  endfunction

  function void drive();
    for (int id = 0; id < 2; id++) begin
      if (reset_hold[id] > 0) begin
        vif[id].rst_n = 1'b0;
        reset_hold[id]--;
      end else begin
        if (vif[id].rst_n !== 1'b1) begin
          reset_release[id] = cycle + 1;
          // The register file leaves reset at the second rising edge after
          // the release, and a transfer may start in the cycle after that.
          foreach (apb[id].queue[i]) if (apb[id].queue[i].at_release) apb[id].queue[i].start_cycle = cycle + 3;
        end
        vif[id].rst_n = 1'b1;
      end
      apb[id].drive(cycle);
      source[id].drive(cycle);
      sink[id].drive(cycle);
      for (int l = 0; l < 8; l++) begin
        vif[id].pma_tx_strobe[l] = lanes[id][l].strobe_next();
        lanes[id][l].drive(cycle);
      end
    end
  endfunction

  // CALLBACKS
  function void flit_accepted(int dir, bit [959:0] payload, longint accept_cycle);
    board[dir].accept(payload, accept_cycle);
    model[dir].highest_accepted = longint'(payload[31:0]);
    foreach (share[dir][v]) if (share[dir][v] != null) share[dir][v].accept(longint'(payload[31:0]), accept_cycle);
  endfunction

  function void slot_request(int dir, int lane, longint request_cycle);
    foreach (share[dir][v]) if (share[dir][v] != null) share[dir][v].slot_request(lane, request_cycle);
  endfunction

  // Share predictions for the lane rates in use, by the deficit rule and by
  // plain rotation
  function void start_share_models();
    int weights[8];
    int equal[8];
    for (int l = 0; l < 8; l++) begin
      weights[l] = rate[l] == GFL_TB_NRZ ? 1 : 2;
      equal[l] = 1;
    end
    for (int d = 0; d < 2; d++) begin
      share[d][0] = new(weights);
      share[d][1] = new(equal);
    end
  endfunction

  function void flit_delivered(int dir, bit [959:0] payload, longint delivery_cycle, longint offer_start);
    longint accepted_at = board[dir].deliver(payload, delivery_cycle, offer_start);
    longint index = longint'(payload[31:0]);
    if (index == model[dir].trace_index) $display("TRACE %s: flit %0d delivered at %0d", model[dir].name, index, delivery_cycle);
    if (accepted_at >= 0 && measure_latency && model[dir].first_slot.exists(index)) begin
      int slot = model[dir].first_slot[index];
      longint latency = delivery_cycle - accepted_at;
      latency_count[slot]++;
      if (latency > latency_max[slot]) latency_max[slot] = latency;
    end
  endfunction

  function int outstanding(int dir);
    return board[dir].expected.size();
  endfunction

  function void codeword_sent(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (flits.size() > 0) model[lane.dir].lane_codeword(lane.lane, flits[0].cw_count);
    foreach (flits[k]) begin
      model[lane.dir].tx_flit(lane, flits[k], cycle);
      cover_slot_type[lane.dir][lane.lane][flits[k].slot][flits[k].ftype]++;
      gfl_tb_cover::sample_flit(this, lane.dir, lane.lane, flits[k]);
    end
  endfunction

  function void codeword_delivered(gfl_lane_model lane, gfl_lane_pending_t record, longint rx_cycle,
                                   bit dropped);
    bit maybe = rx_cycle <= lane.maybe_lost_until;
    model[lane.dir].rx_codeword(lane, record, rx_cycle, dropped, maybe);
  endfunction

  // A good flit of one direction reached the far end, which is the sender
  // of the other direction: its ack and NAK bits are for that direction.
  function void feedback_arrived(int dir, gfl_ref_flit_t flit, longint rx_cycle);
    gfl_tb_dir_model target = model[1-dir];
    target.take_ack(flit.ack, rx_cycle);
    if (flit.ftype == GFL_TYPE_NAK) target.take_nak(flit, rx_cycle);
  endfunction

  function void check_nak(int sender, int lane, gfl_ref_flit_t flit);
    gfl_tb_dir_model target = model[1-sender];
    bit [11:0] base = flit.payload[11:0];
    if (base[4:0] != 5'd0) error($sformatf("NAK from %s lane %0d with base %0d not a multiple of 32",
                                           sender == 0 ? "A" : "B", lane, base));
    if (!target.anchored) return;
    for (int i = 0; i < 512; i++) begin
      if (flit.payload[32+i]) begin
        longint index = target.unwrap(base + 12'(i));
        target.checked_nak_bits++;
        if (!target.nak_named.exists(index)) target.nak_named[index] = cycle;
        if (!target.was_lost(index)) begin
          error($sformatf("NAK from %s lane %0d names %0d, which the lanes delivered intact",
                          sender == 0 ? "A" : "B", lane, base + 12'(i)));
        end
      end
    end
  endfunction

  function bit lane_data_allowed(int dir, int lane, longint at_cycle);
    if (data_mask[dir][lane]) return 1'b1;
    return data_mask_change[dir] >= 0 && at_cycle < data_mask_change[dir] + 200 && data_mask_old[dir][lane];
  endfunction

  // Register writes that restart TX lane streams are followed here, so the
  // lane trackers know where the next marker comes.
  function void apb_done(int id, gfl_apb_req req);
    bit [7:0] changed;
    if (req.write && !req.slverr) begin
      case (req.addr & 12'hffc)
        GFL_REG_LANE_TX_EN, GFL_REG_LANE_RST: begin
          bit [7:0] running_before = tx_en_shadow[id] & ~lane_rst_shadow[id];
          bit [7:0] running_after;
          if ((req.addr & 12'hffc) == GFL_REG_LANE_TX_EN) tx_en_shadow[id] = req.wdata[7:0];
          else lane_rst_shadow[id] = req.wdata[7:0];
          running_after = tx_en_shadow[id] & ~lane_rst_shadow[id];
          changed = running_before ^ running_after;
          for (int l = 0; l < 8; l++) begin
            if (changed[l] && running_after[l]) lanes[id][l].restart(ivl_shadow[id]);
            else if (changed[l]) lanes[id][l].stop();
          end
        end
        GFL_REG_MARKER_IVL: ivl_shadow[id] = int'(req.wdata[11:0]);
        GFL_REG_WINDOW: window_shadow[id] = int'(req.wdata[10:0]);
        default: ;
      endcase
    end
    case (req.action)
      GFL_APB_ACT_SOFT_RESET: begin
        if (req.action_arg[0]) model[id].forget_status();
        reset_at = cycle;
        soft_reset[id] = req.action_arg[0];
        soft_reset_since[id] = cycle;
      end
      GFL_APB_ACT_DATA_EN: begin
        data_mask_old[id] = data_mask[id];
        data_mask[id] = req.action_arg;
        data_mask_change[id] = cycle;
      end
      default: ;
    endcase
  endfunction

  // BASIC SEQUENCES
  task clocks(int count);
    repeat (count) @(posedge vif[0].clk);
  endtask

  task write(int id, bit [11:0] addr, bit [31:0] data, int action = GFL_APB_ACT_NONE, int arg = 0);
    apb[id].write(addr, data, action, arg);
  endtask

  task read(int id, bit [11:0] addr, output bit [31:0] data);
    apb[id].read(addr, data);
  endtask

  // Asserts rst_n of one instance; the lane streams of its TX restart with
  // the reset marker interval.
  task assert_reset(int id, int hold_cycles);
    reset_hold[id] = hold_cycles;
    tx_en_shadow[id] = GFL_RST_LANE_TX_EN;
    lane_rst_shadow[id] = 8'h00;
    ivl_shadow[id] = GFL_RST_MARKER_IVL;
    window_shadow[id] = GFL_RST_WINDOW;
    reset_at = cycle;
    model[id].forget_status();
    for (int l = 0; l < 8; l++) lanes[id][l].restart(GFL_RST_MARKER_IVL, 1'b1);
    soft_reset[id] = 1'b0;
    while (reset_hold[id] > 0) @(posedge vif[0].clk);
    clocks(2);
  endtask

  task program_end(int id);
    write(id, GFL_REG_LANE_TX_EN, 0);
    write(id, GFL_REG_MARKER_IVL, marker_ivl);
    write(id, GFL_REG_LOCK_GOOD, lock_good);
    write(id, GFL_REG_LOSS_BAD, loss_bad);
    write(id, GFL_REG_LOSS_UNCORR, loss_uncorr);
    write(id, GFL_REG_NOBEAT_TIMEOUT, nobeat_timeout);
    write(id, GFL_REG_NAK_PERIOD, nak_period);
    write(id, GFL_REG_HOLDOFF_PERIOD, holdoff_period);
    write(id, GFL_REG_ACK_TIMEOUT, ack_timeout);
    write(id, GFL_REG_STATUS_PERIOD, status_period);
    write(id, GFL_REG_INIT_PERIOD, init_period);
    write(id, GFL_REG_LINKDOWN_TIMEOUT, linkdown_timeout);
    write(id, GFL_REG_INIT_GUARD, init_guard);
    write(id, GFL_REG_HEALTH_WINDOW, health_window);
    write(id, GFL_REG_HEALTH_UNCORR, health_uncorr);
    write(id, GFL_REG_WINDOW, window);
    write(id, GFL_REG_LANE_RATE, rate_mask());
    write(id, GFL_REG_LANE_DATA_EN, data_mask[id]);
    write(id, GFL_REG_LANE_TX_EN, lane_mask);
  endtask

  function int rate_mask();
    int mask = 0;
    for (int l = 0; l < 8; l++) if (rate[l] == GFL_TB_NRZ) mask |= 1 << l;
    return mask;
  endfunction

  function void set_rates();
    for (int id = 0; id < 2; id++) for (int l = 0; l < 8; l++) lanes[id][l].rate = rate[l];
  endfunction

  task program_both();
    set_rates();
    fork
      program_end(0);
      program_end(1);
    join
  endtask

  // Both ends report UP and every data lane locked at the far end
  task wait_up(int timeout, output longint up_cycle);
    longint deadline = cycle + timeout;
    bit [31:0] status[2];
    bit [31:0] far[2];
    up_cycle = -1;
    while (cycle < deadline) begin
      fork
        begin
          read(0, GFL_REG_LINK_STATUS, status[0]);
          read(0, GFL_REG_FAR_LANES, far[0]);
        end
        begin
          read(1, GFL_REG_LINK_STATUS, status[1]);
          read(1, GFL_REG_FAR_LANES, far[1]);
        end
      join
      if (status[0][1:0] == GFL_LINK_UP && status[1][1:0] == GFL_LINK_UP &&
          (far[0][7:0] & data_mask[0][7:0]) == data_mask[0][7:0] &&
          (far[1][7:0] & data_mask[1][7:0]) == data_mask[1][7:0]) begin
        up_cycle = cycle;
        return;
      end
      clocks(60);
    end
    begin
      bit [31:0] lock[2];
      read(0, GFL_REG_LANE_LOCK, lock[0]);
      read(1, GFL_REG_LANE_LOCK, lock[1]);
      error($sformatf("link not up within %0d cycles (A status 0x%08h far 0x%08h lock 0x%02h, B status 0x%08h far 0x%08h lock 0x%02h)",
                      timeout, status[0], far[0], lock[0], status[1], far[1], lock[1]));
    end
    finish();
    $finish;
  endtask

  task bring_up(int timeout = 60000);
    longint up_cycle;
    phase = "bring-up";
    while (reset_hold[0] > 0 || reset_hold[1] > 0) @(posedge vif[0].clk);
    clocks(4);
    program_both();
    wait_up(timeout, up_cycle);
    if (up_cycle >= 0) $display("INFO link up at cycle %0d", up_cycle);
  endtask

  // COUNTERS
  function bit [11:0] link_counter_addr(int index);
    return GFL_REG_CNT_TX_FLITS + 12'(index * 4);
  endfunction

  function bit [11:0] lane_counter_addr(int lane, int index);
    return GFL_REG_LANE_CNT_BASE + 12'(lane * GFL_REG_LANE_CNT_STRIDE) + 12'(index * 4);
  endfunction

  function bit [11:0] lane_tx_data_addr(int lane);
    return GFL_REG_LANE_TX_DATA_BASE + 12'(lane * GFL_REG_LANE_TX_DATA_STRIDE);
  endfunction

  task clear_counters_one(int id);
    for (int c = 0; c < GFL_TB_LINK_COUNTERS; c++) write(id, link_counter_addr(c), 0);
    for (int l = 0; l < 8; l++) begin
      for (int c = 0; c < 4; c++) write(id, lane_counter_addr(l, c), 0);
      write(id, lane_tx_data_addr(l), 0);
      codeword_clear_cycle[id][l] = cycle;
    end
    clear_cycle[id] = cycle;
  endtask

  task clear_counters();
    bit [31:0] status[2];
    fork
      clear_counters_one(0);
      clear_counters_one(1);
    join
    read(0, GFL_REG_LINK_STATUS, status[0]);
    read(1, GFL_REG_LINK_STATUS, status[1]);
    for (int d = 0; d < 2; d++) begin
      model[d].start_window(cycle);
      model[d].anchored = 1'b1;
      model[d].epoch = int'(status[d][GFL_LS_EPOCH_LSB+:2]);
      model[d].epoch_known = 1'b1;
      model[d].ack_timeout = ack_timeout;
      model[d].holdoff_period = holdoff_period;
      model[d].anchor_o(cycle);
    end
  endtask

  task read_counters_one(int id);
    read_cycle[id] = cycle;
    for (int c = 0; c < GFL_TB_LINK_COUNTERS; c++) read(id, link_counter_addr(c), link_count[id][c]);
    for (int l = 0; l < 8; l++) begin
      for (int c = 0; c < 4; c++) read(id, lane_counter_addr(l, c), lane_count[id][l][c]);
      read(id, lane_tx_data_addr(l), lane_tx_data[id][l]);
      codeword_read_cycle[id][l] = cycle;
    end
  endtask

  task read_counters();
    fork
      read_counters_one(0);
      read_counters_one(1);
    join
  endtask

  function string counter_name(int index);
    case (index)
      0: return "CNT_TX_FLITS";
      1: return "CNT_RX_FLITS";
      2: return "CNT_REPLAY_FLITS";
      3: return "CNT_NAK_DROP";
      4: return "CNT_NAK_TX";
      5: return "CNT_NAK_RX";
      6: return "CNT_ACK_TIMEOUT";
      7: return "CNT_CRC_ERR";
      8: return "CNT_STALE";
      9: return "CNT_DUP";
      10: return "CNT_SEQ_ERR";
      11: return "CNT_ACK_ERR";
      12: return "CNT_REINIT";
      13: return "CNT_LOST";
      14: return "CNT_NOT_UP_DROP";
      default: return "?";
    endcase
  endfunction

  function void compare(int id, string what, longint value, longint low, longint high);
    string kind = low == high ? "exact" : "bound";
    string verdict = value >= low && value <= high ? "ok" : "MISMATCH";
    $display("COUNTER %s %-22s read %0d expected [%0d, %0d] %s %s", id == 0 ? "A" : "B", what, value,
             low, high, kind, verdict);
    if (verdict != "ok") begin
      error($sformatf("%s %s read %0d, model expects [%0d, %0d]", id == 0 ? "A" : "B", what, value, low, high));
    end
  endfunction

  // Compares every counter with the model. strict: one session, no lane
  // drops, so the model predicts exactly where the specification fixes the
  // outcome.
  function void check_counters(bit strict);
    for (int id = 0; id < 2; id++) begin
      gfl_tb_dir_model out_dir = model[id];  // what this end sent
      gfl_tb_dir_model in_dir = model[1-id];  // what this end received
      longint nak_rx;
      compare(id, "CNT_SEQ_ERR", link_count[id][10], 0, 0);
      // A TX lane cut by a reset or a disable can hand the far decoder a
      // clean all-zero codeword, whose flits fail the CRC. After rst_n with
      // an unchanged epoch, the STATUS flits of the end in INIT carry ack
      // 4095 in the session the peer still holds.
      if (!strict) continue;
      compare(id, "CNT_ACK_ERR", link_count[id][11], 0, 0);
      compare(id, "CNT_CRC_ERR", link_count[id][7], crc_err_expected[id], crc_err_expected[id]);
      // nak_rx: NAKs the far end sent to this end that arrived intact
      nak_rx = model[1-id].nak_good_rx;
      compare(id, "CNT_TX_FLITS", link_count[id][0], board[id].accepted, board[id].accepted);
      compare(id, "CNT_RX_FLITS", link_count[id][1], board[1-id].delivered, board[1-id].delivered);
      compare(id, "CNT_REPLAY_FLITS", link_count[id][2], out_dir.replay_tx, out_dir.replay_tx);
      for (int l = 0; l < 8; l++) begin
        longint placed = out_dir.data_per_lane[l] + out_dir.replay_per_lane[l];
        compare(id, $sformatf("LANE%0d_TX_DATA", l), lane_tx_data[id][l], placed, placed);
      end
      compare(id, "CNT_NAK_TX", link_count[id][4], out_dir.nak_tx, out_dir.nak_tx);
      compare(id, "CNT_NAK_RX", link_count[id][5], nak_rx, nak_rx);
      if (nak_rx == 0 && out_dir.destroyed_data == 0 && model[1-id].nak_destroyed == 0) begin
        compare(id, "CNT_ACK_TIMEOUT", link_count[id][6], 0, 0);
      end else begin
        longint timeouts = model[1-id].nak_destroyed + out_dir.destroyed_replay + 1;
        if (timeouts < out_dir.timeout_replays) timeouts = out_dir.timeout_replays;
        compare(id, "CNT_ACK_TIMEOUT", link_count[id][6], out_dir.timeout_replays, timeouts);
      end
      compare(id, "CNT_NAK_DROP", link_count[id][3], 0, out_dir.nak_drops_possible());
      compare(id, "CNT_STALE", link_count[id][8], 0, 0);
      compare(id, "CNT_DUP", link_count[id][9], in_dir.expected_dups(), in_dir.expected_dups());
      if (in_dir.expected_dups() > in_dir.dup_bound()) begin
        error($sformatf("%s: %0d duplicates, but replays explain at most %0d", in_dir.name, in_dir.expected_dups(),
                        in_dir.dup_bound()));
      end
      compare(id, "CNT_REINIT", link_count[id][12], 0, 0);
      compare(id, "CNT_LOST", link_count[id][13], in_dir.lost_lower_bound(), in_dir.destroyed_data);
      compare(id, "CNT_NOT_UP_DROP", link_count[id][14], 0, 0);
      for (int r = 0; r < 8; r++) begin
        longint cws;
        if (!lane_mask[r]) continue;
        compare(id, $sformatf("LANE%0d_CORRECTED", r), lane_count[id][r][0], in_dir.corr_symbols[r],
                in_dir.corr_symbols[r]);
        compare(id, $sformatf("LANE%0d_UNCORR", r), lane_count[id][r][1], in_dir.uncorr_cw[r], in_dir.uncorr_cw[r]);
        compare(id, $sformatf("LANE%0d_LOCK_LOSS", r), lane_count[id][r][2], lock_loss_low[id][r],
                lock_loss_high[id][r]);
        if (lock_loss_high[id][r] != 0) continue;
        cws = in_dir.codewords_between(r, codeword_clear_cycle[id][r], codeword_read_cycle[id][r]);
        compare(id, $sformatf("LANE%0d_CODEWORDS", r), lane_count[id][r][3], cws - 4, cws + 2);
      end
    end
  endfunction

  // TRAFFIC
  task wait_delivered(int timeout);
    longint deadline = cycle + timeout;
    while (cycle < deadline) begin
      if (source[0].remaining == 0 && source[1].remaining == 0 && !source[0].offering &&
          !source[1].offering && board[0].expected.size() == 0 && board[1].expected.size() == 0)
        return;
      clocks(50);
    end
    error($sformatf("traffic not delivered within %0d cycles (A to B outstanding %0d, B to A %0d)",
                    timeout, board[0].expected.size(), board[1].expected.size()));
  endtask

  function void set_injection(bit on);
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) lanes[d][l].inject = on;
  endfunction

  function void report_cover();
    for (int d = 0; d < 2; d++) begin
      for (int t = 0; t < 5; t++) begin
        int cells = 0;
        for (int l = 0; l < 8; l++) for (int slot = 0; slot < 5; slot++) if (cover_slot_type[d][l][slot][t] > 0) cells++;
        $display("COVER %s slot_type type %0d: %0d of 40 lane and slot cells", model[d].name, t, cells);
      end
      for (int e = 0; e < 17; e++) begin
        if (cover_errors[d][e] > 0) $display("COVER %s corrected_count %0s: %0d codewords", model[d].name,
                                              e == 16 ? "uncorrectable" : $sformatf("%0d", e), cover_errors[d][e]);
      end
    end
    $display("COVER marker_straddle: %0d", cover_marker_straddle);
    $display("COVER rx_hold: %0d", cover_rx_hold);
  endfunction

  function void finish();
    report_cover();
    model[0].summary();
    model[1].summary();
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < 8; l++) begin
        if (lanes[d][l].decoder.errors != 0) begin
          error($sformatf("%s: lane decoder found %0d format errors", lanes[d][l].name,
                          lanes[d][l].decoder.errors));
          lanes[d][l].decoder.report();
        end
      end
    end
    report_state();
    $display("INFO cycles %0d", cycle);
    if (error_count == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED: %s (%0d errors)", errors[0], error_count);
  endfunction
endclass
