// Spoils the codeword carrying the first transmission of chosen flits
class gfl_hook_first_tx extends gfl_tb_hook;
  int dir;
  longint targets[$];
  longint hit[$];

  function new(int dir);
    this.dir = dir;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir != dir) return 1'b0;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_DATA && !flits[k].replay) begin
        longint index = longint'(flits[k].payload[31:0]);
        foreach (targets[t]) begin
          if (targets[t] == index) begin
            targets.delete(t);
            hit.push_back(index);
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction
endclass

// Spoils chosen first transmissions, then the first NAK the far end sends
class gfl_hook_nak extends gfl_hook_first_tx;
  int naks_to_spoil;
  int naks_spoiled;

  function new(int dir);
    super.new(dir);
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (lane.dir != dir && naks_spoiled < naks_to_spoil) begin
      foreach (flits[k]) begin
        if (flits[k].ftype == GFL_TYPE_NAK) begin
          naks_spoiled++;
          return 1'b1;
        end
      end
    end
    return super.want_destroy(lane, flits);
  endfunction
endclass

// Spoils codewords carrying INIT at random while armed
class gfl_hook_init extends gfl_tb_hook;
  bit armed;
  int percent;
  int spoiled;
  gfl_tb_rng rng;

  function new(int seed);
    rng = new(seed, 7);
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    if (!armed) return 1'b0;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_INIT && rng.chance(percent, 100)) begin
        spoiled++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass

// A replayed DATA flit as it left its TX lane
typedef struct {
  longint index;
  int lane;
  longint cycle;
  bit spoiled;
} gfl_hook_replay_t;

// A NAK flit as it left its TX lane
typedef struct {
  longint cycle;
  int lane;
  bit [11:0] base;
  bit [511:0] map;
  bit spoiled;
} gfl_hook_nak_t;

// Spoils codewords by content or by lane and keeps a log of the first
// transmissions, replays and NAKs the lanes carried
class gfl_hook_select extends gfl_tb_hook;
  int dir;  // direction whose DATA is watched, NAKs come the other way

  // WHAT TO SPOIL
  longint targets[$];  // first transmissions whose codeword is spoiled
  int data_quota[8];  // next codewords with a first transmission, by lane
  int any_quota[8];  // next codewords of any content, by lane
  int replay_quota[longint];  // next replays of a number
  bit first_round[longint];  // every replay of a number in its first round
  longint round_end[longint];  // end of that round, 100 cycles from its first copy
  int nak_quota;  // next codewords carrying a NAK
  int nak_window;  // after a spoil by quota, every NAK codeword for this many cycles
  longint nak_spoil_until;
  bit every_nak;  // every codeword carrying a NAK

  // LOG
  longint spoiled[$];  // first transmissions in spoiled codewords
  int spoiled_lane[longint];
  int spoiled_codewords[8];
  int naks_spoiled;
  int first_lane[longint];
  longint first_cycle[longint];
  longint first_data_cycle[8];
  gfl_hook_replay_t replays[$];
  int replay_count[longint];
  gfl_hook_nak_t naks[$];

  function new(int dir);
    this.dir = dir;
    nak_spoil_until = -1;
    foreach (first_data_cycle[l]) first_data_cycle[l] = -1;
  endfunction

  function bit is_target(longint index);
    foreach (targets[t]) if (targets[t] == index) return 1'b1;
    return 1'b0;
  endfunction

  function void drop_target(longint index);
    longint kept[$];
    foreach (targets[t]) if (targets[t] != index) kept.push_back(targets[t]);
    targets = kept;
  endfunction

  function bit naks_toward(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    bit carries = 1'b0;
    int first = naks.size();
    bit spoil;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_NAK) begin
        gfl_hook_nak_t entry;
        entry.cycle = lane.env.cycle;
        entry.lane = lane.lane;
        entry.base = flits[k].payload[11:0];
        entry.map = flits[k].payload[543:32];
        naks.push_back(entry);
        carries = 1'b1;
      end
    end
    spoil = carries && (every_nak || nak_quota > 0 || lane.env.cycle <= nak_spoil_until);
    if (spoil) begin
      if (nak_quota > 0) begin
        nak_quota--;
        if (nak_window > 0) nak_spoil_until = lane.env.cycle + nak_window;
      end
      naks_spoiled++;
      for (int i = first; i < naks.size(); i++) naks[i].spoiled = 1'b1;
    end
    return spoil;
  endfunction

  virtual function bit want_destroy(gfl_lane_model lane, ref gfl_ref_flit_t flits[$]);
    longint now = lane.env.cycle;
    int l = lane.lane;
    bit spoil = 1'b0;
    bit has_first = 1'b0;
    if (lane.dir != dir) return naks_toward(lane, flits);

    // decide
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_DATA && flits[k].payload[39:32] == 8'(dir + 1)) begin
        longint index = longint'(flits[k].payload[31:0]);
        if (!flits[k].replay) begin
          has_first = 1'b1;
          if (is_target(index)) spoil = 1'b1;
        end else if (replay_quota.exists(index) && replay_quota[index] > 0) begin
          replay_quota[index]--;
          spoil = 1'b1;
        end else if (first_round.exists(index)) begin
          if (!round_end.exists(index)) round_end[index] = now + 100;
          if (now <= round_end[index]) spoil = 1'b1;
        end
      end
    end
    if (!spoil && has_first && data_quota[l] > 0) begin
      data_quota[l]--;
      spoil = 1'b1;
    end
    if (!spoil && any_quota[l] > 0) begin
      any_quota[l]--;
      spoil = 1'b1;
    end

    // log
    if (spoil) spoiled_codewords[l]++;
    foreach (flits[k]) begin
      if (flits[k].ftype == GFL_TYPE_DATA && flits[k].payload[39:32] == 8'(dir + 1)) begin
        longint index = longint'(flits[k].payload[31:0]);
        if (!flits[k].replay) begin
          first_lane[index] = l;
          first_cycle[index] = now;
          if (first_data_cycle[l] < 0) first_data_cycle[l] = now;
          if (spoil) begin
            spoiled.push_back(index);
            spoiled_lane[index] = l;
            drop_target(index);
          end
        end else begin
          gfl_hook_replay_t entry;
          entry.index = index;
          entry.lane = l;
          entry.cycle = now;
          entry.spoiled = spoil;
          replays.push_back(entry);
          replay_count[index] = replay_count.exists(index) ? replay_count[index] + 1 : 1;
        end
      end
    end
    return spoil;
  endfunction

  // First NAK flit naming a number, from a cycle on; -1 when none
  function int nak_naming(longint index, longint from_cycle = 0);
    foreach (naks[i]) begin
      int offset = int'((12'(index) - naks[i].base) & 12'hfff);
      if (naks[i].cycle >= from_cycle && offset < 512 && naks[i].map[offset]) return i;
    end
    return -1;
  endfunction
endclass
