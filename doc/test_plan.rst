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
  codeword it corrupted, by lane and codeword count. For the lock tests it
  can also invert the pattern of the next markers, make a run of codewords
  from the first after a marker uncorrectable, and pin the last beat of a
  chosen codeword and the beat after it to given cycles.
* A reference lane decoder per TX lane decodes every beat the PHY took
  independently of the RTL. It checks marker places and contents, parity with
  a C RS codec, the lane field and its count, every CRC with zlib, every
  slot-valid bit against the flit type and every payload bit a flit type does
  not own, and it records every flit with its lane, slot, type, number or
  mark, ack, replay flag, epoch and cycle. Any format error fails the test.
* The count of a TX lane starts at 0 only after rst_n of its instance. When
  the lane stops, the decoder takes the beat the lane would have shown in the
  first stopped cycle, which is the beat after the last one the PHY took up
  to the access cycle of the write. The first codeword after the restart
  must carry the count of the codeword that beat belongs to, or the next
  count when it is beat 31, 32 or 33. A marker belongs to the codeword after
  it, and a lane stopped before its first marker keeps its count. A beat the
  PHY takes in the first stopped cycle still belongs to the old stream.
* A STATUS may carry a valid last count only for a far lane ID that it shows
  locked, and bits [16j+47:16j+45] and everything above bit 159 of its
  payload must be zero.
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

Simulation cost
~~~~~~~~~~~~~~~

We profiled the top-level testbench with perf on top_goodput. Two testbench
costs took about half of the samples and were removed without changing a
check:

* The bound formal checkers compared client and replay data with words of
  their 4096-entry reference arrays inside concurrent assertions. Verilator
  keeps a sampled copy of every variable an assertion reads and refreshes it
  at every evaluation, so it copied about 3 MB per clock edge (24% of the
  samples). The assertions now read the looked-up words through wires, and
  only those are sampled.
* The reference lane decoder formatted a position string for every flit,
  whether or not the flit broke a rule (23% of the samples, with the page
  faults it caused). It now formats the string only for a flit it reports.

After these changes the RTL model takes about 87% of the samples of
top_goodput, half of them in the sixteen RS decoders, and the testbench about
9%, a third of that in the C RS codec. top_traffic_pam4x8 (10,507 cycles)
took 15.0 s of CPU time against 26.4 s before, on the same machine, and
top_goodput took 367 s of CPU time against 1,686 s of wall time in the last CI
run before the changes, with the same goodput figures.

Reference model
---------------

The model sees both directions' lane streams as the lane decoders record
them, with each codeword's fate at the far RX (intact, uncorrectable or
dropped). From these it predicts the replays, the NAKs and the counters of
each end. The RTL's internal state is never read.

Selective replay is predicted as follows.

* Every NAK bit must name a number whose copies the lanes have all destroyed
  so far, or one the far lane may have lost while out of lock.
* A number whose first transmission was destroyed, and which no good copy
  reached within 300 cycles of the loss, must be named by a NAK and must be
  replayed.
* A NAK bit that reached the TX intact allows one replay round (two copies)
  of its number, seen on the lanes at least 30 cycles and at most 2,500
  cycles after the NAK arrived. The 2,500 cycles cover a full NAK record
  queue scanned one number per cycle. Rounds use the NAKs of a number in
  arrival order, as the record queue does, so a round also uses up every
  older NAK of its number.
* A round that starts within HOLDOFF_PERIOD of the previous round of the
  same number was read inside that round's holdoff, and only the ack
  timeout, which ignores holdoff, can explain it. The model sees a read only
  when its first copy leaves a lane, so it shortens the holdoff by 200
  cycles for the spread of that delay. At HOLDOFF_PERIOD 256 this catches a
  second round started by the twin of a NAK. At HOLDOFF_PERIOD 1 every NAK
  whose arrival finds the holdoff expired starts a round of its own.
* Every replay is placed twice, so a second copy of the same number is
  allowed within 300 cycles of the first.
* The model follows O from the acks that reached the TX. A replay that no NAK
  allows must be of a number that was O for at least ACK_TIMEOUT cycles, with
  300 cycles of slack at the end of that interval for the TX's decode
  latency. Each such replay counts towards the ack timeouts.
* Any other replay fails the test. A go-back replay of numbers past the NAKed
  one is therefore an error.
* The duplicates counted from good copies at the far RX may not exceed the
  timeout replays, plus the repeated replays of a number, plus the numbers
  that may have been lost at a lane's loss of lock.

Restarted lanes are checked from the lane streams and the LANE_TX_EN and
LANE_RST writes:

* A TX lane that runs again after a stop holds no DATA and no NAK in its
  restarted stream until its own end has received a good STATUS from the
  peer, on any lane, that shows the lane locked with a valid last count equal
  to the count of a codeword the lane has sent since the restart. The stop
  discards every flit queued for the lane, so nothing in the restarted stream
  counts as in flight. A lane started by rst_n is not held.
* The first beat of a DATA or NAK after the release must leave more than 2
  cycles after that STATUS reached the RX port, for the two cycles from the
  STATUS taken to the first write into the lane queue. The decode latency of
  the RX and the 5 beats by which the framer requests a slot ahead of its
  first beat are left as slack.
* The model takes a STATUS by the number rule against the last copy it took
  in the same epoch, and forgets that number at an INIT of another epoch and
  at rst_n or a link soft reset of the receiving end. It does not judge the
  epoch, which does not show at the ports, so it may release a lane earlier
  than the RTL does.
* A released lane that is far-locked by the last STATUS taken and is the
  only running lane with LANE_DATA_EN set must carry DATA within 20,000
  cycles plus twice ACK_TIMEOUT while its sender holds an accepted flit it
  has not sent, has its window open and neither end sends INIT.

Counters whose value the traffic fixes are compared exactly. These are
CNT_TX_FLITS, CNT_RX_FLITS, CNT_REPLAY_FLITS, CNT_NAK_TX, CNT_NAK_RX, CNT_DUP,
and per lane LANE_CNT_UNCORR, LANE_CNT_CORRECTED and LANE_TX_DATA, since the
lane model knows every error it injected and puts at most 15 into a codeword
it means to be correctable. LANE_TX_DATA of lane l is the number of DATA flits,
first transmissions and replays, that the lane stream carried, and tests clear
and read it with no traffic in flight. The other counters are checked
against bounds:

* CNT_ACK_TIMEOUT from the replays that only the ack timeout explains up to
  the lost NAKs and replays plus one, and 0 in runs without lost codewords,
* CNT_LOST from the numbers the far RX must have found lost up to the DATA
  copies destroyed,
* LANE_CNT_CODEWORDS within a few codewords of the lane stream's count,
* CNT_NAK_DROP from 0 up to the NAKs that may have found the record queue
  full, as below.

A NAK is dropped only when it finds 4 records waiting (Interface
specification, Replay). Records are loaded in arrival order, so a record
waits at most from its codeword's arrival at the far RX lanes until the first
replay that it or a later record started leaves a lane. The model counts a
NAK as a possible drop when, at some point from its own arrival to 250 cycles
later, at least 4 other NAKs might still be waiting by that rule. The 250
cycles cover the decoder's correction latency, its buffered beats and the
flit's place in its codeword. In runs with few losses no NAK qualifies and
the bound is 0. Under the error rates of top_random_errors and
top_reinit_errors it is loose, between 25 and 75 of the NAKs taken on seeds
1 and 2, because the model sees a record's load only when its first replay
leaves a lane, so there the counter is checked for little more than a
plausible range. An exact prediction needs a model of the replay output as it
drains onto the lanes. top_nak_queue_full and top_nak_queue_reinit fill the
queue on purpose and check that at least one NAK is dropped.

The NAK and replay counters must be zero in runs without lost codewords.

The model also follows the link state from the lane streams:

* Every flit a side sends in a DOWN spell of a link soft reset, from 32
  cycles after LINK_CTRL bit 0 rises (64 at NRZ, for slots formed before the
  flush) to two cycles after it falls, must be an INIT with mark and ack
  4095, the new epoch in the header and in the payload, no valid echo and
  sender-is-UP 0.
* On every lane the STATUS numbers must rise from one copy to the next until
  the sender sends an INIT from a state other than UP, and copies with the
  same number sent within 2,000 cycles must carry the same masks and last
  counts.
* After link soft resets of one end, CNT_STALE must read 0 at both ends, the
  reset end's CNT_NOT_UP_DROP must lie between the good DATA, NULL and NAK
  flits that reached it inside its DOWN spells (150 cycles short of their
  ends, for the decode latency) and those that reached it from 200 cycles
  before the first reset until the link was back up, and the peer's
  CNT_NOT_UP_DROP must not exceed the same count the other way.

Lane health
~~~~~~~~~~~

A test that follows lane health gives the model the health limits, and the
model then applies the rule of the Interface specification (Lane ID and
health) to every codeword a far RX lane decoded, with the corrected symbols
and the verdict the lane model planted in it. A window starts at the first
decoded codeword after lock. The model cannot see the lock, so it reads
LANE_CNT_CODEWORDS of each lane before the counters are first cleared,
with the lanes clean, at a moment when no codeword reached the lane in the
24 cycles before the read. Every codeword delivered before that read beyond
the count was not decoded. From then on the model knows where each window
starts and when the health bit falls and rises, until the test reports a
loss of lock.

LOCAL_LANES read at the receiving end must match the model's bit as it
stood up to 160 cycles before the read, which covers the decode of a
corrected codeword. The healthy bits of FAR_LANES at the sender must match
it as it stood up to 600 cycles before, which also covers a STATUS on the
lanes.

Interrupt checks take the enables as last written. Every read of
IRQ_STATUS also records irq in its setup cycle, which must equal the OR of
the value read and IRQ_ENABLE. Bit 2 must equal the OR of LANE_IRQ_STATUS
and LANE_IRQ_ENABLE read in the next access, when nothing changes between
them. After the counters and IRQ_STATUS are cleared together with nothing in
flight, bits 3 to 7 must each be set exactly when one of their counters
moved.

Lane shares
~~~~~~~~~~~

The model predicts each lane's share of first transmissions from the weighted
deficit rule. A lane that is running, enabled for data and reported locked by
the far RX has weight 2 at PAM4 and 1 at NRZ, and its share is its weight over
the sum. Every goodput window checks each lane's first transmissions against
that share of the window's total. The tolerance is 2% of the lane's share, plus
the replays, NAKs and STATUS flits the lane carried in the window, plus ten
flits. A flit of another kind takes a slot that a first transmission would
have had, so a lane that carries more replays or NAKs loses that many, and the
ten flits cover the codewords cut by the window's edges. Note that at full load
every lane's queue stays full, so the shares are set by the lane rates, which
are in the same 2 to 1 ratio as the weights.

Unless a row says otherwise, a top-level test programs MARKER_IVL to 16 at
both ends (a full hunt at 1024 would take about 6 M cycles), uses bit offsets
near zero, PAM4 on every lane, a lane delay of 40 cycles, no injected errors
and random backpressure at both RX clients. The traffic and reset tests add
random skew up to 48 beats, and the directed ones run without skew.

Top-level tests
---------------

Each test is a task of a class in dv/tb, and each class extends the one
before it and adds its test names to run_more. tb_top builds the last class of
the chain. The files are grouped by what their tests check:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Tests
   * - gfl_tb_tests.svh
     - traffic, errors, resets, lane removal, latency and goodput of the
       first release
   * - gfl_tb_tests_selective.svh
     - selective replay, NAK loss and lane changes under traffic
   * - gfl_tb_tests_cover.svh
     - cover points the other tests leave open
   * - gfl_tb_tests_goodput.svh
     - goodput at 1 us and 2 us of lane round trip
   * - gfl_tb_tests_replay.svh
     - CRC errors, acks meeting NAKs, ack timeouts and waiting reads
   * - gfl_tb_tests_lanes.svh
     - RX lane queues and lane shares by rate
   * - gfl_tb_tests_reset.svh
     - resets of one end, interrupts after reset and re-initializations
   * - gfl_tb_tests_lockloss.svh
     - one lock loss with a quick relock, INIT of a DOWN side, short lane
       soft resets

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
     - CNT_NAK_TX and CNT_REPLAY_FLITS zero at both ends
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
     - goodput with errors at the 1 us loop at least 98% of error-free,
       error-free within 2% of the lane capacity at the shortest, 1 us and
       2 us loops, lane shares
   * - top_goodput_rt1
     - 2
     - see Measured targets, lane delay 180 cycles
     - figures reported, lane shares
   * - top_goodput_rt2
     - 2
     - see Measured targets, lane delay 360 cycles
     - figures reported, lane shares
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
   * - top_rst_n_no_false_loss
     - 3
     - 3,500 flits from A delivered, so that B's window runs past 4095,
       then rst_n of A alone while B sends 9,000 flits, with A's epoch 0
       equal to the one B holds, and 3,000 flits from A once the link is
       back
     - B stays UP until A has sent an INIT, B's CNT_LOST and CNT_NAK_TX
       zero and no NAK flit on B's lanes over both sessions, B's CNT_REINIT
       one, the link back UP, delivery guarantee
   * - top_rx_queue_stress
     - 2
     - random skew up to 48 beats, INIT_PERIOD 1 with INIT_GUARD 5000 through
       a bring-up whose programming is done under a link soft reset, then under full load NAK_PERIOD 4, B's client stalled for
       1500 cycles with sixteen lost first transmissions, and six codewords
       in a row lost on A's lane 3
     - no RX lane queue overflow (a_no_overflow), no lane sending two flits
       of one kind (DATA of one bank, NAK) in consecutive slots, at
       least 500 INIT flits each way and 100 NAK flits from B, every lost
       flit replayed, CNT_DUP as the model predicts
   * - top_range_worst_nrz1, top_range_worst_nrz257, top_range_worst_nrz5,
       top_range_worst_nrz6, top_range_worst_nrz6_2us, top_range_worst_nrz8,
       top_range_worst_pam4x8
     - 3
     - one loop each of rows of the range grid (Goodput over the range)
     - within 2% of the summed lane capacity in both directions, zero NAKs
       and replays, lane shares, every counter as the model predicts
   * - top_one_bank_7lanes, top_one_bank_8lanes
     - 2
     - lanes 0 to 6, or all eight, at PAM4 with random skew up to 48 beats
       and two lanes exactly 48 beats apart, a lane delay of 80 cycles and
       full load both ways, then 24 rounds of 32 of A's first
       transmissions of one bank, four numbers apart, made to fail only
       their CRC at B by a codeword added onto their lane's codeword (one
       per codeword, so a second chosen flit in it stays intact), the bank
       turning every round
     - delivery guarantee, no NAK naming a flit the lanes delivered intact,
       every spoiled flit replayed exactly twice and no other number replayed, no NAK from A and no replay from B, B's
       CNT_CRC_ERR equal to the flits changed, every counter as the model
       predicts

   * - top_rogue_window_error
     - 3
     - lane delay 80, IRQ_ENABLE 0x08, four of A's first transmissions
       replaced one at a time by DATA 1024, 1536, 1900 and 1300 numbers past
       them, valid CRC and codeword, while B's E lies at most 2047 behind
     - B's CNT_SEQ_ERR four, IRQ_STATUS bit 3 and irq raised after the first
       and cleared by W1C, A's bit 3 clear, every replaced number NAKed and
       replayed, every flit delivered once and intact, the other counters as
       in a strict traffic test
   * - top_rogue_ack_error
     - 3
     - as top_rogue_window_error, with four of A's first transmissions
       carrying acks 1100, 1536, 1900 and 1300 past B's O-1, and random
       uncorrectable codewords from B to A
     - B's CNT_ACK_ERR four, IRQ_STATUS bit 3 and irq as above, the DATA
       entered and delivered without a replay, B's lost flits replayed, the
       other counters as in a strict traffic test
   * - top_rogue_far_data
     - 3
     - lane delay 80, IRQ_ENABLE 0x08, A's source idle in half its cycles,
       27 of A's NULL flits replaced one at a time under traffic by rogue
       DATA first transmissions (valid CRC and codeword), twice 2052 down to
       2040 numbers past the NULL's mark and once 1500 behind it, so that
       B's E sits on either side of the 2048 edge and moves in the
       classification cycle of some
     - every rogue flit counted once at B as a window error (CNT_SEQ_ERR) or
       a duplicate (CNT_DUP above the model's count), at least one
       duplicate, IRQ_STATUS bit 3 at B set exactly when CNT_SEQ_ERR is not
       zero and clear at A, no CNT_LOST, no NAK sent or received, every flit
       delivered once and intact, the other counters as the model predicts
   * - top_rogue_stale
     - 3
     - lane delay 80, traffic both ways with an idle cycle before 40% of the
       client beats, so that lanes have NULL slots, eight of A's NULL slots replaced
       one at a time by well-formed DATA, NULL, NAK and STATUS flits of the
       other three epochs in turn, two of each type. The DATA carries a number
       B has not entered and a payload no client sent, DATA and NAK an ack
       past B's N-1, the NAK a map of numbers B still holds, and the STATUS
       masks 0x185a numbered 16384 past A's newest
     - B's CNT_STALE eight, FAR_LANES at B read every 16 cycles and always
       0xffff, every flit delivered once and intact, the other counters as
       in a strict traffic test
   * - top_status_order
     - 3
     - STATUS_PERIOD 20000, B's lane 6 to A skewed by 48 beats and the other
       lanes not at all, then three rounds of B's LANE_RST bits 2 and 4 set
       20 cycles apart under traffic, A's FAR_LANES read every other cycle
       (Design review, row 30)
     - every FAR_LANES value the masks of a STATUS that had reached A, the
       numbers behind the values never going back, the last read showing the
       newest STATUS, an older copy arriving after a newer one in at least
       one round
   * - top_quick_link_resets
     - 3
     - INIT_GUARD 6000, full load, four link soft resets of A 60 to 150
       cycles apart starting 400 cycles after bring-up, inside B's UP guard
     - A's epoch back to the one B holds while B is still UP, every NAK B
       sent in its first session naming a number A never placed on a lane,
       B's CNT_LOST at most those numbers, no NAK in later sessions,
       CNT_REINIT four at A and one at B, CNT_STALE zero, the link back up,
       delivery guarantee
   * - top_status_forget
     - 3
     - lane delay 80, INIT_GUARD 3000, NOBEAT_TIMEOUT 256. Rogue STATUS
       flits of A's epoch in A's NULL slots, numbered 16384 past A's newest
       with masks 0x0fff, before each of these: A's own older STATUS and a
       rogue STATUS one number older, every lane from A to B silent for 400
       cycles and then for 4500, rst_n of A at epoch 0 with B holding epoch
       0, and a link soft reset of A
     - FAR_LANES at B 0x0fff after each rogue STATUS and through the older
       numbers and the short loss (no lane of B locked for less than
       INIT_GUARD + 1 cycles, from LANE_LOCK reads), every lost-lock bit of
       LANE_IRQ_STATUS and IRQ_STATUS bit 2 set at B by that loss (at
       NOBEAT_TIMEOUT), 0xffff after the long
       loss (more than INIT_GUARD + 1 cycles), after the rst_n and after the
       link soft reset, the first STATUS of each new session one that the
       number rule refuses against the number kept before, CNT_REINIT one at
       A and two at B, CNT_STALE zero
   * - top_status_forget_in_init
     - 3
     - as top_status_forget, with INIT_PERIOD 1024. A link soft reset of B
       while every codeword from A carrying an INIT with a valid echo is
       made uncorrectable, so B stays in INIT holding A's epoch while A
       comes UP. Then a rogue STATUS as above, and a link soft reset of A
     - FAR_LANES at B 0xffff from A's STATUS while B is in INIT, 0x0fff
       after the rogue STATUS and through A's older STATUS, 0xffff again
       after A's new session starts with B still in INIT and holding A's
       new epoch, so without a flush at B, the first STATUS of that session
       one the number rule refuses against the kept number, CNT_REINIT two
       at A and one at B, CNT_STALE zero
   * - top_link_down_timeout
     - 3
     - LINKDOWN_TIMEOUT 3000, IRQ_ENABLE 0x02 at both ends, every lane from
       B to A silent until A has re-initialized, then restored
     - IRQ_STATUS bit 1 and irq low at A with its link UP 500 cycles before
       LINKDOWN_TIMEOUT runs out (counted from LANE_LOCK reading 0), high
       with the link not UP 500 cycles after, LINK_UP and LINK_DOWN at both
       ends once the link is back, CNT_REINIT one at each end

   * - top_health_corrected
     - 3
     - HEALTH_WINDOW 32, HEALTH_CORR 64, HEALTH_CLEAN 3, full load both ways.
       Lane 2 of both directions gets correctable errors in 3% of its
       codewords, then 1 to 15 symbols in every codeword while fourteen
       DATA codewords of other lanes are lost, then none, then five DATA
       codewords of A's lane 5 lost
     - LOCAL_LANES and FAR_LANES against the health model, lane 2 unhealthy
       and back at both ends with no uncorrectable codeword on it, lane 5
       unhealthy and back at B, no replay
       of A and no NAK of B on lane 2 while it is reported unhealthy (at
       least six of each in that time), delivery and counters exact
   * - top_health_remove_on_irq
     - 3
     - HEALTH_WINDOW 32, HEALTH_CORR 64, full load from A, 1 to 15 symbols
       in every codeword of A's lane 6. B's driver takes irq (LANE only),
       clears the health bit and removes A's TX lane 6 by the specified
       sequence
     - irq within 160 cycles of the model's health change, LANE_IRQ_STATUS
       exactly the health bit and then exactly the lost-lock bit, bit 2
       clearing by itself, goodput within 2% of the seven-lane capacity over
       6,000 cycles from 3,000 cycles after A's FAR_LANES shows the lane
       unlocked, with no corrected or uncorrectable codeword from A in that
       window, no NAK, replay or loss
   * - top_irq_link_lane
     - 3
     - reads in the first cycle after rst_n, after a lane soft reset and
       after a link soft reset; bring-up; lane soft resets of B's lane 5
       with every lane bit of A disabled, then of lanes 0x55 and 0xaa; every
       lane of A to B past HEALTH_CORR and back; a link soft reset of A
     - reset values, no wait state, LINK_UP, LINK_DOWN, lock gained, lock
       lost and health changed on every lane at both ends, W1C, bit 2
       following the enabled lane bits, irq following IRQ_ENABLE
   * - top_irq_errors
     - 3
     - a DATA flit replaced on A's lane by a well-formed replay 1536
       numbers ahead of E, one whose ack lies past B's N-1, one with a bad
       CRC, an uncorrectable codeword, a lost flit with every NAK lost
       (ACK_TIMEOUT 3000), and the NAK queue filled as in
       top_nak_queue_full
     - PROTOCOL, CRC_ERR and UNCORR at B, ACK_TIMEOUT and NAK_DROP at A,
       every counted cause set exactly when its counters moved, irq
       following IRQ_ENABLE
   * - top_irq_w1c_meet
     - 3
     - back-to-back W1C writes to B's IRQ_STATUS through sixteen CRC
       errors, then to A's LANE_IRQ_STATUS through six short lane soft
       resets of B's lane 4
     - one irq pulse for every event, at least one write meeting its event
       in each part
   * - top_irq_w1c_last_bit
     - 3
     - NOBEAT_TIMEOUT 256, B's LANE_IRQ_ENABLE holding only the lost-lock
       bits of lanes 4 and 5, IRQ_ENABLE 0x04, no traffic. Lane 4 loses
       lock by silence, then lane 5's RX beats stop, and a W1C write of lane
       4's bit alone takes effect one cycle before, in and one cycle after
       the cycle that sets lane 5's bit, then a write of both bits in that
       cycle. The two delays (last valid beat to irq, W1C write to irq) are
       measured on lane 4 first
     - irq low for exactly one cycle in the first round and never in the
       others, IRQ_STATUS bit 2 and lane 5's lost-lock bit set and lane
       4's clear after every round
   * - top_lock_loss_bad
     - 3
     - LOSS_BAD 4, HEALTH_WINDOW 32, traffic both ways, B's LANE_IRQ_ENABLE
       holding only lane 3's lost-lock bit, IRQ_ENABLE 0x04. Three markers
       of A's lane 3 inverted on their way to B, then after a good marker
       four more
     - after three: lane locked, irq low, LANE_IRQ_STATUS clear. After
       four: irq rising after the fourth marker reached B and within 64
       cycles of it, exactly the lost-lock and health bits, W1C of the
       lost-lock bit dropping irq and bit 2, irq low through the relock
       and the health return (lock gained and health bits set), FAR_LANES
       at A locked and healthy again, LANE_TX_DATA of lane 3 counting
       again, LANE_CNT_LOCK_LOSS one on that lane alone, LANE_CNT_UNCORR
       zero, every flit delivered once, CNT_ACK_TIMEOUT, CNT_CRC_ERR and
       CNT_REINIT zero
   * - top_lock_loss_uncorr
     - 3
     - as top_lock_loss_bad with LOSS_UNCORR 5 and HEALTH_UNCORR 255, and
       runs of four and then five uncorrectable codewords on A's lane 3,
       each starting at the codeword after a marker
     - as top_lock_loss_bad, with irq within 400 cycles of the fifth
       codeword, UNCORR set in IRQ_STATUS and B's LANE_CNT_UNCORR of lane 3
       nine, as the model counts
   * - top_status_epoch_edge
     - 3
     - lane delay 80, INIT_GUARD 1000, INIT_PERIOD 256. Nine rounds of: B
       held in INIT holding A's epoch as in top_status_forget_in_init, a
       rogue STATUS number kept at B, a link soft reset of A, and the first
       INIT of A's new epoch that reaches B lined up with a rogue STATUS on
       another lane in slot 0 of its codeword, arriving 0, 1, 2 or 3 cycles
       after the INIT (LOSS_UNCORR 255 for the spoiled codewords). The STATUS is of the old epoch, one ahead of or one
       behind the kept number, or of the new epoch
     - B's stored epoch still the old one just before the pinned INIT and
       new after it, FAR_LANES showing the STATUS masks exactly when the
       old epoch and the kept number pass it (0 and 1 cycles after the
       INIT) or the new epoch with no number kept does (2 and 3 cycles),
       and the kept number's masks otherwise, the same delay from the
       pinned beat to B's epoch change in every round, CNT_REINIT 18 at A
       and 9 at B, CNT_STALE zero
   * - top_status_upper_half
     - 3
     - lane delay 80, B's client at full load and A's source idle in 40%
       of cycles, a rogue STATUS of A's epoch numbered 32766 past A's
       newest with masks 0x7fff, so that number 0 lies ahead of the kept
       number and A's own STATUS behind it
     - FAR_LANES at B 0x7fff for 5,000 cycles while A's own STATUS arrive
       beside DATA in the RX merge, at least two of them refused, every
       flit delivered once, CNT_REINIT, CNT_ACK_ERR, CNT_CRC_ERR and
       CNT_STALE zero
   * - top_lock_loss_once_uncorr
     - 3
     - MARKER_IVL 1 or 2 and LOCK_GOOD 1 or 2 drawn from the seed and
       LOSS_UNCORR the seed mod 4, at both ends, traffic both ways. A run of LOSS_UNCORR
       uncorrectable codewords (one for 0) with 40 symbol errors each on
       one of A's lanes, chosen by the seed
     - B's LANE_LOCK bit of the lane set in every poll for 3,000 cycles
       after it relocks, LANE_CNT_LOCK_LOSS one on that lane and zero on
       every other, LANE_CNT_UNCORR the run length, FAR_LANES at A showing
       the lane again, every flit delivered once, CNT_REINIT, CNT_CRC_ERR,
       CNT_ACK_ERR and CNT_STALE zero
   * - top_lock_loss_once_count
     - 3
     - as top_lock_loss_once_uncorr, but a single codeword whose lane field
       count is 3 too high, encoded again with the reference encoder and
       sent with 4 symbol errors in its last two beats
     - as top_lock_loss_once_uncorr, with LANE_CNT_UNCORR zero and
       LANE_CNT_CORRECTED 4 on the lane
   * - top_down_init_ack
     - 3
     - INIT_GUARD 800, skew up to 16 beats, full load both ways. Eight link
       soft resets of A, each cleared 30 to 130 cycles after it was set, the
       write that sets LINK_CTRL placed 0 to 7 cycles (one offset per round)
       after A's lane 0 takes beat 2 of a codeword, and the next round
       1,100 cycles after the link is back up, so that B re-initializes on
       A's first INIT after its UP guard
     - ack and mark 4095 in every INIT either end sends with sender-is-UP
       0, including those formed in the first DOWN cycles of A and of B,
       at least one such INIT of A leaving within 40 cycles of each write,
       B's CNT_REINIT one more after every round, CNT_REINIT eight at both
       ends, every flit delivered once
   * - top_lane_rst_pulse
     - 3
     - MARKER_IVL 4, skew up to 16 beats, traffic both ways. Eight rounds,
       each on a random TX lane of A, of two to four LANE_RST pulses of 2
       to 4 cycles (set by one write and cleared by the next), after 2 to
       49 cycles of run
     - no bound assertion, B's lane losing lock and locking again and A's
       FAR_LANES bit back after every round, every lane locked at the end,
       every flit delivered once, CNT_REINIT and CNT_STALE zero
   * - top_restart_rst_one_lane
     - 3
     - MARKER_IVL 1, STATUS_PERIOD 512, one random lane running at both
       ends and the traffic drained, then LANE_RST of that lane written at
       both ends in one cycle and cleared 20 to 120 cycles later, so the
       STATUS that reports the lane unlocked can only travel on a lane the
       far RX holds in reset
     - the lane's lost-lock bit set at both ends and the lane locked again
       within a hunt over every offset (170 marker periods and 3,000
       cycles), the link UP and CNT_REINIT zero, then under full
       traffic LANE_TX_DATA of the lane counting at both ends within 3,548
       cycles of the far lock, every flit delivered once, counters as the
       model predicts, zero NAKs and replays
   * - top_restart_rst_all_lanes
     - 3
     - as top_restart_rst_one_lane on eight lanes with LANE_RST 0xFF
     - as top_restart_rst_one_lane for every lane
   * - top_restart_unlock_lost
     - 3
     - two random lanes a and o, LANE_RST of lane a at both ends, cleared
       36 to 44 cycles later. In one direction every codeword of lane o
       that starts within 87 cycles from 36 to 48 cycles before the write
       carries 40 symbol errors (two or three codewords, below
       LOSS_UNCORR), and so does every later codeword of lanes a and o
       carrying a STATUS that shows lane a unlocked, until the far RX has
       locked it again and 300 cycles more
     - as top_restart_rst_one_lane for lane a, and two or three codewords
       spoiled by the burst
   * - top_restart_tx_en_one_lane
     - 3
     - MARKER_IVL 64, one random lane, LANE_TX_EN cleared at both ends in
       one cycle and set again 20 to 120 cycles later, so every far RX lane
       loses lock by its receive rules and hunts at its own offset. Every
       codeword carrying a STATUS that shows the lane unlocked is spoiled in
       both directions until 300 cycles after the relock
     - as top_restart_rst_one_lane, with the relock within six marker
       periods and 3,000 cycles
   * - top_restart_tx_en_all_lanes
     - 3
     - as top_restart_tx_en_one_lane on eight lanes
     - as top_restart_rst_one_lane for every lane
   * - top_restart_kept_tx_en_one_lane
     - 3
     - MARKER_IVL 1, STATUS_PERIOD 512, a TX strobe in every cycle at A,
       A running one random TX lane and B all eight, the traffic drained.
       LANE_TX_EN of the lane cleared so that the first stopped cycle shows
       beat k-1 of codeword 4095, k from 12 to 28, and set again 30-k cycles
       later, so that the zeros fill the rest of that codeword and the
       restarted marker comes where B expects a marker. Beats 0 to 10 of
       codeword 4095 carry 40 symbol errors, so that the cut codeword is
       uncorrectable whatever the idle flits hold. Then 600 flits from A to
       B
     - zeros from the cycle after the first stopped cycle up to the
       restarted marker, the first restarted codeword with count 4095, B's
       LANE_CNT_LOCK_LOSS of the lane one more and the lane locked again,
       LANE_TX_DATA of the lane counting within six marker periods, a
       STATUS period and three round trips of the restart, every flit
       delivered once, A's RX lanes locked with no lock loss, FAR_LANES and
       the link UP
   * - top_restart_kept_rst_one_lane
     - 3
     - as top_restart_kept_tx_en_one_lane with a LANE_RST pulse of the lane
       at A, which also holds A's own RX lane in reset
     - as top_restart_kept_tx_en_one_lane, with A's RX lane locked again
       and no lock loss counted at A
   * - top_restart_kept_tx_en_all_lanes
     - 3
     - as top_restart_kept_tx_en_one_lane on A's eight TX lanes, started by
       one write and stopped and started again by one write each, with 2,000
       flits
     - as top_restart_kept_tx_en_one_lane for every lane
   * - top_restart_kept_rst_all_lanes
     - 3
     - as top_restart_kept_tx_en_all_lanes with LANE_RST 0xFF at A
     - as top_restart_kept_rst_one_lane for every lane
   * - top_restart_kept_late_cut
     - 3
     - as top_restart_kept_tx_en_one_lane, with beat 31, 32 or 33 of
       codeword 4095 in the first stopped cycle and a stop that fills the
       rest of that codeword and one whole marker period with zeros, so
       that B takes the zero codeword at its expected count 0, and no
       symbol errors
     - as top_restart_kept_tx_en_one_lane, with the first restarted
       codeword's count 0, which breaks B's count rule once
   * - top_restart_many_tx_en_one_lane
     - 3
     - MARKER_IVL 1, LOCK_GOOD 1, STATUS_PERIOD 1,000,000, A running one
       random TX lane and B all eight, traffic drained. A's lanes reach B in 8
       cycles without skew, so that the first marker of a restarted stream
       reaches B's RX while it still looks at its old offset after the loss of
       lock. The lane's LANE_TX_EN bit is cleared at A, then set again fifteen
       times, each time as soon as B's LANE_LOCK bit of the lane falls, with
       codewords 1 to 6 of the new stream carrying 40 symbol errors each and
       the bit cleared again in codeword 7. It is then set a sixteenth time
       with no errors. Every codeword carrying a STATUS flit that B sent from
       the first clear until 20 cycles after its sixteenth lock is seen is
       spoiled
     - B's LANE_CNT_LOCK_LOSS of the lane 16 higher and LANE_CNT_UNCORR at
       least 90 higher, every stop in codeword 7, no STATUS showing the lane
       locked reaching A between the first clear and the sixteenth set and one
       showing it locked after it. Then, under traffic from A offered about
       600 cycles after B's last lock, LANE_TX_DATA of the lane counting
       within one codeword and five one-way delays (lane delay, skew and three
       codewords) of that lock, every flit delivered once, counters as the
       model predicts, zero NAKs and replays
   * - top_restart_many_rst_one_lane
     - 3
     - as top_restart_many_tx_en_one_lane with the lane's LANE_RST bit at
       A, which also holds A's RX lane in reset, so B's STATUS reaches A
       on B's other lanes
     - as top_restart_many_tx_en_one_lane, with A's RX lane locked again
       within a hunt over every offset before the traffic
   * - top_restart_many_tx_en_all_lanes
     - 3
     - as top_restart_many_tx_en_one_lane with all eight TX lanes of A
       stopped and started together
     - as top_restart_many_tx_en_one_lane for every lane
   * - top_restart_many_rst_all_lanes
     - 3
     - as top_restart_many_rst_one_lane with LANE_RST 0xFF at A. At bit
       offset 0, A's RX lanes lock within a marker period of the sixteenth
       set, so B's STATUS that reports its last lock finds them locked
     - as top_restart_many_rst_one_lane for every lane
   * - top_restart_stale_status
     - 3
     - MARKER_IVL 1, STATUS_PERIOD 512, two random lanes l and o, B's TX
       lane o delayed by 90 to 160 cycles. A STATUS of B is caught as its
       copy leaves on lane o, A clears LANE_TX_EN bit l at once and sets it
       again 10 to 40 cycles later, and A sends traffic from then on. Newer
       STATUS copies on B's other lane are spoiled until the caught copy
       has reached A
     - the caught copy reaches A after the restart with lane l locked, a
       valid count of the old stream and no newer STATUS ahead of it, the
       first DATA or NAK on A's lane l starting more than 2 cycles after
       the first STATUS at A whose count for lane l names a codeword of the
       restarted stream, and within a relock, one STATUS period and 1,500
       cycles of the restart, then as top_restart_rst_one_lane for lane l
       once A's traffic is delivered
   * - top_restart_long_wait
     - 3
     - MARKER_IVL 1, two random lanes l and o, B's LANE_RST bit l set, A's
       LANE_TX_EN bit l cleared and set again 20 to 120 cycles later, then
       B's LANE_RST cleared after 2,200 to 2,250 codewords of the lane
       (about 84,000 cycles), with 1,000 flits each way early in the wait
     - more than 2,048 codewords sent on A's lane l in the wait, B's
       LANE_LOCK bit l set within a hunt over every offset, then under
       traffic from A LANE_TX_DATA of A's lane l counting within 1,500
       cycles of that read, and as top_restart_rst_one_lane for lane l
   * - top_restart_kept_lock
     - 3
     - MARKER_IVL 1, STATUS_PERIOD 2,000 at both ends, A running one random
       TX lane and B all eight, skew up to 16 beats, no symbol errors, the
       traffic drained. LANE_TX_EN of the lane is cleared so that the first
       stopped cycle shows the marker after codeword c, and set again 2 to
       40 cycles later. A's PHY takes no beat on the lane from the first
       stopped cycle up to the restarted marker and one in every other
       cycle, so B reads the restarted marker where it expects the marker
       after c. Then 600 flits from A to B
     - zeros from the cycle after the first stopped cycle up to the
       restarted marker, the first restarted codeword with count c+1, no
       DATA or NAK on the lane before a STATUS of B that names a codeword
       of the restarted stream reaches A, the lane's first DATA within six
       marker periods, a STATUS period and three round trips of the
       restart, no lock loss counted at either end, B's lane locked, every
       flit delivered once, no NAK and the link UP
   * - top_restart_kept_lock_all_lanes
     - 3
     - as top_restart_kept_lock on A's eight TX lanes, started by one write
       and stopped and started again by one write each, with 2,000 flits
     - as top_restart_kept_lock for every lane

The ports do not show the cycle in which a flit is taken.
top_status_epoch_edge therefore lines the INIT and the STATUS up at the RX
port, in slot 0 of codewords on two lanes whose last beat and next beat are
pinned, with every other codeword that would reach B around them spoiled, and
takes two such flits to be taken after the same delay. Its offsets of 0 to 3
cycles are offsets at the port under that assumption. The pinned beats are
held 150 cycles, so that no spoiled codeword is still in a pinned lane's
decoder, and the test fails when the delay from the pinned beat to B's
LINK_STATUS differs between rounds by more than the 4 cycles between reads.
On seed 1 it was 18 cycles in every round.
top_irq_w1c_last_bit times its writes from two delays it measures itself,
and the first round, in which irq must fall for exactly one cycle, shows that
the measured delays hold.
The lanes of one rate form their slots in step, 6 to 10 beats apart, so a
DOWN spell of two cycles meets a slot in about one round in seven.
top_down_init_ack therefore sweeps the write over eight offsets from A's slot
phase rather than drawing it.
top_lane_rst_pulse runs a lane for at least 2 cycles between two pulses,
because through one APB port the write that sets LANE_RST again has its setup
cycle no earlier than the cycle after the access cycle of the write that
cleared it.

The restart tests expect a lane that stopped running to take DATA again once
the far RX has locked to its new stream, whichever STATUS that reported it
unlocked was lost. The far RX sends a STATUS when the lane locks and then
every STATUS_PERIOD, so the tests allow four periods and 1,500 cycles from
the first read of the far LANE_LOCK that shows the lane locked. They start
traffic only after that read, so no DATA is in flight while a lane is
stopped, and they do not depend on how the transmitter learns of the relock.
A STATUS spoiled by these tests never shares a codeword with DATA, so no
flit is lost, and the model expects no NAK and no replay.

top_restart_stale_status is the exception, since it needs DATA waiting
while the stale STATUS arrives. Its traffic runs from the restart on and is
checked for delivery only, and the full checks start with a second run of
traffic once it is delivered. B sends no traffic in that spell,
so the spoiled STATUS codewords lose no DATA.
top_restart_long_wait holds the far RX off for more than 2,048 codewords
of the restarted lane, so the base has to step while the lane waits.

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
[O, N). The tests below cover the other five, and the replay pipeline
model's counterexamples of rows 31 to 34.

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
   * - top_timeout_first_flit
     - 31
     - ACK_TIMEOUT 150, below the round trip, and lone flits of one or two
       numbers after idle spells of 400 to 2050 cycles, the first of them
       flit 0 of the session
     - no replay on the lanes earlier than ACK_TIMEOUT less 60 cycles after
       its flit's first transmission, each replay the flit written at its
       number, CNT_ACK_TIMEOUT within 12 of the timeout replays
   * - top_recheck_waiting
     - 32
     - A's LANE_DATA_EN 0x0F, so replays leave on four lanes, NAK_PERIOD 4
       and HOLDOFF_PERIOD 160, and three runs of eight consecutive first
       transmissions lost under full load, so that numbers are read again
       and wait for room while their acks arrive
     - every replay on lanes 0 to 3, none leaving more than 250 cycles after
       the ack of its number reached A, CNT_DUP and CNT_REPLAY_FLITS as the
       model predicts
   * - top_ready_sees_beat
     - 33
     - WINDOW 2, 3, 4 and 5 in turn, beats of one and two flits back to back
       at full rate
     - A never holds more than WINDOW numbers past the newest ack at its
       pins, each window filled, counters as in a strict traffic test
   * - top_clear_delayed
     - 34
     - HOLDOFF_PERIOD 150000, lone flits S with ACK_TIMEOUT swept over 60
       values across their round trip, then each S + 1024 lost inside the
       same holdoff period
     - every S + 1024 replayed at its first NAK in one round of two copies,
       within 3000 cycles of its loss, the sweep crossing the round trip,
       and the rounds in which an ack timeout counted with no replay (the
       ack overtook the read) reported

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
   * - align_stale_verdicts
     - a loss of lock by an uncorrectable run or a count jump with verdicts
       still in the decoder, and a relock before they arrive, at intervals 1
       and 2, LOCK_GOOD 1 and 2 and LOSS_UNCORR 0 to 3. One loss, the health
       window and lane ID of gfl_rx_health from the new lock, and the count
       rule from its first codeword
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

Each cover point below is a covergroup named ``cg_`` and the point's name
(``cg_tx_tuser`` and so on) in dv/tb/gfl_tb_cover.svh, with one bin for each event
the row lists, and slot_type has one bin for each of the 200 lane, slot and
type cells. The environment samples the client ports and every flit the
reference lane decoders record. The other points are sampled by probes bound
to unit ports (dv/tb/gfl_tb_cover_probe.sv), so they see what crosses between
units and not the state inside them. The cover properties in the checkers are
counted too. Every bin and every cover property must be hit by at least one
test of the suite, and make coverage fails otherwise.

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
     - replays started by a NAK and by the ack timeout, and a NAK arriving
       while replays are offered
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
   * - irq_cause
     - every bit of IRQ_STATUS read as set
   * - lane_irq
     - every bit of LANE_IRQ_STATUS read as set
   * - health_change
     - a health bit falling by corrected symbols, by uncorrectable
       codewords and by a loss of lock, and rising after clean windows
   * - irq_meet
     - a W1C write of IRQ_STATUS and one of LANE_IRQ_STATUS meeting the
       event that sets the same bit, seen on irq
   * - irq_masked
     - a cause and a lane bit set while disabled
   * - reset_first_access
     - an APB access in the first cycle after rst_n, a link soft reset and
       a lane soft reset

The last six are sampled by the interrupt and health tests from what they
read and see on irq, in dv/tb/gfl_tb_cover_irq.svh.

Formal proofs
-------------

make formal runs one SymbiYosys proof per .sby file in formal/, JOBS at a
time with the longest first, and prints a line per proof with its result,
engine, depth and run time. The run times
below are from one run of make formal on the shared 8-core machine with a
load average of 15 to 20 from other builds, 971 s (16 minutes) for all eight.
An earlier run of the first seven on a quieter machine took 2 minutes 47
seconds, with link_ctrl in 6 s where this run took 461 s. A proof that fails,
ends undecided, gives no result within 600 s or cannot start because a tool is
missing fails the target. Each harness in formal/ wraps one unit, limits its
inputs to what the neighbouring units guarantee and holds its properties under
FORMAL. The same properties are written as concurrent assertions in the
dv/checkers/gfl_*_formal_checker.sv files, and those of replay_nak and of the
replay candidate check in dv/checkers/gfl_replay_nak_checker.sv. The
top-level testbench binds them at full size, so that the input limits the
proofs assume are also checked there against the real neighbours.

Sizes and data
~~~~~~~~~~~~~~

The proofs read the shipped RTL. Where a unit is too large to prove as built,
it is read with a copy of gfl_defs.vh that formal/small_defs.py writes into
the build folder with a few constants reduced, and no other change.

* The resequencer proofs use 5-bit sequence numbers, so 32 numbers, an 8-flit
  window in four banks of two, and a 6-bit payload. The window sits in the low
  bits of the number below the two distance bits, as at full size.
* The link control proof uses 4-bit timers, with every configuration value
  from 0 to 15 held constant during a run.
* The new-flit buffer proof uses 72-bit flits with an 8-bit payload and a
  stand-in CRC engine that returns zero, because no property reads the CRC.
* The decoder proof uses 5-beat codewords, 4 solver iterations and 24-bit
  beats, and replaces the syndrome, solver, root count and correction stages
  by stand-ins (formal/gfl_rs_dec_open.v) that keep each stage's control and
  timing as in the RTL and leave its arithmetic open. The clean flag and the
  verdict of each codeword come from parity bits of its beats.
* The replay buffer proof uses the resequencer's 5-bit numbers and 8-flit
  window in four banks of two, 8-bit flits and 3-bit timers. The NAK record
  queue and scan are replaced by a stand-in (formal/gfl_replay_nak_open.v)
  that passes free inputs through as the candidate, so the proof holds for
  any number the scan offers in any cycle.
* The NAK record proof (replay_nak) proves gfl_replay_nak alone with 10-bit
  numbers, a 128-number window and 64-bit NAK maps, so two groups of 32 as
  the scan's two levels need. O, N, the holdoff bits and the acceptance of
  each candidate are free in every cycle, with N - O at most the window and
  every base a multiple of 32. The unit's constant for the span of a map
  stays 512, which at these sizes gives the same mask, because a base more
  than 64 behind O leaves no map bit in [O, N) either way.
* The lane queue proof runs at full size.

Data is followed by marking it. Every payload carries its own number (or, in
the lane queue, the count of earlier writes) in its low bits, and the
resequencer, new-flit buffer and replay buffer proofs also follow one freely
chosen number, held constant, whose payload has free bits. Properties on order and loss are
stated on the marks, and a swapped, stale or overwritten flit shows as a wrong
mark.

Some harnesses add helper invariants that name internal registers (for
example the resequencer's read stage and output buffer, or the replay
buffer's RAM words and output queue) so that induction
closes. They are proven with the rest but are not part of the checked
behaviour.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - Proof
     - Properties
     - Engine and depth
     - Run time
   * - reseq_window
     - Flits leave in number order, each once, and only numbers that were
       entered. The next number leaves within 6 cycles once it is entered,
       the link is UP, the client is ready and no write arrives. At most 6
       flits wait between E and the client. The duplicate and window-error
       counts follow the Resequencer window table, the delivered ack is the
       last number delivered (4095 after a flush), and a beat on the port is
       held until taken. No beat rises on the port while lc_flush is high.
     - smtbmc (yices), k-induction, k = 10
     - 25 s
   * - reseq_data
     - The above, and every slot carries the payload written for its number,
       so a duplicate or an out-of-window write never overwrites a stored
       flit.
     - smtbmc (yices), k-induction, k = 10
     - 93 s
   * - link_ctrl
     - UP only after an INIT with a valid echo of the current epoch, taken in
       INIT after the init guard and after the last re-initialization. Each
       cause (a write setting the soft reset bit, a bad INIT after the UP
       guard, no lane locked for LINKDOWN_TIMEOUT) is held for one cycle, in
       which a further cause joins it, and is then followed by DOWN with a
       flush, the epoch stepped and the peer epoch cleared, and by INIT within
       4 cycles of the cause or of the soft reset bit falling, never passing
       through UP after the held cycle. In INIT an INIT flit is requested at
       least every INIT_PERIOD + 4 cycles. The soft reset bit is assumed to
       rise exactly one cycle after cfg_link_rst_set, as gfl_regs drives it.
     - abc pdr, unbounded
     - 461 s
   * - spray_lane
     - The lane queue count follows a reference queue and never exceeds 2, a
       slot request that finds a flit (one written in the same cycle included)
       gets it two cycles later unless the lane is flushed or stopped, and
       flits leave in the order written.
     - abc pdr, unbounded
     - 35 s
   * - spray_ingress
     - The new-flit buffer never holds more than 8 flits, offers its flits to
       dispatch in number order, writes them to the replay buffer in number
       order with port 0 first, and keeps each client payload with its number.
       The client is offered tready only while UP and not flushing, no replay
       buffer write is presented while lc_flush is high, and N - O never
       exceeds the window.
     - smtbmc (bitwuzla), k-induction, k = 4
     - 76 s
   * - rs_dec
     - The codeword queue never holds more than 4 codewords. A correcting
       codeword's first read finds the buffer read idle and no clean
       codeword starting. Codewords leave as 34 beats (5 at the proof's
       size) back to back with the first and last beats marked, one per whole
       codeword in arrival order, each with its own verdict, the first beat
       no later than PAR_SYMS + CW_BEATS + 10 cycles (74 at full size) after
       the last beat in.
     - smtbmc (yices), bounded, depth 28
     - 186 s
   * - replay
     - O moves only to one past a peer ack of the previous cycle that lay in
       [O, N-1], so a flit leaves the buffer only once a cumulative ack covers
       it, and O is 0 after a flush. Every replay offer carries a flit written
       for its own number, and for the followed number, while it has been
       written once since the flush, exactly that flit. Port 1 is offered only
       with port 0. Every replay buffer read is made outside a flush, finds its
       slot last written with its own number in this session, and meets no
       write in its bank in the same cycle. A candidate is read only while it
       is in [O, N), with O after the acks of that cycle and N as it stands,
       and its holdoff bit is clear. A candidate that fails this check is
       skipped without a read, and one that passes is read or waits.
     - smtbmc (bitwuzla), k-induction, k = 4
     - 33 s
   * - replay_nak
     - A NAK is dropped exactly when it finds 4 records queued, and a record
       is never loaded from an empty queue. Each loaded record offers exactly
       the numbers of its map that were in [O, N) and not held off in the
       cycle it was loaded, each once, lowest map position first, one in
       every cycle the candidate register is free. A record loads only once
       every number of the last one has been taken, and no later than the
       cycle in which its last number is taken. An offered candidate stays
       unchanged until it is accepted, and nothing is offered in the cycle
       after a flush. The records are checked against a reference queue of
       the arrivals, so a record that is lost, repeated or loaded out of
       order shows as a wrong offer.
     - smtbmc (bitwuzla), k-induction, k = 4
     - 56 s

We ran the resequencer and replay proofs once against faults made by hand in
a copy of the RTL, and each run failed. The resequencer proof fails when a
client beat may load at the edge where a flush starts. The replay proof fails
when a read ignores a write to its bank, when an ack one past N - 1 is taken,
and when a NAK candidate equal to N is read. The candidate check fails when
the holdoff bit or the port 0 ack of the cycle is left out of it, and when
every candidate counts as accepted whether it was read or not. The replay_nak proof, as a
bounded run of depth 10 on copies of gfl_replay_nak, fails when the queue
counts itself full at 3 records, when the load mask leaves out the holdoff
bits, [O, N) or a group offset of the holdoff vector, when a record loads
before its last number is taken or only in the cycle after, when a taken bit is not cleared and when the find-first picks
past the first bit.

The timing convention for the UP guard is read loosely in link_ctrl: a bad
INIT counts as a trigger only from the cycle after INIT_GUARD cycles of UP, so
that either reading of the first guarded cycle passes.

Input limits
~~~~~~~~~~~~

Every harness applies rst_n once at the start and not again. The further
limits, checked by a bound checker in the top-level testbench
except where noted, are these:

* resequencer: the two write ports never address the same bank in one cycle
  (the extractor's rule), and progress is only required in cycles with no
  write, because a write to the bank being read holds the read back,
* lane queue: at most one of write_nak, write_init, write_status and
  data_write per cycle, and no write while the queue holds 2 flits,
* new-flit buffer: dispatch takes no more flits than are waiting, and the
  replay buffer's oldest number moves only forward, never past N, and is 0
  after a flush (the replay proof shows this for O against sp_next_seq),
* resequencer and new-flit buffer: lc_reinit_next is high exactly in the cycle
  before every rise of lc_flush and fall of lc_link_up, and the resequencer
  also takes it to follow cfg_link_rst_set unless a flush is already on its
  way. The new-flit buffer proof leaves cfg_link_rst_set free, because it can
  only take tready down,
* replay buffer: the numbers are written in order from 0 after every flush,
  none during a flush, each less than the window (8 at the proof's size,
  1024 at full size) ahead of O, N moves forward over written numbers only,
  and port 1 of the replay is taken only with port 0 (this last rule is
  checked by the sprayer's checker),
* NAK record queue and scan: every base a multiple of 32 and N - O at most
  the window. No bound checker states these at gfl_replay_nak. The first is
  the NAK format and the second the new-flit buffer proof's window rule,
* decoder: no lane soft reset after rst_n, which the bound checker does not
  need.

What is not proven
~~~~~~~~~~~~~~~~~~

Every proof but one is unbounded, by k-induction or by abc pdr, so its depth
is the induction length and no limit on the behaviour covered.

The decoder proof (rs_dec) is bounded at depth 28. abc pdr did not close it
within a few minutes, at full or reduced size, and found no counterexample.
At 5-beat codewords the latency bound is 4 + 5 + 10 = 19 cycles, and the
harness applies rst_n in step 0. The first codeword can be whole at step 5,
must start out by step 24 and is out by step 28, while at most four more
arrive back to back behind it (steps 6 to 25), which fills the queue of 4
and reaches the limit of 5 codewords waiting. Depth 28 therefore spans one
codeword's whole passage at the latency bound with the queue full behind it.
It does not span the second codeword's latency bound (out by step 34), a
correcting codeword that follows a correcting one, or the reuse of a queue
entry, so a fault that shows only there is beyond it (a mutant that lets a
clean codeword start during a read passed). At 4-beat codewords the proof fails on
the uncorrectable flag of a correcting codeword. The trace shows the next
codeword's verdict written over it before its correction scan starts, because
the scan's five fixed stages no longer fit between two codewords. At full size
the next verdict comes about 30 cycles after that start, so this is a limit of
the reduced size and not a fault.

The replay proof states the data rule for the followed number only while it
has been written once since the flush. A replay read made before the number
was written again can still wait in the output queue after that write while
the sprayer holds its ready low, so a rule against the latest write does not
hold at the proof's 32 numbers. Every offer is still checked to carry a flit
of its own number, and every read to find its slot holding that number. The
replay proof checks the candidate against the holdoff bits as the unit holds
them, and not how those bits are set, cleared and rotated. It checks no ack
timeout rule, and it checks the ack error event nowhere, because gfl_replay
sets half the sequence space as the constant 2048, which the reduced size
truncates to 0. The NAK record rules are proven on gfl_replay_nak alone
(replay_nak), and the two proofs meet only at the candidate port, whose
handshake both state.

The sprayer's write rules for the lane queues, slot alternation among them,
and dispatch's rule for the new-flit buffer are checked only by the bound
checkers in simulation.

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
unacknowledged number (rb_oldest) passes it. The loop probe sets WINDOW to 2
at A, sends lone flits with both clients idle, and times each from its
acceptance to the cycle s_axis_tready rises again. It takes nine samples,
drops those whose flit was replayed, and prints the others and their
mean. The probe runs with the test's own errors on the lanes, so
correcting codewords add their decode latency to the loop.

The goodput readings are split over three tests, which run in parallel under
make test. Each brings the link up alike, with eight PAM4 lanes, skew up to 8
beats and STATUS_PERIOD at 1024 (four times the STATUS share of its reset
value), and then injects random symbol errors on every lane in both
directions. Each of the 544 symbols of every codeword is wrong with
probability 0.0140, independently of the others, and a wrong symbol takes a
random nonzero error value. The count per codeword is then binomial
with a mean of 7.6, so nearly every codeword takes the decoder's correcting
path, and one codeword in 201 has more than 15 wrong symbols and is
uncorrectable. The lane model draws the gaps between wrong symbols from the
geometric distribution rather than one draw per symbol. HEALTH_WINDOW is 16
and HEALTH_UNCORR 255, so no lane is judged unhealthy under these errors.

* top_goodput probes the loop at a lane delay of one cycle, which is the
  shortest loop the link can have, and searches the lane delays that give a
  loop of 360 cycles (1 us) and of 720 cycles (2 us), each within 4 cycles.
* top_goodput_rt1 probes the loop at a lane delay of 180 cycles (1 us of
  lane round trip).
* top_goodput_rt2 probes the loop at a lane delay of 360 cycles (2 us of
  lane round trip).

The lane delay only grows during a test. After every change the test waits
until each lane model's delay line holds no more beats than the new delay,
because the lane model delivers at most one beat per cycle and drains a cut
delay over thousands of cycles, during which the loop is longer than the
delay says. Both directions are then fully loaded with RX clients always
ready. At each lane delay
goodput is measured as the flits delivered per cycle at each RX client over
a window that starts once the link has settled:

* with errors, after 4 loops plus 4,000 cycles, over 90,000 cycles, which
  hold about 100 uncorrectable codewords per direction,
* error-free, at the same lane delay, after the errors stop and 4 loops plus
  3 NAK periods plus 2,000 cycles have passed, over 20,000 cycles.

NAK_PERIOD is 1024 at every loop up to 424 cycles and 2048 above, so that it
exceeds the loop with room for twice HOLDOFF_PERIOD (256).

The with-errors figure is measured at the 1 us loop (top_goodput) and at 1 us
and 2 us of lane round trip (top_goodput_rt1 and top_goodput_rt2). The
error-free figure is measured at each of these and at the 2 us and shortest
loops (top_goodput). top_goodput fails when, in either direction:

* goodput with errors at the 1 us loop is below 98% of the error-free figure,
* the error-free figure at the 1 us, 2 us or shortest loop is below 98% of
  the summed lane capacity C given below.

The specified range starts at 200 ns (72 cycles), which is shorter than the
link's own share of the loop, so its low end is measured at the shortest loop
the link has. The lane round trip figures are printed beside the window bound
min(C, W / L), where W is the window and L the loop probed at that lane
delay, and are not checked. Each test prints a MEASURE line for every loop,
lane delay and goodput, the uncorrectable codewords of each window, and the
ratios.

After bring-up, seed 1 runs 213,336 cycles in top_goodput, 141,002 in
top_goodput_rt1 and 148,949 in top_goodput_rt2. top_goodput took 93 s of CPU
time in the coverage build, about 2,300 cycles per second of one core, and
82 s with COVERAGE=0, on a machine shared with other builds and runs. Built
with COVERAGE=0, top_goodput_rt1 and top_goodput_rt2 took 62 s and 69 s. The
lane model takes about 16 draws per codeword (a gap and a value for each
wrong symbol) rather than one per symbol.

We ran seeds 1 to 4 by hand (+seed=N). The error-free figures at every lane
delay and on every seed were 1.0744 to 1.0754 flits per cycle in both
directions, 99.2% to 99.3% of C. The rest of C is taken by STATUS and NAK
flits. With errors:

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 18 22 22

   * - Seed
     - Lane delay
     - Loop
     - Uncorrectable codewords (A to B, B to A)
     - 1 us loop, A to B
     - 1 us loop, B to A
   * - 1
     - 41
     - 358
     - 115, 100
     - 98.10%
     - 98.69%
   * - 2
     - 43
     - 359
     - 95, 88
     - 98.70%
     - 98.69%
   * - 3
     - 41
     - 360
     - 104, 92
     - 98.64%
     - 98.98%
   * - 4
     - 41
     - 356
     - 99, 93
     - 98.77%
     - 99.06%

The figures follow the budget of 98.8% in doc/architecture.rst (Goodput and
the window) except seed 1 from A to B, whose window held 115 uncorrectable
codewords, one in 170 rather than one in 200, and lost 0.5% more than its
replays and NAKs account for. Where that half point goes has not been found.
One candidate, not checked, is the window's ends. Behind a loss the far
resequencer holds up to about 440 flits until the replay arrives, so a loss
pending at the end of the window and none at its start can take 0.4% off the
figure.
Every replay and NAK is placed twice because with single copies a loss whose
NAK or replay was lost as well waited for a second NAK round, and goodput then
fell as low as 93.7% (Design review, row 25).

After the with-errors window, each test prints the stages of recovery for
the first transmissions lost in it, as means over the losses recovered in
their first NAK round, in lane cycles (a codeword leaving the TX lanes or
reaching the far RX lanes, before its decode). On seed 1 at the 1 us loop,
from A to B:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage
     - Cycles
   * - acceptance to the first send
     - 46
   * - lane
     - 48
   * - arrival of the lost codeword to the NAK's send, which takes the lost
       codeword's verdict, the lane's next codeword to move its mark, and the
       NAK's place in a lane queue and codeword
     - 175
   * - lane
     - 45
   * - arrival of the NAK to the replay's send
     - 143
   * - lane
     - 47
   * - arrival of the replay to the arrival of the ack that passes it
     - 189
   * - total, median 690, largest 738
     - 691

A's decode of the ack adds about 85 cycles, so O passes a lost number about
780 cycles after its acceptance, against the 950 cycles that a full window
lasts at 1.075 flits per cycle. The window therefore never stalls at the
1 us loop. Each added cycle of loop adds about two to the recovery, so the
window starts to stall at loops of about 420 cycles. With the lane delay of
top_goodput_rt1 set to 97 in a local build, the loop under these errors was
467 cycles, a loss was acked at A's RX lanes 914 cycles after its acceptance,
and seed 1 gave 96.7% (A to B) and 95.9% (B to A). At the 636-cycle loop of
top_goodput_rt1 every loss stalls the window.

Goodput against lane capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

top_goodput_mix runs 1, 2, 4 and 8 lanes, each with all PAM4, all NRZ and an
even mix, with random skew up to 48 beats, no errors and full load in both
directions. The summed lane capacity in flits per cycle is
C = sum of 5 r / (34 + 1/N) over the lanes, where r is 0.922 for PAM4 and 0.461
for NRZ and N is MARKER_IVL. Goodput at B's RX client must be at least 98% of
C in every configuration. Each window also checks the lane shares.

Goodput over the range
~~~~~~~~~~~~~~~~~~~~~~

The range grid holds error-free goodput to within 2% of C at every lane
count from 1 to 8, on the lowest lanes and on other lane sets, at PAM4, NRZ
and mixed rates, with 48 beats of skew and at the shortest, 1 us and 2 us
complete loops. Its configurations are the rows of dv/tb/range_points.txt,
which scripts/gen_range_points.py draws from a fixed seed. Each lane count
has three rows:

* all PAM4 on the lowest lanes,
* all NRZ on a set of other lanes,
* a mix on a third set, with a random part of its lanes at NRZ.

One lane has no mix, so its third row is PAM4 on another lane, and all three
rows of eight lanes use every lane. One row of three lanes is lanes 2, 5 and
7. Skews are drawn per lane from 0 to 48 beats, and in every row of two or
more lanes one lane is placed at 0 and another at exactly 48. Both directions
have the same skews.

Every row is one run of the top-level build (top_range with +lanes, +nrz,
+skew and +loops). Both ends enable only the row's lanes in LANE_TX_EN and
LANE_DATA_EN, and STATUS_PERIOD stays at its reset value of 4096.

The loop is probed as in top_goodput (Goodput, complete loop), with lone
flits at a WINDOW of 2 and the loop taken as the mean of the samples, but
with 48 samples per probe and an idle gap of 40 to 200 cycles before each.
A lone flit takes whichever lane is due, so under 48 beats of skew the
samples of one lane delay spread over about 100 cycles and a mean of nine
samples is not precise enough. The probe also prints the mean of each lane's
samples and the standard error of the mean.

* The shortest loop is probed at a lane delay of one cycle.
* The loop grows by about two lane delays, so the delay for 1 us (360
  cycles) and 2 us (720 cycles) is first set to 1 + (target - shortest) / 2,
  rounded, and the loop is probed there. Over the grid that first probe
  was within 3.6 cycles of the estimate on PAM4 rows and within 13.4 cycles
  on rows with NRZ lanes.
* When that probe is outside the tolerance, the delay is moved by half the
  difference, up or down, and the loop probed again, at most three probes
  per target.

A point hits its loop when the probe at the lane delay it runs at is within
2% of the target, that is 352.8 to 367.2 cycles for 1 us and 705.6 to 734.4
cycles for 2 us. The standard error of a 48-sample mean was 0.4 to 9.2
cycles over the grid, the most on NRZ lanes, so a tolerance of 4 cycles
would fail points on sampling noise alone. Note that the loop is the mean
over the lanes the samples took. The slowest lane's own mean, which carries
the largest skew, was up to 88 cycles longer.

Both clients then run at full load with RX clients always ready and no
errors, and at each loop in turn goodput is counted at each RX client from
4 loops plus 2,000 cycles after the delay change, over 2,000 / C cycles and
at least 6,000, so that every window holds at least 2,000 flits. NAK_PERIOD
is set as in top_goodput.

Each loop prints one RANGE line with the lane set, the NRZ lanes, the skews,
the loop and its lane delay, both goodput figures against C and a verdict.
The verdict is "miss (loop)" when the loop is outside its tolerance,
whatever the goodput, "miss" when either direction is below 98% of C, and
"pass" otherwise. The run itself must also pass as any test does, with every
flit delivered in order, no NAK or replay, the lane shares and every counter
as the model predicts.

make range runs the rows JOBS at a time (scripts/run_range.sh, RANGE_SELECT
takes a pattern of row names), prints the lines in table order and fails on
a miss, a missing line or a failed run. It is not part of CI. The suite runs
the worst rows instead as named tests (top_range_worst_*), which take the
same plusargs from dv/tb/tests.mk, measure one loop each, probe with 32
samples and count over 1,500 / C cycles and at least 5,000.

make range ran all 24 rows at all three loops on seed 1, twice. The first
run, with STATUS_PERIOD at its earlier reset value of 1024 cycles, passed all
72 points at 98.28% to 99.54%, the all-NRZ rows lowest (98.28% to 98.94%),
because STATUS then took 1.4% of an NRZ lane (one flit in 1,024 cycles
against 0.068 flits per cycle). In the shorter window of the named tests six
NRZ lanes at 2 us gave 97.94%, so the reset value was raised to 4096 cycles
and the grid run again (JOBS=2, about 40 minutes of wall time on a machine
shared with other builds). Every one of the 72 points hit its loop and
passed, with these figures:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Range over the grid
     - Where
   * - goodput against C, both directions
     - 99.27% to 100.28%
     - lowest at n5_nrz_01236, 2 us
   * - shortest loop
     - 130.1 to 271.3 cycles
     - one PAM4 lane, three NRZ lanes
   * - 1 us loop
     - 354.2 to 365.6 cycles
     -
   * - 2 us loop
     - 713.7 to 731.1 cycles
     -

Rows with PAM4 lanes only gave 99.64% to 99.98%, mixed rows 99.32% to
100.28% and all-NRZ rows 99.27% to 100.08%. A figure above 100% comes from a
window that ends with more flits in flight than it began with.

The named points run in the suite with a shorter window that starts
earlier, and gave these figures on seed 1, the same in both directions
unless the row gives two.

.. list-table::
   :header-rows: 1
   :widths: 28 32 20 20

   * - Test
     - Lanes, rates, skew
     - Loop
     - Goodput against C
   * - top_range_worst_nrz1
     - lane 5, NRZ
     - shortest, 191.4 cycles
     - 99.67%
   * - top_range_worst_nrz257
     - lanes 2, 5 and 7, NRZ, skews 44, 0 and 48
     - 1 us, 355.9 cycles
     - 99.80%
   * - top_range_worst_pam4x8
     - all eight, PAM4, skews up to 48
     - 2 us, 718.8 cycles
     - 99.76% (A to B), 99.87% (B to A)
   * - top_range_worst_nrz6
     - lanes 0, 2, 3, 5, 6 and 7, NRZ, skews up to 48
     - shortest, 258.9 cycles
     - 99.81% (A to B), 99.71% (B to A)
   * - top_range_worst_nrz6_2us
     - the same
     - 2 us, 728.1 cycles
     - 99.12% (A to B), 99.32% (B to A)
   * - top_range_worst_nrz5
     - lanes 0, 1, 2, 3 and 6, NRZ, skews up to 48
     - shortest, 256.1 cycles
     - 99.14%
   * - top_range_worst_nrz8
     - all eight, NRZ, skews up to 48
     - shortest, 265.8 cycles
     - 99.65% (A to B), 99.50% (B to A)

The first three rows were picked before the grid had run, as the points
with the least room: one NRZ lane has the largest STATUS share, and eight
PAM4 lanes at 2 us carry the most flits in flight. top_range_worst_nrz6
came from an earlier run of part of the grid, and top_range_worst_nrz6_2us,
top_range_worst_nrz8 and top_range_worst_nrz5 are the three lowest points of
the whole grid at the earlier reset STATUS_PERIOD of 1024. Each named test
took 18 to 45 s of CPU time on the merged build.

The same point can differ by 0.7% between the grid's window and the named
test's, so figures within about 1% of the 98% line are not settled by one
window. At the earlier reset STATUS_PERIOD, top_range_worst_nrz6_2us fell
below the line in its window, with 331 first transmissions on every lane
each way in 5,000 cycles against 338 slots per lane, and STATUS accounted for
about 5 of the 7 missing slots. The figures above are with the reset value of
4096.

Coverage
--------

Every testbench is built with Verilator's line and user coverage
(--coverage-line and --coverage-user), so the runs of make test are also the
coverage runs and nothing is simulated twice. Each run writes its own data
file under the build folder. make coverage merges the files with
verilator_coverage and scripts/coverage_report.py reads the merged file. CI
runs ``make test coverage`` in one make call, so the tests run once for both.
make coverage on its own runs the tests first. COVERAGE=0 builds without
coverage, which the mutant runs use.

Code coverage is counted on the shipped RTL only (rtl/\*.v), never on
testbench or checker code, and it is merged over instances and testbenches,
so a line the decoder's unit testbench reaches counts as hit for the block.
A source line counts once and is hit when a Verilator line point that spans it
was hit. Branches are Verilator's branch points, the two arms of an if and the
two results of a conditional operator. Continuous assignments and instances
carry no line points, so a file that holds only those (gfl_top.v,
gfl_spray.v, gfl_rx_extract.v, gfl_rx_thermo.v, gfl_crc32.v, gfl_gf_mul.v)
has no figure of its own, though the conditional operators of any file are
counted as branches.

The target is 90% of lines and 90% of branches for the block. The figures are
also printed for each unit, which the report forms from these files:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Files
   * - gfl_spray
     - gfl_spray.v, ``gfl_spray_*.v``
   * - gfl_replay
     - gfl_replay.v, ``gfl_replay_*.v``
   * - gfl_fec_enc
     - gfl_fec_enc.v
   * - gfl_align
     - gfl_align.v
   * - gfl_rs_dec
     - gfl_rs_dec.v, ``gfl_rs_*.v``, gfl_gf_mul.v
   * - gfl_rx_extract
     - gfl_rx_extract.v, ``gfl_rx_*.v``
   * - gfl_reseq
     - gfl_reseq.v, ``gfl_reseq_*.v``
   * - gfl_regs
     - gfl_regs.v, gfl_regs_events.v, gfl_regs_counter.v
   * - gfl_link_ctrl
     - gfl_link_ctrl.v
   * - gfl_top
     - gfl_top.v and the wrappers ``gfl_ram_*.v``, gfl_reset_sync.v, gfl_crc32.v

An RTL file that belongs to no unit fails the report. Every exclusion is a
line of dv/coverage/exclusions.txt with its reason, and an exclusion that
matches nothing fails the report too. The report also fails below target,
when a test of the suite left no data file (unless dv/known_failures.txt
lists it), when a line of the data does not parse, and when a bin or cover
property was not hit. It prints every figure and every point it missed, and
it lists the missed lines and branches in missed.txt beside the merged data.

One bin of the cover points above is excluded, because no test of this
testbench can reach it: a wrong echo from an UP sender after the UP guard
(link_state) needs an INIT_GUARD below the round trip. The exclusion list
gives the reason in full. A window error (rx_drop_kind) and an ack past N-1
(ack_error) need a peer that breaks the protocol, and the rogue flit hook
(dv/tb/gfl_tb_rogue.svh) provides one. It replaces a flit in a codeword
still on its lane by adding the encoding of the message difference, which
the C encoder computes, so the far decoder sees a clean codeword, and the
new flit carries a zlib CRC. top_rogue_ack_error reaches the ack error bin
and the replay checker's ack error cover property,
top_rogue_window_error reaches the window error bin, and top_rogue_stale
reaches the stale bin with flits of another epoch in place of NULL flits.
top_rogue_far_data reaches the extractor checker's cover properties of a
first transmission behind E (c_data_first_behind) and of DATA 2048 or 2049
ahead of E while E moves (c_data_edge_e_moving). A STATUS dropped as older
(c_status_older) is reached by top_status_order.

These cover points are formed from unit ports, where the internal event is
not visible:

* goback_cause counts replays started by a NAK when replay offers begin
  within 32 cycles of a NAK, and a NAK that arrives while replay offers are
  valid.
* holdoff_skip is a NAK whose every number the probe saw NAKed, and so
  replayed, less than HOLDOFF_PERIOD cycles before.
* link_state takes the cause of leaving UP from the soft reset bit or the
  fields of a bad INIT taken in the four cycles before, and counts it as the
  link-down timeout when there is neither. An INIT is counted as ignored in a
  guard when the side neither stored it nor left UP eight cycles later.
* lock_loss_cause takes the cause from the beat gap, the uncorrectable run
  and the count sequence the decoder reported just before the loss, and
  counts bad markers when none of these holds.
* meet_replay_bank is a replay flit taken and a new flit written in the same
  bank in one cycle.

Figures
~~~~~~~

From one run of make test coverage with seed 1 of every test (58 tests, of
which 57 passed). Lines and branches are hit over total, after exclusions.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24

   * - Unit
     - Lines
     - Branches
   * - gfl_spray
     - 131/131, 100%
     - 110/110, 100%
   * - gfl_replay
     - 177/177, 100%
     - 62/62, 100%
   * - gfl_fec_enc
     - 80/80, 100%
     - 42/44, 95.5%
   * - gfl_align
     - 120/120, 100%
     - 36/38, 94.7%
   * - gfl_rs_dec
     - 145/145, 100%
     - 64/64, 100%
   * - gfl_rx_extract
     - 214/214, 100%
     - 99/100, 99.0%
   * - gfl_reseq
     - 45/45, 100%
     - 42/42, 100%
   * - gfl_regs
     - 125/125, 100%
     - 29/30, 96.7%
   * - gfl_link_ctrl
     - 36/36, 100%
     - 26/28, 92.9%
   * - gfl_top and wrappers
     - 3/3, 100%
     - 10/10, 100%
   * - block
     - 1076/1076, 100%
     - 520/528, 98.5%


Of the test plan's cover points and the checkers' cover properties, 282 of
288 were hit, with four excluded, so make coverage fails on these:

* meet_ack_nak, an ack and a NAK for the same number in one cycle.
* rx_drop_kind's CRC error.
* Four cover properties of the replay checkers: an ack timeout wanted while
  a candidate is valid, a held candidate, and a NAK record dropped at a full
  queue (in gfl_replay_checker and in gfl_replay_nak_checker).

top_cover_init_reorder no longer overflows a lane queue, since the sprayer
keeps INIT out of consecutive slots of a lane. It now stops at cycle 107 on
a_formal_init_period in link control's SVA twin, in the cycle after the test
lowers INIT_PERIOD from 64 to 8 with the INIT timer already past 12. Run with
+verilator+error+limit+100000 it reports that assertion at cycles 107 and 109
on both ends and nothing else, and it ends with TEST PASSED. The point it was
written for, an INIT ignored in the UP guard, is reached by
top_cover_init_skew.

The branches not hit are the saturation of the aligner's no-beat counter and
of link control's INIT and STATUS timers (over 2^20 cycles), NOBEAT_TIMEOUT 0
acting as 1 at the top level, two arms of the framer's output buffer, one arm
of the loss tree in gfl_rx_loss, and the read of a LANE_TX_DATA counter, which
no test reads.

Coverage costs the simulations little. The same tests run side by side with
and without coverage took 1% to 6% more CPU time with it (top_slot_positions,
top_random_errors and top_apb_regs), and the whole suite takes about 860 s of
CPU time, so on two cores the runs of make test take about 8 minutes. With
three simulations at once on this machine the whole of make test coverage,
builds already done, took 9.5 minutes. The build of the top-level testbench with coverage took 760 s with two compiler
jobs on a loaded machine. The build without coverage was not timed under the
same load.

Tests for coverage
~~~~~~~~~~~~~~~~~~

These tests were written to reach points the others left. They are in the
suite and check what the traffic tests check.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Setup
     - Points
   * - top_cover_config_min
     - WINDOW 1, LOCK_GOOD, LOSS_BAD and LOSS_UNCORR 0, MARKER_IVL written
       0 before bring-up, then traffic
     - register values below their minimum acting as the minimum
   * - top_cover_w1c
     - thousands of W1C writes to A's IRQ_STATUS while lane soft resets of
       B move A's lane lock
     - meet_w1c
   * - top_cover_bad_markers
     - marker bit errors on one lane until the far aligner drops it, then
       relock and traffic
     - lock_loss_cause (bad markers)
   * - top_cover_linkdown
     - B's TX lanes silent past NOBEAT_TIMEOUT and LINKDOWN_TIMEOUT, then back
     - link_state (link-down timeout)
   * - top_cover_init_reorder
     - INIT_PERIOD 8 and one lane skewed by 48 beats during bring-up, then
       traffic
     - link_state (INIT ignored in the UP guard)
   * - top_cover_init_skew
     - the same at INIT_PERIOD 32
     - link_state (INIT ignored in the UP guard)
   * - top_cover_holdoff_skip
     - NAK_PERIOD 300, HOLDOFF_PERIOD 3000, a flit and its first replay lost
     - holdoff_skip
   * - top_crc_error_replay
     - lane delay 80, six of A's first transmissions each changed by adding
       onto its codeword a valid codeword whose only message bit lies in that
       flit, built with the C encoder and checked against the worked example
       of the Interface specification
     - rx_drop_kind (CRC error), with B's CNT_CRC_ERR six, every changed flit
       replayed in one round of two copies and the other counters as in a
       strict traffic test
   * - top_meet_ack_nak
     - NAK_PERIOD 1, HOLDOFF_PERIOD 4096, B's LANE_DATA_EN 0x01, three
       bursts of A's DATA with the codeword of each burst's last flit lost,
       so B's one NAK lane is full of NAKs naming that flit when its replay
       is delivered
     - meet_ack_nak, with at least one NAK flit from B carrying as its ack a
       number its bitmap names, one replay round per lost flit, CNT_NAK_DROP
       at most the NAK flits that arrived intact
   * - top_timeout_meets_nak
     - B's client stalled twice for 2500 cycles under full load with A's
       ACK_TIMEOUT at 30 meanwhile, and eight consecutive first transmissions
       lost in each stall
     - the ack timeout's read of O meeting a scanned candidate
       (gfl_replay_checker), CNT_ACK_TIMEOUT within four of the replays
       only the timeout explains, every lost flit replayed

Tests for surviving mutants
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were written for one-line faults that the tests above let
through. Each checks a rule of the Interface specification that no other test
pinned down, and each is in the suite.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Setup
     - Checks
   * - top_irq_after_reset
     - IRQ_STATUS read in the first cycle after rst_n of each end and again
       200 cycles later, then after a link soft reset of A and a lane soft
       reset of A's lane 3, IRQ_STATUS cleared before each
     - IRQ_STATUS 0 after rst_n, bit 1 alone while the link soft reset is
       held and bits 0 and 1 once the link is up again, bit 2 alone at both
       ends during the lane soft reset and at A once the lane has locked again
   * - top_reinit_errors
     - uncorrectable and correctable codewords on every lane with crossed
       lanes, as in top_random_errors, and two link soft resets (A, then B)
       in the middle of full traffic, then an idle link soft reset of B and
       a fresh session of 6000 flits each way with errors
     - delivery exactly once and in order across the resets, then every
       counter, NAK and replay of the fresh session against the model, with
       CNT_NAK_DROP within the model's bound
   * - top_lane_shares_mix
     - lanes 1, 3, 5 and 7 NRZ and the others PAM4, sustained traffic with
       0%, 60%, 75% and 85% idle cycles at the source, which offers 2, 0.8,
       0.5 and 0.3 flits per cycle to lanes that carry about 0.81
     - each lane's LANE_TX_DATA over 8000 cycles within 4% plus 12 flits of
       the share model's count, at both ends, cleared and read with traffic
       in flight, and plain rotation outside that tolerance in at least one
       window
   * - top_reinit_traffic
     - sustained traffic both ways with 30% idle cycles at the source and
       skew up to 48 beats, a link soft reset of A and then of B in the
       middle of it, an idle link, then an idle link soft reset of B and a
       fresh session of 5000 flits each way without errors
     - delivery exactly once, in order and intact across the resets, every
       counter of the fresh session against the model, no NAK or replay,
       and the INIT schedule of an UP side on every lane (see below)
   * - top_nak_queue_reinit
     - NAK_PERIOD 4 and HOLDOFF_PERIOD 1 as in top_nak_queue_full, a first
       session in which A loses numbers 100 to 191, an idle link soft reset
       of A, then a second session with B's client stalled from its start
       while A loses eight numbers from 400 and eight from 700
     - every loss of the second session replayed and no other number
       replayed, the replays explained by the model, CNT_NAK_DROP at least
       1 and at most the NAKs A took, CNT_REPLAY_FLITS, B's CNT_NAK_TX and
       CNT_DUP as the model predicts, the INIT schedule of an UP side
   * - top_nak_period_start
     - NAK_PERIOD 1,048,575, so that no period ends by itself, one number of
       A lost with all its replays while B's first period runs, then three
       two-cycle writes of NAK_PERIOD at B timed from where that period
       started, once after rst_n and once after a link soft reset of B
     - no repeated NAK for the number after a write one cycle short of the
       first period's length or after the write that ends the first period,
       and a repeated NAK after the write that ends the second period, B's
       CNT_REINIT 0 after bring-up and 1 after its soft reset, every counter
       against the model

top_reinit_errors used to expect CNT_NAK_DROP to be 0. In the fresh session
of seed 1 every replay of B goes out on one lane, one flit about every 12
cycles, so B's replay output stays full and the record being scanned waits
behind it for about 100 cycles. Six NAK flits from A arrive at B within 47
cycles meanwhile, and B drops two of them at a full queue, which the
Interface specification (Replay) allows. Each number they named is NAKed
again and replayed, and every other counter matches the model exactly. The
drop bound is loose in this run (46 of the 58 NAKs B took could have been
dropped by the rule above), because the model sees a record's load only when
its first replay leaves a lane.

The share model places every flit the client gave by the rules of the
Interface specification (Transmit) and the slot alternation rule, cycle by
cycle, from the slot requests that each lane stream implies (a slot is
requested when 5 beats remain before its first beat). Up to two flits are
placed per cycle, from the cycle after they were taken. A lane may take a
flit when its queue holds fewer than 2 and its last queued DATA is of
another bank. Among those, a lane whose slot is requested in that cycle with
an empty queue is served first, and it spends a deficit unit only when it
has one. Otherwise the next lane in round-robin order with deficit left is
served, and all deficits are refilled to the weights (2 for PAM4, 1 for NRZ)
when no such lane has any. A lane served for its due slot spends deficit
when it has some, and of two such lanes the first in round-robin order goes
first (Interface specification, Transmit). STATUS flits are left out, which
the 12 flits cover.

The same model with weight 1 on every lane stands for plain rotation, which
is what the deficit dispatch turns into when its deficits never refill
(M04). The results on seeds 1 and 2 are below, over both ends. The largest
deviation is that of one lane from the model, and the rotation figure is how
far the rotation prediction lies beyond the tolerance on its farthest lane.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Idle cycles
     - NRZ share read
     - largest deviation from the model
     - the same against the tolerance
     - rotation beyond the tolerance
   * - 0%
     - 33.3%
     - 2 flits
     - 6%
     - none, the lanes are full
   * - 60%
     - 34.1% to 34.4%
     - 15 flits
     - 30%
     - none, the lanes are nearly full
   * - 75%
     - 34.9% to 35.4%
     - 21 flits
     - 81%
     - 87 to 91 flits
   * - 85%
     - 35.3% to 36.4%
     - 16 flits
     - 78%
     - 43 to 55 flits

The plain weighted share would give the NRZ lanes 33.3%, and at 75% and 85%
idle they carry up to 14% more than that, because a lane whose deficit is
spent is still served when its slot is due with an empty queue.

The INIT schedule check of top_reinit_traffic and top_nak_queue_reinit
follows the rule that an UP side sends INIT only to answer a side in INIT,
at most once per INIT_PERIOD. Every INIT flit with sender-is-UP set is logged
by TX lane as it leaves the lane. No window of four INIT periods may hold more
than five of them on one lane, which allows for the lane queue and the
codeword position moving a flit by up to one codeword. From 2000 cycles after
both ends are reported UP until the next reset none may be sent at all,
because no side is left in INIT to answer.

The Interface specification (NAK flits) fixes the cycle in which the first
NAK period starts after rst_n and after a re-initialization, and the cycle in
which a period ends. It does not fix the delay from a period's end to the
repeated NAK flit on pma_tx_data, which depends on the lane queue and the
slot timing, so top_nak_period_start times NAK_PERIOD writes rather than NAK
flits. Each pair of writes holds a value X for exactly two cycles and then
restores 1,048,575. With X equal to the length the period reaches in the
second of them, the period ends there, and only if it started where the
specification says. A period that started one cycle later, as the first
period after a flush does with M21, is one cycle short of X in both and does
not end. The test then waits for the NAK flit, whose delay no longer matters,
because the number is NAKed again only after two period ends. The write one
cycle short of the length shows the opposite fault, a period that starts one
cycle early.

One fault still has no test, because the specification does not fix the
cycle it moves. An init guard one cycle longer (M29) ignores INIT flits for
one more cycle. The specification fixes the cycle in which a side enters INIT
and the length of the guard, but not the delay from pma_rx_data to the cycle
in which the handshake takes a received INIT, nor the delay from that cycle
to LINK_STATUS. The extra cycle only adds to these unknown delays, so no port
shows it.

Mutants
-------

dv/mutants/mutants.tsv holds one-line faults drawn in the RTL, each with the
line's old and new text and the test that must fail on it. A row is drawn with
its unit's test from dv/mutants/unit_tests.tsv, and we then set its test to the
test that kills it in the least CPU time (Choice of tests). make mutants runs
every row. A row is killed when its test fails, and the testbench's cycle
watchdog counts as a failure. A run that passes, a build error, a wall-clock
time-out (MUTANT_TIMEOUT, 1800 s by default) or a line that no longer holds the
old text leaves the row not killed, and the target then fails unless
dv/mutants/waived.tsv gives the reason the row is equivalent.

The rows of the decoder, encoder and aligner are applied one at a time, each
to its own copy of the tree, and run on the unit testbench. The rows of the
units tested at the top level share one copy, the mutant schema.
scripts/mutant_schema.py rewrites each of their lines so that the new text is
taken only when mutant_id equals the row's number, by wrapping the smallest
parenthesized group around the change, or else the right-hand side of the
assignment, as ``((mutant_id == 5) ? (new) : (old))``. Each rewritten module
reads mutant_id from the +mutant plusarg, 0 when it is absent. One top-level
testbench is built from that copy without coverage, beside the FEC units' runs,
and every row then runs its test on seed 1 with its own +mutant value, JOBS
runs at a time.
top_traffic_pam4x8 also runs with +mutant=0 and must pass, so a schema that
breaks the design fails the target. The shipped RTL has no selector.

A row's run is given +stop_on_error, so the testbench ends it with TEST FAILED
at the first error it reports. A failed assertion of a bound checker already
ends a run, since Verilator stops at its first error by default
(+verilator+error+limit). A killed row therefore costs only the cycles up to
its first error, and a surviving row runs its test to the end. The check run
with +mutant=0 has no such switch. A test in dv/mutants/added_tests.tsv that
is already the row's own test is not run twice.

Rows M37 to M43 were drawn for the third release's new lines with
scripts/draw_mutants.py --since 02328b7 (the second release), which draws only
from lines added or changed since that revision, seven rows over the sprayer,
extractor, register file and link control. They run with the other schema
rows. M42 and M43 change the idle-lanes flag of link control, which no port
shows within a test, and are killed by the link control checker's rule that
the flag rises exactly INIT_GUARD + 1 cycles after the last lane unlocks. M42
needs a test in which every lane stays down that long (top_cover_linkdown).
When this release moved lines, the table's line numbers were updated, and
M27's text was given the new alignment spaces of its line.

Restarted lanes
~~~~~~~~~~~~~~~

The release of a restarted TX lane by the far RX's last good count moved the
lines of M04, M09 to M15, M31, M32 and M37 to M39, and the table follows
them. No moved line changed its text. Rows M44 to M51 were written by hand
for the new logic, one fault each:

- M44 lets the release window take a far count equal to the framer's next
  count (``<`` to ``<=``).
- M45 measures the far count from the framer's next count in place of the
  base.
- M46 removes the base step, and M47 steps the base from a span of 1024.
- M48 lets a zero lane field give a last good count.
- M49 sets the valid bit of the last count where it should be cleared, at
  lane soft reset and at loss of lock.
- M50 drops ``!loss_count`` from the aligner's kept flag.
- M51 clears the framer's count again while the lane is stopped.

M50 and M51 were run on every test of their unit testbenches. M44, M46, M47
and M48 were run on one schema build against five restart tests (top_restart_rst_one_lane,
top_restart_rst_all_lanes, top_restart_unlock_lost, top_restart_tx_en_one_lane
and top_restart_tx_en_all_lanes), the lane tests (top_lane_soft_reset,
top_lane_removal, top_lane_remove_nak, top_lane_remove_inflight,
top_lane_remove_sequence, top_lane_readd_fast, top_lane_rst_pulse,
top_lane_add, top_one_lane_relock, top_lane_cut_crc and
top_lock_loss_once_count) and four short tests (top_traffic_pam4x8,
top_cover_init_reorder, top_cover_init_skew and top_mark_wrap_idle_lane),
seed 1 with +stop_on_error. M45 was run on the restart and lane tests and
the first three short tests, and M49 on those three short tests only. M44, M46 and M47 were also run on the four top_restart_many tests
and the five top_restart_kept tests. The killing tests below also kill their
rows on seed 2.

.. list-table::
   :header-rows: 1
   :widths: 8 26 8 10 48

   * - Row
     - Killing test
     - CPU s
     - Cycle
     - First error
   * - M45
     - top_traffic_pam4x8
     - 1.1
     - 2509
     - replay readiness (sprayer checker), which sees every lane free
       while dispatch holds them all back
   * - M48
     - top_cover_config_min
     - 0.2
     - 427
     - a_last_counts (lane health checker), a valid count 0 for far lane
       ID 0
   * - M49
     - top_traffic_pam4x8
     - 1.8
     - 1585
     - a_last_valid_locked (lane health checker)
   * - M50
     - align_stale_verdicts
     - 0.01
     - 11945
     - a_kept (aligner checker)
   * - M51
     - fec_enc_lane_control
     - 0.02
     - 2025
     - a_count_held_stopped (framer checker)

M48 shows only when a locked lane keeps a codeword whose lane field is all
zero. The count rule keeps such a codeword when it is the first after lock or
when the expected count is 0. top_cover_config_min writes LOCK_GOOD 0, so an
RX lane locks on its first marker, and we take the failure to come from lane
0's first codeword after rst_n (count 0, lane 0, no slot filled), which is
then the first codeword after lock.

M44, M46 and M47 survive every test above, and they are listed in
dv/mutants/known_survivors.tsv with their reasons. M44 differs only when
the far RX reports a count the restarted stream has not yet sent, which
needs a last count held over a full count wrap. M46 and M47 change the base
only after a lane has waited 1024 codewords or more for its release. In the
five restart tests a restarted lane takes DATA again within about 7,000
cycles of its restart, which is under 210 codewords of 34 beats.
top_restart_long_wait holds a lane for about 2,200 codewords, but it was not
run on these rows, and by our reasoning it would not kill them. Without the
step (M46) the window still holds every count sent since the restart until
the wait nears 4096 codewords, and a step from 1024 (M47) still leaves the
far count of the last round trip inside it.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A waived row must be proved equivalent by eqy, and make mutants-eqy runs every
dv/mutants/eqy/ID.eqy. dv/mutants/eqy/run_eqy.sh copies the RTL twice into the
build folder, applies the row to the gate copy and runs eqy on the unit, gold
against gate. Registers the row changes are left unmatched, so their partition
is proved sequentially, by the sat strategy's temporal induction or else by
the sby strategy (abc pdr).
Such a proof starts in reset, because a stub bound into the unit is replaced by
a module that assumes rst_n low in the first step. A row that is not proved,
including an undecided partition, fails the target.

The results below are from one run of make mutants-eqy with JOBS=2 on the
present RTL, on the 8-core machine shared with several testbench builds.
gfl_spray_ctrl had changed since the earlier M32 proof (slot alternation and
the INIT fill of empty slots), which raised its partitions from 9201 to
12248, and M32 is proved on the changed file. The earlier run took 154 s for
M26 with 4 jobs and 523 s for M32 with 7 jobs. M03 and M13 have no proof. A first attempt at M13, with every net of
gfl_align unmatched apart from its ports, left 164 sequential partitions, and
it was stopped before any was decided.

.. list-table::
   :header-rows: 1
   :widths: 12 18 14 20 36

   * - Row
     - Unit
     - Partitions
     - Run time
     - Result
   * - M26
     - gfl_regs
     - 1322
     - 80 s (2 jobs)
     - proved, sat strategy for every partition
   * - M32
     - gfl_spray_ctrl
     - 12248
     - 4667 s (2 jobs)
     - proved, sat strategy for every partition, nak_from_q and nak_upper
       unmatched

Results
~~~~~~~

The figures are from one run of make mutants JOBS=2 TOP_BUILD_JOBS=2 on the
8-core machine shared with other builds, after the test choice below. A row
counts as killed when its table test or a test added for it in
dv/mutants/added_tests.tsv fails. A failing bound checker counts, as in make
test. The rows of gfl_fec_enc, gfl_align, gfl_spray and gfl_rx_extract
come from a later run of make mutants with only those four units, after the
restarted-lane change.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 24 30

   * - Unit
     - Rows
     - Killed
     - Waived
     - Known survivors
   * - gfl_fec_enc
     - 5
     - 5
     - none
     - none
   * - gfl_align
     - 4
     - 3
     - M13
     - none
   * - gfl_rs_dec
     - 3
     - 3
     - none
     - none
   * - gfl_spray
     - 11
     - 7
     - M32
     - M44, M46, M47
   * - gfl_replay
     - 4
     - 4
     - none
     - none
   * - gfl_rx_extract
     - 8
     - 8
     - none
     - none
   * - gfl_reseq
     - 2
     - 2
     - none
     - none
   * - gfl_regs
     - 5
     - 4
     - M26
     - none
   * - gfl_link_ctrl
     - 4
     - 4
     - none
     - none

The reasons for the waived rows are in dv/mutants/waived.tsv. M26 and M32
are proved equivalent by eqy, and M13 was judged equivalent by reasoning
only. The proof of M32 was made before gfl_spray_ctrl spread the last counts
over STATUS and has not been repeated on the present file. M44, M46 and M47 are known survivors (Restarted lanes).

Six rows survived their first table tests and were killed by tests added for
them (M04, M21, M24, M27, M31, M34), and M29 and M31 fail on bound checker
rules. The added test is now the table test of M04, M21, M27 and M34. M24 and
M31 are killed faster by other tests (Choice of tests), so their added tests
no longer run.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Row
     - Killing test
     - How the test fails on the fault
   * - M04
     - top_lane_shares_mix
     - The deficits never refill and dispatch falls back to plain rotation,
       which leaves the lane shares at 75% and 85% idle outside the share
       model's tolerance.
   * - M24
     - top_rx_queue_stress
     - The resequencer checker's a_empty_out_of_up fails at A in cycle 85.
       top_reinit_traffic, which was added for the row, fails on the same
       rule at B after the first link soft reset.
   * - M27
     - top_irq_after_reset
     - The register checker's a_lane_holds finds LANE_IRQ_STATUS bit 8
       changed in cycle 20 with no cause and no W1C write.
   * - M29
     - top_cover_init_reorder
     - The link control checker's guard rule finds the RX INIT guard still
       running in the cycle after its count reached INIT_GUARD.
   * - M31
     - top_traffic_pam4x8
     - The sprayer checker finds an INIT queued without a request from link
       control. top_reinit_traffic, which was added for the row, fails on the
       same rule.
   * - M34
     - top_nak_queue_reinit
     - After the re-initialization the NAK record checker finds the
       queue's head at 3 and its tail at 0 with no record held.
   * - M21
     - top_nak_period_start
     - In the session after B's link soft reset, the RX NAK checker's
       a_nak_due_requested fails at B: its own period model finds a lost
       number due and no NAK request follows. The run stops at the
       assertion, before the test's own check of the repeated NAK flit.

top_reinit_errors also re-initializes with NAK traffic, but every NAK there
arrives twice within a few cycles, so a record that loads one NAK late costs
almost nothing. top_nak_queue_reinit arranges the opposite.

Choice of tests
~~~~~~~~~~~~~~~

We timed every killed schema row against a set of candidate tests on one
schema build (seed 1, +stop_on_error, two or three runs at a time on the
loaded machine). The candidates of a row were:

- its table test and its added test,
- the 14 top-level tests with the lowest CPU time in a run of make test
  (top_cover_init_skew, top_cover_init_reorder, top_crc_error_replay,
  top_sel_one_codeword, top_sel_nak_lost, top_nak_lost, top_holdoff_alias,
  top_cover_holdoff_skip, top_sel_seq_wrap, top_uncorr_oldest,
  top_rogue_window_error, top_rogue_ack_error, top_recheck_waiting and
  top_traffic_pam4x8),
- five to eight tests of its unit, for example top_irq_errors, top_cover_w1c
  and top_irq_w1c_meet for gfl_regs, top_rx_queue_stress for gfl_reseq and
  top_health_remove_on_irq for gfl_rx_extract.

A run's CPU time is its user and system time up to the end of the run. A row
takes the candidate that kills it in the least CPU time, but keeps its
present test unless the candidate saves at least 20% and 0.1 s, because two
runs of one test on the loaded machine differed by up to a third (M36 on
top_sel_seq_wrap, 0.85 s and 1.16 s). Once a row had a kill, its remaining
candidates were given a CPU limit of at least that kill's CPU time plus 1 s,
because a longer run cannot win. Such a run counts as neither a kill nor a
pass. The 19 rows killed within 4 s were run on 9 to 11 of their 19 to 22
candidates, those with the lowest CPU time in make test, so a faster kill
among their longer candidates is not ruled out. The rows M04, M21, M24, M25,
M34, M38 and M39 were run on every candidate. The waived rows M26 and M32
were run on 5 candidates each and survived them.

Every chosen test also killed its row on seed 2, apart from M38, and the
four newly chosen tests (top_cover_init_reorder, top_rx_queue_stress,
top_irq_errors and top_health_remove_on_irq) passed with +mutant=0 on seeds 1
and 2. In that timing run top_status_order failed on M38 at cycle 43,756 on
seed 1 but passed on seed 2 (87,886 cycles), and top_rogue_window_error
failed on seed 1 only.

M38 lets pass_second through without a second STATUS, so B can keep the
number field of a flit that is not a STATUS. DATA, NULL and INIT carry 0 in
those bits in our tests, so the kept number falls to 0 and a STATUS more than
32767 past 0 is refused. A STATUS that the rule takes only because it lies
just under 32768 past the kept number therefore shows the fault at the ports
on any seed. top_status_upper_half plants a STATUS 32766 past A's newest,
which the rule takes and the mutant refuses, and it is now the row's test.
We ran it on a schema build of the gfl_rx_extract rows, calling the
testbench directly. With +mutant=38 it fails at cycle 41 on seeds 1 and 2,
where the extractor checker's a_status_kept sees the kept number taken
without a STATUS, as every top-level test now does (top_traffic_pam4x8 fails
there too on both seeds). With +verilator+error+limit+1000000, so that the
assertion does not end the run, it fails at the ports on both seeds: B's
FAR_LANES never shows the planted masks. With +mutant=0 it passes on seeds 1
and 2.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 22 8 8 24

   * - Row
     - Test before
     - CPU s
     - Test now
     - CPU s
     - Cycle
     - First error
   * - M01
     - top_traffic_pam4x8
     - 0.06
     - same
     - 0.06
     - 22
     - a_fill_slot (lane formal checker)
   * - M02
     - top_traffic_pam4x8
     - 0.06
     - same
     - 0.06
     - 20
     - a_formal_ready (ingress formal checker)
   * - M03
     - top_traffic_pam4x8
     - 0.05
     - same
     - 0.05
     - 20
     - a_formal_slot_valid (lane formal checker)
   * - M04
     - top_lane_shares_mix
     - 44.37
     - same
     - 44.37
     - 32057
     - LANE0_TX_DATA outside the share model at 75% idle
   * - M05
     - top_random_errors
     - 1.92
     - top_cover_init_reorder
     - 1.06
     - 1255
     - a_formal_offer_seq0 (replay formal checker)
   * - M08
     - top_random_errors
     - 1.77
     - same
     - 1.77
     - 1486
     - replay of a number no NAK or ack timeout named
   * - M19
     - top_random_errors
     - 2.14
     - same
     - 2.14
     - 1999
     - a_nak_req_content (RX extract checker)
   * - M21
     - top_random_errors and top_nak_period_start
     - passed, 17.71 and 17.82
     - top_nak_period_start
     - 17.82
     - 14001
     - a_nak_due_requested (RX NAK checker)
   * - M22
     - top_backpressure_long
     - 2.12
     - top_cover_init_reorder
     - 1.14
     - 1547
     - delivered flit with a bad checksum
   * - M24
     - top_reinit_traffic
     - 11.48
     - top_rx_queue_stress
     - 0.13
     - 85
     - a_empty_out_of_up (resequencer checker)
   * - M25
     - top_apb_regs
     - 52.18
     - top_irq_errors
     - 1.57
     - 1340
     - a_irq_holds (register checker)
   * - M27
     - top_irq_after_reset
     - 0.06
     - same
     - 0.06
     - 20
     - a_lane_holds (register checker)
   * - M29
     - top_rst_n_traffic
     - 1.80
     - top_cover_init_reorder
     - 0.93
     - 1044
     - RX INIT guard still running (link control checker)
   * - M30
     - top_rst_n_traffic
     - 0.98
     - top_cover_init_reorder
     - 0.31
     - 532
     - RX INIT guard ended early (link control checker)
   * - M31
     - top_traffic_pam4x8 and top_reinit_traffic
     - 0.08 and 0.16
     - same
     - 0.08
     - 79
     - INIT queued without a request (sprayer checker)
   * - M33
     - top_random_errors
     - 0.04
     - same
     - 0.04
     - 20
     - NAK record loaded from an empty queue
   * - M34
     - top_nak_queue_reinit
     - 8.46
     - same
     - 8.46
     - 7515
     - NAK record queue head and tail disagree with the count
   * - M35
     - top_random_errors
     - 1.69
     - same
     - 1.69
     - 1546
     - a_lane_order (RX lane checker)
   * - M36
     - top_random_errors
     - 1.22
     - top_cover_init_reorder
     - 0.87
     - 765
     - a_lane_order (RX lane checker)
   * - M37
     - top_traffic_pam4x8
     - 0.06
     - same
     - 0.06
     - 22
     - slot of another type in INIT (sprayer checker)
   * - M38
     - top_status_order
     - 59.07
     - top_status_upper_half
     - 0.06
     - 41
     - a_status_kept (extractor checker), then FAR_LANES without the
       planted masks at the ports
   * - M39
     - top_health_corrected
     - 7.60
     - top_health_remove_on_irq
     - 3.77
     - 3719
     - a_health_model (lane health checker)
   * - M40
     - top_irq_link_lane
     - 3.12
     - same
     - 3.12
     - 2278
     - a_lane_holds (register checker)
   * - M41
     - top_apb_regs
     - 0.03
     - same
     - 0.03
     - 1
     - irq high in reset (top checker)
   * - M42
     - top_cover_linkdown
     - 3.63
     - same
     - 3.63
     - 4092
     - idle-lanes flag late (link control checker)
   * - M43
     - top_traffic_pam4x8
     - 0.04
     - same
     - 0.04
     - 20
     - idle-lanes flag early (link control checker)

Cost
~~~~

After the test choice the schema's runs and its check took 132 s of wall
time on 2 jobs and 168 CPU-s, against 196 s of wall time before it. The
runs' CPU time was not recorded before. The CPU time of make mutants as a
whole fell from 29.2 to 25.3 CPU-minutes (1,749 s to 1,517 s of user and
system time). Its wall time rose from 22 min 36 s to 25 min 58 s, because
the schema's testbench build, which is most of the target, took 1,424 s
against 1,159 s, with a load average of about 22 through the second build
against 12 to 22 during the first. Both runs were made with make mutants
JOBS=2 TOP_BUILD_JOBS=2 in one worktree from an empty build folder, and the
FEC units' rows ran beside the build in both.

The run time of each schema row follows, as make mutants prints it, in
seconds of wall time before and after the choice and of CPU time after it.
The FEC units' rows are left out. Each is dominated by its copy and unit
testbench build (103 s to 442 s in the second run), and their tests did not
change.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Row
     - Wall s before
     - Wall s after
     - CPU s after
   * - M01
     - 0
     - 0
     - 0.0
   * - M02
     - 1
     - 0
     - 0.0
   * - M03
     - 0
     - 0
     - 0.0
   * - M04
     - 51
     - 67
     - 36.3
   * - M05
     - 1
     - 2
     - 1.1
   * - M08
     - 3
     - 3
     - 1.6
   * - M19
     - 2
     - 3
     - 1.7
   * - M21
     - 38 (two tests)
     - 25
     - 15.3
   * - M22
     - 3
     - 3
     - 2.1
   * - M24
     - 19
     - 0
     - 0.1
   * - M25
     - 48
     - 3
     - 1.7
   * - M26
     - 46
     - 42
     - 33.5
   * - M27
     - 0
     - 0
     - 0.0
   * - M29
     - 2
     - 2
     - 1.2
   * - M30
     - 1
     - 0
     - 0.5
   * - M31
     - 0 (two tests)
     - 0
     - 0.1
   * - M32
     - 16
     - 12
     - 9.3
   * - M33
     - 0
     - 0
     - 0.1
   * - M34
     - 7
     - 5
     - 5.2
   * - M35
     - 2
     - 1
     - 1.1
   * - M36
     - 1
     - 1
     - 0.5
   * - M37
     - 0
     - 0
     - 0.0
   * - M38
     - 78
     - 44
     - 33.9
   * - M39
     - 10
     - 5
     - 3.3
   * - M40
     - 5
     - 4
     - 2.2
   * - M41
     - 0
     - 0
     - 0.0
   * - M42
     - 9
     - 7
     - 3.7
   * - M43
     - 0
     - 0
     - 0.1

In the .ci/run of the previous release the schema's build took 345 s with
four compiler jobs, and its runs took 259 s on 8 jobs.
