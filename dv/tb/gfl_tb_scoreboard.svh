// End-to-end check of one direction: every flit accepted at the source is
// delivered once, in order and intact. Across a re-initialization the
// flits accepted before the link was back up may be lost, and a flit
// accepted before the reset may not be delivered once the link is back up
// unless its beat was already on offer before then.
class gfl_tb_scoreboard;
  string name;
  int dir;
  gfl_tb_env env;
  gfl_tb_sent_t expected[$];
  longint accepted;
  longint delivered;
  longint lost_at_reset;
  longint reset_cycle;  // last reset event that may lose flits
  longint loss_allowed_until;  // flits accepted up to this cycle may be lost
  longint back_up_cycle;  // after this, old flits may no longer appear
  longint latency_max;
  longint delivery_log[$];  // delivery cycles, for goodput windows
  bit keep_log;

  function new(string name, int dir, gfl_tb_env env);
    this.name = name;
    this.dir = dir;
    this.env = env;
    reset_cycle = -1;
    loss_allowed_until = -1;
    back_up_cycle = -1;
  endfunction

  function void accept(bit [959:0] payload, longint cycle);
    gfl_tb_sent_t sent;
    sent.index = longint'(payload[31:0]);
    sent.payload = payload;
    sent.accept_cycle = cycle;
    expected.push_back(sent);
    accepted++;
  endfunction

  // A reset of either end: flits in flight may be lost from here until the
  // link is reported up again.
  function void reset_event(longint cycle);
    reset_cycle = cycle;
    loss_allowed_until = 64'h7fff_ffff_ffff_ffff;
    back_up_cycle = 64'h7fff_ffff_ffff_ffff;
  endfunction

  function void link_back_up(longint cycle);
    loss_allowed_until = cycle;
    back_up_cycle = cycle;
  endfunction

  // Returns the accept cycle of the delivered flit, or -1 on a mismatch
  function longint deliver(bit [959:0] payload, longint cycle, longint offer_start);
    longint index = longint'(payload[31:0]);
    gfl_tb_sent_t head;
    if (payload[959:928] != gfl_tb_checksum(payload)) begin
      env.error($sformatf("%s: delivered flit with a bad checksum (index field %0d)", name, index));
      return -1;
    end
    if (payload[39:32] != 8'(dir + 1)) begin
      env.error($sformatf("%s: delivered flit from source %0d", name, payload[39:32]));
      return -1;
    end
    if (expected.size() == 0) begin
      env.error($sformatf("%s: flit %0d delivered with nothing outstanding", name, index));
      return -1;
    end
    if (index < expected[0].index) begin
      env.error($sformatf("%s: flit %0d delivered again or out of order (next expected %0d)", name,
                          index, expected[0].index));
      return -1;
    end
    while (expected.size() > 0 && expected[0].index < index) begin
      head = expected.pop_front();
      if (head.accept_cycle > loss_allowed_until) begin
        env.error($sformatf("%s: flit %0d (accepted at %0d) missing, flit %0d delivered instead",
                            name, head.index, head.accept_cycle, index));
        return -1;
      end
      lost_at_reset++;
    end
    if (expected.size() == 0) begin
      env.error($sformatf("%s: flit %0d delivered but never accepted", name, index));
      return -1;
    end
    head = expected.pop_front();
    if (head.payload != payload) begin
      env.error($sformatf("%s: flit %0d payload differs", name, index));
      return -1;
    end
    if (reset_cycle >= 0 && head.accept_cycle < reset_cycle && cycle > back_up_cycle &&
        (offer_start < 0 || offer_start > back_up_cycle)) begin
      env.error($sformatf("%s: flit %0d accepted at %0d before the reset at %0d delivered at %0d after the link came back", name,
                          index, head.accept_cycle, reset_cycle, cycle));
    end
    delivered++;
    if (keep_log) delivery_log.push_back(cycle);
    return head.accept_cycle;
  endfunction

  // Flits that can no longer arrive are dropped at the end of a reset test
  function int undelivered();
    int missing = 0;
    foreach (expected[i]) begin
      if (expected[i].accept_cycle > loss_allowed_until) missing++;
    end
    return missing;
  endfunction
endclass
