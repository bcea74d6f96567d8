Test plan
=========

We verify the block at two levels. The decoder, the encoder and the aligner
have testbenches of their own, and everything else is checked at the top
level, where two instances run back to back through lane models. Expected
values come from galois, from zlib's crc32 and from a transaction-level
reference model written from the Interface specification, never from the
RTL. The rules and numbers the tests check are those of the Interface
specification and are not repeated here.

Every test runs under make test from a fixed seed (+seed), from random initial
state, with assertions on. It passes when it prints a line starting with
TEST PASSED and its log holds no %Error, %Fatal or assertion failure within the
time-out. A measurement that cannot be made fails the test. The two protocol
models run under make model, outside CI, and fail when either reports an error
or gives no result within 300 s.

Testbench
---------

The top-level testbench (tb_top) has one clock and two gfl_top instances, A
and B, with eight lanes each and a reset of their own. Each TX lane of one
instance feeds the same RX lane of the other through a lane model. The parts
are these:

* A lane model per direction and lane strobes the TX port at the lane's rate
  (PAM4 92.2%, NRZ 46.1% of cycles), takes every beat, and delivers the bit
  stream to the far RX after a delay per direction plus a skew per lane of up
  to 48 beats, regrouped at a bit offset, with its own valid pattern. It
  injects random and burst symbol errors, makes chosen codewords
  uncorrectable, drops and restores a lane, and keeps a record of every
  codeword it corrupted, by lane and codeword count.
* A reference lane decoder per TX lane decodes every beat the PHY took
  independently of the RTL. It checks marker places and contents, parity with
  a C RS codec, the lane field and its count, every CRC with zlib and every
  slot-valid bit against the flit type, and it records every flit with its
  lane, slot, type, number or mark, ack, replay flag, epoch and cycle. Any
  format error fails the test.
* An AXI4-Stream driver per TX client sends beats with random gaps and
  slot-valid 11, 01, 10 and 00. Every payload carries its source, a running
  index and a checksum. A monitor per RX client applies random or long
  backpressure and records each delivery.
* The scoreboard checks the delivery guarantee of the Interface
  specification (Link protocol), including the allowed losses at a
  re-initialization and the RX beat held across one.
* The reference model takes the decoded flits and the lane models' error
  records and predicts the numbers the far RX must find lost, the replays, and
  the counters. At the end of a test the testbench reads every counter over
  APB and compares it with the prediction.
* Bound checkers hold the assertions of every unit, and gfl_top_checker holds
  those of the client and APB ports.

The C codec is itself checked against galois vectors (ref_codec_selftest), and
the lane decoder against a stream built in SystemVerilog with planted faults
(ref_lane_decoder_selftest). Vector files are written by scripts in scripts/
with galois or zlib and committed under dv/tests/cases/.

Counters whose value the traffic fixes are compared exactly. These are
CNT_TX_FLITS, CNT_RX_FLITS, and per lane LANE_CNT_UNCORR and
LANE_CNT_CORRECTED, since the lane model knows every error it injected and
puts at most 15 into a codeword it means to be correctable. Counters that
depend on timing (LANE_CNT_CODEWORDS, CNT_NAK_TX, CNT_REPLAY_FLITS,
CNT_GOBACK, CNT_DUP) are checked against bounds from the model, and the NAK
and replay counters must be zero in runs without lost codewords.

Unless a row says otherwise, a top-level test programs MARKER_IVL to 16 at
both ends (a full hunt at 1024 would take about 6 M cycles), uses bit offsets
near zero, PAM4 on every lane, a lane delay of 40 cycles, no injected errors
and random backpressure at both RX clients. The traffic and reset tests add
random skew up to 48 beats, and the directed ones run without skew.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 5 40 33

   * - Test
     - Rel.
     - Setup
     - Checks
   * - top_traffic_pam4x8
     - 1
     - both directions loaded on eight PAM4 lanes
     - every flit delivered once, in order, intact, zero NAKs and replays
   * - top_slot_positions
     - 1
     - lone flits timed into each of the five slots of every lane, then
       random mixes of DATA and NULL
     - every slot-valid bit, zero format errors
   * - top_no_nak_under_load
     - 1
     - both directions loaded, STATUS_PERIOD short, skew up to 48 beats
     - CNT_NAK_TX, CNT_REPLAY_FLITS and CNT_GOBACK zero at both ends
   * - top_ctrl_ahead_of_data
     - 1
     - one lane, a STATUS queued just ahead of a burst of data
     - no loss declared, zero NAKs
   * - top_random_errors
     - 1
     - random symbol errors up to 15 per codeword and scattered uncorrectable
       codewords on every lane
     - every lost flit recovered, lane counters equal the lane models' records
   * - top_seq_wrap_replay
     - 1
     - more than 4096 flits, uncorrectable codewords carrying 4093 and the
       next lap's number 2, so one NAK map and its replays straddle the wrap
     - delivery across the wrap, replayed numbers as the model predicts
   * - top_uncorr_oldest
     - 1
     - an uncorrectable codeword on the only lane holding flit O
     - O recovered, delivery complete
   * - top_nak_lost
     - 1
     - the codeword carrying a NAK made uncorrectable
     - recovery by a repeated NAK or the ack timeout, delivery complete
   * - top_marker_boundary
     - 1
     - bit offsets that put every marker across two PMA beats, invalid cycles
       inside the marker
     - lock at the expected offset, traffic as in top_traffic_pam4x8
   * - top_rst_n_traffic
     - 1
     - rst_n of A under full load at 48 beats of skew
     - no payload from before the reset delivered after it, an APB access in
       the first cycle after the reset ends, a client beat offered from then
       and taken when tready rises
   * - top_link_soft_reset
     - 1
     - link soft reset of A under full load
     - as top_rst_n_traffic, and A's epoch incremented
   * - top_lane_soft_reset
     - 1
     - LANE_RST of one lane of A under full load
     - the lane relocks and carries data again, losses recovered, APB access
       and client beat as in top_rst_n_traffic
   * - top_rst_equal_epoch
     - 1
     - rst_n of A while its epoch and B's stored peer epoch are both 0
     - B re-initializes, the link comes back, delivery guarantee
   * - top_init_lost
     - 1
     - codewords carrying INIT made uncorrectable and lanes skewed during
       bring-up
     - both sides UP within a bound, no deadlock
   * - top_soft_reset_wrap
     - 1
     - four link soft resets of A in quick succession
     - the link comes back in one session, nothing from an old session
       delivered
   * - top_rx_hold_reinit
     - 1
     - B's RX client holds tready low with a beat offered while A
       re-initializes
     - the beat stays valid and unchanged until taken
   * - top_holdoff_alias
     - 1
     - S and S+1024 lost within one holdoff period
     - exactly one replay of each
   * - top_lane_removal
     - 2
     - a lane taken out of data and then disabled under traffic, with random
       errors on the other lanes
     - losses found by marks, CNT_ACK_TIMEOUT zero
   * - top_one_lane_relock
     - 1
     - one lane, dropped by the lane model while it carries only NULL
       codewords, traffic resuming as it relocks
     - zero NAKs
   * - top_backpressure_long
     - 1
     - B's RX client stalls for long stretches
     - A's tready falls when the window fills, nothing lost
   * - top_latency
     - 1
     - see Measured targets
     - at most 150 cycles, figure with correction reported
   * - top_goodput
     - 2
     - see Measured targets
     - measurements present, target compared and reported
   * - top_goodput_mix
     - 3
     - see Measured targets
     - within 2% of the summed lane capacity in every configuration
   * - top_apb_regs
     - 1
     - APB accesses to every offset
     - reset values, access types, pslverr, unused bits, W1C with a
       simultaneous event, counter clear with a simultaneous increment,
       irq, pready low through reset
   * - top_sel_one_codeword
     - 2
     - the codeword carrying flit 700 made uncorrectable under full load
     - exactly the DATA flits of that codeword replayed, each in one round
       of two copies on two lanes, and no other number, CNT_REPLAY_FLITS
       equal to the copies, no ack timeout
   * - top_sel_multi_loss
     - 2
     - B's RX client stalled so that E stays put while A fills its window,
       three losses close together and three more 560 numbers above them
     - every lost number replayed in one round and no other, the upper
       losses NAKed during the stall (region 1), one NAK flit naming two or
       more losses
   * - top_sel_nak_lost
     - 2
     - one lost codeword, and the codewords carrying both copies of the
       first NAK for it made uncorrectable
     - the number NAKed again one to two NAK periods later, each lost
       number replayed in one round, CNT_ACK_TIMEOUT zero
   * - top_sel_seq_wrap
     - 2
     - losses of flits 4094 and 4097 under full load
     - each lost number replayed in one round on both sides of the wrap and
       no other, no ack timeout
   * - top_sel_oldest_other_lane
     - 2
     - HEALTH_UNCORR 0, one spoiled codeword makes B report lane 3
       unhealthy, then bursts of four flits with the first DATA codeword of
       lane 3 spoiled, so its flit becomes O on that lane alone
     - the lost flits replayed in one round, never on lane 3, no ack
       timeout, lane 3 still carrying new DATA
   * - top_lane_remove_inflight
     - 2
     - LANE_TX_EN of A's lane 4 cleared under full load without draining
     - every flit delivered once, the flits that never left in a complete
       codeword replayed on other lanes, FAR_LANES bit 4 clears,
       LANE_TX_DATA of lane 4 stops, B's LANE_CNT_LOCK_LOSS of lane 4 one,
       CNT_CRC_ERR zero, no ack timeout
   * - top_lane_add
     - 2
     - MARKER_IVL 1, link up on seven lanes, then A's lane 7 added by the
       specified register sequence under full load
     - goodput within 2% of the summed lane capacity before and after,
       LANE_TX_DATA of lane 7 zero while FAR_LANES bit 7 is clear and
       counting after, no NAK
   * - top_lane_remove_sequence
     - 2
     - A's lane 2 removed by the specified sequence (LANE_DATA_EN cleared,
       200 cycles, LANE_TX_EN cleared) under full load
     - zero NAKs, replays, lost numbers and CRC errors at both ends, B's
       LANE_CNT_LOCK_LOSS of lane 2 one, LANE_TX_DATA of lane 2 stopped
   * - top_replay_unhealthy_lane
     - 2
     - five spoiled codewords make B report lane 5 unhealthy, then two
       losses on each other lane while A's FAR_LANES is polled
     - no replay leaves on lane 5 after a poll showed it unhealthy with
       another data lane healthy, at least six replays in that time
   * - top_nak_queue_full
     - 2
     - NAK_PERIOD 4 and HOLDOFF_PERIOD 1, B's client stalled, sixteen lost
       codewords in both NAK regions
     - CNT_NAK_DROP at least one and at most the NAK flits that arrived,
       every flit delivered once, CNT_DUP as the model predicts
   * - top_every_nak_lost
     - 2
     - one lost codeword under light load and every codeword carrying a NAK
       made uncorrectable, ACK_TIMEOUT 3000
     - CNT_ACK_TIMEOUT equal to the lost numbers, each replayed in one
       round of two copies, different numbers an ack timeout apart,
       CNT_NAK_RX zero
   * - top_ack_err_bringup
     - 2
     - rst_n of A under full load while B's O lies 2300 to 2800 numbers
       into the sequence space, so that ack 4095 lies past B's N-1
     - CNT_ACK_ERR and CNT_SEQ_ERR zero at both ends through the bring-up
       that follows, IRQ bit 3 clear
   * - top_lane_cut_crc
     - 2
     - A's lanes 2, 5 and 6 cut one after another under full load
     - CNT_CRC_ERR zero at both ends, each of B's lanes unlocked with one
       lock loss, every flit delivered once
   * - top_apb_during_reset
     - 2
     - APB reads and writes whose setup falls during rst_n, in the cycle it
       rises and in the next, then a write, read-back and ID read in the
       first cycle after reset
     - pready low and prdata and pslverr 0 through reset, each early
       transfer complete after the register file leaves reset, the
       first-cycle transfers without a wait state, the link then up
   * - top_replay_lost_holdoff
     - 2
     - NAK_PERIOD 1024 and HOLDOFF_PERIOD 256, six losses 1190 cycles apart
       with both copies of each first replay round spoiled (Design review,
       row 26)
     - each of the six replayed again on the repeated NAK, two rounds of
       two copies in all, CNT_ACK_TIMEOUT zero
   * - top_lane_remove_nak
     - 2
     - A's lane 3 removed by the specified sequence, with 400 cycles between
       the two writes, while B's DATA is lost every 50 cycles on every lane,
       so A sends NAKs throughout (row 27)
     - no NAK on lane 3 once LANE_DATA_EN is cleared, B's CNT_NAK_RX equal
       to A's CNT_NAK_TX, no ack timeout at B
   * - top_lane_readd_fast
     - 2
     - A's lane 2 stopped by LANE_TX_EN and started again 200 cycles later,
       then by a LANE_RST pulse of 20 cycles, under full load (row 29)
     - no DATA or replay on lane 2 before FAR_LANES has shown it unlocked
       and locked again, the lane carrying DATA afterwards, no ack timeout

The release column gives the release whose feature or target the test
proves. Every test in the table is in the suite (dv/tb/tests.mk) and runs on
seed 1 unless TOP_SEED is given.

Tests from the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models is covered by a top-level test
(Design review, rows 17 to 24). Three are covered by tests above:
top_traffic_pam4x8 checks CNT_ACK_ERR stays zero while acks are reordered by
skew, and top_random_errors and top_seq_wrap_replay run replays against
incoming acks while gfl_replay_checker asserts that every replay read lies in
[O, N). The tests below cover the other five.

.. list-table::
   :header-rows: 1
   :widths: 24 5 38 33

   * - Test
     - Row
     - Setup
     - Checks
   * - top_rst_n_during_init
     - 17
     - rst_n of A at points spread over the bring-up, while B's answering
       INITs are on the lanes
     - nothing from the session before the reset delivered, the link comes up
       in one session
   * - top_init_guard_round_trip
     - 18
     - lane delay of several hundred cycles each way, INIT_GUARD set just
       above the round trip, rst_n of A just after it sent an INIT
     - as top_rst_n_during_init
   * - top_reinit_during_init
     - 19
     - link soft reset of B during the bring-up, with B's INIT on a lane
       skewed by 48 beats
     - A does not re-initialize on an INIT sent before its session began,
       the link comes up, delivery guarantee
   * - top_dup_small_window
     - 21
     - WINDOW 4, ACK_TIMEOUT 40 and skewed lanes, so replays arrive
       after E has moved more than a window past them
     - CNT_SEQ_ERR zero, CNT_DUP as the model predicts
   * - top_mark_wrap_idle_lane
     - 22
     - LANE_DATA_EN clears one lane while more than 4096 flits pass on the
       others
     - CNT_LOST and CNT_NAK_TX zero

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Contents
   * - rs_dec_random
     - the random vectors (0 to 15 symbol errors, errors in the parity only
       and in the lane field, all-zero and all-one messages) driven back to
       back twice in shuffled order. Every beat, verdict, corrected count and
       lane field is compared with galois.
   * - rs_dec_gaps
     - the same with random idle cycles between beats
   * - rs_dec_burst_uncorr
     - the burst vectors (1 to 48 symbols, across a beat boundary and at both
       ends) and the heavy ones (16 errors up to every symbol, and words 15
       symbols from a neighbouring codeword) back to back, with clean
       codewords between them
   * - rs_dec_order
     - a correcting codeword followed by clean ones that must wait behind it,
       with codewords cut short by a new start. Prints the buffer occupancy
       and the clean and correcting latencies.
   * - rs_dec_lane_reset
     - lane soft resets at random points, each followed by normal traffic, and
       a stray beat without a start
   * - fec_enc_strobe_full, fec_enc_strobe_pam4, fec_enc_strobe_nrz,
       fec_enc_strobe_random
     - galois codewords compared beat by beat under strobes on every cycle,
       at 92% and 46% and at random, with markers every Nth codeword and an
       interval change
   * - fec_enc_lane_control
     - lane disable and lane soft reset at awkward beats, rst_n in mid
       traffic, restart under NRZ strobes
   * - fec_enc_count_wrap
     - 4100 codewords at the 1024 interval, across the count wrap
   * - align_offsets_low, align_offsets_high
     - lock at every offset from 0 to 79 and from 80 to 159, each within the
       hunt bound
   * - align_gap_marker
     - a marker across a beat boundary with an invalid cycle inside
   * - align_hysteresis
     - lock through good and bad markers, 8 marker bit errors, runs of bad
       markers below and at LOSS_BAD
   * - align_dec_feedback
     - the count rule (first count taken, 4095 to 0, a skip loses lock) and
       uncorrectable runs below and at LOSS_UNCORR
   * - align_timeout
     - the no-beat timeout
   * - align_lane_reset
     - lane soft reset, which unlocks without counting and hunts from offset 0
   * - align_ivl1024
     - one lock at the 1024 interval from an offset near zero
   * - align_enc_loop
     - the framer through a lane model into the aligner, a disabled framer
       whose zero stream ends the lock at once, and relock from count 0
   * - ref_codec_selftest
     - the C codec against galois vectors and the CRC against zlib
   * - ref_lane_decoder_selftest
     - the lane decoder on a clean stream and on planted faults (parity, CRC,
       slot-valid, count skip, misplaced marker)

Cover points
------------

Cover points are written as cover properties or covergroups in the checkers
and the testbench. Each must be hit by at least one test of the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - tx_tuser
     - TX beats with slot-valid 11, 01, 10 and 00
   * - rx_tuser
     - RX beats with tuser 01 and 11
   * - slot_type
     - every flit type in every slot position of every lane
   * - window_full
     - tready low with the link UP because the window is full
   * - seq_wrap
     - N, O and E each wrapping from 4095 to 0
   * - goback_cause
     - go-back started by a NAK, by the ack timeout, and restarted while
       running
   * - holdoff_skip
     - a NAK ignored because every number it reports is in holdoff
   * - nak_repeat
     - a number NAKed a second time
   * - rx_drop_kind
     - a duplicate, a window error, a stale flit, a not-UP drop and a CRC
       error
   * - ack_error
     - a peer ack past N-1
   * - link_state
     - INIT to UP, and UP left through each cause (link soft reset, new peer
       epoch, missing echo and wrong echo from an UP sender after the UP
       guard, link-down timeout), and an INIT ignored in each guard
   * - epoch_value
     - every epoch value, and a wrap from 3 to 0
   * - init_answer
     - an UP side answering an INIT, and an answer waiting for the rate limit
   * - lock_loss_cause
     - lock lost through bad markers, an uncorrectable run, the no-beat
       timeout and a count discontinuity
   * - corrected_count
     - codewords with 0 to 15 corrected symbols, and uncorrectable ones
   * - marker_straddle
     - a marker across two PMA beats with an invalid cycle inside
   * - reset_under_traffic
     - rst_n, link soft reset and lane soft reset with flits in flight
   * - rx_hold
     - an RX beat held across a re-initialization
   * - meet_ack_nak
     - an ack and a NAK for the same number in one cycle
   * - meet_two_acks
     - two peer acks in one cycle
   * - meet_replay_bank
     - a replay read and a new flit write in one bank in one cycle
   * - meet_reseq_bank
     - a resequencer write and a release read in one bank in one cycle
   * - meet_counter_clear
     - a counter write in a cycle where the counter increments
   * - meet_w1c
     - a W1C write in the cycle its event sets the same bit

Measured targets
----------------

Every measurement is printed as a line MEASURE name value unit, and a test
whose measurement line is missing fails.

Latency
~~~~~~~

Latency is counted from the cycle a flit is accepted at A's TX client to the
cycle it is accepted at B's RX client, with B's tready held high. We run eight
lanes, zero skew, a lane delay of one cycle and no errors. Lone flits are timed
into each of the five slot positions on every lane, first at PAM4 and then at
NRZ, and the maximum over positions at each rate is compared with the
150-cycle target.
A second pass sends one full codeword on every lane at once (40 flits), so
that the flits of all lanes meet at the merge, and its maximum is compared with
the same target. A third pass puts 1 to 15 symbol errors into every codeword,
and its maximum is reported beside the target, not checked against it.

Goodput, complete loop
~~~~~~~~~~~~~~~~~~~~~~

The requirements' round trip is read as the complete flit loop, which runs from
the acceptance of a first transmission at A's TX client to the cycle A's oldest
unacknowledged number (rb_oldest) passes it. The loop is averaged over flits
that were not replayed. top_goodput runs eight PAM4 lanes with both directions
fully loaded, RX clients always ready and random symbol errors that make about
one codeword in 200 uncorrectable on every lane. The lane delay is chosen so
that the measured loop is 360 cycles (1 us) under these error conditions, and
an error-free run at the same lane delay gives the reference figure. Goodput is
the number of flits delivered per cycle at B's RX client over a window that
starts once the link is UP and the replay window has filled once. The target is
98% of the error-free figure. The test prints the loop, the lane delay, both
goodputs and their ratio.

Goodput, lane delay
~~~~~~~~~~~~~~~~~~~

The same test also runs with the round trip read as lane delay alone, at 1 us
and 2 us (180 and 360 cycles each way), and prints goodput for each beside the
window bound min(C, W / L), where C is the summed lane capacity below, W the
window and L the measured loop in cycles. These figures are reported, not
checked against 98%.

Goodput against lane capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

top_goodput_mix runs 1, 2, 4 and 8 lanes, each with all PAM4, all NRZ and an
even mix, with random skew up to 48 beats, no errors and full load in both
directions. The summed lane capacity in flits per cycle is
C = sum of 5 r / (34 + 1/N) over the lanes, where r is 0.922 for PAM4 and 0.461
for NRZ and N is MARKER_IVL. Goodput at B's RX client must be at least 98% of
C in every configuration.
