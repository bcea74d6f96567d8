-- SIZES
const
  SEQ_SPACE: 8;
  HALF_SPACE: 4;
  WINDOW: 2;
  LANES: 2;
  LANE_DEPTH: 2;
  EPOCHS: 4;
  AGE_MAX: 2;
  RESETS: 2;                   -- rst_n and link soft resets per run

  -- Side B sends no client data, so the data path runs A to B only
  DATA_FROM_B: false;

  -- Fix switches, true is the adopted rule
  ANSWER_BY_STATE: true;       -- answer INITs whose sender is in INIT
  ECHO_CHECK: true;            -- reinit on an INIT without a valid echo
  GUARD_ON_NEW_EPOCH: true;    -- guard time also covers a new peer epoch
  RESYNC_ON_BAD_ECHO: true;    -- reinit on an UP INIT echoing a wrong epoch
  INIT_INSTEAD_OF_NULL: true;  -- a side in INIT forms INIT, never NULL
  INIT_GUARD: true;            -- ignore all flits for a guard time after re-init
  INIT_GUARD_ROUND_TRIP: true; -- that guard covers a round trip, not one way

type
  seq_t: 0..SEQ_SPACE - 1;
  count_t: 0..SEQ_SPACE;
  epoch_t: 0..EPOCHS - 1;
  lane_t: 0..LANES - 1;
  side_t: 0..1;
  depth_t: 0..LANE_DEPTH;
  slot_t: 0..LANE_DEPTH - 1;
  age_t: 0..AGE_MAX;

  kind_t: enum { DATA, NUL, NAK, INIT };
  state_t: enum { LINK_INIT, LINK_UP };

  flit_t: record
    kind: kind_t;
    seq: seq_t;          -- DATA number, or the lane mark of NUL and NAK
    lost: seq_t;         -- NAK number
    ack: seq_t;
    epoch: epoch_t;
    replay: boolean;
    echo_valid: boolean; -- INIT fields
    echo: epoch_t;
    sender_up: boolean;
    age: age_t;          -- ghost, sender re-inits since the flit was formed
    blocks: array [side_t] of boolean;  -- ghost, holds that side's guard
  end;

  lane_stream_t: record
    count: depth_t;
    slots: array [slot_t] of flit_t;
  end;

  side_rec_t: record
    state: state_t;
    epoch: epoch_t;
    peer_valid: boolean;
    peer_epoch: epoch_t;
    guard_done: boolean;
    answer_due: boolean;
    answer_blocks: boolean;              -- ghost, answer predates a peer re-init
    peer_confirmed: boolean;             -- only for ANSWER_BY_STATE off

    -- TX
    next_seq: seq_t;
    oldest: seq_t;
    replay_busy: boolean;
    replay_seq: seq_t;
    holdoff: array [seq_t] of boolean;
    delivered: array [seq_t] of boolean;  -- ghost, peer client took it

    -- RX
    expected: seq_t;
    entered: array [seq_t] of boolean;
    entry_age: array [seq_t] of age_t;
    mark_active: array [lane_t] of boolean;
    mark: array [lane_t] of seq_t;
    pair_age: age_t;                      -- ghost, peer session we pair with
  end;

var
  side: array [side_t] of side_rec_t;
  lane: array [side_t] of array [lane_t] of lane_stream_t;  -- by sender
  resets_left: 0..RESETS;

-- SEQUENCE ARITHMETIC
function dist(base: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_SPACE - base) % SEQ_SPACE;
end;

function inc(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_SPACE;
end;

function dec(s: seq_t): seq_t;
begin
  return (s + SEQ_SPACE - 1) % SEQ_SPACE;
end;

function at_or_past(mark: seq_t; s: seq_t): boolean;
begin
  return dist(s, mark) < HALF_SPACE;
end;

function peer(s: side_t): side_t;
begin
  return 1 - s;
end;

function outstanding(s: side_t): count_t;
begin
  return dist(side[s].oldest, side[s].next_seq);
end;

function in_tx_window(s: side_t; n: seq_t): boolean;
begin
  return dist(side[s].oldest, n) < outstanding(s);
end;


-- LANE STREAMS
function has_room(sender: side_t; l: lane_t): boolean;
begin
  return lane[sender][l].count < LANE_DEPTH;
end;

procedure push(sender: side_t; l: lane_t; f: flit_t);
begin
  assert has_room(sender, l) "push to a full lane";
  lane[sender][l].slots[lane[sender][l].count] := f;
  lane[sender][l].count := lane[sender][l].count + 1;
end;

procedure pop(sender: side_t; l: lane_t);
begin
  for i: slot_t do
    if i + 1 < lane[sender][l].count then
      lane[sender][l].slots[i] := lane[sender][l].slots[i + 1];
    end;
  end;
  lane[sender][l].count := lane[sender][l].count - 1;
  undefine lane[sender][l].slots[lane[sender][l].count];
end;

-- FLIT FORMATION

-- True while flits formed before the peer's re-init are still on their way
-- here, so what this side sends now may rest on the peer's old session
function peer_guard_tainted(s: side_t): boolean;
var p: side_t;
begin
  p := peer(s);
  return side[p].state = LINK_INIT & !side[p].guard_done
    & exists l: lane_t do exists i: slot_t do
        i < lane[p][l].count & lane[p][l].slots[i].blocks[p]
      endexists endexists;
end;

function new_flit(s: side_t; k: kind_t): flit_t;
var f: flit_t;
begin
  undefine f;
  f.kind := k;
  f.epoch := side[s].epoch;
  f.age := 0;
  if k != INIT then
    f.ack := dec(side[s].expected);
  end;
  if k = NUL | k = NAK then
    f.seq := dec(side[s].next_seq);  -- lane mark G
  end;
  if k = INIT then
    f.echo_valid := side[s].peer_valid;
    if side[s].peer_valid then
      f.echo := side[s].peer_epoch;
    end;
    f.sender_up := side[s].state = LINK_UP;
  end;
  f.blocks[s] := false;
  f.blocks[peer(s)] := INIT_GUARD_ROUND_TRIP & peer_guard_tainted(s);
  return f;
end;

-- RE-INITIALIZATION
procedure reinit(s: side_t; new_epoch: epoch_t);
var p: side_t;
begin
  p := peer(s);

  -- link control
  side[s].state := LINK_INIT;
  side[s].epoch := new_epoch;
  side[s].peer_valid := false;
  undefine side[s].peer_epoch;
  side[s].guard_done := false;
  side[s].answer_due := false;
  side[s].answer_blocks := false;
  side[s].peer_confirmed := false;

  -- TX flush
  side[s].next_seq := 0;
  side[s].oldest := 0;
  side[s].replay_busy := false;
  undefine side[s].replay_seq;
  for n: seq_t do
    side[s].holdoff[n] := false;
    side[s].delivered[n] := false;
  end;

  -- RX flush
  side[s].expected := 0;
  for n: seq_t do
    side[s].entered[n] := false;
    undefine side[s].entry_age[n];
  end;
  for l: lane_t do
    side[s].mark_active[l] := false;
    undefine side[s].mark[l];
  end;
  undefine side[s].pair_age;

  -- ghost ages of everything s formed before
  for l: lane_t do
    for i: slot_t do
      if i < lane[s][l].count & lane[s][l].slots[i].age < AGE_MAX then
        lane[s][l].slots[i].age := lane[s][l].slots[i].age + 1;
      end;
    end;
  end;
  for n: seq_t do
    if side[p].entered[n] then
      if side[p].entry_age[n] < AGE_MAX then
        side[p].entry_age[n] := side[p].entry_age[n] + 1;
      end;
    end;
  end;
  if side[p].state = LINK_UP then
    if side[p].pair_age < AGE_MAX then
      side[p].pair_age := side[p].pair_age + 1;
    end;
  end;

  -- the guard outlasts everything now in flight, both ways
  for d: side_t do
    for l: lane_t do
      for i: slot_t do
        if i < lane[d][l].count then
          lane[d][l].slots[i].blocks[s] := true;
        end;
      end;
    end;
  end;
  if side[p].answer_due then
    side[p].answer_blocks := true;
  end;
end;

procedure go_up(s: side_t; f: flit_t);
var p: side_t;
begin
  p := peer(s);
  side[s].state := LINK_UP;
  side[s].guard_done := false;
  side[s].pair_age := f.age;
  for l: lane_t do
    for i: slot_t do
      if i < lane[p][l].count then
        if lane[p][l].slots[i].kind = INIT then
          lane[p][l].slots[i].blocks[s] := true;
        end;
      end;
    end;
  end;
end;

-- TX ACK AND REPLAY
procedure take_ack(s: side_t; a: seq_t);
var retire: count_t;
    n: seq_t;
begin
  if dist(a, dec(side[s].oldest)) < HALF_SPACE then
    return;  -- older than the last ack taken, from a slower lane
  end;
  retire := dist(dec(side[s].oldest), a);
  assert retire <= outstanding(s) "peer ack past N-1";
  n := side[s].oldest;
  for i: 1..WINDOW do
    if i <= retire then
      assert side[s].delivered[n] "retired before the peer delivered it";
      side[s].delivered[n] := false;
      side[s].holdoff[n] := false;
      n := inc(n);
    end;
  end;
  side[s].oldest := inc(a);
  if side[s].replay_busy then
    if side[s].oldest = side[s].next_seq then
      side[s].replay_busy := false;
      undefine side[s].replay_seq;
    elsif !in_tx_window(s, side[s].replay_seq) then
      side[s].replay_seq := side[s].oldest;
    end;
  end;
end;

procedure go_back(s: side_t);
begin
  if outstanding(s) > 0 then
    side[s].replay_busy := true;
    side[s].replay_seq := side[s].oldest;
  end;
end;

-- RX
function lost(s: side_t; n: seq_t): boolean;
var any_active: boolean;
    all_past: boolean;
begin
  if side[s].state != LINK_UP then
    return false;
  end;
  if dist(side[s].expected, n) >= WINDOW | side[s].entered[n] then
    return false;
  end;
  any_active := false;
  all_past := true;
  for l: lane_t do
    if side[s].mark_active[l] then
      any_active := true;
      if !at_or_past(side[s].mark[l], n) then
        all_past := false;
      end;
    end;
  end;
  return any_active & all_past;
end;

procedure move_mark(s: side_t; l: lane_t; m: seq_t);
begin
  if side[s].mark_active[l] then
    assert at_or_past(m, side[s].mark[l]) "lane mark moved backwards";
  end;
  side[s].mark_active[l] := true;
  side[s].mark[l] := m;
end;

procedure take_data(s: side_t; l: lane_t; f: flit_t);
var d: seq_t;
begin
  d := dist(side[s].expected, f.seq);
  if d < WINDOW then
    if !side[s].entered[f.seq] then
      side[s].entered[f.seq] := true;
      side[s].entry_age[f.seq] := f.age;
    end;
  else
    assert d >= HALF_SPACE "DATA ahead of the resequencer window";
  end;
  if !f.replay then
    move_mark(s, l, f.seq);
  end;
end;

procedure take_init(s: side_t; f: flit_t);
var p: side_t;
begin
  p := peer(s);
  if side[s].state = LINK_INIT then
    side[s].peer_valid := true;
    side[s].peer_epoch := f.epoch;
    if f.echo_valid then
      if f.echo = side[s].epoch then
        go_up(s, f);
      end;
    end;
  else
    if f.epoch != side[s].peer_epoch then
      if GUARD_ON_NEW_EPOCH & !side[s].guard_done then
        return;
      end;
      assert !f.blocks[s] "stale INIT tore down the session";
      reinit(s, (side[s].epoch + 1) % EPOCHS);
    elsif !f.echo_valid then
      if ECHO_CHECK & side[s].guard_done then
        reinit(s, (side[s].epoch + 1) % EPOCHS);
      end;
    elsif f.echo != side[s].epoch & f.sender_up then
      if RESYNC_ON_BAD_ECHO & side[s].guard_done then
        reinit(s, (side[s].epoch + 1) % EPOCHS);
      end;
    elsif ANSWER_BY_STATE then
      if !f.sender_up then
        side[s].answer_due := true;
      end;
    elsif !side[s].peer_confirmed then
      side[s].answer_due := true;
    end;
    if side[s].answer_due & INIT_GUARD_ROUND_TRIP
       & (f.blocks[p] | peer_guard_tainted(s)) then
      side[s].answer_blocks := true;
    end;
  end;
end;

procedure deliver(s: side_t);
var e: seq_t;
    p: side_t;
begin
  e := side[s].expected;
  p := peer(s);
  assert side[s].entry_age[e] = side[s].pair_age "delivered a flit of another session";
  if side[s].entry_age[e] = 0 then
    assert in_tx_window(p, e) "sender no longer holds the delivered flit";
    side[p].delivered[e] := true;
  end;
  side[s].entered[e] := false;
  undefine side[s].entry_age[e];
  side[s].expected := inc(e);
end;

-- The RX client is always ready, so release follows entry at once
procedure release(s: side_t);
begin
  while side[s].entered[side[s].expected] do
    deliver(s);
  end;
end;

procedure receive(s: side_t; l: lane_t; f: flit_t);
begin
  if side[s].state = LINK_INIT & !side[s].guard_done & INIT_GUARD then
    return;
  end;
  if f.kind = INIT then
    take_init(s, f);
    return;
  end;
  if side[s].state != LINK_UP then
    return;
  end;
  if f.epoch != side[s].peer_epoch then
    return;
  end;
  assert f.age = side[s].pair_age "mark or ack taken from another peer session";
  side[s].peer_confirmed := true;

  take_ack(s, f.ack);
  switch f.kind
  case DATA:
    take_data(s, l, f);
    release(s);
  case NUL:
    move_mark(s, l, f.seq);
  case NAK:
    move_mark(s, l, f.seq);
    if in_tx_window(s, f.lost) then
      if !side[s].holdoff[f.lost] then
        go_back(s);
      end;
    end;
  end;
end;

-- A NAK is false if the first transmission is still behind the mark
function first_copy_in_flight(s: side_t; n: seq_t): boolean;
var p: side_t;
begin
  p := peer(s);
  for l: lane_t do
    if side[s].mark_active[l] then
      for i: slot_t do
        if i < lane[p][l].count then
          if lane[p][l].slots[i].kind = DATA then
            if !lane[p][l].slots[i].replay
               & lane[p][l].slots[i].seq = n
               & lane[p][l].slots[i].age = side[s].pair_age then
              return true;
            end;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- START
startstate "both sides after rst_n"
begin
  undefine side;
  undefine lane;
  for s: side_t do
    for l: lane_t do
      lane[s][l].count := 0;
    end;
  end;
  for s: side_t do
    side[s].state := LINK_INIT;
    side[s].answer_due := false;
    for n: seq_t do
      side[s].entered[n] := false;
    end;
  end;
  for s: side_t do
    reinit(s, 0);
  end;
  resets_left := RESETS;
end;

-- Lane latency is far below the time to send half the sequence space, and
-- every lane sends a slot per codeword, so no flit in flight and no lane
-- mark is that far behind the next number
function recent(s: side_t): boolean;
var p: side_t;
    n: seq_t;
begin
  p := peer(s);
  n := inc(side[s].next_seq);
  for l: lane_t do
    if side[p].mark_active[l] then
      if dist(side[p].mark[l], n) >= HALF_SPACE then
        return false;
      end;
    end;
    for i: slot_t do
      if i < lane[s][l].count then
        if lane[s][l].slots[i].kind != INIT then
          if dist(lane[s][l].slots[i].seq, n) >= HALF_SPACE then
            return false;
          end;
        end;
      end;
      if i < lane[p][l].count then
        if lane[p][l].slots[i].kind != INIT then
          if dist(lane[p][l].slots[i].ack, n) >= HALF_SPACE then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

-- CLIENT AND TX
ruleset s: side_t; l: lane_t do
  rule "client sends a flit"
    (s = 0 | DATA_FROM_B) & side[s].state = LINK_UP
    & outstanding(s) < WINDOW & has_room(s, l) & recent(s)
  ==>
  var f: flit_t;
  begin
    f := new_flit(s, DATA);
    f.seq := side[s].next_seq;
    f.replay := false;
    push(s, l, f);
    side[s].delivered[side[s].next_seq] := false;
    side[s].next_seq := inc(side[s].next_seq);
  end;

  rule "replay one flit"
    side[s].replay_busy & has_room(s, l)
  ==>
  var f: flit_t;
      n: seq_t;
  begin
    n := side[s].replay_seq;
    f := new_flit(s, DATA);
    f.seq := n;
    f.replay := true;
    push(s, l, f);
    side[s].holdoff[n] := true;
    if inc(n) = side[s].next_seq then
      side[s].replay_busy := false;
      undefine side[s].replay_seq;
    else
      side[s].replay_seq := inc(n);
    end;
  end;

  -- NULLs matter only for marks and acks of unacked flits
  rule "form NULL"
    lane[s][l].count = 0
    & (side[s].state = LINK_UP | !INIT_INSTEAD_OF_NULL)
    & (outstanding(s) > 0 | outstanding(peer(s)) > 0)
  ==>
  begin
    push(s, l, new_flit(s, NUL));
  end;

  rule "send INIT"
    side[s].state = LINK_INIT & lane[s][l].count = 0
  ==>
  begin
    push(s, l, new_flit(s, INIT));
  end;

  rule "answer INIT"
    side[s].state = LINK_UP & side[s].answer_due & lane[s][l].count = 0
  ==>
  var f: flit_t;
  begin
    f := new_flit(s, INIT);
    f.blocks[peer(s)] := f.blocks[peer(s)] | side[s].answer_blocks;
    push(s, l, f);
    side[s].answer_due := false;
    side[s].answer_blocks := false;
  end;
end;

-- RX
ruleset s: side_t; l: lane_t do
  rule "receive a flit"
    lane[peer(s)][l].count > 0
  ==>
  var f: flit_t;
  begin
    f := lane[peer(s)][l].slots[0];
    pop(peer(s), l);
    receive(s, l, f);
  end;
end;

ruleset s: side_t; l: lane_t; n: seq_t do
  rule "send NAK"
    lost(s, n) & lane[s][l].count = 0
  ==>
  var f: flit_t;
  begin
    assert !first_copy_in_flight(s, n) "NAK while the first copy is behind an active lane mark";
    f := new_flit(s, NAK);
    f.lost := n;
    push(s, l, f);
  end;
end;

-- TIMERS
function lanes_empty(): boolean;
begin
  return forall d: side_t do forall l: lane_t do lane[d][l].count = 0
    endforall endforall;
end;

-- The ack timeout and the holdoff period outlast a round trip, so they end
-- only with nothing in flight
ruleset s: side_t do
  rule "ack timeout"
    side[s].state = LINK_UP & outstanding(s) > 0 & !side[s].replay_busy
    & lanes_empty()
  ==>
  begin
    go_back(s);
  end;

  rule "holdoff period ends"
    exists n: seq_t do side[s].holdoff[n] endexists & lanes_empty()
  ==>
  begin
    for n: seq_t do
      side[s].holdoff[n] := false;
    end;
  end;

  -- A guard outlasts the slowest lane and the answer delay, so it ends
  -- only once every flit it covers has arrived
  rule "guard time ends"
    !side[s].guard_done
    & !(side[peer(s)].answer_due & side[peer(s)].answer_blocks)
    & !exists d: side_t do exists l: lane_t do exists i: slot_t do
         i < lane[d][l].count & lane[d][l].slots[i].blocks[s]
       endexists endexists endexists
  ==>
  begin
    side[s].guard_done := true;
  end;
end;

-- FAULTS
ruleset s: side_t do
  rule "rst_n"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    reinit(s, 0);
  end;

  rule "link soft reset"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    reinit(s, (side[s].epoch + 1) % EPOCHS);
  end;
end;

ruleset s: side_t; l: lane_t do
  rule "lane loses a codeword"
    lane[s][l].count > 0
  ==>
  begin
    pop(s, l);
  end;
end;

-- PROPERTIES
invariant "holdoff only inside the TX window"
  forall s: side_t do forall n: seq_t do
    side[s].holdoff[n] -> in_tx_window(s, n)
  endforall endforall;

invariant "resequencer holds only window entries"
  forall s: side_t do forall n: seq_t do
    side[s].entered[n] -> dist(side[s].expected, n) < WINDOW
  endforall endforall;

invariant "nothing entered while not UP"
  forall s: side_t do
    side[s].state != LINK_UP ->
      forall n: seq_t do !side[s].entered[n] endforall
  endforall;
