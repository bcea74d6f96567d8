-- SIZES
const
  SEQ_SPACE: 8;
  WINDOW: 4;
  RAM_SLOTS: 4;                -- slots by seq mod RAM_SLOTS, equal to the window
  BANKS: 2;                    -- bank by the low sequence bits
  QUEUE_DEPTH: 2;              -- replay requests waiting for the RAM
  MAX_ACK_STEP: 2;             -- numbers one ack can retire in a cycle
  MAX_BANK_WAIT: 2;            -- cycles a read may lose to writes in a row

  -- Rule switches, true is the adopted rule
  DROP_COVERED: true;          -- drop a queued replay an ack has covered
  WRITE_SEES_ACK: true;        -- the window check uses this cycle's ack

type
  seq_t: 0..SEQ_SPACE - 1;
  count_t: 0..SEQ_SPACE;
  slot_t: 0..RAM_SLOTS - 1;
  bank_t: 0..BANKS - 1;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  ack_step_t: 0..MAX_ACK_STEP;
  wait_t: 0..MAX_BANK_WAIT + 1;

  -- Ghost contents of a flit, its number and lap, and whether it is still
  -- unacked in this session
  content_t: record
    seq: seq_t;
    lap: boolean;
    live: boolean;
  end;

  request_t: record
    seq: seq_t;
    lap: boolean;                -- ghost, lap when the NAK was taken
    covered: boolean;            -- an ack has retired it since
  end;

  read_stage_t: record
    valid: boolean;
    request: request_t;
    data: content_t;
  end;

var
  next_seq: seq_t;
  next_lap: boolean;
  oldest: seq_t;
  ram: array [slot_t] of content_t;
  queue: array [queue_index_t] of request_t;
  queue_count: queue_count_t;
  read_s1: read_stage_t;
  bank_wait: wait_t;

-- SEQUENCE ARITHMETIC
function dist(base: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_SPACE - base) % SEQ_SPACE;
end;

function outstanding(): count_t;
begin
  return dist(oldest, next_seq);
end;

function in_window(o: seq_t; n: seq_t): boolean;
begin
  return dist(o, n) < outstanding();
end;

function lap_of(n: seq_t): boolean;
begin
  if n < next_seq then
    return next_lap;
  else
    return !next_lap;
  end;
end;

function bank_of(n: seq_t): bank_t;
begin
  return n % BANKS;
end;

function slot_of(n: seq_t): slot_t;
begin
  return n % RAM_SLOTS;
end;

procedure queue_pop();
begin
  for i: queue_index_t do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
  bank_wait := 0;
end;

procedure flush();
begin
  next_seq := 0;
  next_lap := false;
  oldest := 0;
  undefine queue;
  queue_count := 0;
  undefine read_s1;
  read_s1.valid := false;
  bank_wait := 0;
end;

startstate "after rst_n"
begin
  for i: slot_t do
    ram[i].live := false;
  end;
  flush();
end;

-- ONE CLOCK CYCLE
-- write: a client flit is written at next_seq
-- ack_step: numbers the peer ack retires this cycle
-- nak: a NAK record asks for this number (SEQ_SPACE for none)
-- lane_ready: the replay lane accepts the stage 1 flit
ruleset write: boolean; ack_step: ack_step_t; nak: 0..SEQ_SPACE; lane_ready: boolean do
  rule "clock"
    ack_step <= outstanding()
    & (nak = SEQ_SPACE | (nak < SEQ_SPACE & in_window(oldest, nak)))
    & (!write | (WRITE_SEES_ACK & outstanding() - ack_step < WINDOW)
              | (!WRITE_SEES_ACK & outstanding() < WINDOW))
  ==>
  var new_oldest: seq_t;
      head: request_t;
      write_bank_busy: boolean;
  begin
    new_oldest := (oldest + ack_step) % SEQ_SPACE;

    -- stage 1 to the lane
    if read_s1.valid & lane_ready then
      assert read_s1.data.seq = read_s1.request.seq
             & read_s1.data.lap = read_s1.request.lap
             & read_s1.data.live
        "replay carries data not written at its number in this session";
      undefine read_s1;
      read_s1.valid := false;
    end;

    -- stage 0, drop covered requests, then read unless the bank is written
    write_bank_busy := false;
    if write then
      write_bank_busy := true;
    end;
    if queue_count > 0 then
      head := queue[0];
      if DROP_COVERED & head.covered then
        queue_pop();
      elsif !read_s1.valid then
        if write & bank_of(next_seq) = bank_of(head.seq) then
          assert bank_wait < MAX_BANK_WAIT "replay read starved by writes";
          bank_wait := bank_wait + 1;
        else
          read_s1.valid := true;
          read_s1.request := head;
          read_s1.data := ram[slot_of(head.seq)];
          queue_pop();
        end;
      end;
    end;

    -- client write
    if write then
      if !isundefined(ram[slot_of(next_seq)].seq) then
        assert !ram[slot_of(next_seq)].live
               | !in_window(new_oldest, ram[slot_of(next_seq)].seq)
          "write over a flit not yet acked";
      end;
      ram[slot_of(next_seq)].seq := next_seq;
      ram[slot_of(next_seq)].lap := next_lap;
      ram[slot_of(next_seq)].live := true;
      next_seq := (next_seq + 1) % SEQ_SPACE;
      if next_seq = 0 then
        next_lap := !next_lap;
      end;
    end;

    -- ack retirement, checked against every queue entry
    for i: slot_t do
      if ram[i].live then
        if !in_window(new_oldest, ram[i].seq) then
          ram[i].live := false;
        end;
      end;
    end;
    oldest := new_oldest;
    for i: queue_index_t do
      if i < queue_count then
        if !in_window(oldest, queue[i].seq) then
          queue[i].covered := true;
        end;
      end;
    end;

    -- NAK record
    if nak < SEQ_SPACE & queue_count < QUEUE_DEPTH then
      if in_window(oldest, nak) then
        queue[queue_count].seq := nak;
        queue[queue_count].lap := lap_of(nak);
        queue[queue_count].covered := false;
        queue_count := queue_count + 1;
      end;
    end;
  end;
end;

rule "link re-initializes"
  true
==>
begin
  for i: slot_t do
    ram[i].live := false;
  end;
  flush();
end;

-- PROPERTIES
invariant "window bound"
  outstanding() <= WINDOW;

invariant "uncovered requests are inside the window"
  forall i: queue_index_t do
    i < queue_count -> (queue[i].covered | in_window(oldest, queue[i].seq))
  endforall;

liveness "replay path drains"
  queue_count = 0 & !read_s1.valid;
