// A good STATUS flit as it reached the far RX
typedef struct {
  int number;
  bit [15:0] masks;
  bit [GFL_TB_STATUS_LASTS_W-1:0] lasts;
  bit [1:0] epoch;
  int tx_lane;
  longint rx_cycle;
} gfl_tb_status_rx_t;

typedef class gfl_tb_health_model;

// Stages of the recovery of one lost first transmission, in lane cycles
// (codeword leaving the TX lane, reaching the far RX lane), -1 until seen
typedef struct {
  longint accept;
  longint first_tx;
  longint lost_rx;
  longint nak_rx;
  longint replay_tx;
  longint ack_rx;
} gfl_tb_recovery_t;

// Flit-level model of one direction of the link: what the sender's lanes
// carried, what the far RX got, and what the counters of both ends must show.
class gfl_tb_dir_model;
  string name;
  int dir;  // 0: A sends to B
  gfl_tb_env env;

  bit anchored;  // one session since the counters were cleared, numbering known
  bit counting;
  longint window_start;
  longint highest_accepted;  // index of the newest flit taken from the client
  int epoch;
  bit epoch_known;

  // SPRAYING
  bit first_seen[longint];
  int replays[longint];
  longint last_first[8];
  longint mark_max[8];
  longint highest_first;  // newest first transmission seen on any lane
  longint mark_lag_max[8];  // how far a lane's mark fell behind it
  int first_slot[longint];

  // FAR RX
  bit destroyed_first[longint];
  longint destroyed_first_rx[longint];
  int destroyed_copies[longint];
  int good_copies[longint];
  longint first_good_replay_rx[longint];
  bit maybe_lost[longint];

  // INIT flits as they left the sender
  longint init_cycle[$];
  bit [5:0] init_fields[$];  // INIT payload bits [5:0]

  // CHECKS MADE, for the summary line
  longint checked_first;
  longint checked_marks;
  longint checked_nak_bits;  // NAK bits naming numbers of this direction

  // COUNTS IN THE WINDOW
  longint data_first_tx;
  longint replay_tx;
  longint nak_tx;  // NAK flits this sender put on its lanes
  longint nak_good_rx;  // of those, the ones the far RX got intact
  longint nak_destroyed;
  longint destroyed_data;
  longint destroyed_replay;
  longint corr_symbols[8];  // by far RX lane
  longint uncorr_cw[8];
  longint rx_cw_cycles[8][$];
  longint data_per_lane[8];  // first transmissions
  longint replay_per_lane[8];
  longint other_per_lane[8];  // NAK, STATUS and INIT

  // SELECTIVE REPLAY
  // Every NAK bit that reaches this sender intact can start one replay
  // round (two copies) of its number, and rounds use the NAKs in arrival
  // order, as the record queue does. A round read inside the holdoff of the
  // previous round of its number needs the ack timeout, which ignores
  // holdoff. The model sees a read only when its first copy leaves a lane,
  // so the holdoff is shortened by the spread of that delay. The ack timeout
  // may replay O alone, and O is followed from the acks this sender was
  // given.
  longint nak_arrivals[longint][$];  // NAKs naming the number, not yet used by a round
  longint round_last[longint];  // first copy of the newest round of the number
  longint credit_life;  // oldest NAK that can still start a round
  longint nak_to_lane_min;  // NAK arrival to the first copy on a lane
  longint read_spread;  // spread of the replay read to lane delay
  longint holdoff_period;
  longint nak_gap_min;  // shortest NAK to first copy seen
  longint nak_gap_max;
  longint held_rounds;  // rounds inside the holdoff, left to the ack timeout
  longint pair_first[longint];  // first copy of a replay placed twice
  longint nak_named[longint];  // first cycle a NAK for the number left the far RX
  longint acked;  // newest peer ack given to this sender
  longint o_value[$];  // O as the model saw it, newest last
  longint o_since[$];
  longint o_until[$];
  longint ack_timeout;
  longint timeout_replays;  // replays only the ack timeout explains
  // NAK record queue: every good NAK this sender took, in arrival order, and
  // the first replay each one started
  longint record_arrival[$];
  longint record_replayed[$];  // -1 while none
  longint nak_record[longint][$];  // record of each entry of nak_arrivals
  longint nak_arrival_spread;  // far RX lanes to the replay buffer, at most
  longint unexplained_replays;
  longint checked_replays;

  // LINK STATE
  // DOWN spells of the sender, whose every slot must be a DOWN INIT, and the
  // good flits that reached the far RX, for the not-UP and stale counts
  longint down_from[$];
  longint down_to[$];
  bit [1:0] down_epoch[$];
  longint down_flits;
  int plain_rx_at[longint];  // good DATA, NULL and NAK flits, by far RX cycle
  int control_rx_at[longint];  // good STATUS and INIT flits

  // STATUS NUMBERS
  // Per TX lane the last number since the sender last sent INIT from a state
  // other than UP, and the masks and last counts of every number of the
  // session, so that copies agree
  int status_last[8];
  bit [GFL_TB_STATUS_LASTS_W+15:0] status_fields[int];
  longint status_sent_at[int];
  longint status_checked;
  gfl_tb_status_rx_t status_rx[$];  // good STATUS flits at the far RX, in arrival order

  gfl_tb_health_model health;  // far RX lanes, when a test follows them

  // RESTARTED LANES
  // A TX lane of this sender that runs again after a stop takes no DATA and
  // no NAK until this sender's RX has taken a STATUS that shows the lane
  // locked with a valid last count naming a codeword of the restarted stream.
  bit lane_waiting[8];
  bit [4095:0] sent_since[8];  // counts the lane sent since it last started
  longint lane_start[8];
  longint lane_release[8];  // arrival of the releasing STATUS, -1 for none
  int hold_breaks[8];  // DATA and NAK on the lane while held, since it started
  longint released_total;
  longint hold_checked;

  // STATUS taken at this sender's RX. The number rule is judged against the
  // last copy taken in the same epoch, and the number is forgotten at an
  // INIT of another epoch, rst_n and a link soft reset of this end. The
  // epoch rule is not judged, because the stored peer epoch does not show at
  // the ports, so a STATUS the RTL refuses can still count as taken here.
  bit kept_valid;
  int kept_number;
  bit [1:0] kept_epoch;
  bit [7:0] far_locked;
  longint status_taken;

  // Held-lane progress: cycle the check was armed, -1 when not
  longint progress_since;
  longint last_data_tx;
  longint newest_sent;  // newest first transmission, anchored or not

  // RECOVERY STAGES
  gfl_tb_recovery_t recovery[longint];
  bit recovery_open[longint];  // lost first transmissions no ack has passed yet

  function new(string name, int dir, gfl_tb_env env);
    this.name = name;
    this.dir = dir;
    this.env = env;
    highest_accepted = -1;
    highest_first = -1;
    acked = -1;
    credit_life = 2500;
    nak_to_lane_min = 30;
    read_spread = 200;
    holdoff_period = 256;
    nak_gap_min = -1;
    ack_timeout = 8192;
    nak_arrival_spread = 250;
    foreach (last_first[l]) begin
      last_first[l] = -1;
      mark_max[l] = -1;
      status_last[l] = -1;
      lane_release[l] = -1;
    end
    progress_since = -1;
    last_data_tx = -1;
    newest_sent = -1;
  endfunction

  longint trace_index = -1;

  function void start_window(longint cycle);
    counting = 1'b1;
    window_start = cycle;
  endfunction

  // Unwrap a sequence number of this direction
  function longint unwrap(bit [11:0] seq);
    return gfl_tb_unwrap(seq, highest_accepted);
  endfunction

  // TX SIDE, at the cycle the codeword left the sender
  function void tx_flit(gfl_lane_model lane, gfl_ref_flit_t flit, longint cycle);
    longint index;
    longint mark;
    bit in_window = counting && cycle >= window_start;
    if (!flit.crc_ok) env.error($sformatf("%s: lane %0d slot %0d flit with a bad CRC", name, lane.lane, flit.slot));
    check_link_flit(lane, flit);
    if (flit.ftype inside {GFL_TYPE_DATA, GFL_TYPE_NAK}) check_hold(lane, flit);
    if (flit.ftype == GFL_TYPE_DATA) last_data_tx = cycle;
    if (epoch_known && anchored && flit.epoch != 2'(epoch)) begin
      env.error($sformatf("%s: lane %0d flit with epoch %0d in a session of epoch %0d", name,
                          lane.lane, flit.epoch, epoch));
    end

    case (flit.ftype)
      GFL_TYPE_DATA: begin
        bit [31:0] tag_index = flit.payload[31:0];
        if (flit.payload[959:928] != gfl_tb_checksum(flit.payload) || flit.payload[39:32] != 8'(dir + 1)) begin
          env.error($sformatf("%s: lane %0d DATA %0d carries a payload no client sent", name, lane.lane, flit.seq));
          return;
        end
        index = longint'(tag_index);
        if (!flit.replay && index > newest_sent) newest_sent = index;
        if (index == trace_index) begin
          $display("TRACE %s: flit %0d on lane %0d count %0d slot %0d replay %0d left the TX at %0d", name, index,
                   lane.lane, flit.cw_count, flit.slot, flit.replay, cycle);
        end
        if (in_window) begin
          if (flit.replay) begin
            replay_tx++;
            replay_per_lane[lane.lane]++;
          end else begin
            data_first_tx++;
            data_per_lane[lane.lane]++;
          end
        end
        if (!anchored) return;
        if (12'(index) != flit.seq) begin
          env.error($sformatf("%s: lane %0d DATA seq %0d carries the payload of flit %0d", name,
                              lane.lane, flit.seq, index));
        end
        if (index > highest_accepted) begin
          env.error($sformatf("%s: lane %0d DATA %0d sent before the client offered it", name, lane.lane, index));
        end
        // A go-back can replay a number whose first transmission is still
        // in another lane's codeword, so replays are not ordered against it.
        if (flit.replay) begin
          if (recovery.exists(index) && recovery[index].replay_tx < 0) recovery[index].replay_tx = cycle;
          replays[index] = replays.exists(index) ? replays[index] + 1 : 1;
          check_replay(lane, index, cycle);
        end else begin
          if (first_seen.exists(index)) begin
            env.error($sformatf("%s: lane %0d first transmission of %0d repeated", name, lane.lane, index));
          end
          if (index <= last_first[lane.lane]) begin
            env.error($sformatf("%s: lane %0d first transmissions out of order (%0d after %0d)", name,
                                lane.lane, index, last_first[lane.lane]));
          end
          if (index <= mark_max[lane.lane]) begin
            env.error($sformatf("%s: lane %0d first transmission %0d behind a mark of %0d", name,
                                lane.lane, index, mark_max[lane.lane]));
          end
          if (!env.lane_data_allowed(dir, lane.lane, cycle)) begin
            env.error($sformatf("%s: lane %0d carried new DATA %0d while disabled for data", name,
                                lane.lane, index));
          end
          checked_first++;
          if (index > highest_first) highest_first = index;
          first_seen[index] = 1'b1;
          first_slot[index] = flit.slot;
          last_first[lane.lane] = index;
        end
      end

      GFL_TYPE_NULL, GFL_TYPE_NAK, GFL_TYPE_STATUS, GFL_TYPE_INIT: begin
        if (flit.ftype == GFL_TYPE_NAK && in_window) nak_tx++;
        if (flit.ftype != GFL_TYPE_NULL && in_window) other_per_lane[lane.lane]++;
        if (flit.ftype == GFL_TYPE_INIT) begin
          init_cycle.push_back(cycle);
          init_fields.push_back(flit.payload[5:0]);
        end
        if (flit.ftype == GFL_TYPE_NULL && flit.payload != '0) begin
          env.error($sformatf("%s: lane %0d NULL with a nonzero payload", name, lane.lane));
        end
        if (flit.ftype == GFL_TYPE_NAK) env.check_nak(dir, lane.lane, flit);
        if (!anchored || flit.ftype == GFL_TYPE_INIT) return;
        if (flit.seq == GFL_SEQ_NONE && last_first[lane.lane] < 0 && highest_accepted < 4095) mark = -1;
        else mark = unwrap(flit.seq);
        if (mark < mark_max[lane.lane]) begin
          env.error($sformatf("%s: lane %0d mark went back from %0d to %0d", name, lane.lane,
                              mark_max[lane.lane], mark));
        end
        if (mark < last_first[lane.lane]) begin
          env.error($sformatf("%s: lane %0d mark %0d below its own first transmission %0d", name,
                              lane.lane, mark, last_first[lane.lane]));
        end
        if (mark > mark_max[lane.lane]) mark_max[lane.lane] = mark;
        if (highest_first - mark > mark_lag_max[lane.lane]) mark_lag_max[lane.lane] = highest_first - mark;
        checked_marks++;
      end

      default: env.error($sformatf("%s: lane %0d flit of type %0d", name, lane.lane, flit.ftype));
    endcase
  endfunction

  // RX SIDE, when the codeword reached the far RX lane
  function void rx_codeword(gfl_lane_model lane, gfl_lane_pending_t record, longint rx_cycle,
                            bit dropped, bit maybe);
    bit in_window = counting && rx_cycle >= window_start;
    bit lost = dropped || record.destroyed;
    if (in_window && !dropped) begin
      if (record.destroyed) uncorr_cw[lane.rx_lane]++;
      else corr_symbols[lane.rx_lane] += record.errors;
    end
    if (!dropped) rx_cw_cycles[lane.rx_lane].push_back(rx_cycle);
    if (!dropped && health != null) health.codeword(lane.rx_lane, record.destroyed, record.errors, rx_cycle);
    foreach (record.flits[k]) begin
      gfl_ref_flit_t flit = record.flits[k];
      if (!lost && flit.crc_ok) link_flit_arrived(lane, flit, rx_cycle);
      if (flit.ftype == GFL_TYPE_NAK && in_window) begin
        if (lost) nak_destroyed++;
        else nak_good_rx++;
      end
      if (!lost && anchored && flit.crc_ok && flit.ftype != GFL_TYPE_INIT) begin
        env.feedback_arrived(dir, flit, rx_cycle);
      end
      if (flit.ftype == GFL_TYPE_DATA && flit.payload[39:32] == 8'(dir + 1)) begin
        longint index = longint'(flit.payload[31:0]);
        if (index == trace_index) begin
          $display("TRACE %s: flit %0d on RX lane %0d replay %0d reached the RX at %0d, lost %0d dropped %0d errors %0d",
                   name, index, lane.rx_lane, flit.replay, rx_cycle, lost, dropped, record.errors);
        end
        if (lost || maybe) begin
          if (maybe && !lost) maybe_lost[index] = 1'b1;
          else begin
            destroyed_copies[index] = destroyed_copies.exists(index) ? destroyed_copies[index] + 1 : 1;
            if (in_window) begin
              destroyed_data++;
              if (flit.replay) destroyed_replay++;
            end
            if (!flit.replay) begin
              destroyed_first[index] = 1'b1;
              destroyed_first_rx[index] = rx_cycle;
              if (anchored) note_loss(index, record.tx_cycle, rx_cycle);
            end
          end
        end
        if (!lost) begin
          good_copies[index] = good_copies.exists(index) ? good_copies[index] + 1 : 1;
          if (flit.replay && !first_good_replay_rx.exists(index)) first_good_replay_rx[index] = rx_cycle;
        end
      end
    end
  endfunction

  // REPLAY PREDICTION
  function void anchor_o(longint cycle);
    nak_arrivals.delete();
    nak_record.delete();
    record_arrival.delete();
    record_replayed.delete();
    round_last.delete();
    pair_first.delete();
    o_value.delete();
    o_since.delete();
    o_until.delete();
    o_value.push_back(acked + 1);
    o_since.push_back(cycle);
    o_until.push_back(-1);
  endfunction

  function void take_ack(bit [11:0] ack, longint cycle);
    longint value;
    if (!anchored) return;
    value = unwrap(ack);
    if (value <= acked) return;
    acked = value;
    while (recovery_open.num() > 0) begin
      longint index;
      void'(recovery_open.first(index));
      if (index > value) break;
      recovery[index].ack_rx = cycle;
      recovery_open.delete(index);
    end
    if (o_value.size() > 0) o_until[o_value.size()-1] = cycle;
    o_value.push_back(value + 1);
    o_since.push_back(cycle);
    o_until.push_back(-1);
    if (o_value.size() > 256) begin
      void'(o_value.pop_front());
      void'(o_since.pop_front());
      void'(o_until.pop_front());
    end
  endfunction

  function void take_nak(gfl_ref_flit_t flit, longint cycle);
    bit [11:0] base = flit.payload[11:0];
    if (!anchored) return;
    record_arrival.push_back(cycle);
    record_replayed.push_back(-1);
    for (int i = 0; i < 512; i++) begin
      if (flit.payload[32+i]) begin
        longint index = unwrap(base + 12'(i));
        while (nak_arrivals[index].size() > 0 && nak_arrivals[index][0] < cycle - credit_life) begin
          void'(nak_arrivals[index].pop_front());
          void'(nak_record[index].pop_front());
        end
        if (recovery.exists(index) && recovery[index].nak_rx < 0) recovery[index].nak_rx = cycle;
        nak_arrivals[index].push_back(cycle);
        nak_record[index].push_back(record_arrival.size() - 1);
      end
    end
  endfunction

  // Takes the oldest NAK that can have started a round whose first copy
  // left at cycle, with every older NAK of the number, and reports whether
  // there was one. The older NAKs were read before it or held off.
  function bit take_round_nak(longint index, longint cycle);
    int found = -1;
    longint gap;
    longint record;
    if (!nak_arrivals.exists(index)) return 1'b0;
    foreach (nak_arrivals[index][i]) begin
      if (nak_arrivals[index][i] < cycle - credit_life) continue;
      if (nak_arrivals[index][i] > cycle - nak_to_lane_min) break;
      found = i;
      break;
    end
    if (found < 0) return 1'b0;
    gap = cycle - nak_arrivals[index][found];
    if (nak_gap_min < 0 || gap < nak_gap_min) nak_gap_min = gap;
    if (gap > nak_gap_max) nak_gap_max = gap;
    record = nak_record[index][found];
    if (record_replayed[record] < 0) record_replayed[record] = cycle;
    for (int i = 0; i <= found; i++) begin
      void'(nak_arrivals[index].pop_front());
      void'(nak_record[index].pop_front());
    end
    return 1'b1;
  endfunction

  // O held for the ack timeout can be replayed alone. The model sees an ack
  // up to a decode latency before the TX takes it, so the end of an interval
  // is given 300 cycles of slack.
  function bit timeout_explains(longint index, longint cycle);
    foreach (o_value[i]) begin
      if (o_value[i] != index) continue;
      if (cycle < o_since[i] + ack_timeout) continue;
      if (o_until[i] >= 0 && o_until[i] + 300 < o_since[i] + ack_timeout) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every replay is placed twice, on two lanes when two can take it, so the
  // second copy is allowed within 300 cycles of the first.
  function void check_replay(gfl_lane_model lane, longint index, longint cycle);
    bit held;
    checked_replays++;
    if (pair_first.exists(index) && cycle - pair_first[index] <= 300) begin
      pair_first.delete(index);
      return;
    end
    held = round_last.exists(index) && cycle - round_last[index] < holdoff_period - read_spread;
    if (held) held_rounds++;
    if (!held && take_round_nak(index, cycle)) begin
      pair_first[index] = cycle;
      round_last[index] = cycle;
      return;
    end
    if (timeout_explains(index, cycle)) begin
      timeout_replays++;
      pair_first[index] = cycle;
      round_last[index] = cycle;
      return;
    end
    unexplained_replays++;
    if (held) begin
      env.error($sformatf("%s: lane %0d replayed %0d again %0d cycles after its last round, inside the holdoff, and it was not O at an ack timeout",
                          name, lane.lane, index, cycle - round_last[index]));
    end else begin
      env.error($sformatf("%s: lane %0d replayed %0d, which no unused NAK taken by the TX named and which was not O at an ack timeout",
                          name, lane.lane, index));
    end
  endfunction

  // A NAK is dropped only when it finds 4 records waiting in the queue. A
  // record waits at most from its arrival at the far RX lanes until the
  // first replay that it or a later record started leaves a lane, because
  // records are loaded in order. A NAK that never finds 4 others that might
  // still wait, from its own arrival to nak_arrival_spread cycles later,
  // cannot have been dropped.
  function longint nak_drops_possible();
    longint loaded_by[$];
    longint proof = -1;
    longint possible = 0;
    int count = record_arrival.size();
    loaded_by = record_replayed;
    for (int r = count - 1; r >= 0; r--) begin
      if (loaded_by[r] >= 0 && (proof < 0 || loaded_by[r] < proof)) proof = loaded_by[r];
      loaded_by[r] = proof;
    end
    for (int i = 0; i < count; i++) begin
      int deepest = 0;
      if (record_arrival[i] < window_start) continue;
      for (int k = 0; k < count; k++) begin
        longint probe = record_arrival[k];
        int waiting = 0;
        if (probe < record_arrival[i] || probe > record_arrival[i] + nak_arrival_spread) continue;
        for (int j = 0; j < count; j++) begin
          if (j != i && record_arrival[j] <= probe && (loaded_by[j] < 0 || loaded_by[j] > probe)) waiting++;
        end
        if (waiting > deepest) deepest = waiting;
      end
      if (deepest >= 4) possible++;
    end
    if (possible > 0) $display("INFO %s: %0d of %0d NAKs taken found 4 records that might still wait", name,
                               possible, count);
    return possible;
  endfunction

  // Every number the far RX must have found lost is NAKed
  function int check_naked();
    int missing = 0;
    foreach (destroyed_first[i]) begin
      if (first_good_replay_rx.exists(i) && first_good_replay_rx[i] <= destroyed_first_rx[i] + 300) continue;
      if (nak_named.exists(i)) continue;
      if (missing < 5) env.error($sformatf("%s: flit %0d was lost and no NAK named it", name, i));
      missing++;
    end
    if (missing > 0) $display("INFO %s: %0d lost flits never NAKed", name, missing);
    return missing;
  endfunction

  // Duplicates come only from a second good copy: the twin of a replay, a
  // repeated replay, a replay at the ack timeout, or a replay of a number
  // whose copy may have arrived.
  function longint dup_bound();
    longint bound = timeout_replays;
    foreach (replays[i]) begin
      if (replays[i] > 1) bound += replays[i] - 1;
      if (maybe_lost.exists(i)) bound++;
    end
    return bound;
  endfunction

  // RECOVERY BREAKDOWN
  function void note_loss(longint index, longint tx_cycle, longint rx_cycle);
    gfl_tb_recovery_t entry;
    int offset;
    if (recovery.exists(index)) return;
    entry.accept = -1;
    offset = env.board[dir].expected.size() > 0 ? int'(index - env.board[dir].expected[0].index) : -1;
    if (offset >= 0 && offset < env.board[dir].expected.size()) entry.accept = env.board[dir].expected[offset].accept_cycle;
    entry.first_tx = tx_cycle;
    entry.lost_rx = rx_cycle;
    entry.nak_rx = -1;
    entry.replay_tx = -1;
    entry.ack_rx = -1;
    recovery[index] = entry;
    recovery_open[index] = 1'b1;
  endfunction

  // Mean cycles of each stage for the losses accepted in [from_cycle,
  // to_cycle) that were recovered by their first NAK round. Lane cycles
  // leave out the decode at the receiving end of each trip.
  function void recovery_report(string label, longint from_cycle, longint to_cycle);
    string names[8] = '{"accept to first send", "lane", "loss to NAK send", "lane", "NAK arrival to replay send",
                        "lane", "replay arrival to ack arrival", "accept to ack arrival"};
    real sums[8];
    longint totals[$];
    int count = 0;
    int second_round = 0;
    string line = "";
    foreach (recovery[index]) begin
      gfl_tb_recovery_t entry = recovery[index];
      longint stamps[8];
      if (entry.accept < from_cycle || entry.accept >= to_cycle) continue;
      if (entry.ack_rx < 0 || entry.nak_rx < 0 || entry.replay_tx < 0 || !nak_named.exists(index) ||
          !first_good_replay_rx.exists(index)) continue;
      if (first_good_replay_rx[index] > entry.replay_tx + 1000) begin
        second_round++;
        continue;
      end
      stamps = '{entry.accept, entry.first_tx, entry.lost_rx, nak_named[index], entry.nak_rx, entry.replay_tx,
                 first_good_replay_rx[index], entry.ack_rx};
      for (int k = 0; k < 7; k++) sums[k] += real'(stamps[k+1] - stamps[k]);
      sums[7] += real'(entry.ack_rx - entry.accept);
      totals.push_back(entry.ack_rx - entry.accept);
      count++;
    end
    if (count == 0) return;
    for (int k = 0; k < 8; k++) line = {line, $sformatf(", %s %0.1f", names[k], sums[k] / real'(count))};
    totals.sort();
    $display("INFO %s %s recovery of %0d losses (%0d left out after a second round)%s, median %0d, 90%% %0d, max %0d",
             name, label, count, second_round, line, totals[count/2], totals[count*9/10], totals[count-1]);
  endfunction

  function void summary();
    $display("INFO %s model: %0d first transmissions, %0d marks, %0d NAK bits, %0d replays checked (%0d by ack timeout, %0d unexplained)",
             name, checked_first, checked_marks, checked_nak_bits, checked_replays, timeout_replays, unexplained_replays);
    $display("INFO %s model: %0d STATUS taken at the sender, %0d lane releases, %0d DATA and NAK checked against the hold",
             name, status_taken, released_total, hold_checked);
    for (int l = 0; l < 8; l++) begin
      if (hold_breaks[l] > 0) $display("INFO %s model: lane %0d carried %0d DATA and NAK while held", name, l, hold_breaks[l]);
    end
    if (nak_gap_min >= 0) begin
      $display("INFO %s model: NAK to first replay copy %0d to %0d cycles, %0d rounds inside the holdoff", name,
               nak_gap_min, nak_gap_max, held_rounds);
    end
  endfunction

  // INITs sent in a cycle range whose payload matches value under mask
  function int inits_between(longint from_cycle, longint to_cycle, bit [5:0] mask, bit [5:0] value);
    int count = 0;
    foreach (init_cycle[i]) begin
      if (init_cycle[i] >= from_cycle && init_cycle[i] <= to_cycle && (init_fields[i] & mask) == value) count++;
    end
    return count;
  endfunction

  function bit was_lost(longint index);
    return destroyed_copies.exists(index) || maybe_lost.exists(index);
  endfunction

  // PREDICTIONS
  function longint expected_dups();
    longint dups = 0;
    foreach (good_copies[i]) if (good_copies[i] > 1) dups += good_copies[i] - 1;
    return dups;
  endfunction

  // Numbers the far RX must have found lost: a destroyed first copy with no
  // good copy arriving soon enough to beat the loss rule
  function longint lost_lower_bound();
    longint count = 0;
    foreach (destroyed_first[i]) begin
      if (!first_good_replay_rx.exists(i) || first_good_replay_rx[i] > destroyed_first_rx[i] + 300) count++;
    end
    return count;
  endfunction

  function int check_replayed();
    int missing = 0;
    foreach (destroyed_first[i]) begin
      if (!replays.exists(i)) begin
        if (missing < 5) env.error($sformatf("%s: flit %0d was lost on the lanes and never replayed", name, i));
        missing++;
      end
    end
    return missing;
  endfunction

  // LINK STATE CHECKS
  // A DOWN spell runs from the cycle after LINK_CTRL bit 0 rises to two
  // cycles after it falls. Slots formed before it are sent as formed, and a
  // slot is formed 5 beats ahead of its first beat, about 12 beats before
  // its last bit leaves, so the check starts about twice that into it.
  function void note_down(longint from_cycle, longint to_cycle, bit [1:0] epoch);
    down_from.push_back(from_cycle);
    down_to.push_back(to_cycle);
    down_epoch.push_back(epoch);
  endfunction

  function void check_link_flit(gfl_lane_model lane, gfl_ref_flit_t flit);
    longint margin = lane.rate == GFL_TB_NRZ ? 64 : 32;
    foreach (down_from[i]) begin
      if (flit.cycle < down_from[i] + margin || flit.cycle > down_to[i]) continue;
      down_flits++;
      if (flit.ftype != GFL_TYPE_INIT || flit.seq != GFL_SEQ_NONE || flit.ack != GFL_SEQ_NONE ||
          flit.epoch != down_epoch[i] || flit.payload[5:0] != 6'(down_epoch[i])) begin
        env.error($sformatf("%s: lane %0d slot %0d sent type %0d seq %0d ack %0d epoch %0d fields 0x%02h while DOWN, expected INIT with mark and ack 4095, epoch %0d and no echo",
                            name, lane.lane, flit.slot, flit.ftype, flit.seq, flit.ack, flit.epoch,
                            flit.payload[5:0], down_epoch[i]));
      end
    end
    // A sender that is not UP starts a new numbering, and the last counts
    // of its next STATUS 0 need not match those of the one before
    if (flit.ftype == GFL_TYPE_INIT && !flit.payload[GFL_INIT_SENDER_UP_BIT]) begin
      status_last[lane.lane] = -1;
      status_fields.delete();
    end
    if (flit.ftype == GFL_TYPE_STATUS) check_status_sent(lane, flit);
  endfunction

  // Copies of one STATUS leave within a few codewords of each other, so
  // masks are compared only between copies that close
  function void check_status_sent(gfl_lane_model lane, gfl_ref_flit_t flit);
    int number = int'(flit.payload[GFL_STATUS_NUM_LSB+:GFL_STATUS_NUM_W]);
    bit [GFL_TB_STATUS_LASTS_W+15:0] fields = {gfl_ref_status_lasts(flit.payload), flit.payload[15:0]};
    int last = status_last[lane.lane];
    status_checked++;
    if (last >= 0 && (number == last || 16'(number - last) >= 16'd32768)) begin
      env.error($sformatf("%s: lane %0d sent STATUS %0d after STATUS %0d", name, lane.lane, number, last));
    end
    status_last[lane.lane] = number;
    if (status_fields.exists(number) && flit.cycle - status_sent_at[number] < 2000 && status_fields[number] != fields) begin
      env.error($sformatf("%s: lane %0d STATUS %0d with last counts and masks 0x%030h, another copy had 0x%030h",
                          name, lane.lane, number, fields, status_fields[number]));
    end
    status_fields[number] = fields;
    status_sent_at[number] = flit.cycle;
  endfunction

  function void link_flit_arrived(gfl_lane_model lane, gfl_ref_flit_t flit, longint rx_cycle);
    if (flit.ftype inside {GFL_TYPE_NULL, GFL_TYPE_DATA, GFL_TYPE_NAK}) begin
      plain_rx_at[rx_cycle] = plain_rx_at.exists(rx_cycle) ? plain_rx_at[rx_cycle] + 1 : 1;
    end else begin
      control_rx_at[rx_cycle] = control_rx_at.exists(rx_cycle) ? control_rx_at[rx_cycle] + 1 : 1;
    end
    if (flit.ftype == GFL_TYPE_STATUS) begin
      gfl_tb_status_rx_t entry;
      entry.number = int'(flit.payload[GFL_STATUS_NUM_LSB+:GFL_STATUS_NUM_W]);
      entry.masks = flit.payload[15:0];
      entry.lasts = gfl_ref_status_lasts(flit.payload);
      entry.epoch = flit.epoch;
      entry.tx_lane = lane.lane;
      entry.rx_cycle = rx_cycle;
      status_rx.push_back(entry);
      env.model[1-dir].take_status(entry);
    end
    if (flit.ftype == GFL_TYPE_INIT) env.model[1-dir].peer_init(flit.epoch);
  endfunction

  // RESTARTED LANE CHECKS
  // After rst_n the lane is not held, after a stop it is until released
  function void lane_started(int lane, bit from_reset, longint cycle);
    lane_waiting[lane] = !from_reset;
    sent_since[lane] = '0;
    lane_start[lane] = cycle;
    lane_release[lane] = -1;
    hold_breaks[lane] = 0;
  endfunction

  function void lane_codeword(int lane, int count);
    sent_since[lane][count] = 1'b1;
  endfunction

  function void forget_status();
    kept_valid = 1'b0;
    far_locked = 8'h00;
  endfunction

  function void peer_init(bit [1:0] init_epoch);
    if (kept_valid && init_epoch != kept_epoch) kept_valid = 1'b0;
  endfunction

  // A good STATUS of the peer reached this sender's RX
  function void take_status(gfl_tb_status_rx_t entry);
    if (kept_valid && entry.epoch == kept_epoch && 16'(entry.number - kept_number) >= 16'd32768) return;
    kept_valid = 1'b1;
    kept_number = entry.number;
    kept_epoch = entry.epoch;
    far_locked = entry.masks[7:0];
    status_taken++;
    for (int l = 0; l < 8; l++) begin
      bit [GFL_TB_STATUS_LAST_W-1:0] last = entry.lasts[l*GFL_TB_STATUS_LAST_W+:GFL_TB_STATUS_LAST_W];
      if (!lane_waiting[l] || !entry.masks[l] || !last[GFL_LF_COUNT_W]) continue;
      if (!sent_since[l][last[GFL_LF_COUNT_W-1:0]]) continue;
      lane_waiting[l] = 1'b0;
      lane_release[l] = entry.rx_cycle;
      released_total++;
      $display("INFO %s: lane %0d started at %0d released by STATUS %0d with last count %0d, at the RX at %0d", name, l,
               lane_start[l], entry.number, last[GFL_LF_COUNT_W-1:0], entry.rx_cycle);
    end
  endfunction

  // The restarted stream carries only flits written after the restart,
  // because the stop discards what was queued or handed to the framer, so
  // no DATA or NAK in it is excused as in flight. A STATUS is taken no
  // earlier than the cycle its last beat reaches the RX port, the lane can
  // take DATA and NAK from two cycles after that, and the flit's first beat
  // leaves after it is queued. A first beat up to 2 cycles after the
  // arrival is therefore an error. The RX decode latency and the 5 beats by
  // which the framer requests a slot ahead of its first beat are slack.
  function void check_hold(gfl_lane_model lane, gfl_ref_flit_t flit);
    int l = lane.lane;
    string kind = flit.ftype == GFL_TYPE_DATA ? "DATA" : "NAK";
    hold_checked++;
    if (!lane_waiting[l] && (lane_release[l] < 0 || flit.first_cycle > lane_release[l] + 2)) return;
    hold_breaks[l]++;
    if (hold_breaks[l] > 1) return;
    if (lane_waiting[l]) begin
      env.error($sformatf("%s: lane %0d carried %s %0d (count %0d slot %0d, first beat at %0d) after its restart at %0d, before a STATUS taken showed a codeword of the restarted stream",
                          name, l, kind, flit.seq, flit.cw_count, flit.slot, flit.first_cycle, lane_start[l]));
    end else begin
      env.error($sformatf("%s: lane %0d carried %s %0d (count %0d slot %0d) with its first beat at %0d, too soon after the releasing STATUS reached the RX at %0d",
                          name, l, kind, flit.seq, flit.cw_count, flit.slot, flit.first_cycle, lane_release[l]));
    end
  endfunction

  // A released lane that is the only lane with data enabled must take DATA
  // while the sender holds a flit it accepted after the last reset and the
  // last INIT of either end and has not sent, its window is open and
  // neither end sends INIT. The bound allows for the ack timeout and is far
  // beyond any wait for a slot.
  function void check_progress(longint cycle, bit [7:0] data_lanes, int window, bit quiet_link, longint last_init,
                               longint last_reset);
    int l = -1;
    longint bound = 20000 + 2 * ack_timeout;
    gfl_tb_sent_t newest;
    bit waiting_flit = 1'b0;
    if (env.board[dir].expected.size() > 0) begin
      newest = env.board[dir].expected[env.board[dir].expected.size()-1];
      waiting_flit = newest.index > newest_sent && newest.accept_cycle > last_init && newest.accept_cycle > last_reset;
    end
    if ($countones(data_lanes) == 1) for (int k = 0; k < 8; k++) if (data_lanes[k]) l = k;
    if (!anchored || !quiet_link || l < 0 || lane_waiting[l] || !far_locked[l] || !waiting_flit ||
        newest_sent - acked >= longint'(window) - 8) begin
      progress_since = -1;
      return;
    end
    if (progress_since < 0 || last_data_tx > progress_since || last_init > progress_since) begin
      progress_since = cycle;
    end else if (cycle - progress_since > bound) begin
      env.error($sformatf("%s: lane %0d, the only data lane, released and far-locked, took no DATA for %0d cycles with flit %0d accepted and not sent (last sent %0d, acked %0d)",
                          name, l, cycle - progress_since, newest_sent + 1, newest_sent, acked));
      progress_since = cycle;
    end
  endfunction

  // Good flits of a kind that reached the far RX in a cycle range
  function longint plain_between(longint from_cycle, longint to_cycle);
    longint count = 0;
    foreach (plain_rx_at[c]) if (c >= from_cycle && c <= to_cycle) count += plain_rx_at[c];
    return count;
  endfunction

  function longint control_between(longint from_cycle, longint to_cycle);
    longint count = 0;
    foreach (control_rx_at[c]) if (c >= from_cycle && c <= to_cycle) count += control_rx_at[c];
    return count;
  endfunction

  function longint codewords_between(int rx_lane, longint from_cycle, longint to_cycle);
    longint count = 0;
    foreach (rx_cw_cycles[rx_lane][i]) begin
      if (rx_cw_cycles[rx_lane][i] >= from_cycle && rx_cw_cycles[rx_lane][i] <= to_cycle) count++;
    end
    return count;
  endfunction
endclass

// LANE HEALTH
// The health bit of every RX lane of one receiving end, predicted from the
// codewords its lanes decoded. The window count of a lane starts at its
// first decoded codeword after lock, which the model learns by anchoring
// against LANE_CNT_CODEWORDS. Until then the codewords are kept aside.
typedef struct {
  longint cycle;
  bit destroyed;
  int errors;
} gfl_tb_cw_note_t;

class gfl_tb_health_model;
  string name;
  int window;
  int corr_limit;
  int uncorr_limit;
  int clean_need;

  bit following[8];
  longint followed_until[8];  // end of the last stretch followed, -1 for none
  gfl_tb_cw_note_t waiting[8][$];  // delivered since the window restarted, before the anchor
  int count[8];
  longint corrected[8];
  int uncorrectable[8];
  bit bad[8];
  int clean_run[8];
  bit healthy[8];
  longint change_cycle[8][$];
  bit change_value[8][$];
  int windows_bad[8];
  int windows_clean[8];
  int falls_corrected[8];  // bit cleared by corrected symbols
  int falls_uncorr[8];

  function new(string name);
    this.name = name;
    configure(GFL_RST_HEALTH_WINDOW, GFL_RST_HEALTH_CORR, GFL_RST_HEALTH_UNCORR, GFL_RST_HEALTH_CLEAN);
    for (int l = 0; l < 8; l++) restart(l, 1'b1, 0);
  endfunction

  // Zero acts as one in HEALTH_WINDOW and HEALTH_CLEAN
  function void configure(int window, int corr_limit, int uncorr_limit, int clean_need);
    this.window = window == 0 ? 1 : window;
    this.corr_limit = corr_limit;
    this.uncorr_limit = uncorr_limit;
    this.clean_need = clean_need == 0 ? 1 : clean_need;
  endfunction

  // rst_n sets the bit, and a lane soft reset and a loss of lock clear it.
  // All three restart the window and the run of clean windows.
  function void restart(int lane, bit set_bit, longint cycle);
    followed_until[lane] = following[lane] ? cycle : -1;
    following[lane] = 1'b0;
    waiting[lane].delete();
    count[lane] = 0;
    corrected[lane] = 0;
    uncorrectable[lane] = 0;
    bad[lane] = 1'b0;
    clean_run[lane] = 0;
    note(lane, set_bit, cycle);
  endfunction

  function void note(int lane, bit value, longint cycle);
    healthy[lane] = value;
    change_cycle[lane].push_back(cycle);
    change_value[lane].push_back(value);
  endfunction

  function void codeword(int lane, bit destroyed, int errors, longint cycle);
    gfl_tb_cw_note_t entry;
    if (following[lane]) begin
      apply(lane, destroyed, errors, cycle);
      return;
    end
    entry.cycle = cycle;
    entry.destroyed = destroyed;
    entry.errors = errors;
    waiting[lane].push_back(entry);
  endfunction

  // A codeword that makes its window bad also ends the run of clean
  // windows, and a window ending in that codeword counts as bad.
  function void apply(int lane, bit destroyed, int errors, longint cycle);
    count[lane]++;
    if (destroyed) uncorrectable[lane]++;
    else corrected[lane] += errors;
    if (!bad[lane] && (corrected[lane] > corr_limit || uncorrectable[lane] > uncorr_limit)) begin
      bad[lane] = 1'b1;
      clean_run[lane] = 0;
      if (healthy[lane]) begin
        if (uncorrectable[lane] > uncorr_limit) falls_uncorr[lane]++;
        else falls_corrected[lane]++;
        note(lane, 1'b0, cycle);
      end
    end
    if (count[lane] < window) return;
    if (bad[lane]) windows_bad[lane]++;
    else begin
      windows_clean[lane]++;
      clean_run[lane]++;
      if (clean_run[lane] >= clean_need && !healthy[lane]) note(lane, 1'b1, cycle);
    end
    count[lane] = 0;
    corrected[lane] = 0;
    uncorrectable[lane] = 0;
    bad[lane] = 1'b0;
  endfunction

  // decoded is the lane's LANE_CNT_CODEWORDS since the window restarted, as
  // read in the setup cycle at_cycle. A codeword that reached the RX within
  // margin cycles before it may or may not be counted yet, so the anchor is
  // refused then and the caller reads again.
  function bit anchor(int lane, longint decoded, longint at_cycle, int margin = 24);
    longint delivered = 0;
    longint skip;
    gfl_tb_cw_note_t notes[$];
    foreach (waiting[lane][i]) begin
      if (waiting[lane][i].cycle > at_cycle - margin && waiting[lane][i].cycle <= at_cycle) return 1'b0;
      if (waiting[lane][i].cycle <= at_cycle - margin) delivered++;
    end
    if (decoded > delivered) begin
      $display("INFO %s health: lane %0d counted %0d codewords at %0d, %0d delivered by then", name, lane, decoded,
               at_cycle, delivered);
      return 1'b0;
    end
    skip = delivered - decoded;
    notes = waiting[lane];
    waiting[lane].delete();
    following[lane] = 1'b1;
    foreach (notes[i]) if (i >= skip) apply(lane, notes[i].destroyed, notes[i].errors, notes[i].cycle);
    $display("INFO %s health: lane %0d anchored at %0d, %0d codewords before the first decoded one", name,
             lane, at_cycle, skip);
    return 1'b1;
  endfunction

  function bit followed(int lane, longint cycle);
    return following[lane] || cycle <= followed_until[lane];
  endfunction

  function bit value_at(int lane, longint cycle);
    bit value = 1'b1;
    foreach (change_cycle[lane][i]) begin
      if (change_cycle[lane][i] > cycle) break;
      value = change_value[lane][i];
    end
    return value;
  endfunction

  // Values a register read set up at cycle may show, when the register
  // follows the bit within lag cycles: bit 0 set if 0 is allowed, bit 1 if 1
  function bit [1:0] allowed(int lane, longint cycle, int lag);
    bit [1:0] values = 2'b00;
    values[value_at(lane, cycle - lag)] = 1'b1;
    foreach (change_cycle[lane][i]) begin
      if (change_cycle[lane][i] > cycle - lag && change_cycle[lane][i] <= cycle) values[change_value[lane][i]] = 1'b1;
    end
    return values;
  endfunction

  function int changes(int lane);
    return change_cycle[lane].size() - 1;
  endfunction

  function void summary();
    for (int l = 0; l < 8; l++) begin
      if (windows_bad[l] + windows_clean[l] == 0) continue;
      $display("INFO %s health: lane %0d, %0d clean and %0d bad windows, %0d falls by corrected symbols, %0d by uncorrectable codewords, %0d changes",
               name, l, windows_clean[l], windows_bad[l], falls_corrected[l], falls_uncorr[l], changes(l));
    end
  endfunction
endclass

// INTERRUPTS
// Enables as last written at one end, and the rules that tie IRQ_STATUS to
// LANE_IRQ_STATUS, the counters and the irq port.
class gfl_tb_irq_model;
  string name;
  bit [7:0] enable;
  bit [23:0] lane_enable;

  function new(string name);
    this.name = name;
    enable = 8'h00;
    lane_enable = GFL_RST_LANE_IRQ_ENABLE;
  endfunction

  function bit lane_cause(bit [23:0] lane_status);
    return (lane_status & lane_enable) != 0;
  endfunction

  function bit irq_level(bit [7:0] status);
    return (status & enable) != 0;
  endfunction

  // Link counters behind each counted cause, by index in the counter block
  static function bit counts_for(int cause, int counter);
    case (cause)
      GFL_IRQ_PROTOCOL: return counter == 10 || counter == 11;
      GFL_IRQ_ACK_TIMEOUT: return counter == 6;
      GFL_IRQ_NAK_DROP: return counter == 3;
      GFL_IRQ_CRC_ERR: return counter == 7;
      default: return 1'b0;
    endcase
  endfunction

  static function string cause_name(int cause);
    case (cause)
      GFL_IRQ_LINK_UP: return "LINK_UP";
      GFL_IRQ_LINK_DOWN: return "LINK_DOWN";
      GFL_IRQ_LANE: return "LANE";
      GFL_IRQ_PROTOCOL: return "PROTOCOL";
      GFL_IRQ_ACK_TIMEOUT: return "ACK_TIMEOUT";
      GFL_IRQ_NAK_DROP: return "NAK_DROP";
      GFL_IRQ_CRC_ERR: return "CRC_ERR";
      GFL_IRQ_UNCORR: return "UNCORR";
      default: return "?";
    endcase
  endfunction
endclass
