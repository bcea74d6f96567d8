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
     - gfl_replay
     - 1
     - flit store, ack retirement, go-back replay, holdoff vectors, ack timeout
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
says otherwise. Every output port of gfl_top is driven from a register as
well, because layout gives each port its own external delay. Per-lane buses are packed with lane 0 in the low bits. Two-port
buses (the replay write, replay read, resequencer write and peer ack ports)
pack port 0 in the low bits, and port 1 is valid only with port 0. On the
replay write and replay read ports, port 0 holds the older flit. On the
resequencer write and peer ack ports, port 0 is the merge's first pick, which
need not be the older.

Flush
~~~~~

Link control acts on every cause of a re-initialization one cycle after the
cause arises. In the cycle between, lc_reinit_next is high and the link
state, the epochs and the INIT and STATUS requests stay as they are. At the next edge the
side goes DOWN and lc_flush rises. lc_flush is high for two cycles at every
re-initialization, and for a link soft reset from the cycle after LINK_CTRL bit
0 rises until two cycles after it falls.

gfl_regs raises cfg_link_rst_set in the access cycle of a write that sets
LINK_CTRL bit 0, which is the cycle before the bit rises. Link control takes
it as the cause of the link soft reset. The sprayer and the resequencer use
cfg_link_rst_set and lc_reinit_next to drop s_axis_tready, the replay and NAK
ready signals and the replay buffer write, and to load no RX client beat, at
the edge where the bit or the flush rises. Their outputs therefore leave from
registers and still never accept a transfer in a link soft reset or a flush.
Ready signals worked out this way stay low in the first cycle after a flush,
because the register can't see the flush end coming.

While lc_flush is high, gfl_spray, gfl_replay, gfl_rx_extract and gfl_reseq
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
syndromes were zero, so the extractor releases each flit of a clean codeword
as soon as its own beats are out, and holds the flits of any other codeword
until dec_last. dec_lane_field (the corrected 20-bit lane field) is valid
from beat 32. The decoder runs two Chien passes, one that counts roots and one
that corrects in output order, so an uncorrectable codeword leaves exactly as
received. A lane soft reset drops everything in flight. dec_valid leaves
straight from its flop, so it can still be high in the first cycle of a lane
soft reset. The extractor, the aligner and the lane counters in gfl_regs give
cfg_lane_rst priority over it. The extractor never stalls the decoder.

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
every write. sp_rb_wr_seq and sp_rb_wr_flit are read out of the new-flit
buffer through a registered pointer, with no other logic after the flops.
sp_next_seq is G + 1, one past the newest first transmission written into a
lane queue, so a replay never resends a flit that has not left yet.
rb_oldest is O, the oldest unacknowledged number. gfl_spray accepts a client beat only when its
own N and rb_oldest give N - O + 2 <= W.

rb_rp_valid[i], sp_rb_rp_ready[i], rb_rp_seq and rb_rp_flit offer replays in
order, port 0 first. Port 1 is valid only with port 0, and gfl_spray never
takes port 1 without port 0. gfl_spray works out sp_rb_rp_ready a cycle ahead
from the lanes that will have room for a replay after the edge, so
sp_rb_rp_ready[0] is high exactly when one such lane is free and
sp_rb_rp_ready[1] when two are. A replay offer, once made, stays until taken or
until a flush. The flit is returned exactly as written, and the slot stage sets
the replay flag.

Lane eligibility (gfl_spray)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gfl_spray registers which lanes run and which may take new DATA, replays and
NAKs, from LANE_TX_EN, LANE_RST, LANE_DATA_EN, LANE_RATE, ex_far_locked and
ex_far_healthy. A change therefore applies to flits placed from the cycle
after the register or mask changes, which is what lets the replay ready be
worked out a cycle ahead. The queue of a lane that stops is emptied in the
next cycle, and a flit written in the cycle it stops is discarded with the
rest. A NAK waiting for a lane takes a new lane from the eligible ones in
every cycle in which its own lane is not eligible.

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

A clean codeword, one whose syndromes are all zero, skips the solver and both
Chien passes and is read out as soon as the codewords ahead of it have left.
dec_clean marks it from its first beat out, and the extractor releases each of
its flits as soon as the flit's own beats are out. Without this a flit in slot
0 would wait 27 more cycles for dec_last. This fast path is the fix for the
second review's case 5 (row 16 of the Design review).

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
     - 6 flits
     - FIFO
     - flops
   * - RX lane queues
     - 8 flits per lane
     - FIFO
     - flops
   * - resequencer output
     - 4 flits and the client beat register
     - FIFO
     - flops

The bitmaps (resequencer occupancy, lost set, NAK timers and holdoff vectors)
are flops as well.

The sprayer's new-flit buffer (8 flits, 8 kbit) and its lane queues (2 flits
per lane, 16 kbit over eight lanes) stay in flops for these reasons.

* The new-flit buffer takes two writes and four reads per cycle (the two
  oldest flits for dispatch and the two newest for the replay buffer write),
  and dispatch reads a flit in the cycle after it is written. The wrappers
  have one port, or one read and one write.
* A RAM read adds a cycle between the buffer or queue and its reader. A lane
  queue takes a flit written in the cycle of the slot request at once, and
  sp_slot_flit must follow enc_slot_req by exactly two cycles.
* The smallest 256-bit ASAP7 macro, fakeram7_64x256, is 64 entries deep and
  1,556 um2, and the wrapper builds only 256-deep stores. Eight flits would
  take four such macros (6,224 um2) against about 4,800 um2 of flops, and one
  lane queue would use 2 of 64 rows in each of four macros.
