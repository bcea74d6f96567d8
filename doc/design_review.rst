Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. They worked concrete cases through
it, recomputed the budgets and reported only faults they could show (rows 1 to
11). A second review of the fixed plan's protocol and budgets gave rows 12 to
16. Every fix is now part of the Microarchitecture and Interface specification
documents.

A test marked planned is not yet in the suite. make model runs the protocol
model outside CI.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 33 22

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - The lane field led the codeword, but slots 1 to 4 are formed 6 to 25
       beats after beat 0 leaves. Forming all five slots first caps a lane at
       two data flits per codeword or delays a lone flit by a codeword.
     - serious
     - The lane field follows flit 4 at the start of beat 32, and flit k
       starts at message bit 1024k.
     - top_slot_positions (planned)
   * - 2
     - STATUS is queued on lane 0 with DATA 41 behind it and is stamped with
       mark 41 when its slot is formed. The far RX passes 41 before it
       arrives and NAKs it, and with go-back each false NAK replays the
       window, so NAKs feed each other in both directions.
     - serious
     - A control flit takes its mark when it is queued on its lane. A NULL
       takes it when formed, which happens only with the queue empty.
     - top_no_nak_under_load (planned), top_ctrl_ahead_of_data (planned)
   * - 3
     - B resets and sends INIT, A flushes and answers, and B goes UP on that
       one answer and stops sending INIT. A never sees its epoch echoed and
       waits forever. After rst_n, an epoch equal to the one the peer stored
       goes unnoticed.
     - serious
     - Three-way handshake with echo-valid. An UP side answers INITs from a
       sender still in INIT, an INIT without a valid echo after the guard time
       re-initializes, and a link-down timeout covers a vanished peer.
     - make model (planned), top_rst_n_traffic (planned),
       top_link_soft_reset (planned), top_rst_equal_epoch (planned),
       top_init_lost (planned)
   * - 4
     - After A resets, B takes a new epoch, but old DATA 700 still in a lane
       queue is stamped with it. B comes up with E = 0, the old 700 is
       delivered and the new 700 is dropped as a duplicate. Stale marks and a
       stale peer ack cause false losses or hold O.
     - serious, data corruption
     - A DATA flit's epoch is fixed when its number is assigned.
       Re-initialization flushes the lane queues, the dispatch and replay
       pipelines, G, the NAK state, the marks and the highest peer ack.
     - top_rst_n_traffic (planned)
   * - 5
     - With a fixed-latency decoder an NRZ flit takes about 186 cycles (22
       slot wait, 74 on the lane, 72 solver and Chien), over the 150-cycle
       target, which names no lane rate.
     - serious
     - A codeword with all-zero syndromes skips the solver and Chien search
       and leaves in arrival order, giving about 70 cycles at PAM4 and 118 at
       NRZ.
     - top_latency (planned)
   * - 6
     - Read as lane delay, a 1 us round trip gives a 1.8 us loop and 3.7 us to
       recover a loss, and no 1024-flit window with acks after delivery then
       reaches 98% goodput. Read as the complete loop it fits, but the
       range's 200 ns end is shorter than our own share of the loop.
     - serious
     - Targets are designed and measured for the complete-loop reading, the
       usual one for sizing a replay buffer. Goodput at 1 us and 2 us of lane
       round trip is reported beside it with the window bound.
     - top_goodput (planned)
   * - 7
     - S is replayed and acked, then S+1024 is lost in the same holdoff
       period, and its NAK is ignored because S's holdoff bit is still set.
       Recovery takes an extra RX NAK period.
     - minor
     - An ack clears the holdoff bits of the numbers it retires, and E
       passing a number clears its RX NAK timer bits.
     - top_holdoff_alias (planned)
   * - 8
     - A disabled framer's zero stream decodes as valid codewords, so the far
       lane stays locked until markers fail (about 105 us at the 1024
       interval) and its frozen mark stalls loss detection on every lane.
     - minor
     - A correctable codeword whose count does not follow the previous one
       drops lock at once.
     - top_lane_removal (planned), align_* (planned)
   * - 9
     - On a one-lane link between relock and the first mark, every active
       lane is trivially past every number, so flits still in the decoder are
       NAKed.
     - minor
     - The loss rule needs at least one active lane.
     - top_one_lane_relock (planned)
   * - 10
     - The budget used the average slot wait. The worst gap is slot 4 to the
       next slot 0 across a marker (11 cycles PAM4, 22 NRZ), and at zero skew
       40 flits meet at the merge at once.
     - minor
     - The budget uses the worst gaps, and the merge takes the lowest slot
       first across lanes.
     - top_latency (planned)
   * - 11
     - A full hunt over 160 offsets takes 160 marker periods, about 6 M cycles
       at 1024 codewords, too long for every simulation.
     - minor
     - Tests program 16 codewords per marker at both ends, and one aligner
       test locks at 1024 from an offset near zero.
     - align_* (planned)
   * - 12
     - After a link soft reset, old-session DATA still on the lanes reaches a
       side in INIT and is written into its resequencer, where the new
       session finds it.
     - serious, data corruption
     - Until UP a side drops every flit except INIT and STATUS, with no
       effect on the resequencer, marks, acks or NAK state.
     - top_link_soft_reset (planned), make model (planned)
   * - 13
     - A peer in INIT sends a NULL, which the UP side took as confirmation
       that the peer was up, so it stopped answering INITs and the peer never
       saw its echo.
     - serious
     - INIT carries a sender-is-UP bit, and an UP side answers every INIT
       from a sender in INIT and none from an UP sender.
     - top_init_lost (planned), make model (planned)
   * - 14
     - Four link soft resets in quick succession bring the epoch back to the
       value the peer last echoed, and a stale echo brings a side UP against
       the wrong session.
     - serious
     - Echo-valid is cleared at every re-initialization and set only by an
       INIT received since.
     - top_soft_reset_wrap (planned)
   * - 15
     - A flush dropped m_axis_tvalid while the RX client held tready low,
       which breaks AXI4-Stream.
     - serious
     - An offered beat stays valid and unchanged through a re-initialization
       until the client takes it, and it does not count in the new session's
       delivered ack.
     - top_rx_hold_reinit (planned)
   * - 16
     - The latency budget counted no readout of a clean codeword from the
       decoder. At one beat per cycle a flit waiting for its codeword's last
       beat out adds up to 34 cycles, about 152 at NRZ.
     - serious
     - The decoder flags a clean codeword on its first beat out, and the
       extractor releases each flit as soon as its own beats are complete.
     - top_latency (planned), rs_dec_* (planned)
