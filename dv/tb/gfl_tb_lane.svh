typedef class gfl_tb_env;

// Symbol errors planned for one codeword, as XOR masks per beat
class gfl_err_plan;
  bit [159:0] mask[34];
  int symbols;
  bit uncorr;

  function void add_symbol(int symbol, bit [9:0] value);
    int beat = symbol / 16;
    int lsb = (symbol % 16) * 10;
    if (mask[beat][lsb+:10] == 10'd0) symbols++;
    mask[beat][lsb+:10] = mask[beat][lsb+:10] ^ value;
    if (mask[beat][lsb+:10] == 10'd0) symbols--;
  endfunction
endclass

typedef struct {
  bit [159:0] beat;
  longint ready;
  int cw_id;  // -1 outside a codeword
  int beat_idx;  // -2 for a marker
} gfl_lane_entry_t;

// Codeword decoded on the TX side, waiting for its delivery
typedef struct {
  gfl_ref_flit_t flits[$];
  longint tx_cycle;
  bit destroyed;
  int errors;
} gfl_lane_pending_t;

// LANE DROP MODES
localparam integer GFL_LANE_NORMAL = 0;
localparam integer GFL_LANE_SILENT = 1;  // nothing delivered, beats discarded
localparam integer GFL_LANE_GARBAGE = 2;  // random beats delivered, beats discarded
localparam integer GFL_LANE_PAUSE = 3;  // nothing delivered, beats kept

// One direction of one lane: PHY strobe, bit stream, delay, skew, bit
// offset, valid pattern and error injection.
class gfl_lane_model;
  string name;
  int dir;
  int lane;
  int rx_lane;
  virtual gfl_tb_port_if tx_vif;
  virtual gfl_tb_port_if rx_vif;
  gfl_tb_env env;
  gfl_tb_rng rng;
  gfl_lane_decoder decoder;

  // CONFIGURATION
  int rate;
  int delay;  // cycles from the TX strobe to the earliest RX valid
  int skew;  // beats
  int bit_offset;
  int jitter_den;  // one invalid cycle in this many, 0 for none
  int mode;
  bit full_rate;  // a TX strobe in every cycle
  longint strobe_off_from;  // no TX strobe from this cycle
  longint strobe_off_to;  // up to this one, -1 for none

  // ERROR PROFILE (per 100000 codewords)
  bit inject;
  int p_corr;
  int p_uncorr;
  int p_burst;
  int burst_max_bits;
  bit every_cw_corr;  // 1 to 15 symbol errors in every codeword
  int symbol_ppm;  // every symbol wrong on its own with this chance per million, 0 for off
  int marker_bit_errors;

  // PATTERNS
  int tx_acc;
  int rx_acc;

  // TX STREAM TRACKING
  bit running;  // enabled and out of lane reset, as last written
  bit tracking;
  int stop_left;  // cycles of the stream still to come after a stop was written
  int marker_ivl;
  int period;
  int pos;
  int cw_id_next;
  int cur_cw_id;
  int cw_count;
  longint last_tx_cycle;
  int beats_taken;

  bit [5439:0] cw_bits;  // clean codeword being taken
  bit marker_split;  // the tail of a marker is still to be delivered

  // DELAY LINE
  gfl_lane_entry_t line[$];
  bit [159:0] prev_beat;
  bit [159:0] last_out;
  gfl_err_plan plans[int];
  gfl_lane_pending_t pending[int];
  int delivered_cw;
  longint maybe_lost_until;
  bit cw_dropped[int];

  // TEST HOOKS
  int markers_to_spoil;  // next markers delivered with the pattern inverted
  longint spoiled_marker_rx;  // cycle the last of them reached the RX
  int uncorr_run;  // uncorrectable codewords still to plan, in a row from a marker
  int uncorr_symbols;  // symbol errors in each codeword of the run, 0 for 16 to 24
  bit uncorr_running;
  int uncorr_last_cw;  // last codeword of the run
  longint uncorr_run_rx;  // cycle its last beat reached the RX
  int pin_cw;  // codeword whose last beat is pinned, -1 for none
  longint pin_cycle;  // cycle of the beat after it, -1 holds the last beat
  bit pin_next;  // the last beat went out, the next one is pinned
  longint last_valid;  // last cycle with a valid RX beat

  // STATISTICS
  int planned_uncorr;
  int planned_corr_cw;
  int planned_corr_symbols;
  int dropped_cw;
  int tracker_errors;

  function new(string name, int dir, int lane, virtual gfl_tb_port_if tx_vif,
               virtual gfl_tb_port_if rx_vif, gfl_tb_env env, int seed);
    this.name = name;
    this.dir = dir;
    this.lane = lane;
    this.rx_lane = lane;
    this.tx_vif = tx_vif;
    this.rx_vif = rx_vif;
    this.env = env;
    rng = new(seed, 100 + dir * 16 + lane);
    decoder = new(name, lane, 1024);
    rate = GFL_TB_PAM4;
    delay = 40;
    jitter_den = 40;
    mode = GFL_LANE_NORMAL;
    marker_ivl = 1024;
    period = 34 * 1024 + 1;
    tx_acc = rng.range(0, 63);
    rx_acc = rng.range(0, 63);
    prev_beat = {rng.next32(), rng.next32(), rng.next32(), rng.next32(), rng.next32()};
    maybe_lost_until = -1;
    spoiled_marker_rx = -1;
    uncorr_last_cw = -1;
    uncorr_run_rx = -1;
    pin_cw = -1;
    pin_cycle = -1;
    last_valid = -1;
    strobe_off_from = -1;
    strobe_off_to = -1;
  endfunction

  function int total_delay();
    return delay + gfl_tb_beats_to_cycles(skew, rate);
  endfunction

  // The delay line holds no more beats than the delay accounts for. After
  // the delay is cut, the RX drains the excess at about one beat in 20
  // cycles, since it takes at most one beat per cycle.
  function bit settled();
    return line.size() <= total_delay() + 4;
  endfunction

  // The next beat of the TX lane is a marker: after reset, enable or lane
  // soft reset.
  function void restart(int ivl, bit from_reset = 1'b0);
    running = 1'b1;
    tracking = 1'b0;
    stop_left = 0;
    marker_ivl = ivl;
    period = 34 * ivl + 1;
    decoder.set_marker_ivl(ivl);
    decoder.restart(from_reset);
    env.lane_started(this, from_reset);
  endfunction

  // The lane was disabled or put in lane reset by a write that completed at
  // this edge. The beat of this cycle and the one shown in the next cycle
  // still belong to the stream, and the zeros after them are not decoded.
  function void stop();
    stop_left = 2;
  endfunction

  function bit is_marker(bit [159:0] beat);
    return beat[151:0] == GFL_MARKER_PATTERN && beat[159:155] == GFL_MARKER_TAG;
  endfunction

  // STROBE
  // Called on the falling edge for the strobe taken at the next rising edge
  function bit strobe_next();
    int den = gfl_tb_rate_den(rate);
    if (env.cycle + 1 >= strobe_off_from && env.cycle + 1 <= strobe_off_to) return 1'b0;
    if (full_rate) return 1'b1;
    tx_acc += 59;
    if (tx_acc >= den) begin
      tx_acc -= den;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit rx_pattern_next();
    int den = gfl_tb_rate_den(rate);
    rx_acc += 59;
    if (rx_acc >= den) begin
      rx_acc -= den;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ERROR PLANS
  function gfl_err_plan random_symbols(int count, int first_beat);
    gfl_err_plan plan = new();
    int first_symbol = first_beat * 16;
    while (plan.symbols < count) begin
      int symbol = rng.range(first_symbol, 543);
      bit [9:0] value = 10'(rng.range(1, 1023));
      if (plan.mask[symbol/16][(symbol%16)*10+:10] == 10'd0) plan.add_symbol(symbol, value);
    end
    return plan;
  endfunction

  // Independent symbol errors. The gaps between wrong symbols are drawn
  // from the geometric distribution, which takes a few draws per codeword
  // instead of one per symbol.
  function gfl_err_plan independent_symbols();
    gfl_err_plan plan = new();
    real log_keep = $ln(1.0 - real'(symbol_ppm) / 1.0e6);
    int symbol = -1;
    forever begin
      real draw = (real'(rng.next32()) + 1.0) / 4294967296.0;
      symbol += 1 + int'($floor($ln(draw) / log_keep));
      if (symbol > 543) break;
      plan.add_symbol(symbol, 10'(rng.range(1, 1023)));
    end
    return plan;
  endfunction

  function gfl_err_plan burst_plan();
    gfl_err_plan plan = new();
    int length = rng.range(2, burst_max_bits < 2 ? 2 : burst_max_bits);
    int start = rng.range(0, 5440 - length);
    for (int b = start; b < start + length; b++) begin
      if (b == start || b == start + length - 1 || rng.chance(1, 2)) begin
        plan.add_symbol(b / 10, 10'(1) << (b % 10));
      end
    end
    return plan;
  endfunction

  function void plan_codeword(int cw_id);
    gfl_err_plan plan;
    // A run starts at the first codeword after a marker, so no marker falls inside it
    if (uncorr_run > 0 && (uncorr_running || pos == 1)) begin
      plan = random_symbols(uncorr_symbols > 0 ? uncorr_symbols : rng.range(16, 24), 0);
      plan.uncorr = 1'b1;
      plans[cw_id] = plan;
      uncorr_last_cw = cw_id;
      uncorr_run--;
      uncorr_running = uncorr_run > 0;
      return;
    end
    if (!inject) return;
    if (every_cw_corr) begin
      plan = random_symbols(rng.range(1, 15), 0);
    end else if (symbol_ppm > 0) begin
      plan = independent_symbols();
    end else if (rng.chance(p_uncorr, 100000)) begin
      plan = random_symbols(rng.range(16, 24), 0);
    end else if (rng.chance(p_burst, 100000)) begin
      plan = burst_plan();
    end else if (rng.chance(p_corr, 100000)) begin
      plan = random_symbols(rng.range(1, 15), 0);
    end
    if (plan == null || plan.symbols == 0) return;
    plan.uncorr = plan.symbols > 15;
    plans[cw_id] = plan;
  endfunction

  // A codeword chosen by content is spoiled in its last two beats, which are
  // still in the delay line when the TX side completes it.
  function bit destroy_now(int cw_id);
    gfl_err_plan plan;
    if (line.size() < 2) return 1'b0;
    if (line[line.size()-2].cw_id != cw_id || line[line.size()-2].beat_idx != 32) return 1'b0;
    plan = random_symbols(rng.range(16, 20), 32);
    plan.uncorr = 1'b1;
    plans[cw_id] = plan;
    return 1'b1;
  endfunction

  // TX SIDE (rising edge)
  function void capture(longint cycle, bit strobe);
    if (strobe) take_beat(cycle);
    if (stop_left == 0) return;
    stop_left--;
    if (stop_left == 1) begin
      decoder.stop();
    end else begin
      running = 1'b0;
      tracking = 1'b0;
    end
  endfunction

  function void take_beat(longint cycle);
    gfl_lane_entry_t entry;
    bit [159:0] beat;
    beat = tx_vif.pma_tx_data[lane*160+:160];
    beats_taken++;
    entry.beat = beat;
    entry.ready = cycle + total_delay();
    entry.cw_id = -1;
    entry.beat_idx = -1;
    if (!running) begin
    end else if (!tracking) begin
      if (is_marker(beat)) begin
        tracking = 1'b1;
        pos = 0;
        cw_count = 0;
        entry.beat_idx = -2;
        decoder.push_beat(beat, cycle);
      end
    end else begin
      pos = pos + 1 == period ? 0 : pos + 1;
      if (pos == 0) begin
        entry.beat_idx = -2;
        if (!is_marker(beat)) begin
          tracker_errors++;
          env.error($sformatf("%s: no marker at the marker position of the TX stream", name));
          tracking = 1'b0;
          decoder.lose_sync();
        end
      end else begin
        entry.beat_idx = (pos - 1) % 34;
        if (entry.beat_idx == 0) begin
          cur_cw_id = cw_id_next++;
          plan_codeword(cur_cw_id);
        end
        entry.cw_id = cur_cw_id;
        cw_bits[entry.beat_idx*160+:160] = beat;
      end
      if (tracking) decoder.push_beat(beat, cycle);
    end
    if (running && tracking && stop_left == 0) request_ahead(cycle);
    line.push_back(entry);
    if (entry.beat_idx == 33) codeword_done(cycle);
  endfunction

  // The framer requests a slot when 5 beats remain before its first beat, so
  // a slot whose first beat lies 6 beats past the beat just taken is
  // requested in the next cycle.
  function void request_ahead(longint cycle);
    int ahead = (pos + 6) % period;
    int beat = (ahead - 1) % 34;
    if (ahead != 0 && beat inside {0, 6, 12, 19, 25}) env.slot_request(dir, lane, cycle + 1);
  endfunction

  function void codeword_done(longint cycle);
    gfl_lane_pending_t record;
    while (decoder.flits.size() > 0) record.flits.push_back(decoder.flits.pop_front());
    record.tx_cycle = cycle;
    env.codeword_sent(this, record.flits);
    if (!plans.exists(cur_cw_id) && env.hook.want_destroy(this, record.flits)) begin
      void'(destroy_now(cur_cw_id));
    end
    if (plans.exists(cur_cw_id)) begin
      record.destroyed = plans[cur_cw_id].uncorr;
      record.errors = plans[cur_cw_id].symbols;
      check_plan(plans[cur_cw_id]);
    end
    env.cover_errors[dir][record.destroyed ? 16 : record.errors]++;
    pending[cur_cw_id] = record;
    cw_count = (cw_count + 1) % 4096;
    last_tx_cycle = cycle;
  endfunction

  // The C decoder must see exactly the planned outcome, which is what the
  // model predicts for the RTL decoder.
  function void check_plan(gfl_err_plan plan);
    bit [5439:0] received = cw_bits;
    bit [5439:0] corrected;
    int result;
    for (int b = 0; b < 34; b++) received[b*160+:160] = received[b*160+:160] ^ plan.mask[b];
    result = gfl_ref_rs_decode(received, corrected);
    if (plan.uncorr && result >= 0) begin
      env.error($sformatf("%s: %0d symbol errors decoded as %0d by the reference decoder", name,
                          plan.symbols, result));
    end else if (!plan.uncorr && (result != plan.symbols || corrected != cw_bits)) begin
      env.error($sformatf("%s: %0d symbol errors, reference decoder corrected %0d", name, plan.symbols, result));
    end
  endfunction

  // PINNED DELIVERY
  // The last beat of codeword pin_cw reaches the RX in cycle pin_cycle - 1
  // and the beat after it in pin_cycle, whatever the valid pattern, so
  // that flits of two lanes can be lined up to the cycle. With offset 0 the
  // aligner passes a beat on only when the next one arrives, which is why
  // both beats are pinned. Returns 0 when free, 1 to hold, 2 to deliver.
  function int pin_state(longint next_cycle);
    longint due;
    if (pin_cw < 0 || line.size() == 0) return 0;
    if (!pin_next && (line[0].cw_id != pin_cw || line[0].beat_idx != 33)) return 0;
    if (pin_cycle < 0) return 1;
    due = pin_next ? pin_cycle : pin_cycle - 1;
    if (next_cycle < due) return 1;
    if (next_cycle > due || line[0].ready > next_cycle) begin
      env.error($sformatf("%s: pinned beat of codeword %0d could not go out in cycle %0d", name, pin_cw, due));
      pin_cw = -1;
      pin_next = 1'b0;
      return 0;
    end
    return 2;
  endfunction

  // RX SIDE (falling edge, for the next rising edge)
  function void finish_codeword(int cw_id, longint rx_cycle, bit dropped);
    gfl_lane_pending_t record;
    if (!pending.exists(cw_id)) return;
    record = pending[cw_id];
    pending.delete(cw_id);
    if (dropped) dropped_cw++;
    env.codeword_delivered(this, record, rx_cycle, dropped);
  endfunction

  function void drive(longint cycle);
    longint next_cycle = cycle + 1;
    bit valid = 1'b0;
    bit rx_slot = rx_pattern_next();
    bit [159:0] out;
    gfl_lane_entry_t entry;

    case (mode)
      GFL_LANE_PAUSE: begin
      end
      GFL_LANE_SILENT, GFL_LANE_GARBAGE: begin
        while (line.size() > 0 && line[0].ready <= next_cycle) begin
          entry = line.pop_front();
          if (entry.cw_id >= 0) cw_dropped[entry.cw_id] = 1'b1;
          if (entry.beat_idx == 33) begin
            finish_codeword(entry.cw_id, next_cycle, 1'b1);
            cw_dropped.delete(entry.cw_id);
          end
          if (entry.cw_id >= 0 && entry.beat_idx == 33) plans.delete(entry.cw_id);
        end
        if (mode == GFL_LANE_GARBAGE && rx_slot) begin
          valid = 1'b1;
          out = {rng.next32(), rng.next32(), rng.next32(), rng.next32(), rng.next32()};
        end
      end
      default: begin
        int pin = pin_state(next_cycle);
        if (pin != 1 && line.size() > 0 && line[0].ready <= next_cycle) begin
          bit backlog = line.size() >= 3 && line[2].ready <= next_cycle;
          bit jitter = jitter_den > 0 && rng.chance(1, jitter_den);
          if (pin == 2 || ((rx_slot || backlog) && !jitter)) begin
            entry = line.pop_front();
            if (pin == 2 && pin_next) pin_cw = -1;
            if (pin == 2) pin_next = !pin_next;
            if (entry.beat_idx == -2 && markers_to_spoil > 0) begin
              entry.beat[151:0] = ~entry.beat[151:0];
              markers_to_spoil--;
              spoiled_marker_rx = next_cycle;
            end
            if (entry.beat_idx == 33 && entry.cw_id == uncorr_last_cw) uncorr_run_rx = next_cycle;
            if (entry.cw_id >= 0 && plans.exists(entry.cw_id)) begin
              entry.beat = entry.beat ^ plans[entry.cw_id].mask[entry.beat_idx];
            end
            if (entry.beat_idx == -2 && marker_bit_errors > 0 && inject) begin
              int flips = rng.range(0, marker_bit_errors);
              for (int f = 0; f < flips; f++) begin
                int position = rng.range(0, 151);
                entry.beat[position] = !entry.beat[position];
              end
            end
            if (bit_offset == 0) out = entry.beat;
            else out = 160'({entry.beat, prev_beat} >> (160 - bit_offset));
            prev_beat = entry.beat;
            valid = 1'b1;
            marker_split = entry.beat_idx == -2 && bit_offset != 0;
            if (entry.beat_idx == 33) begin
              bit dropped = cw_dropped.exists(entry.cw_id);
              finish_codeword(entry.cw_id, next_cycle, dropped);
              cw_dropped.delete(entry.cw_id);
              plans.delete(entry.cw_id);
            end
          end
        end
      end
    endcase

    if (!valid && marker_split && mode == GFL_LANE_NORMAL) begin
      env.cover_marker_straddle++;
      marker_split = 1'b0;
    end
    if (!valid) out = ~last_out;
    else last_out = out;
    if (valid) last_valid = next_cycle;
    rx_vif.pma_rx_data[rx_lane*160+:160] = out;
    rx_vif.pma_rx_valid[rx_lane] = valid;
  endfunction
endclass
