// TX client source: random gaps and slot patterns, tagged payloads
class gfl_axis_source;
  string name;
  int id;  // 0 for A, 1 for B
  virtual gfl_tb_port_if vif;
  gfl_tb_env env;
  gfl_tb_rng rng;

  // KNOBS
  bit enabled;
  longint remaining;  // flits still to send
  int gap_pct;  // chance of an idle cycle between beats
  int weight_both;  // slot-valid 11
  int weight_low;  // 01
  int weight_high;  // 10
  int weight_none;  // 00
  bit lone;  // one flit at a time, sent once the previous one is delivered
  int lone_gap_max;

  // STATE
  bit offering;
  bit [1919:0] data;
  bit [1:0] user;
  longint next_index;
  int generation;
  longint lone_wait_until;
  longint sent_flits;
  longint offer_cycle;
  bit accepted_now;
  longint blocked_run;  // cycles offered without tready
  longint blocked_run_max;

  function new(string name, int id, virtual gfl_tb_port_if vif, gfl_tb_env env, int seed);
    this.name = name;
    this.id = id;
    this.vif = vif;
    this.env = env;
    rng = new(seed, 10 + id);
    gap_pct = 10;
    weight_both = 5;
    weight_low = 2;
    weight_high = 2;
    weight_none = 1;
    lone_gap_max = 60;
  endfunction

  function bit [1:0] pick_user();
    int total = weight_both + weight_low + weight_high + weight_none;
    int pick = rng.range(0, total - 1);
    if (remaining == 1) return rng.chance(1, 2) ? 2'b01 : 2'b10;
    if (pick < weight_both) return 2'b11;
    pick -= weight_both;
    if (pick < weight_low) return 2'b01;
    pick -= weight_low;
    if (pick < weight_high) return 2'b10;
    return 2'b00;
  endfunction

  function void build_beat();
    user = lone ? (rng.chance(1, 2) ? 2'b01 : 2'b10) : pick_user();
    data = '0;
    for (int w = 0; w < 60; w++) data[w*32+:32] = rng.next32();
    for (int slot = 0; slot < 2; slot++) begin
      if (user[slot]) begin
        data[slot*960+:960] = gfl_tb_make_payload(rng, next_index, id + 1, generation);
        next_index++;
        remaining--;
      end
    end
    offering = 1'b1;
  endfunction

  // rising edge
  function void sample(longint cycle);
    accepted_now = 1'b0;
    if (offering && vif.rst_n && !vif.s_axis_tready) begin
      blocked_run++;
      if (blocked_run > blocked_run_max) blocked_run_max = blocked_run;
    end else blocked_run = 0;
    if (offering && vif.s_axis_tvalid && vif.s_axis_tready) begin
      accepted_now = 1'b1;
      if (!vif.rst_n) env.error($sformatf("%s: beat accepted in reset", name));
      for (int slot = 0; slot < 2; slot++) begin
        if (user[slot]) begin
          env.flit_accepted(id, data[slot*960+:960], cycle);
          sent_flits++;
        end
      end
      offering = 1'b0;
      if (lone) lone_wait_until = -1;
    end
  endfunction

  // falling edge
  function void drive(longint cycle);
    if (!offering && enabled && remaining > 0) begin
      if (lone) begin
        if (lone_wait_until < 0 && env.outstanding(id) == 0) begin
          lone_wait_until = cycle + rng.range(1, lone_gap_max);
        end
        if (lone_wait_until >= 0 && cycle >= lone_wait_until) begin
          build_beat();
          offer_cycle = cycle + 1;
        end
      end else if (!rng.chance(gap_pct, 100)) begin
        build_beat();
        offer_cycle = cycle + 1;
      end
    end
    vif.s_axis_tvalid = offering;
    vif.s_axis_tdata = data;
    vif.s_axis_tuser = user;
  endfunction

  function void start(longint flits);
    remaining = flits;
    enabled = 1'b1;
    lone_wait_until = -1;
  endfunction
endclass

// RX client sink: random tready, long stalls on request
class gfl_axis_sink;
  string name;
  int id;
  virtual gfl_tb_port_if vif;
  gfl_tb_env env;
  gfl_tb_rng rng;

  // KNOBS
  int ready_pct;
  int stall_per_100k;  // chance per cycle of starting a long stall
  int stall_min;
  int stall_max;
  bit hold_low;

  // STATE
  bit ready;
  longint stall_until;
  bit waiting;
  bit [1919:0] held_data;
  bit [1:0] held_user;
  longint offer_start;  // first cycle the present beat was offered
  longint delivered_beats;

  function new(string name, int id, virtual gfl_tb_port_if vif, gfl_tb_env env, int seed);
    this.name = name;
    this.id = id;
    this.vif = vif;
    this.env = env;
    rng = new(seed, 20 + id);
    ready_pct = 80;
    stall_min = 1000;
    stall_max = 3000;
    offer_start = -1;
  endfunction

  // rising edge
  function void sample(longint cycle);
    bit valid = vif.m_axis_tvalid === 1'b1;
    if (waiting && vif.rst_n && env.soft_reset[1-id]) env.cover_rx_hold++;
    if (waiting && vif.rst_n) begin
      if (!valid) env.error($sformatf("%s: tvalid withdrawn before tready", name));
      else if (vif.m_axis_tdata !== held_data || vif.m_axis_tuser !== held_user)
        env.error($sformatf("%s: offered beat changed before tready", name));
    end
    waiting = 1'b0;
    if (!vif.rst_n) begin
      offer_start = -1;
      return;
    end
    if (valid && offer_start < 0) offer_start = cycle;
    if (valid && ready) begin
      if (vif.m_axis_tuser != 2'b01 && vif.m_axis_tuser != 2'b11) begin
        env.error($sformatf("%s: tuser %b delivered", name, vif.m_axis_tuser));
      end else begin
        env.flit_delivered(1 - id, vif.m_axis_tdata[959:0], cycle, offer_start);
        if (vif.m_axis_tuser[1]) env.flit_delivered(1 - id, vif.m_axis_tdata[1919:960], cycle, offer_start);
      end
      delivered_beats++;
      offer_start = -1;
    end else if (valid) begin
      waiting = 1'b1;
      held_data = vif.m_axis_tdata;
      held_user = vif.m_axis_tuser;
    end
  endfunction

  // falling edge
  function void drive(longint cycle);
    if (hold_low) ready = 1'b0;
    else if (stall_until > cycle) ready = 1'b0;
    else if (stall_per_100k > 0 && rng.chance(stall_per_100k, 100000)) begin
      stall_until = cycle + rng.range(stall_min, stall_max);
      ready = 1'b0;
    end else ready = rng.chance(ready_pct, 100);
    vif.m_axis_tready = ready;
  endfunction
endclass
