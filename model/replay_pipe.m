-- SIZES
const
  SEQ_SPACE: 8;
  GHOST_SPACE: 16;             -- sequence number and lap
  WINDOW: 4;
  RAM_SLOTS: 4;                -- slot and holdoff bit by seq mod 4
  BANKS: 2;                    -- bank by seq[0], 1RW
  MAP_SIZE: 4;                 -- numbers named by one NAK record
  BASE_STEP: 2;                -- a NAK base is a multiple of this
  QUEUE_DEPTH: 2;              -- NAK records
  MAX_BEAT: 2;                 -- flits in one client beat
  NONE: 16;                    -- holdoff bit clear
  NAK_NONE: 16;                -- no NAK this cycle
  NAK_BUDGET: 3;               -- NAK records queued in one run

  -- Rule switches, the adopted value first
  CANONICAL: true;             -- shift every state so that N is 0 or 1
  CHECK_WRITTEN: true;         -- replay checks use the written pointer, not ingress N
  RECHECK_WAITING: true;       -- a read that waits is checked again in its read cycle
  READY_SEES_BEAT: true;       -- the registered tready counts this cycle's beat
  INGRESS_MARGIN: 2;           -- tready needs N - O + 2 <= W
  CLEAR_DELAYED: true;         -- holdoff clears a cycle after O moves, not with it

type
  seq_t: 0..SEQ_SPACE - 1;
  distance_t: 0..SEQ_SPACE - 1;
  ghost_t: 0..GHOST_SPACE - 1;
  content_t: 0..NONE;
  slot_t: 0..RAM_SLOTS - 1;
  position_t: 0..MAP_SIZE - 1;
  map_t: array [position_t] of boolean;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  beat_t: 0..MAX_BEAT;
  retired_t: 0..WINDOW;

  record_t: record
    base: seq_t;
    map: map_t;
  end;

  candidate_t: record
    valid: boolean;
    seq: seq_t;
    checked: boolean;          -- passed once, used only without RECHECK_WAITING
  end;

  -- The ghost number of the read that set the bit, NONE for a clear bit
  holdoff_t: array [slot_t] of content_t;

var
  next_ghost: ghost_t;         -- N with its lap
  oldest: seq_t;               -- O
  stage1: beat_t;              -- flits numbered last cycle
  stage2: beat_t;              -- flits numbered two cycles ago, written this cycle
  ram: array [slot_t] of ghost_t;
  queue: array [queue_index_t] of record_t;
  queue_count: queue_count_t;
  scan: record_t;
  candidate: candidate_t;
  timeout_pending: boolean;
  holdoff_this: holdoff_t;
  holdoff_last: holdoff_t;
  retired: retired_t;          -- numbers the last cycle's acks retired
  naks_left: 0..NAK_BUDGET;    -- ghost
  read_slot: 0..RAM_SLOTS;     -- bit set by the last clock, only without CLEAR_DELAYED

-- SEQUENCE ARITHMETIC
function dist(low: seq_t; high: seq_t): distance_t;
begin
  return (high + SEQ_SPACE - low) % SEQ_SPACE;
end;

function in_range(n: seq_t; low: seq_t; high: seq_t): boolean;
begin
  return dist(low, n) < dist(low, high);
end;

function next_seq(): seq_t;
begin
  return next_ghost % SEQ_SPACE;
end;

function written_seq(): seq_t;
begin
  return (next_ghost + SEQ_SPACE - stage1 - stage2) % SEQ_SPACE;
end;

function check_limit(): seq_t;
begin
  if CHECK_WRITTEN then
    return written_seq();
  else
    return next_seq();
  end;
end;

-- s_axis_tready is a register set from N after the last beat and the O of
-- that cycle, which is the O before the last cycle's acks
function ready(): boolean;
var n: seq_t;
begin
  n := next_seq();
  if !READY_SEES_BEAT then
    n := (n + SEQ_SPACE - stage1) % SEQ_SPACE;
  end;
  return dist((oldest + SEQ_SPACE - retired) % SEQ_SPACE, n) + INGRESS_MARGIN <= WINDOW;
end;

function slot_of(n: seq_t): slot_t;
begin
  return n % RAM_SLOTS;
end;

function bank_of(n: seq_t): 0..BANKS - 1;
begin
  return n % BANKS;
end;

-- Ghost of a number d behind N
function ghost_back(d: 0..SEQ_SPACE): ghost_t;
begin
  return (next_ghost + GHOST_SPACE - d) % GHOST_SPACE;
end;

-- Ghost of n in the lap that ends at N
function ghost_of(n: seq_t): ghost_t;
var d: 0..SEQ_SPACE;
begin
  d := dist(n, next_seq());
  if d = 0 then
    d := SEQ_SPACE;
  end;
  return ghost_back(d);
end;

function ghost_dist(low: ghost_t; high: ghost_t): 0..GHOST_SPACE - 1;
begin
  return (high + GHOST_SPACE - low) % GHOST_SPACE;
end;

-- Ghost flit g is unacked and written, or retired by an ack whose holdoff
-- clear is still due
function owned(g: ghost_t; extra: retired_t): boolean;
var low: ghost_t;
begin
  low := ghost_back(dist(oldest, next_seq()) + extra);
  return ghost_dist(low, g) < ghost_dist(low, ghost_back(stage1 + stage2));
end;

function held(n: seq_t): boolean;
begin
  return holdoff_this[slot_of(n)] != NONE | holdoff_last[slot_of(n)] != NONE;
end;

function bank_written(n: seq_t): boolean;
begin
  for k: 0..MAX_BEAT - 1 do
    if k < stage2 & bank_of((written_seq() + k) % SEQ_SPACE) = bank_of(n) then
      return true;
    end;
  end;
  return false;
end;

function map_empty(m: map_t): boolean;
begin
  for p: position_t do
    if m[p] then
      return false;
    end;
  end;
  return true;
end;

-- A NAK names one number, or two in a row in one record, each written and
-- unacked when it is taken

function nak_first(nak: 0..NAK_NONE): seq_t;
begin
  return (oldest + nak / 4) % SEQ_SPACE;
end;

function nak_second(nak: 0..NAK_NONE): seq_t;
begin
  return (nak_first(nak) + nak % 4) % SEQ_SPACE;
end;

function nak_allowed(nak: 0..NAK_NONE): boolean;
begin
  return nak = NAK_NONE
         | ((naks_left > 0 | queue_count = QUEUE_DEPTH)
            & nak / 4 + nak % 4 < dist(oldest, written_seq())
            & nak % 4 <= 1
            & nak_first(nak) % BASE_STEP + nak % 4 < MAP_SIZE);
end;

function holdoff_set(): boolean;
begin
  for i: slot_t do
    if holdoff_this[i] != NONE | holdoff_last[i] != NONE then
      return true;
    end;
  end;
  return false;
end;

-- The record names a number in [low, high)
function names(r: record_t; low: seq_t; high: seq_t): boolean;
begin
  for p: position_t do
    if r.map[p] & in_range((r.base + p) % SEQ_SPACE, low, high) then
      return true;
    end;
  end;
  return false;
end;

procedure clear_scan();
begin
  undefine scan;
  for p: position_t do
    scan.map[p] := false;
  end;
end;

procedure clear_candidate();
begin
  undefine candidate;
  candidate.valid := false;
end;

procedure flush();
begin
  next_ghost := 0;
  oldest := 0;
  stage1 := 0;
  stage2 := 0;
  -- The RAM keeps flits from before, which are never this session's
  for i: slot_t do
    ram[i] := GHOST_SPACE - RAM_SLOTS + i;
    holdoff_this[i] := NONE;
    holdoff_last[i] := NONE;
  end;
  undefine queue;
  queue_count := 0;
  clear_scan();
  clear_candidate();
  timeout_pending := false;
  retired := 0;
  if !CLEAR_DELAYED then
    read_slot := RAM_SLOTS;
  end;
end;

-- Numbers shift by an even amount without changing banks, NAK bases or the
-- order of anything, so every state is stored with N at 0 or 1
function shift_content(c: content_t; shift: ghost_t): content_t;
begin
  if c = NONE then
    return NONE;
  end;
  return (c + GHOST_SPACE - shift) % GHOST_SPACE;
end;

-- A queued record drops the numbers an ack retires, which its load would mask
-- anyway, and its base moves up while its low positions are empty. This
-- holds while a record waits far less than a lap of the sequence space.
procedure trim_record(var r: record_t);
var number: seq_t;
begin
  for p: position_t do
    if r.map[p] then
      number := (r.base + p) % SEQ_SPACE;
      if !in_range(number, oldest, next_seq()) then
        r.map[p] := false;
      end;
    end;
  end;
  if map_empty(r.map) then
    undefine r.base;
  else
    while !r.map[0] & !r.map[1] do
      r.base := (r.base + BASE_STEP) % SEQ_SPACE;
      r.map[0] := r.map[2];
      r.map[1] := r.map[3];
      r.map[2] := false;
      r.map[3] := false;
    end;
  end;
end;

procedure normalize();
var shift: ghost_t;
    old_ram: array [slot_t] of ghost_t;
    old_this: holdoff_t;
    old_last: holdoff_t;
begin
  for i: queue_index_t do
    if i < queue_count then
      trim_record(queue[i]);
    end;
  end;
  if CANONICAL then
    shift := next_ghost - next_ghost % 2;
    old_ram := ram;
    old_this := holdoff_this;
    old_last := holdoff_last;
    for i: slot_t do
      ram[(i + GHOST_SPACE - shift) % RAM_SLOTS] := (old_ram[i] + GHOST_SPACE - shift) % GHOST_SPACE;
      holdoff_this[(i + GHOST_SPACE - shift) % RAM_SLOTS] := shift_content(old_this[i], shift);
      holdoff_last[(i + GHOST_SPACE - shift) % RAM_SLOTS] := shift_content(old_last[i], shift);
    end;
    next_ghost := next_ghost - shift;
    oldest := (oldest + GHOST_SPACE - shift) % SEQ_SPACE;
    for i: queue_index_t do
      if i < queue_count & !map_empty(queue[i].map) then
        queue[i].base := (queue[i].base + GHOST_SPACE - shift) % SEQ_SPACE;
      end;
    end;
    if !map_empty(scan.map) then
      scan.base := (scan.base + GHOST_SPACE - shift) % SEQ_SPACE;
    end;
    if candidate.valid then
      candidate.seq := (candidate.seq + GHOST_SPACE - shift) % SEQ_SPACE;
    end;
    if !CLEAR_DELAYED & read_slot < RAM_SLOTS then
      read_slot := (read_slot + GHOST_SPACE - shift) % RAM_SLOTS;
    end;
  end;
end;

startstate "after rst_n"
begin
  naks_left := NAK_BUDGET;
  flush();
end;

-- ONE CLOCK CYCLE
-- beat: flits of the client beat taken this cycle
-- nak: NAK record taken this cycle, (first - O) * 4 + gap, or NAK_NONE
-- room: the replay output queue has room for this cycle's read
ruleset beat: beat_t; nak: 0..NAK_NONE; room: boolean do
  rule "clock"
    (beat = 0 | ready())
    & (room | timeout_pending | candidate.valid)
    & nak_allowed(nak)
  ==>
  var limit: seq_t;
      write_low: seq_t;
      issued: boolean;
      read_seq: seq_t;
      read_ghost: ghost_t;
      queue_full: boolean;
      number: seq_t;
      passes: boolean;
      found: boolean;
      loaded: record_t;
  begin
    limit := check_limit();
    write_low := written_seq();
    queue_full := queue_count = QUEUE_DEPTH;
    issued := false;

    -- ISSUE, the ack timeout first
    cover "ack timeout and a scanned number in one cycle"
      timeout_pending & candidate.valid;
    if timeout_pending then
      if oldest = limit then
        timeout_pending := false;
      elsif room & !bank_written(oldest) then
        issued := true;
        read_seq := oldest;
        timeout_pending := false;
      end;
    elsif candidate.valid then
      passes := in_range(candidate.seq, oldest, limit) & !held(candidate.seq);
      if !RECHECK_WAITING & candidate.checked then
        passes := true;
      end;
      if !passes then
        cover "candidate dropped by an ack after its scan"
          !in_range(candidate.seq, oldest, limit);
        cover "candidate dropped by holdoff" held(candidate.seq);
        clear_candidate();
      elsif room & !bank_written(candidate.seq) then
        issued := true;
        read_seq := candidate.seq;
        clear_candidate();
      else
        cover "read waits for a write to its bank"
          room & bank_written(candidate.seq);
        if !RECHECK_WAITING then
          candidate.checked := true;
        end;
      end;
    end;

    -- REPLAY BUFFER READ
    if issued then
      assert in_range(read_seq, oldest, next_seq())
        "replay read of a number already acked";
      assert ram[slot_of(read_seq)] = ghost_of(read_seq)
        "replay read returns a flit other than its number's in this lap";
      read_ghost := ghost_of(read_seq);
    end;

    -- SCAN, or LOAD once the scan register is empty
    if !map_empty(scan.map) then
      if !candidate.valid then
        found := false;
        for p: position_t do
          if !found & scan.map[p] then
            found := true;
            scan.map[p] := false;
            candidate.valid := true;
            candidate.seq := (scan.base + p) % SEQ_SPACE;
            if !RECHECK_WAITING then
              candidate.checked := false;
            end;
          end;
        end;
        if map_empty(scan.map) then
          clear_scan();
        end;
      end;
    elsif queue_count > 0 then
      loaded := queue[0];
      for p: position_t do
        if loaded.map[p] then
          number := (loaded.base + p) % SEQ_SPACE;
          if !in_range(number, oldest, limit) | held(number) then
            loaded.map[p] := false;
          end;
        end;
      end;
      if !map_empty(loaded.map) then
        cover "record loaded across the sequence wrap"
          loaded.base + MAP_SIZE > SEQ_SPACE
          & exists p: position_t do loaded.map[p] & loaded.base + p < SEQ_SPACE endexists
          & exists p: position_t do loaded.map[p] & loaded.base + p >= SEQ_SPACE endexists;
        scan := loaded;
      end;
      for i: queue_index_t do
        if i + 1 < queue_count then
          queue[i] := queue[i + 1];
        end;
      end;
      queue_count := queue_count - 1;
      undefine queue[queue_count];
    end;

    -- NAK RECORD
    if nak != NAK_NONE then
      if queue_full then
        cover "NAK dropped with the queue full" true;
      else
        naks_left := naks_left - 1;
        queue[queue_count].base := nak_first(nak) - nak_first(nak) % BASE_STEP;
        for p: position_t do
          queue[queue_count].map[p] := p = nak_first(nak) % BASE_STEP
                                       | p = nak_first(nak) % BASE_STEP + nak % 4;
        end;
        queue_count := queue_count + 1;
      end;
    end;

    -- REPLAY BUFFER WRITE, which has its bank this cycle
    for k: 0..MAX_BEAT - 1 do
      if k < stage2 then
        number := (write_low + k) % SEQ_SPACE;
        assert !owned(ram[slot_of(number)], 0) "write over a flit not yet acked";
        cover "write to the slot of a waiting read"
          candidate.valid & slot_of(candidate.seq) = slot_of(number);
        ram[slot_of(number)] := ghost_of(number);
      end;
    end;

    -- INGRESS
    if beat > 0 then
      assert dist(oldest, next_seq()) + beat <= WINDOW
        "client beat numbered past the window";
    end;
    next_ghost := (next_ghost + beat) % GHOST_SPACE;
    stage2 := stage1;
    stage1 := beat;

    -- HOLDOFF, clear the numbers the last cycle retired, then set this read
    for k: 1..WINDOW do
      if CLEAR_DELAYED & k <= retired then
        holdoff_this[slot_of((oldest + SEQ_SPACE - k) % SEQ_SPACE)] := NONE;
        holdoff_last[slot_of((oldest + SEQ_SPACE - k) % SEQ_SPACE)] := NONE;
      end;
    end;
    if issued then
      holdoff_this[slot_of(read_seq)] := read_ghost;
    end;
    if !CLEAR_DELAYED then
      read_slot := issued ? slot_of(read_seq) : RAM_SLOTS;
    end;

    retired := 0;
    normalize();
  end;
end;

-- EVENTS BETWEEN CYCLES
-- Each is the same as taking it at the end of the cycle before, and two acks
-- before one clock are two acks in one cycle.

-- An ack moves O for the next cycle, and its holdoff clear follows a cycle
-- later. A stale or duplicate ack retires nothing and is left out.
ruleset step: 1..WINDOW do
  rule "peer ack"
    step <= dist(oldest, written_seq())
  ==>
  begin
    cover "ack retires a number a queued NAK names"
      queue_count > 0
      & names(queue[queue_count - 1], oldest, (oldest + step) % SEQ_SPACE);
    cover "ack retires the number scanned"
      candidate.valid & in_range(candidate.seq, oldest, (oldest + step) % SEQ_SPACE);
    if !CLEAR_DELAYED then
      -- the set of the same cycle wins over the clear
      for k: 0..WINDOW - 1 do
        if k < step & slot_of((oldest + k) % SEQ_SPACE) != read_slot then
          holdoff_this[slot_of((oldest + k) % SEQ_SPACE)] := NONE;
          holdoff_last[slot_of((oldest + k) % SEQ_SPACE)] := NONE;
        end;
      end;
    end;
    oldest := (oldest + step) % SEQ_SPACE;
    retired := retired + step;
    normalize();
  end;
end;

rule "ack timeout"
  !timeout_pending & oldest != next_seq()
==>
begin
  timeout_pending := true;
end;

rule "holdoff period ends"
  holdoff_set()
==>
begin
  holdoff_last := holdoff_this;
  for i: slot_t do
    holdoff_this[i] := NONE;
  end;
end;

rule "link re-initializes"
  true
==>
begin
  flush();
end;

-- PROPERTIES
invariant "window bound"
  dist(oldest, next_seq()) <= WINDOW;

invariant "holdoff only for unacked numbers or a clear due"
  forall i: slot_t do
    (holdoff_this[i] = NONE | owned(holdoff_this[i], retired))
    & (holdoff_last[i] = NONE | owned(holdoff_last[i], retired))
  endforall;

liveness "replay path drains"
  queue_count = 0 & map_empty(scan.map) & !candidate.valid & !timeout_pending;
