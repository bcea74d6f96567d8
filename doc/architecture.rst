Microarchitecture
=================

One gfl_top instance is the link layer of one fabric port. Its TX half numbers
client flits, keeps each one in the replay buffer until the far end
acknowledges it, and sprays flits over up to eight lanes, each with its own
RS(544,514) encoder. Its RX half aligns and corrects each lane, checks every
flit's CRC, puts data flits back in sequence order and hands them to the
client. Our RX and the far TX form one direction of the link, so the two halves
of an instance meet only at the ack, NAK and status signals listed under
`Between the halves`_.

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
gfl_ram_1r1w, the reset synchronizer gfl_reset_sync, the CRC-32 tree gfl_crc32, and the include files gfl_defs.vh
(formats) and gfl_regs.vh (register map). Generated constant tables sit in
rtl/include beside them, each with its generator in scripts/. NUM_LANES is 8
in the product and can be set lower for layout runs.

Unit interfaces
---------------

Every signal below is synchronous to clk. A signal named after its producer
(sp\_ from the sprayer, rb\_ from the replay buffer, enc\_, al\_, dec\_, ex\_,
rs\_, lc\_ and cfg\_) is driven from a register of that unit unless the row
says otherwise. Per-lane buses are packed with lane 0 in the low bits. Two-port
buses (the replay write, replay read, resequencer write and peer ack ports)
pack port 0 in the low bits, and port 0 always holds the older flit.

Flush
~~~~~

lc_flush is high for at least one cycle at every re-initialization and for
the whole of a link soft reset. While it is high, gfl_spray, gfl_replay,
gfl_rx_extract and gfl_reseq return their link state to the values after
rst_n: N = O = E = 0, the delivered ack, G, every P and the highest peer ack
at 4095, every bitmap, timer, queue and pipeline stage empty. A unit accepts
nothing from its neighbours while lc_flush is high, and a read already issued
to a RAM is discarded. The only exception is the RX client beat held by the
resequencer, described in the interface specification.

Slot requests (gfl_fec_enc to gfl_spray)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The framer pulses enc_slot_req for one cycle for each of the five slots of a
codeword, in slot order. Exactly two cycles later gfl_spray presents
sp_slot_flit (the complete flit with ack, epoch, replay flag, mark and CRC
stamped) and sp_slot_valid (the lane field's slot-valid bit: 1 for DATA or a
control flit, 0 for NULL) for that one cycle, and the framer captures them.
A slot request is never refused. A lane that is not running (TX disabled or in
lane soft reset) makes no requests, and gfl_spray forms no slot for it.

Lane beats (gfl_align to gfl_rs_dec)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

al_valid marks a 160-bit codeword beat on al_data, and al_start marks beat 0 of
a codeword. Markers are removed. Beats of one codeword may have gaps between
them. An al_start always begins a new codeword, so a codeword cut short by loss
of lock is discarded by the decoder. al_locked is the lane's lock state.

Decoded beats (gfl_rs_dec to gfl_rx_extract and gfl_align)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

dec_valid marks a corrected beat on dec_data. dec_first marks beat 0 and
dec_last beat 33, and the beats of one codeword leave in order, possibly with
gaps. Codewords leave in arrival order. dec_clean is valid with every beat of a
codeword and is 1 when all its syndromes were zero, so the extractor may release
each flit of that codeword as soon as its last beat has arrived. dec_uncorr,
dec_corr_count (symbols corrected, 0 to 15) and dec_lane_field (the corrected
20-bit lane field) are valid with dec_last. The extractor never stalls the
decoder.

The aligner takes dec_valid & dec_last with dec_uncorr and the lane field's
codeword count to apply the uncorrectable-run and count-discontinuity loss
rules.

Resequencer writes (gfl_rx_extract to gfl_reseq)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ex_rs_wr_valid[i] offers a good DATA flit, its sequence number on ex_rs_wr_seq
and its 960-bit payload on ex_rs_wr_payload. The two ports are valid together
only when the sequence numbers lie in different banks (seq[1:0]). gfl_reseq
takes every offer in the cycle it is made, with no ready. It registers the
window check at the same clock edge, so rs_entered (bit seq[9:0] of every
number in [E, E+1024) that has been taken, including numbers not yet written
to the RAM) and rs_expected (E) change at the edge where the offer is taken.
The extractor updates the lane marks at that same edge, which keeps the loss
rule consistent without a bypass.

Peer acks, NAK records and lane status (gfl_rx_extract to the TX half)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ex_peer_ack_valid[i] and ex_peer_ack carry the ack field of every good flit
(CRC good, current peer epoch, link up), up to two per cycle. gfl_replay
applies the ack rule. ex_nak_rx_valid pulses for every good received NAK flit
with its base and bitmap, and gfl_replay takes it with no ready.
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
every write. sp_next_seq is N, the next number to be assigned, and rb_oldest is
O, the oldest unacknowledged number. gfl_spray accepts a client beat only when
every valid slot's number stays inside the window (N - O below W).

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
lc_init_echo_valid, lc_init_echo_epoch and lc_init_sender_up sampled when the
INIT is formed. lc_status_send pulses to queue one STATUS on every running lane
with ex_local_locked and ex_local_healthy sampled when it is formed.
ex_init_rx_valid pulses for every good received INIT with its payload fields.

Events
~~~~~~

Every ev\_ input of gfl_regs is a count for the current cycle (0, 1 or 2 where
two bits wide), and gfl_regs adds it to the matching counter.
