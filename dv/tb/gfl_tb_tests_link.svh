// Logs the first transmissions of one direction and the NAK flits coming back
class gfl_hook_session_log extends gfl_tb_hook;
  int dir;
  bit sent[longint];  // first transmissions placed on a lane, by index
  longint nak_cycle[$];
  bit [1:0] nak_epoch[$];
  bit [11:0] nak_base[$];
  bit [511:0] nak_map[$];

  function new(int dir);
    this.dir = dir;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    foreach (flits[k]) begin
      if (lane.dir == dir && flits[k].ftype == GFL_TYPE_DATA && !flits[k].replay &&
          flits[k].payload[39:32] == 8'(dir + 1)) begin
        sent[longint'(flits[k].payload[31:0])] = 1'b1;
      end
      if (lane.dir != dir && flits[k].ftype == GFL_TYPE_NAK) begin
        nak_cycle.push_back(lane.env.cycle);
        nak_epoch.push_back(flits[k].epoch);
        nak_base.push_back(flits[k].payload[GFL_NAK_BASE_LSB+:GFL_SEQ_W]);
        nak_map.push_back(flits[k].payload[GFL_NAK_MAP_LSB+:GFL_NAK_MAP_W]);
      end
    end
    return 1'b0;
  endfunction
endclass

// FAR_LANES as one APB read saw it
typedef struct {
  longint cycle;  // setup cycle
  bit [15:0] value;
} gfl_far_read_t;

// Lines a rogue STATUS up with the INIT that gives B A's new epoch. Once
// armed, every codeword from A that carries an INIT of the new epoch is
// spoiled, except the first with one in slot 0 and the next such codeword
// on another lane, whose slot 0 becomes the rogue STATUS. The last beats of
// the two are pinned so that the STATUS reaches B offset cycles after the
// INIT, and every other codeword that would reach B around them is spoiled,
// so the two flits meet nothing else in the RX merge.
class gfl_hook_status_pin extends gfl_hook_rogue;
  bit pin_armed;
  bit [1:0] new_epoch;
  int offset;
  int init_lane;
  int status_lane;
  longint pin_cycle;  // cycle the beat after the INIT's codeword reaches B
  int spoiled_around;

  function new(int dir);
    super.new(dir, GFL_ROGUE_STATUS);
  endfunction

  function void arm_pin(bit [1:0] epoch, int offset);
    pin_armed = 1'b1;
    new_epoch = epoch;
    this.offset = offset;
    init_lane = -1;
    status_lane = -1;
    pin_cycle = -1;
  endfunction

  function bit new_init(gfl_ref_flit_t flit);
    return flit.ftype == GFL_TYPE_INIT && flit.epoch == new_epoch && flit.crc_ok;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    gfl_tb_env env = lane.env;
    int first = -1;
    bit carries = 1'b0;
    if (lane.dir != dir || !pin_armed) return super.want_destroy(lane, flits);
    foreach (flits[k]) begin
      if (new_init(flits[k])) carries = 1'b1;
      if (flits[k].slot == 0 && new_init(flits[k])) first = k;
    end

    // AROUND THE PAIR
    if (pin_cycle >= 0) begin
      if (env.cycle + lane.total_delay() < pin_cycle + 40) begin
        spoiled_around++;
        return 1'b1;
      end
      pin_armed = 1'b0;
      return super.want_destroy(lane, flits);
    end

    // THE INIT
    if (init_lane < 0 && first >= 0) begin
      init_lane = lane.lane;
      lane.pin_cw = lane.cur_cw_id;
      lane.pin_cycle = -1;
      return 1'b0;
    end

    // THE STATUS
    if (init_lane >= 0 && lane.lane != init_lane && first >= 0) begin
      gfl_ref_flit_t rogue = flits[first];
      gfl_rogue_record_t entry;
      rogue.ftype = GFL_TYPE_STATUS;
      rogue.epoch = status_epoch;
      rogue.payload = '0;
      rogue.payload[GFL_STATUS_LOCKED_LSB+:2*GFL_STATUS_MASK_W] = status_masks;
      rogue.payload[GFL_STATUS_NUM_LSB+:GFL_STATUS_NUM_W] = 16'(status_number);
      if (!gfl_rogue_lane::replace(lane, 0, gfl_rogue_lane::flit_of(rogue))) return 1'b0;
      flits[first].crc_ok = 1'b0;
      status_lane = lane.lane;
      // Hold both last beats long enough for a spoiled codeword ahead of
      // them to leave its decoder, which would otherwise delay one of them
      pin_cycle = env.cycle + lane.total_delay() + 150;
      env.lanes[dir][init_lane].pin_cycle = pin_cycle;
      lane.pin_cw = lane.cur_cw_id;
      lane.pin_cycle = pin_cycle + offset;
      entry.kind = kind;
      entry.index = -1;
      entry.lane = lane.lane;
      entry.slot = 0;
      entry.ftype = GFL_TYPE_STATUS;
      entry.epoch = status_epoch;
      entry.number = status_number;
      entry.masks = status_masks;
      entry.tx_cycle = env.cycle;
      entry.rx_cycle = pin_cycle + offset;
      made.push_back(entry);
      $display("INFO INIT of epoch %0d on lane %0d and STATUS %0d of epoch %0d masks 0x%04h on lane %0d, pinned to reach B at %0d and %0d",
               new_epoch, init_lane, status_number, status_epoch, status_masks, status_lane, pin_cycle,
               pin_cycle + offset);
      return 1'b0;
    end
    if (carries) begin
      spoiled_around++;
      return 1'b1;
    end
    return super.want_destroy(lane, flits);
  endfunction
endclass

// Top-level tests of STATUS order and of epochs that come round
class gfl_link_tests extends gfl_rogue_far_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_status_order": test_status_order();
      "top_quick_link_resets": test_quick_link_resets();
      "top_status_forget": test_status_forget();
      "top_status_forget_in_init": test_status_forget_in_init();
      "top_link_down_timeout": test_link_down_timeout();
      "top_status_epoch_edge": test_status_epoch_edge();
      "top_status_upper_half": test_status_upper_half();
      default: found = 1'b0;
    endcase
  endtask

  // STATUS ORDER
  // B's RX loses lock on lane 2 and, 20 cycles later, on lane 4, so B sends
  // two STATUS flits close together. B's lane 6 to A runs 48 beats behind
  // the others, so the older copy on it reaches A after the newer copies on
  // the fast lanes. FAR_LANES at A is read every other cycle meanwhile.
  task test_status_order();
    int reached = 0;
    env.watchdog_limit = 200000;
    env.status_period = 20000;
    for (int d = 0; d < 2; d++) for (int l = 0; l < 8; l++) env.lanes[d][l].skew = 0;
    env.lanes[1][6].skew = 48;
    env.bring_up();
    env.clear_counters();
    // Codewords cut by the lane resets are not seen by the lane decoder
    unanchor();
    start_traffic(4000, 4000);
    env.clocks(1000);
    for (int round = 0; round < 3; round++) begin
      gfl_far_read_t reads[$];
      longint start = env.cycle + 10;
      int first_status = env.model[1].status_rx.size();
      gfl_apb_req first_req = env.apb[1].post(1'b1, GFL_REG_LANE_RST, 32'h04, start);
      gfl_apb_req second_req = env.apb[1].post(1'b1, GFL_REG_LANE_RST, 32'h14, start + 20);
      poll_far_lanes(0, start - 40, start + 400, reads);
      if (second_req.done_cycle - first_req.done_cycle != 20) begin
        env.error($sformatf("lock changes %0d cycles apart, 20 wanted", second_req.done_cycle - first_req.done_cycle));
      end
      reached += check_status_round(round, first_status, reads);
      env.write(1, GFL_REG_LANE_RST, 0);
      wait_field(0, GFL_REG_FAR_LANES, 32'hffff, 32'hffff, 40000, "A's FAR_LANES back to every lane locked and healthy");
      wait_field(1, GFL_REG_FAR_LANES, 32'hffff, 32'hffff, 40000, "B's FAR_LANES back to every lane locked and healthy");
      env.clocks(500);
    end
    $display("INFO an older STATUS copy reached A after a newer one in %0d of 3 rounds", reached);
    if (reached == 0) env.error("no older STATUS copy arrived after a newer one, the case was not reached");
    finish_traffic(1'b0, 150000);
    for (int id = 0; id < 2; id++) begin
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_NOT_UP_DROP", env.link_count[id][14], 0, 0);
    end
    expect_no_stale();
  endtask

  task poll_far_lanes(int id, longint from_cycle, longint to_cycle, ref gfl_far_read_t reads[$]);
    while (env.cycle < from_cycle) env.clocks(1);
    while (env.cycle < to_cycle) begin
      gfl_apb_req req = env.apb[id].post(1'b0, GFL_REG_FAR_LANES, 0);
      gfl_far_read_t entry;
      env.apb[id].wait_done(req);
      entry.cycle = req.setup_cycle;
      entry.value = req.rdata[15:0];
      reads.push_back(entry);
    end
  endtask

  // Every FAR_LANES value must be the masks of a STATUS that had reached A,
  // and the numbers behind the values read must be able to run in order.
  // Returns 1 when an older copy arrived after a newer one.
  function int check_status_round(int round, int first_status, ref gfl_far_read_t reads[$]);
    gfl_tb_status_rx_t arrivals[$];
    gfl_tb_status_rx_t candidates[$];
    int newest = -1;
    int settled = -1;
    int floor = -1;
    int late = 0;
    string order = "";
    gfl_tb_status_rx_t all[$] = env.model[1].status_rx;
    longint last_read = reads.size() > 0 ? reads[reads.size()-1].cycle : 0;

    // The STATUS in force when the round starts, then the round's arrivals
    for (int i = 0; i < first_status; i++) begin
      if (candidates.size() == 0 || all[i].number > candidates[0].number) begin
        candidates.delete();
        candidates.push_back(all[i]);
      end
    end
    for (int i = first_status; i < all.size(); i++) begin
      arrivals.push_back(all[i]);
      candidates.push_back(all[i]);
    end
    foreach (arrivals[i]) begin
      order = {order, $sformatf(" %0d:%04h@%0d/lane%0d", arrivals[i].number, arrivals[i].masks, arrivals[i].rx_cycle,
                                arrivals[i].tx_lane)};
      if (arrivals[i].number < newest) late++;
      if (arrivals[i].number > newest) newest = arrivals[i].number;
      if (arrivals[i].rx_cycle + 200 <= last_read && arrivals[i].number > settled) settled = arrivals[i].number;
    end
    $display("INFO round %0d: STATUS number:masks@arrival/lane at A:%s", round, order);
    $display("INFO round %0d: %0d FAR_LANES reads from %0d to %0d, %0d older copies after a newer one", round,
             reads.size(), reads.size() > 0 ? reads[0].cycle : -1, reads.size() > 0 ? reads[reads.size()-1].cycle : -1, late);
    if (arrivals.size() == 0) begin
      env.error($sformatf("round %0d: no STATUS reached A after the lock changes", round));
      return 0;
    end

    // The lowest number not below the last that the masks of each read allow
    foreach (reads[r]) begin
      int pick = -1;
      foreach (candidates[i]) begin
        if (candidates[i].rx_cycle > reads[r].cycle || candidates[i].masks != reads[r].value) continue;
        if (candidates[i].number >= floor && (pick < 0 || candidates[i].number < pick)) pick = candidates[i].number;
      end
      if (pick < 0) begin
        env.error($sformatf("round %0d: FAR_LANES read 0x%04h at %0d, the masks of no STATUS at or after number %0d that had reached A",
                            round, reads[r].value, reads[r].cycle, floor));
        return late > 0;
      end
      floor = pick;
    end
    // Numbers can share masks, so the last read need only match one at or
    // after the newest STATUS that had arrived 200 cycles before it
    if (reads.size() > 0 && settled >= 0) begin
      bit current = 1'b0;
      foreach (candidates[i]) begin
        if (candidates[i].number >= settled && candidates[i].rx_cycle <= last_read &&
            candidates[i].masks == reads[reads.size()-1].value) current = 1'b1;
      end
      if (!current) begin
        env.error($sformatf("round %0d: FAR_LANES read 0x%04h at %0d, not the masks of STATUS %0d, which had arrived 200 cycles before, or of a later one",
                            round, reads[reads.size()-1].value, last_read, settled));
      end
    end
    return late > 0;
  endfunction

  // QUICK LINK SOFT RESETS
  // Four link soft resets of A while B is still in its UP guard bring A's
  // epoch back to the one B holds. A sends only INIT meanwhile, so B, which
  // ignores them until its guard ends, takes no mark or ack from A and then
  // re-initializes.
  task test_quick_link_resets();
    gfl_hook_session_log log = new(0);
    bit [31:0] status[2];
    bit [1:0] epoch_a;
    bit [1:0] epoch_b;
    longint up_at;
    longint old_highest;
    longint flushed = 0;
    int false_naks = 0;
    int later_naks = 0;
    env.watchdog_limit = 300000;
    env.init_guard = 6000;
    env.hook = log;
    random_skew(16);
    full_load();
    env.bring_up(80000);
    up_at = env.cycle;
    env.clear_counters();
    env.read(0, GFL_REG_LINK_STATUS, status[0]);
    env.read(1, GFL_REG_LINK_STATUS, status[1]);
    epoch_a = status[0][GFL_LS_EPOCH_LSB+:2];
    epoch_b = status[1][GFL_LS_EPOCH_LSB+:2];
    start_traffic(64'd1 << 40, 64'd1 << 40);
    env.clocks(400);

    reset_event();
    for (int i = 0; i < 4; i++) begin
      link_soft_reset(0, 40);
      env.clocks(rng.range(60, 150));
    end
    old_highest = env.model[0].highest_accepted;
    env.read(0, GFL_REG_LINK_STATUS, status[0]);
    env.read(1, GFL_REG_LINK_STATUS, status[1]);
    $display("INFO four link soft resets of A within %0d cycles of bring-up: A LINK_STATUS 0x%03h, B 0x%03h",
             env.cycle - up_at, status[0][10:0], status[1][10:0]);
    if (status[0][GFL_LS_EPOCH_LSB+:2] != epoch_a) begin
      env.error($sformatf("A epoch %0d after four link soft resets, %0d before", status[0][5:4], epoch_a));
    end
    if (status[1][1:0] != GFL_LINK_UP || status[1][GFL_LS_PEER_VALID_BIT] != 1'b1 ||
        status[1][GFL_LS_PEER_EPOCH_LSB+:2] != epoch_a) begin
      env.error($sformatf("B LINK_STATUS 0x%03h, not UP holding A's epoch %0d, the case was not reached", status[1][10:0],
                          epoch_a));
    end

    wait_back_up(120000);
    env.clocks(3000);
    stop_traffic();
    finish_traffic(1'b0, 200000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 4, 4);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1);
    for (int id = 0; id < 2; id++) env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
    expect_link_drops(0);

    // Numbers of A's first session that never left on a lane are the only
    // ones B may find lost. Everything A placed reached B intact.
    for (longint i = 0; i <= old_highest; i++) if (!log.sent.exists(i)) flushed++;
    foreach (log.nak_cycle[n]) begin
      if (log.nak_epoch[n] != epoch_b) begin
        later_naks++;
        continue;
      end
      for (int b = 0; b < GFL_NAK_MAP_W; b++) begin
        longint index;
        if (!log.nak_map[n][b]) continue;
        index = longint'(12'(log.nak_base[n] + 12'(b)));
        if (index <= old_highest && !log.sent.exists(index)) continue;
        if (false_naks < 5) begin
          env.error($sformatf("B's NAK at %0d names %0d, which A %s", log.nak_cycle[n], index,
                              index > old_highest ? "never took from its client" : "sent intact"));
        end
        false_naks++;
      end
    end
    $display("INFO %0d of A's first %0d numbers never left a lane, B sent %0d NAK flits, %0d of them after re-initializing",
             flushed, old_highest + 1, log.nak_cycle.size(), later_naks);
    if (later_naks > 0) env.error($sformatf("B sent %0d NAK flits in a session without losses", later_naks));
    env.compare(1, "CNT_LOST", env.link_count[1][13], 0, flushed);
    env.compare(0, "CNT_LOST", env.link_count[0][13], 0, 0);
    env.compare(0, "CNT_SEQ_ERR", env.link_count[0][10], 0, 0);
  endtask
  // STATUS NUMBER FORGETTING
  // A rogue STATUS of A's own epoch, numbered 16384 past A's newest, gives
  // B a kept number far ahead of A's own STATUS and FAR_LANES masks A never
  // sends. B takes A's own STATUS again only once it has forgotten that
  // number, which FAR_LANES at B then shows.
  task test_status_forget();
    gfl_hook_rogue hook = new(0, GFL_ROGUE_STATUS);
    bit [15:0] planted = 16'h0fff;
    bit [15:0] own = 16'hffff;
    bit [31:0] status[2];
    bit [1:0] epoch;
    int number;
    longint since;
    longint idle_low;
    longint idle_high;
    env.watchdog_limit = 200000;
    env.init_guard = 3000;
    env.nobeat_timeout = 256;
    set_delay(80);
    hook.spacing = 0;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    unanchor();
    env.clocks(500);

    // OLDER NUMBERS LEAVE FAR_LANES ALONE
    plant_ahead(hook, planted, number, epoch);
    since = env.cycle;
    hold_far(planted, 1500, "while A's own STATUS arrive");
    plant_status(hook, (number + 65535) % 65536, epoch, 16'h3cff);
    hold_far(planted, 300, "after a rogue STATUS one number older");
    expect_older_status(since, number, "with no forgetting event");

    // EVERY LANE DOWN FOR LESS THAN INIT_GUARD + 1 CYCLES
    env.write(1, GFL_REG_LANE_IRQ_STATUS, 32'hff_ffff);
    silence_lanes(400, idle_low, idle_high);
    if (idle_high > env.init_guard) begin
      env.error($sformatf("B had no lane locked for up to %0d cycles, the short case needs under %0d", idle_high,
                          env.init_guard + 1));
    end
    since = env.cycle;
    hold_far(planted, 1500, "after a short loss of every lane");
    expect_older_status(since, number, "after a short loss of every lane");

    // Every lane of B lost lock at NOBEAT_TIMEOUT
    env.read(1, GFL_REG_LANE_IRQ_STATUS, status[1]);
    env.read(1, GFL_REG_IRQ_STATUS, status[0]);
    $display("INFO B's LANE_IRQ_STATUS 0x%06h and IRQ_STATUS 0x%02h after the short loss", status[1][23:0], status[0][7:0]);
    if (status[1][GFL_LANE_IRQ_LOCK_LOST_LSB+:8] != 8'hff || !status[0][GFL_IRQ_LANE]) begin
      env.error($sformatf("B's LANE_IRQ_STATUS 0x%06h and IRQ_STATUS 0x%02h after every lane lost lock by NOBEAT_TIMEOUT",
                          status[1][23:0], status[0][7:0]));
    end

    // EVERY LANE DOWN FOR LONGER
    silence_lanes(4500, idle_low, idle_high);
    if (idle_low <= env.init_guard + 1) begin
      env.error($sformatf("B had no lane locked for at least %0d cycles, the long case needs over %0d", idle_low,
                          env.init_guard + 1));
    end
    wait_far(own, 3000, "after every lane was down past INIT_GUARD + 1 cycles");

    // PEER RST_N BACK TO THE STORED EPOCH
    plant_ahead(hook, planted, number, epoch);
    env.read(1, GFL_REG_LINK_STATUS, status[1]);
    if (!status[1][GFL_LS_PEER_VALID_BIT] || status[1][GFL_LS_PEER_EPOCH_LSB+:2] != epoch || epoch != 2'd0) begin
      env.error($sformatf("B's LINK_STATUS 0x%03h with A at epoch %0d, not the epoch rst_n brings back", status[1][10:0],
                          epoch));
    end
    reset_event();
    since = env.cycle;
    env.assert_reset(0, 20);
    env.set_rates();
    env.program_end(0);
    wait_back_up(30000);
    wait_far(own, 3000, "after rst_n of A");
    env.read(0, GFL_REG_LINK_STATUS, status[0]);
    env.read(1, GFL_REG_LINK_STATUS, status[1]);
    if (status[0][GFL_LS_EPOCH_LSB+:2] != epoch || status[1][GFL_LS_PEER_EPOCH_LSB+:2] != epoch) begin
      env.error($sformatf("A's epoch %0d and B's stored peer epoch %0d after rst_n of A, %0d before",
                          status[0][GFL_LS_EPOCH_LSB+:2], status[1][GFL_LS_PEER_EPOCH_LSB+:2], epoch));
    end
    expect_restart(since, number, "after rst_n of A");

    // NEW SESSION AFTER A LINK SOFT RESET
    env.clocks(env.init_guard + 500);
    plant_ahead(hook, planted, number, epoch);
    reset_event();
    since = env.cycle;
    link_soft_reset(0, 40);
    wait_back_up(30000);
    wait_far(own, 3000, "after a link soft reset of A");
    env.read(1, GFL_REG_LINK_STATUS, status[1]);
    if (status[1][GFL_LS_PEER_EPOCH_LSB+:2] != epoch + 2'd1) begin
      env.error($sformatf("B's stored peer epoch %0d after a link soft reset of A, %0d before",
                          status[1][GFL_LS_PEER_EPOCH_LSB+:2], epoch));
    end
    expect_restart(since, number, "after a link soft reset of A");

    start_traffic(1000, 1000);
    finish_traffic(1'b0, 100000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 1, 1);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 2, 2);
    expect_no_stale();
  endtask

  // B is held in INIT while A is UP by spoiling every codeword from A that
  // carries an INIT with a valid echo. B stores A's epoch from INIT flits
  // without one and takes A's STATUS by the INIT row of the table. A link
  // soft reset of A then sets B's stored peer epoch to a new value with no
  // flush at B.
  task test_status_forget_in_init();
    gfl_hook_rogue hook = new(0, GFL_ROGUE_STATUS);
    bit [15:0] planted = 16'h0fff;
    bit [15:0] own = 16'hffff;
    bit [31:0] status[2];
    bit [1:0] epoch;
    int number;
    longint since;
    env.watchdog_limit = 200000;
    env.init_guard = 3000;
    env.init_period = 1024;
    env.health_uncorr = 255;
    set_delay(80);
    hook.spacing = 0;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    unanchor();
    env.clocks(env.init_guard + 500);

    // B IN INIT, A UP
    env.read(0, GFL_REG_LINK_STATUS, status[0]);
    epoch = status[0][GFL_LS_EPOCH_LSB+:2] + 2'd1;
    hook.spoil_echo_inits = 1'b1;
    reset_event();
    link_soft_reset(1, 10);
    wait_field(0, GFL_REG_LINK_STATUS, 32'h33, {26'd0, epoch, 2'd0, GFL_LINK_UP}, 20000,
               "A UP in a new session after B's link soft reset");
    wait_far(own, 3000, "from A's STATUS with B in INIT");
    expect_in_init(epoch, "after taking A's STATUS");

    // KEPT NUMBER AHEAD
    plant_ahead(hook, planted, number, epoch);
    since = env.cycle;
    hold_far(planted, 600, "with B in INIT and A's own older STATUS arriving");
    expect_older_status(since, number, "with B in INIT");
    expect_in_init(epoch, "after the rogue STATUS");

    // NEW PEER EPOCH WITHOUT A FLUSH
    since = env.cycle;
    link_soft_reset(0, 40);
    wait_far(own, 12000, "after A's link soft reset, with B in INIT");
    expect_in_init(epoch + 2'd1, "after A's new session began");
    expect_restart(since, number, "after A's link soft reset, with B in INIT");
    $display("INFO %0d codewords from A with an INIT echo spoiled", hook.spoiled_inits);
    if (hook.spoiled_inits == 0) env.error("no INIT with a valid echo was spoiled, the case was not reached");

    hook.spoil_echo_inits = 1'b0;
    wait_back_up(20000);
    start_traffic(1000, 1000);
    finish_traffic(1'b0, 100000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 2, 2);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1);
    expect_no_stale();
  endtask

  // STATUS AT THE EPOCH CHANGE
  // B is held in INIT holding A's epoch, with a rogue STATUS number kept.
  // A link soft reset of A then sends INIT of a new epoch, and the first of
  // them that B takes is lined up with a rogue STATUS on another lane. In
  // the cycle that INIT is taken and the next, the STATUS is judged against
  // the old epoch and the number kept before, and from the cycle after that
  // against the new epoch with no number kept. The rounds at 3 cycles
  // locate the edge at the port, should the two flits not be taken after
  // the same delay.
  task test_status_epoch_edge();
    gfl_hook_status_pin hook = new(0);
    int offsets[9] = '{0, 1, 0, 1, 1, 2, 2, 3, 3};
    bit old_epoch[9] = '{1, 1, 0, 0, 1, 0, 1, 0, 1};
    bit behind[9] = '{0, 0, 0, 0, 1, 0, 0, 0, 0};
    int rounds = 9;
    bit [31:0] status[2];
    longint delay_low = -1;
    longint delay_high = -1;
    env.watchdog_limit = 200000;
    env.init_guard = 1000;
    env.init_period = 256;
    env.health_uncorr = 255;
    env.loss_uncorr = 255;
    set_delay(80);
    hook.spacing = 0;
    env.hook = hook;
    env.bring_up();
    env.clear_counters();
    unanchor();

    for (int round = 0; round < rounds; round++) begin
      bit [15:0] masks = 16'h5a00 | 16'(round);
      bit pass = (old_epoch[round] && !behind[round] && offsets[round] <= 1) ||
                 (!old_epoch[round] && offsets[round] >= 2);
      bit [1:0] epoch;
      bit [1:0] planted_epoch;
      int kept;
      longint changed = -1;
      longint far_changed = -1;
      longint deadline;

      // B IN INIT, A UP
      wait_field(0, GFL_REG_LINK_STATUS, 32'h3, GFL_LINK_UP, 20000, "A UP before B's link soft reset");
      env.read(0, GFL_REG_LINK_STATUS, status[0]);
      epoch = status[0][GFL_LS_EPOCH_LSB+:2] + 2'd1;
      hook.spoil_echo_inits = 1'b1;
      reset_event();
      link_soft_reset(1, 10);
      wait_field(0, GFL_REG_LINK_STATUS, 32'h33, {26'd0, epoch, 2'd0, GFL_LINK_UP}, 20000,
                 "A UP in a new session after B's link soft reset");
      wait_far(16'hffff, 3000, "from A's STATUS with B in INIT");
      expect_in_init(epoch, "before the rogue STATUS");
      plant_ahead(hook, 16'h0fff, kept, planted_epoch);

      // PINNED PAIR
      hook.status_epoch = old_epoch[round] ? epoch : epoch + 2'd1;
      hook.status_number = behind[round] ? (kept + 65535) % 65536 : old_epoch[round] ? (kept + 1) % 65536 : 7;
      hook.status_masks = masks;
      hook.arm_pin(epoch + 2'd1, offsets[round]);
      link_soft_reset(0, 40);
      deadline = env.cycle + 3000;
      while ((hook.pin_cycle < 0 || env.cycle < hook.pin_cycle - 12) && env.cycle < deadline) env.clocks(1);
      if (hook.pin_cycle < 0) begin
        env.error($sformatf("round %0d: no INIT of epoch %0d and STATUS pair was formed", round, epoch + 2'd1));
        break;
      end
      env.read(1, GFL_REG_LINK_STATUS, status[1]);
      if (status[1][GFL_LS_PEER_EPOCH_LSB+:2] != epoch) begin
        env.error($sformatf("round %0d: B's LINK_STATUS 0x%03h before the pinned INIT, epoch %0d already stored, the case was not reached",
                            round, status[1][10:0], status[1][GFL_LS_PEER_EPOCH_LSB+:2]));
      end

      // Epoch and FAR_LANES at B, read in turn
      while (env.cycle < hook.pin_cycle + 100) begin
        gfl_apb_req req = env.apb[1].post(1'b0, GFL_REG_LINK_STATUS, 0);
        gfl_apb_req far_req = env.apb[1].post(1'b0, GFL_REG_FAR_LANES, 0);
        env.apb[1].wait_done(far_req);
        if (changed < 0 && req.rdata[GFL_LS_PEER_EPOCH_LSB+:2] == epoch + 2'd1) changed = req.setup_cycle;
        if (far_changed < 0 && far_req.rdata[15:0] != 16'h0fff) far_changed = far_req.setup_cycle;
      end
      env.clocks(200);

      // OUTCOME
      env.read(1, GFL_REG_LINK_STATUS, status[1]);
      env.read(1, GFL_REG_FAR_LANES, status[0]);
      $display("INFO round %0d: STATUS %0d of the %s epoch %0d cycles after the INIT, B's epoch changed by %0d and FAR_LANES by %0d cycles after the pin, FAR_LANES 0x%04h",
               round, hook.status_number, old_epoch[round] ? "old" : "new", offsets[round],
               changed < 0 ? -1 : changed - hook.pin_cycle, far_changed < 0 ? -1 : far_changed - hook.pin_cycle,
               status[0][15:0]);
      if (env.lanes[0][hook.init_lane].pin_cw >= 0 || hook.status_lane < 0 || env.lanes[0][hook.status_lane].pin_cw >= 0) begin
        env.error($sformatf("round %0d: the pinned codewords did not both reach B", round));
      end
      if (changed < hook.pin_cycle) begin
        env.error($sformatf("round %0d: B's stored epoch did not change to %0d by the pinned INIT (LINK_STATUS 0x%03h)",
                            round, epoch + 2'd1, status[1][10:0]));
      end
      if (status[0][15:0] != (pass ? masks : 16'h0fff)) begin
        env.error($sformatf("round %0d: B's FAR_LANES 0x%04h after STATUS %0d of epoch %0d taken %0d cycles after the INIT of epoch %0d, kept number %0d, 0x%04h expected",
                            round, status[0][15:0], hook.status_number, hook.status_epoch, offsets[round], epoch + 2'd1,
                            kept, pass ? masks : 16'h0fff));
      end
      $display("INFO round %0d: %0d codewords spoiled around the pair", round, hook.spoiled_around);
      hook.spoiled_around = 0;
      if (changed >= 0 && (delay_low < 0 || changed - hook.pin_cycle < delay_low)) delay_low = changed - hook.pin_cycle;
      if (changed >= 0 && changed - hook.pin_cycle > delay_high) delay_high = changed - hook.pin_cycle;
    end

    // Reads every 4 cycles leave 3 cycles of spread between rounds
    $display("INFO B's epoch changed %0d to %0d cycles after the pinned beat", delay_low, delay_high);
    if (delay_high - delay_low > 3) begin
      env.error($sformatf("B's epoch changed %0d to %0d cycles after the pinned beat, so the delay from the port varies and the offsets are not exact",
                          delay_low, delay_high));
    end

    hook.spoil_echo_inits = 1'b0;
    wait_back_up(20000);
    start_traffic(1000, 1000);
    finish_traffic(1'b0, 100000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 2 * rounds, 2 * rounds);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], rounds, rounds);
    expect_no_stale();
  endtask

  // STATUS NUMBER IN THE UPPER HALF
  // A rogue STATUS of A's epoch numbered 32766 past A's newest is kept at B,
  // so A's own later STATUS are refused while number 0 lies ahead of the
  // kept one. Full traffic puts other flits beside every STATUS copy in the
  // RX merge, and none of them may move FAR_LANES.
  task test_status_upper_half();
    gfl_hook_rogue hook = new(0, GFL_ROGUE_STATUS);
    bit [15:0] planted = 16'h7fff;
    bit [31:0] status;
    int newest;
    int number;
    longint since;
    env.watchdog_limit = 100000;
    set_delay(80);
    hook.spacing = 0;
    env.hook = hook;
    full_load();
    env.source[0].gap_pct = 40;
    env.bring_up();
    env.clear_counters();
    unanchor();
    start_traffic(64'd1 << 40, 64'd1 << 40);
    env.clocks(1000);
    newest = hook.last_status(env.model[0]);
    if (newest < 3) env.error($sformatf("A's newest STATUS is %0d, the case needs 3 or more", newest));

    // One short of the farthest number the rule still takes, in case B has
    // not yet taken A's newest
    env.read(0, GFL_REG_LINK_STATUS, status);
    number = (newest + 32766) % 65536;
    plant_status(hook, number, status[GFL_LS_EPOCH_LSB+:2], planted);
    wait_far(planted, 1000, $sformatf("the masks of rogue STATUS %0d", number));
    since = env.cycle;
    hold_far(planted, 5000, "with A's own STATUS and traffic arriving");
    expect_older_status(since, number, "with number 0 ahead of the kept one");

    stop_traffic();
    finish_traffic(1'b0, 100000);
    for (int id = 0; id < 2; id++) begin
      env.compare(id, "CNT_REINIT", env.link_count[id][12], 0, 0);
      env.compare(id, "CNT_ACK_ERR", env.link_count[id][11], 0, 0);
      env.compare(id, "CNT_CRC_ERR", env.link_count[id][7], 0, 0);
    end
    expect_no_stale();
  endtask

  // LINK-DOWN TIMEOUT
  // Every lane from B to A goes silent, so A has no lane locked from
  // NOBEAT_TIMEOUT on and re-initializes at LINKDOWN_TIMEOUT. B then takes
  // A's INIT of the new epoch as bad and re-initializes too.
  task test_link_down_timeout();
    bit [31:0] status[2];
    env.watchdog_limit = 200000;
    env.linkdown_timeout = 3000;
    env.bring_up();
    env.clear_counters();
    for (int id = 0; id < 2; id++) begin
      env.write(id, GFL_REG_IRQ_STATUS, 32'hff);
      env.write(id, GFL_REG_IRQ_ENABLE, 1 << GFL_IRQ_LINK_DOWN);
    end
    env.clocks(2);
    if (env.vif[0].irq !== 1'b0 || env.vif[1].irq !== 1'b0) env.error("irq high with every cause cleared");

    reset_event();
    for (int l = 0; l < 8; l++) begin
      env.lanes[1][l].mode = GFL_LANE_SILENT;
      env.lanes[1][l].maybe_lost_until = 64'h7fff_ffff_ffff_ffff;
    end
    wait_field(0, GFL_REG_LANE_LOCK, 32'hff, 32'h00, env.nobeat_timeout + 2000, "every lane of A unlocked");
    env.clocks(env.linkdown_timeout - 500);
    expect_link_down(0, 1'b0, "before LINKDOWN_TIMEOUT ran out");
    env.clocks(1000);
    expect_link_down(0, 1'b1, "after LINKDOWN_TIMEOUT ran out");

    for (int l = 0; l < 8; l++) begin
      env.lanes[1][l].mode = GFL_LANE_NORMAL;
      env.lanes[1][l].maybe_lost_until = env.cycle + 6 * (34 * env.marker_ivl + 1);
    end
    wait_back_up();
    for (int id = 0; id < 2; id++) begin
      env.read(id, GFL_REG_IRQ_STATUS, status[id]);
      $display("INFO %s IRQ_STATUS 0x%02h with the link back up", id == 0 ? "A" : "B", status[id][7:0]);
      if (status[id][GFL_IRQ_LINK_UP+:2] != 2'b11) begin
        env.error($sformatf("%s: IRQ_STATUS 0x%02h with the link back up, LINK_UP and LINK_DOWN expected",
                            id == 0 ? "A" : "B", status[id][7:0]));
      end
    end
    start_traffic(500, 500);
    finish_traffic(1'b0, 100000);
    env.compare(0, "CNT_REINIT", env.link_count[0][12], 1, 1);
    env.compare(1, "CNT_REINIT", env.link_count[1][12], 1, 1);
  endtask

  // LINK_DOWN at one end, and irq with that cause alone enabled
  task expect_link_down(int id, bit level, string what);
    bit [31:0] status;
    bit [31:0] link;
    gfl_apb_req req = env.apb[id].post(1'b0, GFL_REG_IRQ_STATUS, 0);
    env.apb[id].wait_done(req);
    env.read(id, GFL_REG_LINK_STATUS, link);
    status = req.rdata;
    $display("INFO %s IRQ_STATUS 0x%02h irq %b LINK_STATUS 0x%03h %s", id == 0 ? "A" : "B", status[7:0], req.setup_irq,
             link[10:0], what);
    if (status[GFL_IRQ_LINK_DOWN] != level || req.setup_irq !== level || (link[1:0] == GFL_LINK_UP) == level) begin
      env.error($sformatf("%s: IRQ_STATUS 0x%02h, irq %b and link state %0d %s", id == 0 ? "A" : "B", status[7:0],
                          req.setup_irq, link[1:0], what));
    end
  endtask

  task expect_in_init(bit [1:0] epoch, string what);
    bit [31:0] status;
    env.read(1, GFL_REG_LINK_STATUS, status);
    if (status[GFL_LS_STATE_LSB+:2] != GFL_LINK_INIT || !status[GFL_LS_PEER_VALID_BIT] ||
        status[GFL_LS_PEER_EPOCH_LSB+:2] != epoch) begin
      env.error($sformatf("B's LINK_STATUS 0x%03h %s, not INIT holding A's epoch %0d", status[10:0], what, epoch));
    end
  endtask

  task plant_status(gfl_hook_rogue hook, int number, bit [1:0] epoch, bit [15:0] masks);
    hook.status_number = number;
    hook.status_epoch = epoch;
    hook.status_masks = masks;
    hook.wanted = hook.made.size() + 1;
    hook.armed = 1'b1;
    wait_rogues(hook, hook.wanted, 20000);
    hook.armed = 1'b0;
  endtask

  // A rogue STATUS 16384 past A's newest, which B must take
  task plant_ahead(gfl_hook_rogue hook, bit [15:0] masks, output int number, output bit [1:0] epoch);
    bit [31:0] status;
    int newest = hook.last_status(env.model[0]);
    env.read(0, GFL_REG_LINK_STATUS, status);
    epoch = status[GFL_LS_EPOCH_LSB+:2];
    number = ((newest < 0 ? 0 : newest) + 16384) % 65536;
    plant_status(hook, number, epoch, masks);
    wait_far(masks, 1000, $sformatf("the masks of rogue STATUS %0d", number));
  endtask

  task wait_far(bit [15:0] value, int timeout, string what);
    bit [31:0] far;
    longint deadline = env.cycle + timeout;
    do begin
      env.read(1, GFL_REG_FAR_LANES, far);
      if (far[15:0] == value) begin
        $display("INFO B's FAR_LANES 0x%04h at %0d %s", value, env.cycle, what);
        return;
      end
      env.clocks(4);
    end while (env.cycle < deadline);
    env.error($sformatf("B's FAR_LANES 0x%04h, not 0x%04h within %0d cycles %s", far[15:0], value, timeout, what));
  endtask

  task hold_far(bit [15:0] value, int cycles, string what);
    bit [31:0] far;
    longint stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      env.read(1, GFL_REG_FAR_LANES, far);
      if (far[15:0] != value) begin
        env.error($sformatf("B's FAR_LANES 0x%04h at %0d, 0x%04h expected %s", far[15:0], env.cycle, value, what));
        return;
      end
      env.clocks(8);
    end
  endtask

  // Every lane from A to B goes silent for a while. B's lanes unlock at
  // NOBEAT_TIMEOUT and relock once beats return, and LANE_LOCK reads at B
  // bound how long none of them was locked.
  task silence_lanes(int cycles, output longint idle_low, output longint idle_high);
    longint last_locked = -1;
    longint first_idle = -1;
    longint last_idle = -1;
    longint relocked = -1;
    longint resume = env.cycle + cycles;
    for (int l = 0; l < 8; l++) env.lanes[0][l].mode = GFL_LANE_SILENT;
    while (relocked < 0 && env.cycle < resume + 10000) begin
      gfl_apb_req req;
      if (env.cycle >= resume && env.lanes[0][0].mode == GFL_LANE_SILENT) begin
        for (int l = 0; l < 8; l++) env.lanes[0][l].mode = GFL_LANE_NORMAL;
      end
      req = env.apb[1].post(1'b0, GFL_REG_LANE_LOCK, 0);
      env.apb[1].wait_done(req);
      if (req.rdata[7:0] == 8'h00) begin
        if (first_idle < 0) first_idle = req.setup_cycle;
        last_idle = req.setup_cycle;
      end else if (first_idle < 0) begin
        last_locked = req.setup_cycle;
      end else begin
        relocked = req.setup_cycle;
      end
    end
    idle_low = last_idle - first_idle;
    idle_high = relocked - last_locked;
    $display("INFO A's lanes silent for %0d cycles, B had no lane locked from %0d to %0d (%0d to %0d cycles)", cycles,
             first_idle, last_idle, idle_low, idle_high);
    if (first_idle < 0 || relocked < 0) begin
      env.error($sformatf("B's lanes %s while A's lanes were silent", first_idle < 0 ? "never all unlocked" : "did not relock"));
    end
  endtask

  // A's own STATUS that reached B and that B had to refuse by the number
  function void expect_older_status(longint from_cycle, int number, string what);
    int count = 0;
    foreach (env.model[0].status_rx[i]) begin
      if (env.model[0].status_rx[i].rx_cycle > from_cycle && 16'(env.model[0].status_rx[i].number - number) >= 16'd32768) count++;
    end
    $display("INFO %0d copies of A's own STATUS, older than %0d, reached B %s", count, number, what);
    if (count < 2) env.error($sformatf("%0d copies of A's own STATUS older than %0d reached B %s, the case was not reached",
                                       count, number, what));
  endfunction

  // The first STATUS of A's new session must be one the number rule would
  // refuse against the number B kept before. STATUS of the old session still
  // on the lanes arrive within the first 1000 cycles.
  function void expect_restart(longint from_cycle, int number, string what);
    foreach (env.model[0].status_rx[i]) begin
      gfl_tb_status_rx_t entry = env.model[0].status_rx[i];
      if (entry.rx_cycle <= from_cycle + 1000) continue;
      $display("INFO first STATUS of A that reached B %s: number %0d epoch %0d masks 0x%04h at %0d", what,
               entry.number, entry.epoch, entry.masks, entry.rx_cycle);
      if (16'(entry.number - number) < 16'd32768) begin
        env.error($sformatf("STATUS %0d %s is not older than the kept %0d, the case was not reached", entry.number,
                            what, number));
      end
      return;
    end
    env.error($sformatf("no STATUS of A reached B %s", what));
  endfunction
endclass
