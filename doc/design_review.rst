Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. They worked concrete cases through
it, recomputed the budgets and reported only faults they could show (rows 1 to
11). A second review of the fixed plan's protocol and budgets gave rows 12 to
16. The Murphi models of the link protocol and the replay path then found the
counterexamples in rows 17 to 24, each named, where the model has one, by the
switch that restores the old rule (Protocol models). Every fix is now part of
the Microarchitecture and Interface specification documents.

A review of the second release's design (selective replay, replay on healthy
lanes, live lane add and remove) gave rows 25 to 30, and the Murphi model of
the selective replay pipeline gave rows 31 to 35. Row 36 was found by
reasoning about resets and then reproduced in the link model. Row 37 was
found by reasoning about four quick link soft resets, and a review of the
third release's changes (lane health, interrupts, STATUS order) gave rows 38
to 52. The figures in row 25 take the 1 us
complete loop as 360 cycles and the 8 PAM4 lanes as 1.085 flits per cycle, so
the 1022 flits the window admits last 942 cycles and a codeword is lost about
every 922 cycles.

A test marked planned is not yet in the suite. make model runs the protocol
models outside CI.

.. list-table::
   :header-rows: 1
   :widths: 4 28 8 30 18 12

   * - #
     - Failing case
     - Severity
     - Fix and status
     - Covered by
     - Test status
   * - 1
     - The lane field led the codeword, but slots 1 to 4 are formed 6 to 25
       beats after beat 0 leaves. Forming all five slots first caps a lane at
       two data flits per codeword or delays a lone flit by a codeword.
     - serious
     - Fixed. The lane field follows flit 4 at the start of beat 32, and flit
       k starts at message bit 1024k.
     - top_slot_positions
     - passes in make test
   * - 2
     - STATUS is queued on lane 0 with DATA 41 behind it and is stamped with
       mark 41 when its slot is formed. The far RX passes 41 before it
       arrives and NAKs it, and with go-back each false NAK replays the
       window, so NAKs feed each other in both directions.
     - serious
     - Fixed. A control flit takes its mark when it is queued on its lane. A
       NULL takes it when formed, which happens only with the queue empty.
     - top_no_nak_under_load, top_ctrl_ahead_of_data
     - passes in make test
   * - 3
     - B resets and sends INIT, A flushes and answers, and B goes UP on that
       one answer and stops sending INIT. A never sees its epoch echoed and
       waits forever. After rst_n, an epoch equal to the one the peer stored
       goes unnoticed.
     - serious
     - Fixed by the three-way handshake with echo-valid and a sender-is-UP
       bit. An UP side answers INITs from a sender in INIT, a bad INIT after
       the UP guard re-initializes, and a link-down timeout covers a vanished
       peer.
     - top_rst_n_traffic, top_link_soft_reset, top_rst_equal_epoch,
       top_init_lost, make model
     - passes in make test, make model passes outside CI
   * - 4
     - After A resets, B takes a new epoch, but old DATA 700 still in a lane
       queue is stamped with it. B comes up with E = 0, the old 700 is
       delivered and the new 700 is dropped as a duplicate. Stale marks and a
       stale peer ack cause false losses or hold O.
     - serious, data corruption
     - Fixed. A DATA flit's epoch is fixed when its number is assigned.
       Re-initialization flushes the lane queues, the dispatch and replay
       pipelines, G, the NAK state, the marks and the highest peer ack.
     - top_rst_n_traffic, top_link_soft_reset
     - passes in make test
   * - 5
     - With a fixed-latency decoder an NRZ flit takes about 186 cycles (22
       slot wait, 74 on the lane, 72 solver and Chien), over the 150-cycle
       target, which names no lane rate.
     - serious
     - Fixed. A codeword with all-zero syndromes skips the solver and both
       Chien passes and leaves in arrival order. The budget is now 72 cycles
       at PAM4 and 124 at NRZ.
     - top_latency, rs_dec_order
     - passes in make test
   * - 6
     - Read as lane delay, a 1 us round trip gives a 1.8 us loop and 3.7 us to
       recover a loss, and no 1024-flit window with acks after delivery then
       reaches 98% goodput. Read as the complete loop it fits, but the
       range's 200 ns end is shorter than our own share of the loop.
     - serious
     - Settled by reading. Targets are designed and measured for the
       complete loop, the usual reading for sizing a replay buffer. Goodput
       at 1 us and 2 us of lane round trip is reported beside it with the
       window bound.
     - top_goodput
     - passes in make test
   * - 7
     - S is replayed and acked, then S+1024 is lost in the same holdoff
       period, and its NAK is ignored because S's holdoff bit is still set.
       Recovery takes an extra RX NAK period.
     - minor
     - Fixed. An ack clears the holdoff bits of the numbers it retires, and E
       passing a number clears its RX NAK timer bits.
     - top_holdoff_alias
     - passes in make test
   * - 8
     - A disabled framer's zero stream decodes as valid codewords, so the far
       lane stays locked until markers fail (about 105 us at the 1024
       interval) and its frozen mark stalls loss detection on every lane.
     - minor
     - Fixed. A correctable codeword whose count differs from the expected
       count drops lock at once.
     - top_lane_removal, align_dec_feedback, align_enc_loop
     - passes in make test
   * - 9
     - On a one-lane link between relock and the first mark, every active
       lane is trivially past every number, so flits still in the decoder are
       NAKed.
     - minor
     - Fixed. The loss rule needs at least one active lane.
     - top_one_lane_relock
     - passes in make test
   * - 10
     - The budget used the average slot wait. The worst gap is slot 4 to the
       next slot 0 across a marker (11 cycles PAM4, 22 NRZ), and at zero skew
       40 flits meet at the merge at once.
     - minor
     - Fixed. The budget uses the worst gap, and the merge takes the lowest
       slot first across lanes.
     - top_latency
     - passes in make test
   * - 11
     - A full hunt over 160 offsets takes 160 marker periods, about 6 M cycles
       at 1024 codewords, too long for every simulation.
     - minor
     - Fixed in the tests. They program 16 codewords per marker at both ends,
       and one aligner test locks at 1024 from an offset near zero.
     - align_offsets_low, align_offsets_high, align_ivl1024
     - passes in make test
   * - 12
     - After a link soft reset, old-session DATA still on the lanes reaches a
       side in INIT and is written into its resequencer, where the new
       session finds it.
     - serious, data corruption
     - Fixed. Until UP a side drops every flit except INIT and STATUS, with
       no effect on the resequencer, marks, acks or NAK state.
     - top_link_soft_reset, make model
     - passes in make test, make model passes outside CI
   * - 13
     - A peer in INIT sends a NULL, which the UP side took as confirmation
       that the peer was up, so it stopped answering INITs and the peer never
       saw its echo.
     - serious
     - Fixed. INIT carries a sender-is-UP bit, and an UP side answers every
       good INIT from a sender in INIT and none from an UP sender.
     - top_init_lost, make model
     - passes in make test, make model passes outside CI
   * - 14
     - Four link soft resets in quick succession bring the epoch back to the
       value the peer last echoed, and a stale echo brings a side UP against
       the wrong session.
     - serious
     - Fixed. Echo-valid is cleared at every re-initialization and set only
       by an INIT received since.
     - top_soft_reset_wrap
     - passes in make test
   * - 15
     - A flush dropped m_axis_tvalid while the RX client held tready low,
       which breaks AXI4-Stream.
     - serious
     - Fixed. An offered beat stays valid and unchanged through a
       re-initialization until the client takes it, and it does not count in
       the new session's delivered ack.
     - top_rx_hold_reinit
     - passes in make test
   * - 16
     - The latency budget counted no readout of a clean codeword from the
       decoder. At one beat per cycle a flit waiting for its codeword's last
       beat out adds up to 34 cycles, about 152 at NRZ.
     - serious
     - Fixed. The decoder marks a clean codeword with dec_clean from its
       first beat out, and the extractor releases each flit as soon as its
       own beats are out.
     - top_latency, rs_dec_order
     - passes in make test
   * - 17
     - A is reset by rst_n while B's INIT echoing A's old epoch 0 is on a
       lane. A takes it after the reset, goes UP and sends DATA 0, which B,
       still paired with A's old session, delivers (INIT_GUARD).
     - serious, data corruption
     - Fixed. After every re-initialization, rst_n included, a side ignores
       received INITs for INIT_GUARD cycles of INIT.
     - top_rst_n_during_init
     - passes in make test
   * - 18
     - The same with a guard of one lane latency. A's old INIT reaches B
       just after A's reset, and B's answer to it reaches A after the guard
       (INIT_GUARD_ROUND_TRIP).
     - serious, data corruption
     - Fixed. INIT_GUARD must exceed the complete round trip, and its reset
       value is 1024 cycles.
     - top_init_guard_round_trip
     - passes in make test
   * - 19
     - B re-initializes (epoch 0 to 1) while its epoch 0 INIT is on a slow
       lane. A goes UP on that INIT, then takes B's epoch 1 INIT, which was
       already in flight, and re-initializes (GUARD_ON_NEW_EPOCH).
     - serious
     - Fixed. The UP guard also covers an INIT with a new peer epoch.
     - top_reinit_during_init
     - passes in make test
   * - 20
     - B's NULL with ack 7, formed before any delivery, arrives on lane 0
       after a NULL with ack 0 on lane 1, and the stale ack reads as past
       N-1.
     - minor
     - Fixed. An ack up to half the sequence space behind O-1 is older and
       ignored.
     - top_traffic_pam4x8 (CNT_ACK_ERR zero with acks reordered by skew)
     - passes in make test
   * - 21
     - DATA 0 is replayed after an ack timeout, the ack for 0 and 1 and DATA
       2 overtake it, and it arrives with E = 3, where it reads as a window
       error.
     - minor
     - Fixed. The resequencer treats [E-2048, E) as duplicates.
     - top_dup_small_window
     - passes in make test
   * - 22
     - Lane 0 last carried a NULL with mark 7, formed before DATA 0. DATA 0
       to 2 go on lane 1, and DATA 3 then arrives on lane 0 half the
       sequence space past the old mark, which the comparison reads across
       the wrap.
     - minor
     - No change to the rules. Every running lane forms a slot every 6 to 10
       beats, so no mark falls that far behind, and the model states this as
       a timing assumption.
     - top_mark_wrap_idle_lane
     - passes in make test
   * - 23
     - A replay request waits behind a stalled read while the window moves a
       whole lap, and its number becomes valid again.
     - serious
     - Fixed. The go-back read pointer is compared with O in every cycle and
       taken as O once an ack has passed it, so no read leaves [O, N).
     - top_random_errors, top_seq_wrap_replay (gfl_replay_checker: every
       replay read in [O, N))
     - passes in make test
   * - 24
     - With the covered check off, a request for 1 is queued, an ack retires
       1 and 2 while the read register is full, and the request then reads
       slot 1 (DROP_COVERED).
     - serious
     - Fixed as row 23. A replay whose number an ack has covered is dropped
       before the RAM read.
     - top_random_errors, top_seq_wrap_replay (gfl_replay_checker: every
       replay read in [O, N))
     - passes in make test
   * - 25
     - One loss is acked about two loops plus its detection after its first
       send (765 to 820 cycles), so a single loss never stalls the window. A
       loss whose NAK or one of whose five replays is lost as well (about 3% of
       losses, as the five replays go out in five codewords) waits for the far
       RX's next NAK, one to two NAK periods later. At the reset NAK_PERIOD of
       1024 the window then stalls for 880 to 1900 cycles, which costs about
       4.5% of goodput on top of the 0.5% the replays take. At a NAK_PERIOD of
       400, just over the loop, the total is still about 2%. The
       Microarchitecture gives no goodput budget.
     - serious
     - Fixed. Every replay and every NAK is placed twice, on two different
       lanes when two can take it, so a second NAK round follows about one loss
       in 4,000. The Microarchitecture gives the goodput budget (Goodput and
       the window).
     - top_goodput, top_sel_one_codeword, top_every_nak_lost
     - see the README's measured results
   * - 26
     - The reset HOLDOFF_PERIOD (512) is not below half the reset NAK_PERIOD
       (1024), which the Replay section requires, and the rule is not enough
       anyway. The far RX NAKs S in the last cycle of a NAK period (cycle 1023)
       and again at cycle 2048. The first NAK reaches the replay buffer D
       cycles later, and S is read r cycles after that, in the first cycle of a
       holdoff period, so its bit stays set until 2046 + D + r. The replay is
       lost, and the second NAK, arriving at 2048 + D, is masked whenever r is
       2 or more (4 or more with HOLDOFF_PERIOD 511). Lane skew between the two
       NAKs widens the gap by up to 52 cycles. S waits for the NAK at 4096 or
       the ack timeout, about 2000 cycles more.
     - minor
     - Fixed as proposed. The rule is stated in the Interface specification
       (Replay), and the HOLDOFF_PERIOD reset value is 256.
     - top_replay_lost_holdoff
     - in the suite
   * - 27
     - NAK flits may go to any running lane the far RX reports locked and
       healthy, and LANE_DATA_EN is not a condition. During removal step 2 of
       lane 3, a NAK naming 700 and 701 is formed into the codeword in progress
       on lane 3. Step 3 cuts that codeword, and only a queued NAK moves to
       another lane, so the NAK is lost. The far TX replays 700 and 701 only
       after the next NAK, one to two NAK periods later, and the window stalls
       meanwhile.
     - minor
     - Fixed. NAK flits go to the same lanes as replays, and to other far-
       locked lanes only when no data lane is far-locked. Each NAK is also
       placed twice.
     - top_lane_remove_nak, gfl_spray_checker (no NAK on a lane with
       LANE_DATA_EN 0 while a data lane is far-locked)
     - in the suite
   * - 28
     - The replay path checks S against O in one cycle and reads it, setting
       its holdoff bit, later. An ack that retires S between the check and the
       read (an ack timeout read of O in the cycle O is acked, for example)
       clears the bit and the read sets it again, so S is retired with its bit
       set. Once the window reopens, S+1024 is sent at once. If it is lost, its
       NAK arrives about 450 cycles later, within the 512 to 1024 cycles of
       holdoff, and is masked. Row 7's extra NAK period returns. Requests that
       meet has no row for this, and the Microarchitecture still describes
       go-back replay, so the order of check, read and bit set is not stated
       anywhere.
     - minor
     - Fixed. The ack's holdoff clear wins over a read's set in the same cycle,
       and a read sets a bit only for a number in [O, N).
     - gfl_replay_checker (every set holdoff bit maps to a number in [O, N)),
       top_holdoff_alias
     - in the suite
   * - 29
     - Lane 2 is cleared from LANE_TX_EN and set again (add steps 1 and 2) 200
       cycles later, or is given a short LANE_RST pulse. The far RX loses lock
       on the cut only at its count rule, and its STATUS takes about 300 cycles
       to clear FAR_LANES bit 2 here. Until then bit 2 is still set, so new
       DATA and replays go onto lane 2 from its first codeword, before the far
       RX can lock to it. They are lost, and the replays among them need a
       second NAK one to two NAK periods later.
     - minor
     - Fixed. A lane that has stopped running takes no DATA and no NAK until
       a STATUS shows it locked with a last good codeword count of the
       restarted stream. Codeword counts run on across a stop, so no count
       of the old stream can pass (Interface, Restarted lanes).
     - top_lane_readd_fast, top_restart_* tests, gfl_spray_checker,
       gfl_rx_health_checker (a_last_counts), gfl_align_checker (a_kept)
     - in the suite
   * - 30
     - STATUS carries no order. Far RX lanes 3 and 4 lose lock 20 cycles apart,
       so STATUS 1 (lane 4 locked) and STATUS 2 (lane 4 unlocked) go out on
       every lane 20 cycles apart. With 48 beats of skew the copy of STATUS 1
       on the slowest lane arrives after the copy of STATUS 2 on the fastest
       one and sets FAR_LANES bit 4 again. If the copy of STATUS 2 on the
       slowest lane is in an uncorrectable codeword, the stale mask stays for
       up to STATUS_PERIOD (1024 cycles), and DATA and replays go to a lane the
       far RX cannot receive.
     - minor
     - Fixed in the third release. Every STATUS carries a 16-bit number, and
       a receiver takes a STATUS only when its number is not older than the
       last one it took since its flush, so a late copy is dropped
       (Interface specification, INIT and STATUS flits).
     - top_status_order
     - in the suite
   * - 31
     - The ack timer counts while N equals O, fires just after flit 0 is
       numbered, and the replay check against the ingress N reads slot 0 a
       cycle before flit 0 is written (CHECK_WRITTEN).
     - serious, data corruption
     - Fixed by design. The load mask and the issue check use the sprayer's
       sp_next_seq, one past the newest first transmission already in a lane
       queue, and the ack timer runs only while that differs from O.
     - make model (replay pipeline), gfl_replay_checker (a replay's stored
       number equals its offered number), top_timeout_first_flit
     - in the suite
   * - 32
     - A candidate passes its check, waits for room in the output queue, an ack
       retires it meanwhile, and the read goes ahead on the old check
       (RECHECK_WAITING).
     - serious, data corruption
     - Fixed by design. The check is made in every cycle a read waits.
     - make model, gfl_replay_checker (every replay read in [O, N)),
       top_recheck_waiting
     - in the suite
   * - 33
     - tready registered from N before the cycle's own beat lets beats of 1, 2
       and 2 flits in back to back, so N - O passes W (READY_SEES_BEAT).
     - serious, data corruption
     - Fixed by design. The tready register is computed from N after the
       cycle's beat.
     - make model, gfl_spray_checker, top_ready_sees_beat
     - in the suite
   * - 34
     - The ack clears a holdoff bit on the edge where O moves and a read's set
       of the same bit wins, so a retired number keeps its bit (CLEAR_DELAYED).
     - minor
     - Fixed as row 28.
     - make model, gfl_replay_checker, top_clear_delayed
     - in the suite
   * - 35
     - With an ingress margin of 1 (N - O + 1 <= W), a two-flit beat at N - O =
       W - 1 overruns the window (INGRESS_MARGIN).
     - serious, data corruption
     - Fixed by design. The margin is 2, the largest beat.
     - make model, top_dup_small_window (WINDOW 4)
     - in the suite
   * - 36
     - After rst_n of one end whose epoch stays equal to the one its UP peer
       stored, the peer takes that end's NULL and STATUS flits as current.
       Their mark is the flushed 4095, which passes every number of the
       peer's window from 2048 up, so the peer counts those numbers in
       CNT_LOST and NAKs them until its next INIT re-initializes it, for up to
       about one INIT_PERIOD. The link model finds the case once it checks the
       session of every mark and ack taken (INIT_INSTEAD_OF_NULL).
     - minor
     - Fixed by design. A side in INIT forms an INIT in every empty slot
       instead of a NULL and sends STATUS only while UP, so the peer takes no
       mark or ack from it. The merge lets two INIT flits pass in one cycle and
       the classifier keeps the first, so the INIT flood of eight lanes does
       not fill the RX lane queues.
     - make model, gfl_spray_checker (a slot formed in INIT is an INIT),
       gfl_link_ctrl_checker, top_rst_n_no_false_loss
     - in the suite
   * - 37
     - Four link soft resets of one side within one UP guard of its peer
       bring its epoch back to the one the peer stored. The NULL flits it
       sends while DOWN carry mark 4095 and that epoch, so the peer takes
       them as current and counts false losses.
     - minor
     - Fixed by design. A DOWN side fills every empty slot with INIT (new
       epoch, no valid echo), which never moves a mark or carries an ack.
     - top_quick_link_resets, gfl_spray_checker
     - in the suite
   * - 38
     - A side in INIT keeps the last STATUS number of its peer's session. The
       peer re-initializes after a lane outage and numbers its new session's
       STATUS from 0, which the side drops as older for up to 68 STATUS
       periods, so it places no DATA.
     - serious
     - Fixed. The kept number is forgotten when the stored peer epoch
       changes, at a flush, and once no RX lane has been locked for
       INIT_GUARD + 1 cycles.
     - gfl_link_ctrl_checker (STATUS numbers restart at every session, the
       idle-lanes flag after INIT_GUARD + 1 cycles), gfl_rx_extract_checker
       (a_status_kept), top_status_order, top_cover_linkdown,
       top_status_forget (a flush and the idle lanes),
       top_status_forget_in_init (a new peer epoch taken in INIT)
     - in the suite
   * - 39
     - The Resets table and the flush description still said a DOWN side
       sends NULL, against the new rule.
     - serious
     - Fixed in the documents.
     - top_quick_link_resets
     - in the suite
   * - 40
     - A STATUS that replaced a copy already in a lane queue would take the
       newer G and cover DATA queued behind it, which the far RX would count
       lost.
     - serious
     - Fixed in the specification. Only a copy still waiting to be written is
       replaced, and a queued copy keeps the mark it took when written, as
       built.
     - top_ctrl_ahead_of_data, top_status_order
     - in the suite
   * - 41
     - The health-changed cause was defined both by the health bit and by
       LOCAL_LANES, which differ at a lane soft reset and at relock.
     - serious
     - Fixed. The cause follows LOCAL_LANES.
     - top_health_corrected, top_irq_link_lane, the
       gfl_regs_checker rules
     - in the suite
   * - 42
     - A lane soft reset set the health bit, so an unhealthy lane became
       healthy at its next lock without a clean window.
     - minor
     - Fixed. A lane soft reset clears the bit and restarts the run like a
       loss of lock. Only rst_n sets it.
     - gfl_rx_health checker, top_health_corrected
     - in the suite
   * - 43
     - A re-added lane relocks unhealthy for HEALTH_CLEAN windows, so replays
       and NAKs do not follow DATA onto it at once as the lane add steps
       said.
     - minor
     - Fixed in the lane add steps.
     - top_lane_add
     - in the suite
   * - 44
     - After a long loss of every lane with a short STATUS_PERIOD, the peer's
       numbers run more than 32767 ahead and FAR_LANES stops following
       STATUS.
     - minor
     - Fixed as row 38.
     - top_status_forget
     - in the suite
   * - 45
     - Whether a STATUS that fails the number rule moves its lane mark and
       carries its ack was stated two ways.
     - minor
     - Fixed. It moves the mark and carries the ack, and only FAR_LANES
       ignores it.
     - gfl_rx_extract_checker (a_mark_taken and a_ack_good take the mark and
       ack of every current STATUS, whatever its number)
     - in the suite
   * - 46
     - A row of the requests that meet said IRQ_STATUS bit 2 stays 1 when a
       disabled lane cause is set.
     - minor
     - Row removed, bit 2 is defined by the enabled bits.
     - the interrupt tests
     - in the suite
   * - 47
     - Counter wrap was said to raise no interrupt, against the causes
       defined by counter increments.
     - minor
     - Fixed. The wrap raises nothing of its own, and an increment that wraps
       raises its cause.
     - gfl_regs_checker
     - in the suite
   * - 48
     - The architecture gave the STATUS number window as up to 32768 ahead,
       the specification as up to 32767.
     - minor
     - Fixed in the architecture, 0 to 32767.
     - gfl_rx_extract_checker (a_status_kept, a_far_lanes_source and
       a_far_lanes_value against a shadow of the kept number, c_status_older)
     - in the suite
   * - 49
     - Health register writes during a window had no defined effect.
     - minor
     - Fixed. The registers are read at every codeword, with the rules given
       under Lane ID and health.
     - gfl_rx_health checker
     - in the suite
   * - 50
     - The cycle in which LOCAL_LANES and LANE_IRQ_STATUS change was not
       given.
     - minor
     - Fixed. Both are given relative to the lane counters and LANE_LOCK.
     - gfl_regs_checker, gfl_rx_health checker
     - in the suite
   * - 51
     - FAR_LANES was described as set by INIT and STATUS flits.
     - minor
     - Fixed in the register table.
     - none needed
     - none
   * - 52
     - The specification claimed the Murphi models checked every link rule,
       but they have no DOWN state and no STATUS.
     - minor
     - Fixed. The specification says the STATUS number rule and the INIT of a
       DOWN side are argued, not modelled.
     - none needed
     - none
   * - 53
     - A DATA flit was judged against E in its classification cycle for its
       mark and ack and against E one cycle later by the resequencer. At 2048
       or 2049 ahead with E moving, it took its mark and ack and was then
       dropped as a window error, and its mark passed every number of the
       window, which was counted in CNT_LOST and NAKed. A first transmission
       1026 to 2048 behind E had the same effect. Only a faulty peer sends
       either.
     - serious
     - Fixed. A DATA flit moves its mark and carries its ack only when it is
       0 to 1023 ahead of E in its classification cycle, so a mark is at most
       two behind the resequencer's E.
     - gfl_rx_extract_checker (a_mark_good, a_mark_taken, a_ack_good,
       c_data_edge_e_moving, c_data_first_behind), top_rogue_far_data
     - in the suite
   * - 54
     - LANE_ID was rewritten by every correctable codeword, so a miscorrected
       lane field of a locked lane, or a codeword leaving the decoder after a
       loss of lock, moved LANE_ID, the masks by far lane ID and the next
       STATUS.
     - minor
     - Fixed. The ID is loaded only with its valid bit, by the first
       correctable codeword after lock.
     - gfl_rx_health checker (a_id_load, a_id_valid_rise, a_id_held,
       a_id_unlocked)
     - in the suite
   * - 55
     - At a loss of lock the locked mask by far lane ID fell a cycle before
       the healthy mask, so a STATUS could report a lane healthy and not
       locked.
     - minor
     - Fixed. The healthy mask is built from healthy and locked, so both
       fall together.
     - gfl_rx_health checker (a_healthy_mask_locked)
     - in the suite
   * - 56
     - The STATUS number rule (FAR_LANES never back to an older STATUS, the
       kept number forgotten at a flush, a new stored epoch and the idle-lanes
       flag, the newer of two) had no bound assertion, and row 48 named a
       checker that held none.
     - minor
     - Fixed. The extractor checker shadows the kept number from the
       specification and checks FAR_LANES against it.
     - gfl_rx_extract_checker (a_status_kept, a_far_lanes_source,
       a_far_lanes_value, a_far_lanes_flush, c_status_older)
     - in the suite
