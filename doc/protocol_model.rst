Protocol models
===============

We checked the link protocol and the replay buffer path with two Murphi
models before writing their RTL. Both run with ``make model`` (rumur, C
compiled with ``-O2 -mcx16``), which fails when a model reports an error or
gives no result within 300 s. The models are in ``model/``.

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
so the search is bounded at depth 20 (3.3 M states, under a minute on eight
threads). Every counterexample below was found within that
depth. The following are not modelled:

- liveness. Rumur's liveness check did not finish at this size, so the rules
  that exist only to avoid a hang (the echo check, answering by sender state,
  re-init on a wrong echo) are argued, not checked. A run with the echo check
  off reports no error;
- STATUS flits, lane lock and its loss, and lane add and remove;
- selective replay (it is in the replay path model);
- RX backpressure, since the RX client takes a flit as soon as it is in
  order;
- more than two resets per run, or epochs at reset other than 0, so four soft
  resets in a row are not run. The same hazard is reached by ``rst_n`` with
  an epoch equal to the one the peer stored, which is covered;
- NULL and control flits are formed only into an empty lane, and a NULL only
  while either side has unacked data.

The replay path model
---------------------

``model/replay_pipe.m`` is cycle by cycle. One rule is one clock, and its
parameters are the inputs of that cycle: a client write, the numbers an ack
retires (0 to 2), a NAK record and the lane ready for the replay output. A
separate rule re-initializes the link. Sizes:

=====================  =====
item                   value
=====================  =====
sequence space         8
window                 4
RAM slots              4, by seq mod 4
banks                  2, by seq[0], 1RW
replay request queue   2
read pipeline          RAM read, then one output register
=====================  =====

A write and a replay read on the same bank in one cycle let the write go
first. The window check for a write uses the ack of the same cycle. The
properties are:

- every replayed flit carries the data written at its number and is still
  unacked in the current session when it is read;
- no write replaces a flit that is not yet acked;
- a replay read waits for writes at most two cycles in a row;
- from every state, the request queue and the read pipeline can drain
  (rumur liveness). 53,727 states are checked in full.

Rules decided
-------------

These are the rules the models settled. The Interface specification (Link
protocol) takes them over with two differences. The RX does not know W, so
rules 8 and 9 use 1024 in its place. The first release does not build the
INIT in place of NULL of rule 2, which stays an open point there.

#. An INIT payload carries the sender's epoch, an echo-valid bit, the peer
   epoch last seen, and a sender-up bit.
#. A side in INIT sends INIT on its lanes at a set rate and, in a slot with
   nothing queued, forms INIT instead of NULL. A NULL from a side in INIT
   would carry the ack and mark of flushed state to a peer that may still
   hold the same epoch. The bounded run found no failure with NULLs allowed
   (``INIT_INSTEAD_OF_NULL``), so this rule is a precaution. The side stores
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
#. A NAK for a number outside [O, N), or for one whose holdoff bit is set, is
   ignored. Any other NAK and the ack timeout (unacked flits, no replay
   running) start go-back replay from O. Each replayed number sets its
   holdoff bit, which the holdoff period and the ack that retires the number
   clear.
#. Re-initialization flushes the list in the architecture and also the
   pending INIT answer, echo-valid, the stored peer epoch, both guard timers,
   the holdoff vectors and the replay request queue.
#. A queued replay request is checked against every ack in every cycle while
   it waits, not only at the head of the queue. A request covered by an ack
   is dropped before it reads the RAM.
#. The write window check may use the ack of the same cycle. A write to the
   bank of the request at the head of the queue makes that request wait a
   cycle.

Counterexamples
---------------

Each of these is covered by a top-level test, listed with it in rows 17 to 24
of the Design review. The switch named with it in the model restores the old
rule.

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
   * - A replay request waits behind a stalled read while the window moves a
       whole lap, and its number becomes valid again.
     - replay of the wrong lap
     - covered check on every queue entry each cycle (rule 14)
   * - With the covered check off, a request for 1 is queued, an ack retires
       1 and 2 while the read register is full, and the request then reads
       slot 1 (``DROP_COVERED``).
     - replay of a retired number
     - drop before the RAM read (rule 14)
