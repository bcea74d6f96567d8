Protocol models
===============

We checked the link protocol and the replay pipeline with two Murphi models
before writing their RTL. Both run with ``make model`` (rumur, C compiled with
``-O2 -mcx16``), which fails when a model reports an error or gives no result
within 300 s. The models are in ``model/``.

The link model
--------------

``model/link.m`` works at the level of flits. Two sides, A and B, each have a
TX and an RX half joined by two lanes per direction. A lane is an ordered
channel two flits deep that can lose its head flit (a whole codeword) at any
time, and the receiver takes the head of either lane, so skew between lanes
is arbitrary. Sizes:

=====================  =====
item                   value
=====================  =====
sequence space         8
window                 2
lanes per direction    2
lane depth             2
epochs                 4
resets per run         2
search depth           20 rules
=====================  =====

The model covers sequence assignment and the window, lane marks (G for NULL
and control flits, P per RX lane with its active bit), the loss rule, NAK
flits, go-back replay with per-number holdoff bits, the ack timeout,
cumulative acks after delivery with the window check on the peer ack, the
INIT handshake with epochs, echo-valid and the sender-state bit, and
``rst_n`` or a link soft reset of either side at any point. Every timer is a
nondeterministic event, so every timing of it is covered.

Ghost state checks the results. Each flit carries the number of re-inits its
sender has made since forming it, and each RX holds the same count for the
peer session it paired with when it went UP. The properties are:

- the RX client takes flit E only from the peer session it paired with, so
  delivery is in order and exactly once within a session, and no flit of an
  old session is delivered;
- a TX retires a number only after the peer client has taken it;
- a DATA number ahead of the resequencer window, or a peer ack past N-1, is
  an error;
- a lane mark never moves backwards, and no NAK is sent while the first copy
  of the number is still queued behind the mark of an active lane;
- an UP side takes a mark or an ack only from a flit of the peer session it
  paired with;
- holdoff bits are set only inside the TX window, and the resequencer holds
  nothing outside its window or while the side is not UP;
- no state is stuck (rumur's stuck deadlock check).

Only A's client sends data. B's TX sends NULL, NAK and INIT flits, which
carry its acks. The RTL rules are the same in both directions, and
``DATA_FROM_B`` turns the second direction on at a much larger state count.

Timing assumptions
~~~~~~~~~~~~~~~~~~

A model with unbounded lane delay can't show a 2-bit epoch safe, because a
flit can outlive any number of sessions. The model therefore states the
timing that the hardware guarantees, as guards on its rules:

- A guard time ends only once every flit that it covers has arrived or been
  lost. Flits carry a ghost bit per side for this.
- The ack timeout and the end of a holdoff period fire only with no flit in
  flight, because both outlast a round trip.
- A new number is assigned only while every flit in flight and every lane mark
  is within half the sequence space of it. Lane latency is far below the time
  to send 2048 flits, and every lane sends a slot per codeword.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The full state space exceeded 15 M states without finishing in five minutes,
so the search is bounded at depth 20. On eight threads the bounded search
does not reach the same states in every run, and two runs of the present
model gave 1.7 M and 3.9 M states in 90 s and 250 s, on a machine shared with
other jobs. Every counterexample below was found within that depth. The
following are not modelled:

- liveness. Rumur's liveness check did not finish at this size, so the rules
  that exist only to avoid a hang (the echo check, answering by sender state,
  re-init on a wrong echo) are argued, not checked. A run with the echo check
  off reports no error;
- STATUS flits, lane lock and its loss, and lane add and remove. STATUS
  carries a mark and an ack like a NULL, and the RTL sends it only while UP,
  so the NULL rule of rule 2 covers it;
- selective replay, which the link model replaces by go-back replay (the
  replay pipeline model has it);
- RX backpressure, since the RX client takes a flit as soon as it is in
  order;
- more than two resets per run, or epochs at reset other than 0, so four soft
  resets in a row are not run. The same hazard is reached by ``rst_n`` with
  an epoch equal to the one the peer stored, which is covered;
- NULL and control flits are formed only into an empty lane, and a NULL only
  while either side has unacked data.

The replay pipeline model
-------------------------

``model/replay_pipe.m`` follows the TX half of selective replay cycle by cycle,
from the client beat to the replay buffer read. One ``clock`` rule is one
cycle, and its parameters are the inputs of that cycle: the flits of a client
beat (0 to 2), a NAK record, and whether the replay output queue has room for
a read. Acks, the ack timeout, the end of a holdoff period and a
re-initialization are rules of their own between two clocks, which is the same
as taking them at the end of the cycle before. Two acks before one clock are
two acks in one cycle.

The pipeline is the one in the Interface specification (Replay, Requests that
meet):

- tready is a register. It is high while N - O + 2 <= W, taken from N after
  the beat of the cycle and from O. A beat is numbered in the cycle it is taken
  and written to slot seq mod 4 two cycles later, and the write has its bank
  in that cycle.
- An ack moves O for the next cycle. The holdoff bits of the numbers it
  retired clear one cycle after that.
- A NAK record joins a queue of two records, or is dropped when the queue is
  full.
- Once the scan register is empty, the head record is loaded into it, masked
  with [O, N) and both holdoff vectors.
- The scan moves the lowest remaining position into the candidate register,
  one number per cycle.
- The issue stage checks its candidate against O, N and both holdoff vectors
  in the cycle of the read, and drops it when the check fails. A pending ack
  timeout goes first and reads O whatever its holdoff. A read waits while its
  bank is written or the output queue has no room. Every read sets the bit of
  its number in the this-period vector.
- At the end of a holdoff period the this-period vector becomes the
  last-period vector and the this-period vector clears.

N in the load mask and the issue check is the written pointer (sp_next_seq),
one past the last number written to the replay buffer, and not the ingress N.
Sizes:

===========================  =======================================
item                         value
===========================  =======================================
sequence space               8
window                       4
RAM slots                    4, by seq mod 4
banks                        2, by seq[0], 1RW
holdoff vectors              2 of 4 bits, by seq mod 4
client beat                  1 or 2 flits, written 2 cycles later
NAK record                   base a multiple of 2, map of 4 numbers
NAK queue                    2 records
NAK records queued per run   3
===========================  =======================================

Ghost state carries the number and lap of every stored flit and of the read
that set each holdoff bit. The properties are:

- a replay read is of a number in [O, N) as O stands in the cycle of the read,
  so never of a number already acked, and it returns the flit written at that
  number in this lap, which is the flit the output queue later offers;
- a write never replaces a flit that is not yet acked, so it never takes the
  slot of a waiting read of a live number;
- the client never gets a number past the window (N - O <= W);
- a holdoff bit is set only for a number that is unacked, or retired by an ack
  whose clear is still due. S+4 therefore never inherits the holdoff of S, and
  a NAKed number is skipped only for its own replay of this or the last
  period. Every other number a record names leaves the pipeline by a read or
  because an ack retired it, so nothing is lost;
- from every state the NAK queue, the scan register, the candidate and a
  pending timeout can drain (rumur liveness), so nothing deadlocks.

The run fails unless each of these cases is reached: an ack retiring a number
between its scan and its read, a candidate dropped by holdoff, a read waiting
for a write to its bank, a new flit written to the slot of a waiting read,
the ack timeout meeting a scanned number, an ack retiring a number that a
queued NAK names, a NAK dropped with the queue full and a record loaded across
the sequence wrap. The model has 895,004 states. The search is complete,
liveness included, and took 170 to 180 s (about 115 s for the search and the
rest for liveness) on an eight-core machine shared with other jobs.

Two reductions keep the run within five minutes. Every state is stored
shifted by an even amount so that N is 0 or 1, with the RAM and the holdoff
vectors rotated to match. A shift by an even amount changes no bank, NAK base
parity or order, and ``CANONICAL`` turns it off for readable traces. A run
without the shift, bounded at 18 rules (696,389 states, no liveness), also
finds no error and reaches every case above. A queued
record also drops the numbers an ack retires, which its load would mask
anyway. This holds because a record waits a few tens of cycles, far less than
a lap of 4096 numbers.

What the replay pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The output queue and the lanes. Room for a read is a free input in every
  cycle, so every pattern of lane backpressure is covered, but the queue's
  credit count is not checked.
- More than three queued NAK records per run, records naming more than two
  numbers or two numbers with a gap, and NAKs naming a number that is already
  acked or not yet written when they arrive. The far RX can't NAK a number
  before it was sent, and an older number goes the same way as one an ack
  retires while the record waits.
- Stale, duplicate and wrong acks, which retire nothing, and acks past the
  written pointer, which the far RX can't send.
- The ack timer's count. The timeout is a free event in any cycle where N
  differs from O, which also covers a timer that kept counting while N = O.
- Four banks. A two-flit beat holds both of the model's banks, so a read can
  wait for writes longer than in the product, where it waits at most one
  cycle. This only adds waiting.
- The two DOWN cycles of a re-initialization, which the model replaces by one
  flush of everything, writes and reads in flight included.

Rules the replay pipeline model settled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With every switch at its adopted value the model found no counterexample.
Each switch below restores a reading of the rules that the model rejects, and
the run then fails as shown. Traces were taken with ``CANONICAL`` off.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - switch
     - case
     - rule
   * - ``CHECK_WRITTEN``
     - Flit 0 is numbered, and the ack timeout fires in the next cycle,
       because its timer ran while N = O. The issue stage checks O = 0
       against the ingress N = 1, passes and reads slot 0 a cycle before flit
       0 is written. The replay carries the flit left there before.
     - The load mask and the issue check use the written pointer. The ack
       timer counts only while N differs from O.
   * - ``RECHECK_WAITING``
     - Flits 0 and 1 are written and NAKed. Candidate 0 passes its check in
       a cycle where the output queue has no room, and an ack retires 0 while
       it waits. The next cycle reads 0 without a new check. Had the wait
       lasted until flit 4 was written to slot 0, the replay would have
       carried flit 4 as number 0.
     - A read that waits is checked again in every cycle, against O, N and
       holdoff as they stand in the cycle of the read.
   * - ``READY_SEES_BEAT``
     - tready is registered from N before the cycle's beat. Beats of 1, 2
       and 2 flits are taken in three cycles in a row, and N - O reaches 5
       with W = 4. Two cycles later flit 4 would be written over flit 0,
       which is not acked.
     - The tready register is set from N after the beat taken in the same
       cycle.
   * - ``INGRESS_MARGIN``
     - With N - O + 1 <= W, a two-flit beat at N - O = 3 takes N - O to 5.
     - The margin is the largest beat, 2 flits.
   * - ``CLEAR_DELAYED``
     - The ack clears holdoff at the edge where O moves, and a read's set of
       the same bit in that cycle wins. Flits 0 to 2 are written, the ack
       timeout reads 0 and an ack retires 0 in the same cycle. Bit 0 stays
       set after 0 is acked, so a NAK for 4 would be skipped for up to two
       holdoff periods.
     - The clear follows O by one cycle, as specified, or wins over a set of
       the same bit in the same cycle.

Rows 31 to 34 of the design review have directed top-level tests
(top_timeout_first_flit, top_recheck_waiting, top_ready_sees_beat,
top_clear_delayed). top_ready_sees_beat also checks that N - O never passes
the window, which is the overrun of row 35.


Rules decided
-------------

These are the rules the models settled. The Interface specification (Link
protocol) takes them over with two differences. The RX does not know W, so
rules 8 and 9 use 1024 in its place. The first release does not build the
INIT in place of NULL of rule 2. The RTL now builds it, also in the DOWN
cycles of a re-initialization, and sends STATUS only while UP for the same
reason. The model has no DOWN state, and a DOWN side's INIT (new epoch, no
valid echo, sender-is-UP 0) is the INIT the model's side sends first after its
flush, so the model covers it. With NULLs in DOWN, a side whose epoch came
round to the stored one after four link soft resets would have been the
``INIT_INSTEAD_OF_NULL`` counterexample again, which the model's two resets
per run cannot reach. Rules 16 to
19 settle what the Interface specification (TX client, Replay) leaves open:
which N the replay checks use, a new check for a read that waits, the N that
the tready register sees and the order of a holdoff clear and set.

#. An INIT payload carries the sender's epoch, an echo-valid bit, the peer
   epoch last seen, and a sender-up bit.
#. A side in INIT sends INIT on its lanes at a set rate and, in a slot with
   nothing queued, forms INIT instead of NULL. A NULL from a side in INIT
   would carry the ack and mark of flushed state to a peer that may still
   hold the same epoch, which the run with NULLs allowed shows
   (``INIT_INSTEAD_OF_NULL``, counterexamples below). The side stores
   the epoch of every INIT it takes and sets echo-valid. It goes UP on an
   INIT whose echo is valid and equals its own epoch.
#. After every re-initialization (``rst_n``, link soft reset or a protocol
   re-init) a side drops every received flit, INIT included, for an init
   guard time. That guard must exceed one round trip, which is both lane
   latencies, the largest skew and the INIT answer delay. INITs are sent
   meanwhile.
#. A side in INIT drops every flit except INIT, and STATUS, which updates
   lane status only. The resequencer, lane marks, acks and NAK state are left
   alone, and replay recovers new data dropped this way.
#. An UP side drops every non-INIT flit whose epoch is not the stored peer
   epoch.
#. An UP side that takes an INIT acts as follows. For an UP guard time after
   going UP (longer than lane latency plus skew), INITs with another peer
   epoch, without a valid echo, or with a wrong echo from an UP sender are
   ignored. After it, each of these causes a re-init, and the INIT that
   caused it is not stored. An INIT with the stored peer epoch from a sender
   still in INIT is answered with one INIT, rate-limited, whatever it echoes.
   An INIT from an UP sender is never answered.
#. A peer ack is taken from any good non-INIT flit with the current peer
   epoch while UP. An ack less than half the sequence space behind O-1 is
   older and ignored. One in [O-1, N-1] retires up to itself. Any other is a
   protocol error.
#. The resequencer enters a number in [E, E+W), treats one in [E-2048, E) as
   a duplicate, and counts any other as a protocol error. A replay can still
   be in flight after E has moved more than W past it, so the duplicate range
   must be half the sequence space, not W.
#. Loss rule. A number S in [E, E+W) that is not entered is lost when at least
   one lane is active and every active lane's mark is at or past S, compared
   within half the sequence space. Marks are flushed at re-init, and a lane
   becomes active with its first mark after that.
#. A control flit takes G when it is written into the lane queue, and a NULL
   when it is formed.
#. A lost number may be NAKed whenever its RX NAK timer allows, and its timer
   bits clear when E passes it.
#. In the link model, a NAK for a number outside [O, N), or for one whose
   holdoff bit is set, is ignored. Any other NAK and the ack timeout (unacked
   flits, no replay running) start go-back replay from O. Each replayed
   number sets its holdoff bit, which the holdoff period and the ack that
   retires the number clear. The second release replays selectively, by
   rules 16 to 20.
#. Re-initialization flushes the list in the architecture and also the
   pending INIT answer, echo-valid, the stored peer epoch, both guard timers,
   the holdoff vectors and the replay request queue.
#. In the first release's go-back replay path, a queued replay request is
   checked against every ack in every cycle while it waits, not only at the
   head of the queue. A request covered by an ack is dropped before it reads
   the RAM.
#. In the same path, the write window check may use the ack of the same
   cycle. A write to the bank of the request at the head of the queue makes
   that request wait a cycle.
#. The load mask and the issue check of selective replay take N as the
   written pointer (sp_next_seq), not the ingress N. The ack timer counts
   only while N differs from O.
#. A replay read is checked against O, N and both holdoff vectors in the
   cycle of the read, and again in every cycle it waits for its bank, for
   room in the output queue or behind the ack timeout.
#. s_axis_tready is registered from N after the beat of the same cycle and
   needs N - O + 2 <= W, the margin being the largest beat.
#. An ack clears the holdoff bits of the numbers it retires one cycle after O
   moves. A clear in the cycle O moves must win over a read's set of the same
   bit.
#. A NAK record joins the queue at the end of the cycle it arrives in and is
   loaded in a later cycle, so an ack of the same cycle is applied first.

Counterexamples
---------------

Each of these is covered by a top-level test, listed with it in rows 17 to 24
and 36 of the Design review. The switch named with it in the model restores
the old rule. The last two were found by the first release's model of the go-back
replay path, which the replay pipeline model has replaced, so
``DROP_COVERED`` is no longer in the model. Their rule lives on as rule 17.
The replay pipeline model's own cases are listed with it above.

.. list-table::
   :header-rows: 1

   * - case
     - result
     - fix
   * - A is reset (``rst_n``) while B's INIT echoing A's old epoch 0 is on a
       lane. A takes it after reset, goes UP and sends DATA 0, which B,
       still paired with A's old session, delivers (``INIT_GUARD``).
     - old session mixed with new
     - init guard (rule 3)
   * - The same with a guard of one lane latency. A's old INIT reaches B just
       after A's reset, and B's answer to it reaches A after the guard
       (``INIT_GUARD_ROUND_TRIP``).
     - old session mixed with new
     - guard of one round trip (rule 3)
   * - B re-inits (epoch 0 to 1) while its epoch 0 INIT is on a slow lane. A
       goes UP on that INIT, then takes B's epoch 1 INIT, which was already
       in flight, and re-inits (``GUARD_ON_NEW_EPOCH``).
     - a session torn down by an INIT sent before it started
     - UP guard also covers a new peer epoch (rule 6)
   * - B's NULL with ack 7 (before delivery) arrives on lane 0 after a NULL
       with ack 0 on lane 1.
     - stale ack read as past N-1
     - half-space ack comparison (rule 7)
   * - DATA 0 is replayed after an ack timeout, the ack for 0 and 1 and
       DATA 2 overtake it, and it arrives with E = 3.
     - duplicate read as a protocol error
     - duplicate range of half the sequence space (rule 8)
   * - Lane 0 last carried a NULL with mark 7, formed before DATA 0. DATA 0
       to 2 go on lane 1, and DATA 3 then arrives on lane 0, half the
       sequence space past the old mark.
     - mark compared across a wrap
     - timing assumption, every lane sends a slot per codeword
   * - A goes UP with B's epoch 0 and sends DATA 0. B is reset by ``rst_n``,
       keeps epoch 0 and forms a NULL while in INIT. A, still UP, takes the
       NULL's flushed mark and ack as current (``INIT_INSTEAD_OF_NULL``).
     - marks and acks of a flushed session taken, so false losses and NAKs
     - INIT in place of NULL, STATUS only while UP (rule 2)
   * - A replay request waits behind a stalled read while the window moves a
       whole lap, and its number becomes valid again.
     - replay of the wrong lap
     - covered check on every queue entry each cycle (rule 14)
   * - With the covered check off, a request for 1 is queued, an ack retires
       1 and 2 while the read register is full, and the request then reads
       slot 1 (``DROP_COVERED``).
     - replay of a retired number
     - drop before the RAM read (rule 14)
