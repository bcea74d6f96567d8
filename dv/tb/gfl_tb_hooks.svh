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
