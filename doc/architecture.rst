Microarchitecture
=================

One gfl_top instance is the link layer of one fabric port. Its TX half numbers
client flits, keeps each one in the replay buffer until the far end
acknowledges it, and sprays flits over up to eight lanes, each with its own
RS(544,514) encoder. Its RX half aligns and corrects each lane, checks every
flit's CRC, puts data flits back in sequence order and hands them to the
client. Our RX and the far TX form one direction of the link, so the two halves
of an instance meet only at the ack, NAK and status signals listed under
`Peer acks, NAK records and lane status (gfl_rx_extract to the TX half)`_.

Everything runs on one core clock of 360 MHz, APB included. The PHY wrapper
owns the gearbox and the clock crossing, so every lane port is synchronous to
the core clock. rst_n is asserted asynchronously and released through
gfl_reset_sync.

.. code-block:: text

   TX client --> gfl_spray -----------------> lane queues --> slot stages --> gfl_fec_enc x8 --> PMA TX
                   |   ^ replays                                  ^ ack, epoch, marks
                   v   |                                          |
                 gfl_replay <-- peer ack, NAK records --+         |
                                                        |         |
   PMA RX --> gfl_align x8 --> gfl_rs_dec x8 --> gfl_rx_extract --+--> gfl_reseq --> RX client
                                                    | lost set, NAK requests  | delivered ack
                                                    +-------------------------+--> gfl_spray
   APB --> gfl_regs                 gfl_link_ctrl (link state, INIT handshake, epochs)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - TX sprayer
     - gfl_spray
     - 1
     - sequence numbers, window, CRC, weighted deficit dispatch, lane queues,
       slot stages, control flits
   * - Replay buffer
     - gfl_replay, gfl_replay_nak
     - 1
     - flit store, ack retirement, NAK record queue and scan, selective replay,
       holdoff vectors, ack timeout
   * - Framer and encoder
     - gfl_fec_enc
     - 8
     - lane field, beats, 16-symbol systematic encoder, markers
   * - Aligner
     - gfl_align
     - 8
     - bit slip over 160 offsets, marker check, lock and loss hysteresis
   * - RS decoder
     - gfl_rs_dec
     - 8
     - syndromes, riBM, Chien search and Forney, verdict, corrected-symbol count
   * - RX extractor
     - gfl_rx_extract
     - 1
     - flit assembly, merge, CRC check, classification, lane marks, loss
       detection, NAK requests, lane health
   * - Resequencer
     - gfl_reseq
     - 1
     - flit store by sequence number, duplicate drop, window checks, in-order
       release, delivered ack
   * - Registers
     - gfl_regs
     - 1
     - APB slave, configuration, status, counters, interrupts
   * - Link control
     - gfl_link_ctrl
     - 1
     - link state, INIT handshake, epochs, flush, INIT and STATUS scheduling

Shared pieces sit in their own files: the RAM wrappers gfl_ram_1rw and
gfl_ram_1r1w, the reset synchronizer gfl_reset_sync, the CRC-32 tree
gfl_crc32, and the include files gfl_defs.vh (formats) and gfl_regs.vh
(register map). Generated constant tables sit in rtl/include beside them, each
with its generator in scripts/. NUM_LANES is 8 in the product and can be set
lower for layout runs.

Unit interfaces
---------------

Every signal below is synchronous to clk. A signal named after its producer
(sp\_ from the sprayer, rb\_ from the replay buffer, enc\_, al\_, dec\_, ex\_,
rs\_, lc\_ and cfg\_) is driven from a register of that unit unless the row
says otherwise. Per-lane buses are packed with lane 0 in the low bits. Two-port
buses (the replay write, replay read, resequencer write and peer ack ports)
pack port 0 in the low bits, and port 1 is valid only with port 0. On the
replay write and replay read ports, port 0 holds the older flit. On the
resequencer write and peer ack ports, port 0 is the merge's first pick, which
need not be the older.

Flush
~~~~~

lc_flush is high for two cycles at every re-initialization, and for a link
soft reset from the cycle after LINK_CTRL bit 0 rises until two cycles after
it falls. While it is high, gfl_spray, gfl_replay, gfl_rx_extract and gfl_reseq
return their link state to the values after rst_n: N = O = E = 0, the
delivered ack, G, every P and the highest peer ack at 4095, every bitmap,
timer, queue and pipeline stage empty. A unit accepts nothing from its
neighbours while lc_flush is high, and a read already issued to a RAM is
discarded. gfl_spray ignores lc_init_send and lc_status_send meanwhile, and a
slot formed meanwhile is a NULL with mark 4095. The RX lane queues of
gfl_rx_extract are not emptied, but every flit classified while lc_flush is
high is dropped. The RX client beat held by the resequencer stays, as the
interface specification describes.

Slot requests (gfl_fec_enc to gfl_spray)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The framer pulses enc_slot_req for one cycle for each of the five slots of a
codeword, in slot order. Exactly two cycles later gfl_spray presents
sp_slot_flit (the complete flit with ack, epoch, replay flag, mark and CRC
stamped) and sp_slot_valid (the lane field's slot-valid bit: 1 for DATA or a
control flit, 0 for NULL) for that one cycle, and the framer captures them.
A slot request is never refused. The framer requests a slot when 5 beats
remain before the slot's first beat, which with a strobe in every cycle puts
that beat on pma_tx_data 5 cycles after the request, and requests of one lane
are at least 6 cycles apart. A lane that is not running (TX disabled or in
lane soft reset) makes no requests, and gfl_spray forms no slot for it. A flit
answered after the lane stopped is discarded by the framer.

Lane beats (gfl_align to gfl_rs_dec)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

al_valid marks a 160-bit codeword beat on al_data, and al_start marks beat 0 of
a codeword. Markers are removed. Beats of one codeword may have gaps between
them. An al_start always begins a new codeword, so a codeword cut short by loss
of lock is discarded by the decoder. al_locked is the lane's lock state.

Decoded beats (gfl_rs_dec to gfl_rx_extract and gfl_align)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

dec_valid marks a corrected beat on dec_data. dec_first marks beat 0 and
dec_last beat 33, and the 34 beats of one codeword leave in order in
consecutive cycles. Codewords leave in arrival order. dec_clean, dec_uncorr
and dec_corr_count (symbols corrected, 0 to 15, and 0 for an uncorrectable
codeword) are held on every beat of a codeword. dec_clean is 1 when all its
syndromes were zero. Because the verdict is known from beat 0, the extractor
releases every flit as soon as its own beats are out unless dec_uncorr is set,
and it does not use dec_clean. dec_lane_field (the corrected 20-bit lane field) is valid
from beat 32. The decoder runs two Chien passes, one that counts roots and one
that corrects in output order, so an uncorrectable codeword leaves exactly as
received. A lane soft reset drops everything in flight. The extractor never
stalls the decoder.

The aligner takes every verdict (dec_valid & dec_last) with dec_uncorr and the
lane field's codeword count for the uncorrectable-run and count loss rules,
and ignores verdicts while it is not locked.

Resequencer writes (gfl_rx_extract to gfl_reseq)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ex_rs_wr_valid[i] offers a good DATA flit, its sequence number on ex_rs_wr_seq
and its 960-bit payload on ex_rs_wr_payload. The two ports are valid together
only when the sequence numbers lie in different banks (seq[1:0]), which the
merge ensures from the received numbers. gfl_reseq takes every offer in the
cycle it is made, with no ready, and a release read waits in any cycle where
either port addresses its bank. It registers the window check at the same
clock edge, so rs_entered (bit seq[9:0] of every number in [E, E+1024) that
has been taken, including numbers not yet written to the RAM) changes at the
edge where the offer is taken. The extractor updates the lane marks at that
same edge, which keeps the loss rule consistent without a bypass. rs_expected
(E) moves as flits are read out of the RAM for the client, up to two per
cycle, and their bits clear at the same edge.

Peer acks, NAK records and lane status (gfl_rx_extract to the TX half)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ex_peer_ack_valid[i] and ex_peer_ack carry the ack field of every good NULL,
DATA, NAK or STATUS flit taken while UP with the current peer epoch, up to two
per cycle. gfl_replay applies the ack rule to port 0 and then to port 1, so it
takes the newest valid ack of the cycle whichever port holds it.
ex_nak_rx_valid pulses for every good received NAK flit with its base and
bitmap, and gfl_replay takes it with no ready.
ex_far_locked and ex_far_healthy hold the masks of the last good STATUS, which
are indexed by our TX lane number, and are zero after a flush.
ex_local_locked and ex_local_healthy are our RX masks indexed by the far TX
lane ID received in each lane field, for our outgoing STATUS.

NAK requests (gfl_rx_extract to gfl_spray)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ex_nak_req_valid, sp_nak_req_ready, ex_nak_req_base and ex_nak_req_map form
a valid and ready handshake. The base and bitmap are stable while the request
waits. gfl_spray forms the NAK flit and queues it on one eligible lane.

Replay buffer ports (gfl_spray and gfl_replay)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

sp_rb_wr_valid[i] writes sp_rb_wr_flit at sp_rb_wr_seq. Two writes in one cycle
hold consecutive numbers, so they fall in different banks. gfl_replay takes
every write. sp_next_seq is one past the last number written to the replay
buffer, so it trails the ingress N by two cycles, and rb_oldest is O, the
oldest unacknowledged number. gfl_spray accepts a client beat only when its
own N and rb_oldest give N - O + 2 <= W.

rb_rp_valid[i], sp_rb_rp_ready[i], rb_rp_seq and rb_rp_flit offer replays in
order, port 0 first. Port 1 is valid only with port 0, and gfl_spray never
takes port 1 without port 0. A replay offer, once made, stays until taken or
until a flush. The flit is returned exactly as written, and the slot stage sets
the replay flag.

Link control signals
~~~~~~~~~~~~~~~~~~~~

lc_link_up is high in state UP only. lc_epoch is our epoch, and lc_peer_epoch
with lc_peer_epoch_valid is the stored peer epoch. lc_init_send pulses for one
cycle to queue one INIT on every running lane, with lc_epoch,
lc_init_echo_valid, lc_init_echo_epoch and lc_init_sender_up sampled at the
pulse. lc_status_send pulses to queue one STATUS on every running lane with
ex_local_locked and ex_local_healthy sampled at the pulse. The header epoch of
every NULL and control flit is lc_epoch at the slot stage, which equals the
sampled one because a flush empties the lane queues.
ex_init_rx_valid pulses for every good received INIT with its payload fields.

Events
~~~~~~

Every ev\_ input of gfl_regs is a count for the current cycle (0, 1 or 2 where
two bits wide), and gfl_regs adds it to the matching counter.

Pipelines and latency
---------------------

The latencies of the units as built are listed below. The decoder figures are
printed by rs_dec_order. The whole path is measured by top_latency.

.. list-table::
   :header-rows: 1
   :widths: 18 34 34 14

   * - Unit
     - From
     - To
     - Cycles
   * - gfl_spray
     - client beat accepted
     - earliest flit on sp_slot_flit (ingress, CRC, dispatch, slot stage)
     - 4
   * - gfl_spray
     - enc_slot_req
     - sp_slot_flit
     - 2
   * - gfl_fec_enc
     - enc_slot_req
     - slot's first beat on pma_tx_data, strobe in every cycle
     - 5
   * - gfl_align
     - valid PMA beat that completes an aligned beat
     - al_data
     - 2
   * - gfl_rs_dec, clean
     - last beat in, nothing ahead
     - first beat out, dec_last
     - 3, 36
   * - gfl_rs_dec, correcting or uncorrectable
     - last beat in, nothing ahead
     - first beat out, dec_last
     - 74, 107
   * - gfl_rx_extract
     - decoder beat that completes a flit
     - resequencer write
     - 3
   * - gfl_rx_extract
     - mark that makes a number lost
     - NAK request
     - 4
   * - gfl_reseq
     - write of a lone flit
     - m_axis_tvalid
     - 3
   * - gfl_replay
     - ex_nak_rx_valid, queue empty and nothing in the way
     - rb_rp_valid for the record's first number
     - 5
   * - gfl_replay
     - ack timeout fires
     - rb_rp_valid for O
     - 3

A clean codeword, one whose syndromes are all zero, skips the solver and both
Chien passes and is read out as soon as the codewords ahead of it have left.
The extractor releases each flit as soon as the flit's own beats are out, for
a corrected codeword as well, so a flit in slot 0 does not wait 27 more cycles
for dec_last. This fast path is the fix for the second review's case 5 (row 16
of the Design review).

The budget below is for a lone flit with zero skew, no lane delay and no
errors, at an aligner offset other than 0. The worst slot is slot 0 when its
request has just been missed, because the gap before it is the longest (10
beats, from slot 4 across a marker) and its codeword still has 33 beats to
send after its first beat. Beat counts are turned into cycles at the strobe
rate (92.2% PAM4, 46.1% NRZ) and rounded up.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Stage
     - PAM4
     - NRZ
   * - acceptance to the first slot request that can take the flit
     - 2
     - 2
   * - wait for the next slot request, 10 beats
     - 11
     - 22
   * - slot request to the slot's first beat on the lane, 5 beats
     - 6
     - 11
   * - rest of the codeword on the lane, 33 beats
     - 36
     - 72
   * - aligner
     - 2
     - 2
   * - decoder, last beat in to first beat out
     - 3
     - 3
   * - decoder readout to beat 6, the last beat of flit 0
     - 6
     - 6
   * - extractor to the resequencer write
     - 3
     - 3
   * - resequencer to m_axis_tvalid
     - 3
     - 3
   * - total, target 150
     - 72
     - 124

The same sum for slot 4 gives 66 cycles at PAM4 and 86 at NRZ. Offset 0 adds
one valid beat at the aligner. A flit behind a codeword that needs correction
waits 71 cycles more in the decoder, about 143 cycles at PAM4 and 195 at NRZ,
which is reported and not held to the target. At zero skew up to eight flits,
one per lane, complete in the same cycle, and the merge takes two per cycle,
so the burst pass of top_latency measures that case separately.

Replay pipeline
~~~~~~~~~~~~~~~

gfl_replay keeps the flit store, the acks, the holdoff vectors, the ack
timeout and the read and output stages. gfl_replay_nak holds the NAK record
queue, the load mask and the scan, and hands one candidate number per cycle to
the issue stage. A NAK taken in cycle 0 is offered as a replay in cycle 5:

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Cycle
     - Stage
     - Work
   * - 0
     - record queue
     - ex_nak_rx_valid writes base[11:5] and the map at the queue tail, or the
       NAK is dropped when the queue holds 4 records
   * - 1
     - load
     - the head record's map is masked with [O, N) and with
       hold_now | hold_last, both in map order, into the 512-bit scan register
   * - 2
     - scan
     - find-first over the scan register, the pick goes to the candidate
       register and its bit is cleared
   * - 3
     - issue
     - the candidate is checked again and read from its bank, or dropped
   * - 4
     - read
     - the RAM returns the flit, which lands in the output queue
   * - 5
     - offer
     - rb_rp_valid, held until gfl_spray takes it

The queue has 4 records because a record scans at one number per cycle and
NAK flits arrive at most one per cycle, usually with few numbers each, so 4
covers a burst of NAKs behind one long record. A drop is harmless because the
far RX NAKs the number again one to two NAK periods later, and CNT_NAK_DROP
shows it.

The load mask compares every map position with O - base and N - base, and the
holdoff vectors are rotated into map order by base[9:5] in whole groups of 32,
so the load is one cycle whatever the record holds. A record with nothing left
costs that cycle only.

The scan register is 16 groups of 32 bits. Each group has its own prefix OR,
which gives its first bit and whether it holds two or more. A second prefix OR
over the 16 group-any bits picks the first group. The pick's number is
base + 32 x group + bit. Because every group already has its first bit as a
one-hot, the clear does not wait for the group mux. Whether any bit is left
after the pick comes from the same prefix terms, so the next record loads in
the cycle the last bit leaves and records stream back to back.

The issue stage judges the candidate against O after this cycle's acks. Each
taken ack is compared with the candidate beside the O compare, so the check
does not wait for the new O. The holdoff bit is read from the vectors as they
stand in that cycle. A candidate that fails is dropped without a read and the
scan moves on in the same cycle. A candidate that passes is read unless its
bank is written by gfl_spray in this cycle or the output queue has no room, and
then the candidate waits and the scan stalls behind it. Every read sets the
number's bit in hold_now.

When the ack timer fires, a request to read O is raised in the next cycle and
goes ahead of the candidate. It waits like a candidate for its bank and for
room, ignores holdoff, and is dropped if an ack moves O first.

The output queue holds 4 flits, counting reads in flight, which is enough to
stream one replay per cycle without looking at sp_rb_rp_ready. Port 1 offers
the second entry so gfl_spray can drain two per cycle.

Requests that meet in the replay pipeline are settled as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Requests
     - Outcome
   * - Ack retiring the candidate in the cycle it is due
     - candidate dropped, no read
   * - Ack timeout request and candidate
     - O is read, the candidate waits a cycle
   * - gfl_spray write and a read in the same bank
     - write first, the read waits
   * - Candidate whose number another record read meanwhile
     - dropped at issue by its holdoff bit
   * - NAK with 4 records queued, the head loading in the same cycle
     - dropped and counted
   * - lc_flush
     - queue, scan, candidate, timeout request, reads in flight, output
       queue, holdoff vectors and both timers emptied

RX lane assembly and queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flit k of a codeword starts at codeword bit 1024k, which is bit 0, 64, 128, 32
or 96 of a beat. Each lane cuts every flit into six 160-bit words and a 64-bit
tail on the flit's own grid. A word is complete with the beat that holds its
last bit, and it is taken from a window of that beat and the upper 128 bits of
the previous one at one of five fixed offsets, one per flit. The word goes into
the lane's assembly register (960 bits) with a flag that says whether it is
zero. The tail is taken from the same window with the beat that ends the flit
(beats 6, 12, 19, 25 and 31). For flits 1, 3 and 4 the sixth word completes
with that beat as well and goes straight into the queue entry.

A flit enters the lane queue at the edge after its last beat unless its
codeword is flagged uncorrectable or all its 1024 bits are zero. The zero test
uses the word flags, so it adds little to the path. There is no full check on
the write, because the queue depth below makes overflow impossible in the
cases listed, and a_no_overflow in the extractor's bound checker asserts that
every completed flit finds a free entry.

We size the queue from the merge's worst case:

* A lane completes a flit at most once every 6 cycles. Flits end at beats 6,
  12, 19, 25 and 31, the next codeword's first flit ends 9 beats after beat
  31, and the decoder sends at most one beat per cycle.
* A flit is at the head of its queue in the cycle after its last beat. The
  merge takes one flit in every cycle in which any lane holds one, and a second
  flit in the same cycle when the two can pair.
* At zero skew all eight lanes complete a flit in the same cycle. At two per
  cycle the last of them leaves in the fourth cycle, before any lane's next
  flit, so one entry would do.
* Two DATA flits in one bank, two NAK flits or two INIT flits cannot pair. A
  round of eight such flits takes eight cycles, and the two lanes served last
  still hold their flit when their next one is written six cycles after the
  first. The second entry covers this.

The depth is therefore 2 flits per lane. A cycle model of the merge
(scripts/rx_queue_model.py, with slot-first order, the pairing rules above and
codewords back to back on every lane) gives 2 entries for up to four
consecutive slot rounds in which every lane holds a flit that cannot pair, and
for any amount of DATA of one bank on up to six lanes. Longer runs on seven or
eight lanes need more, 3 entries for five rounds and 6 for seven, and have no
bound. Eight lanes deliver up to 40 flits in 34 cycles, while the resequencer
takes one write per bank and cycle, and slot-first order makes a lane whose
head is an old slot 4 wait behind the slot 0 flits of the other lanes. Such
traffic needs DATA of one bank on nearly every lane for more than four slots in
a row, which only a long replay run of numbers lost on one lane can produce. It
is a limit of the merge and the resequencer banks together, and a deeper queue
would only delay the overflow.

RAMs and buffers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 36 14 26

   * - Store
     - Organization
     - Access
     - Built as
   * - replay buffer
     - 4 banks by seq[1:0], 256 x 1024 bits each
     - 1RW per bank
     - gfl_ram_1rw, 4 x fakeram7_256x256 per bank
   * - resequencer
     - 4 banks by seq[1:0], 256 x 960 bits each
     - 1RW per bank
     - gfl_ram_1rw, 4 x fakeram7_256x256 per bank
   * - decoder buffer
     - one per lane, 128 x 160 bits, at most 105 beats used
     - 1R1W
     - gfl_ram_1r1w, 3 x fakeregfile_128x64
   * - TX new-flit buffer
     - 8 flits
     - 2 writes, 4 reads
     - flops
   * - TX lane queues
     - 2 flits per lane
     - FIFO
     - flops
   * - replay output stage
     - 4 flits
     - FIFO
     - flops
   * - NAK record queue
     - 4 records of base[11:5] and a 512-bit map, 2076 bits
     - FIFO
     - flops
   * - NAK scan register
     - 512-bit map, base[11:5] and the candidate number
     - find-first
     - flops
   * - RX lane assembly
     - one per lane, 6 words of 160 bits and 128 bits of the previous beat
     - one word per beat
     - flops
   * - RX lane queues
     - 2 flits per lane, written at assembly
     - FIFO
     - flops
   * - resequencer output
     - 4 flits and the client beat register
     - FIFO
     - flops

The bitmaps (resequencer occupancy, lost set, NAK timers and holdoff vectors)
are flops as well. The RX lane queues hold 16 kbit over eight lanes and stay in
flops because each is only two entries deep and is read by the merge in every
cycle. A RAM of two 1024-bit words per lane would cost more than the flops and
add a read cycle to the latency path. The lane assembly registers hold 8.7 kbit
over eight lanes and are flops as well, because all six words of a flit are
read in the cycle of its last beat.
