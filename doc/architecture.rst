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
     - gfl_replay, gfl_replay_ctrl, gfl_replay_nak, gfl_replay_bank,
       gfl_replay_output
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
     - gfl_reseq, gfl_reseq_window, gfl_reseq_bank, gfl_reseq_release,
       gfl_reseq_slice
     - 1
     - flit store by sequence number, duplicate drop, window checks, in-order
       release, delivered ack
   * - Registers
     - gfl_regs, gfl_regs_events, gfl_regs_counter
     - 1
     - APB slave, configuration, status, counters, interrupts
   * - Link control
     - gfl_link_ctrl
     - 1
     - link state, INIT handshake, epochs, flush, INIT and STATUS scheduling

The replay buffer and the resequencer are built from sub-blocks, and their top
modules hold only the wiring between them. Each keeps every RAM bank in a bank
block with its address, write data and enable selection (gfl_replay_bank,
gfl_reseq_bank, four instances each). The replay blocks are described under
Replay pipeline. gfl_reseq_window holds E, the occupancy bitmap, the write
check and the release reads. gfl_reseq_release holds the read stage, the
output buffer counts and the client beat control, and drives two
gfl_reseq_slice blocks, which each carry half of the payload bits through the
read mux, the output buffer and the client beat register. Each block is sized
for a layout run of its own (syn/README.rst, Sub-blocks).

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
well, because layout gives each port its own external delay. Per-lane buses
are packed with lane 0 in the low bits. Two-port buses (the replay write,
replay read, resequencer write and peer ack ports) pack port 0 in the low
bits, and port 1 is valid only with port 0. On the replay write and replay
read ports, port 0 holds the older flit. On the resequencer write and peer ack
ports, port 0 is the merge's first pick, which need not be the older.

Flush
~~~~~

Link control acts on every cause of a re-initialization one cycle after the
cause arises. In the cycle between, lc_reinit_next is high and the link state,
the epochs and the INIT and STATUS requests stay as they are. At the next edge
the side goes DOWN and lc_flush rises. lc_flush is high for two cycles at
every re-initialization, and for a link soft reset from the cycle after
LINK_CTRL bit 0 rises until two cycles after it falls.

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
slot formed meanwhile is an INIT with the new epoch, no valid echo, mark 4095
and ack 4095. The slot stage forces both to 4095 under lc_flush, because G and
the delivered ack only reach 4095 at the edge after the flush rises. The RX
lane queues of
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
and it does not use dec_clean. dec_lane_field (the corrected 20-bit lane
field) is valid from beat 32. The decoder runs two Chien passes, one that
counts roots and one that corrects in output order, so an uncorrectable
codeword leaves exactly as received. A lane soft reset drops everything in
flight. dec_valid leaves straight from its flop, so it can still be high in
the first cycle of a lane soft reset. The extractor, the aligner and the lane
counters in gfl_regs give cfg_lane_rst priority over it. The extractor never
stalls the decoder.

The aligner takes every verdict (dec_valid & dec_last) with dec_uncorr and the
lane field's codeword count for the uncorrectable-run and count loss rules,
and ignores verdicts while it is not locked. al_cw_kept rises for one cycle
after a verdict of the current lock that was correctable and kept the count
rule, for the last good count in gfl_rx_health.

A correcting codeword leaves the decoder 107 cycles after its last beat, so
verdicts of codewords passed before a loss of lock can still arrive after a
relock one marker period later. The aligner counts the codewords in the
decoder (inflight, from the last beat in to the verdict, at most six), and at
a loss of lock copies that count to stale_cnt. While stale_cnt is not zero
every verdict is stale and counts it down. al_cw_stale, registered beside it,
is high while the next verdict is stale. Stale verdicts drive none of the loss
rules, the expected count or, through al_cw_stale, the health window and lane
ID of gfl_rx_health. Their flits are still delivered.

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
NAK or STATUS flit taken while UP with the current peer epoch, and of every
such DATA flit 0 to 1023 ahead of rs_expected, up to two per cycle.
gfl_rx_check takes that distance from one 12-bit subtraction beside the CRC
check and reads only its top two bits. A DATA flit outside the range moves no
mark either. The resequencer judges the same flit a cycle later against an E
that can have moved by two, so the two units may disagree at the edges of the
window (a flit at 2048 or 2049 counted as a window error, or one at 1024 or
1025 entered without its mark), but a mark is never taken from a number the
resequencer treats as a window error. gfl_replay applies the ack rule to port 0
and then to port 1, so it takes the newest valid ack of the cycle whichever
port holds it.
ex_nak_rx_valid pulses for every good received NAK flit with its base and
bitmap, and gfl_replay takes it with no ready.
ex_far_locked and ex_far_healthy hold the masks of the last STATUS taken, which
are indexed by our TX lane number, and are zero after a flush. gfl_rx_check
keeps the number of that STATUS with a valid bit, both cleared by a flush. It
updates ex_far_locked and ex_far_healthy only when the STATUS epoch equals
lc_peer_epoch with lc_peer_epoch_valid set and its number is 0 to 32767 ahead
of the kept one, mod 65536. It forgets the number at a flush, in the cycle
lc_peer_epoch or lc_peer_epoch_valid changes, and while lc_lanes_idle is high,
which gfl_link_ctrl raises once no RX lane has been locked for INIT_GUARD + 1
cycles. The comparison is a 16-bit subtraction beside the CRC check, so it adds
one AND to the take path.
ex_far_last holds the last counts of the same STATUS, 13 bits per far lane ID
(the count and its valid bit), and a flush clears it.
ex_local_locked and ex_local_healthy are our RX masks indexed by the far TX
lane ID received in each lane field, for our outgoing STATUS. ex_local_last
gives the last good count of each far lane ID in the same layout, and goes
out in every STATUS beside the masks. Unlike the masks it is not driven from
a register. It leaves gfl_rx_health through the lane-by-ID mux from the
lane ID and last count flops, so that it changes in the same cycle as
ex_local_locked. That path has 1187 ps of setup slack at WC in the unit's
layout, and gfl_spray_ctrl samples it only into its STATUS field register.

NAK requests (gfl_rx_extract to gfl_spray)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ex_nak_req_valid, sp_nak_req_ready, ex_nak_req_base and ex_nak_req_map form
a valid and ready handshake. The base and bitmap are stable while the request
waits. gfl_spray forms the NAK flit and queues it twice, one copy per cycle,
on two different eligible lanes when two exist, so CNT_NAK_TX counts both
copies. The next request is taken once the second copy is queued.

Replay buffer ports (gfl_spray and gfl_replay)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

sp_rb_wr_valid[i] writes sp_rb_wr_flit at sp_rb_wr_seq. Two writes in one
cycle hold consecutive numbers, so they fall in different banks. gfl_replay
takes every write. sp_rb_wr_seq and sp_rb_wr_flit are read out of the new-flit
buffer through a registered pointer, with no other logic after the flops.
sp_next_seq is G + 1, one past the newest first transmission written into a
lane queue, so a replay never resends a flit that has not left yet. rb_oldest
is O, the oldest unacknowledged number. gfl_spray accepts a client beat only
when its own N and rb_oldest give N - O + 2 <= W.

rb_rp_valid[i], sp_rb_rp_ready[i], rb_rp_seq and rb_rp_flit offer replays in
order, port 0 first. Port 1 is valid only with port 0, and gfl_spray never
takes port 1 without port 0. gfl_spray works out sp_rb_rp_ready a cycle ahead
from the lanes that will have room for a replay after the edge and that the
slot alternation rule lets take the offer's bank (RX lane assembly and queues,
Slot alternation), so a lane is there for every offer taken. A replay offer,
once made, stays until taken or until a flush. The flit is returned exactly as
written, and the slot stage sets the replay flag.

Lane eligibility (gfl_spray)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gfl_spray registers which lanes run and which may take new DATA, replays and
NAKs, from LANE_TX_EN, LANE_RST, LANE_DATA_EN, LANE_RATE, ex_far_locked and
ex_far_healthy. A change therefore applies to flits placed from the cycle
after the register or mask changes, which is what lets the replay ready be
worked out a cycle ahead. The queue of a lane that stops is emptied in the
next cycle, and a flit written in the cycle it stops is discarded with the
rest. A NAK waiting for a lane takes a new lane from the eligible ones in
every cycle in which its own lane is not eligible. The second copy of a NAK
avoids the first copy's lane unless no other lane is eligible when its lane is
chosen.

NAKs go to the replay lanes, and to any running far-locked lane only when no
lane with LANE_DATA_EN 1 is far-locked, so a lane being removed stops taking
NAKs with its DATA.

A lane that stops is marked as waiting for relock (relock_wait_q), and while
the mark is set the lane counts as not far-locked for DATA and NAK. The
framer's count runs on across a stop, and each gfl_fec_enc gives the count of
its next lane field on enc_next_count. While the lane is stopped,
gfl_spray_dispatch copies that count into the lane's base, and while it runs
the base steps up whenever the framer is more than 2048 codewords ahead of it.
The mark clears once the lane runs, ex_far_locked shows it locked and its
count in ex_far_last is valid and from the base up to one below
enc_next_count, mod 4096. Only rst_n clears a mark otherwise. Two 12-bit
subtractions and a compare feed the mark's flop alone, so the eligibility path
is unchanged and a released lane is eligible a cycle after the mark clears.
INIT and STATUS are not held back.

Link control signals
~~~~~~~~~~~~~~~~~~~~

lc_link_up is high in state UP only. lc_epoch is our epoch, and lc_peer_epoch
with lc_peer_epoch_valid is the stored peer epoch. lc_init_send pulses for one
cycle to queue one INIT on every running lane, with lc_epoch,
lc_init_echo_valid, lc_init_echo_epoch and lc_init_sender_up sampled at the
pulse. lc_status_send pulses only in UP, to queue one STATUS on every running
lane with lc_status_num, ex_local_locked, ex_local_healthy and ex_local_last
sampled at the pulse. It pulses every STATUS_PERIOD cycles and whenever either
local mask changes. lc_status_num counts the STATUS flits of the session from
0 and restarts at every flush and at the step to UP. The header epoch of every
NULL and control flit is lc_epoch at the slot stage, which equals the sampled
one because a flush empties the lane queues.

Out of UP, in DOWN as well as in INIT, a slot stage that finds its lane queue
empty forms an INIT in place of the NULL. In DOWN its echo is invalid, so the
peer never takes a flit of a DOWN side as current, whatever epoch four quick
re-initializations leave. gfl_spray_ctrl builds its body and CRC from lc_epoch,
lc_init_echo_valid and lc_init_echo_epoch as they stand, with sender-is-UP 0,
and the slot stage stamps G, the ack and the epoch into it like any control
flit. The fields are not the sampled ones of the last lc_init_send, which
could still hold the epoch of a flushed session in the first cycles of INIT.

ex_init_rx_valid pulses for every good received INIT with its payload fields.
Of two good INIT flits in one cycle, the one on merge port 0 is taken.

Events
~~~~~~

Every ev\_ input of gfl_regs is a count for the current cycle (0, 1 or 2 where
two bits wide), and gfl_regs_events adds it to the matching counter. Each of
the link, lane and lane TX data counters is one gfl_regs_counter, which
decodes its own word address, clears on a write to it and adds the increment
of the same cycle after the clear. The three arrays differ only in the
increment width and the address.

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
   * - gfl_rx_extract
     - verdict of the codeword that makes a health window bad
     - ex_lane_healthy, ex_local_healthy
     - 2, 3
   * - gfl_regs
     - change of sts_lane_locked or sts_lane_healthy
     - LANE_IRQ_STATUS, IRQ_STATUS bit 2 and irq
     - 1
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

gfl_replay_ctrl keeps the acks, the holdoff vectors, the ack timeout and the
issue stage, the four gfl_replay_bank blocks the flit store, and
gfl_replay_output the read and output stages. gfl_replay_nak holds the NAK
record queue, the load mask and the scan, and hands one candidate number per
cycle to the issue stage. A NAK taken in cycle 0 is offered as a replay in
cycle 5, and every number read is offered twice:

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
     - both copies on rb_rp_valid, each held until gfl_spray takes it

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
then the candidate waits and the scan stalls behind it.

Every read sets the number's bit in hold_now. Because the read has just been
checked against O after this cycle's acks, a bit is set only for a number in
[O, N). An ack taken in cycle t moves O at the end of t, and in cycle t+1 it
clears the bits from the old O up to the new one in both vectors. That clear
wins over a read setting the same bit in t+1. Such a read can only be for S+1024
of a retired S, written in the same cycle as the ack, and losing its bit costs
at most one more replay. A retired number therefore keeps its bit for one cycle
at most, and the checker allows a bit outside [O, N) only in the cycle its
clear is applied.

When the ack timer fires, a request to read O is raised in the next cycle and
goes ahead of the candidate. It waits like a candidate for its bank and for
room, ignores holdoff, and is dropped if an ack moves O first.

Every read is placed twice, and the far RX drops the later copy as a
duplicate, so that a second NAK round needs both copies of a replay to be lost.
The output queue holds one entry per read, and every entry is offered twice.
Port 0 offers the head. Port 1 offers the head again, so gfl_spray places the
two copies on two different lanes in one cycle when two replay lanes have room.
When gfl_spray takes port 0 alone, copy_q records that the head's first copy
has left, and from the next cycle port 0 offers the second copy and port 1 the
next entry. An entry leaves once both copies are taken.

The queue holds 4 entries, counting reads in flight. A read issued in cycle t
holds its entry in t+1 and t+2 when both copies are taken at once, so 4 entries
are enough to stream one number (two flits) per cycle without looking at
sp_rb_rp_ready. When only one replay lane has room, the queue drains at one
flit per cycle and the reads stop once it is full. An ack that retires a number
whose copies are already queued does not withdraw them, and the far RX drops
them as duplicates.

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
   * - Ack clear and a read setting the same holdoff bit
     - the clear wins and the bit ends clear
   * - gfl_spray taking port 0 alone
     - the second copy moves to port 0, the next entry to port 1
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
* Two DATA flits in one bank or two NAK flits cannot pair. Two INIT flits
  pair, and the classifier drops the one on port 1, because a side in INIT
  fills every empty slot with INIT and eight lanes then deliver more than one
  INIT per cycle. A round of eight flits that cannot pair takes eight cycles, and the two lanes served last
  still hold their flit when their next one is written six cycles after the
  first. The second entry covers this.

The depth is therefore 2 flits per lane, as long as no kind of flit that
cannot pair fills the lanes for long. A cycle model of the merge
(scripts/rx_queue_model.py, with slot-first order, the pairing rules above and
codewords back to back on every lane) gives 2 entries for up to four
consecutive slot rounds in which every lane holds a flit that cannot pair, 3
for five rounds and 6 for seven. DATA of one bank on seven or eight lanes has
no bound at all, because eight lanes deliver up to 40 flits in 34 cycles while
the resequencer takes one write per bank and cycle. A deeper queue would only
delay the overflow. Two kinds of traffic produce such runs:

* INIT at a short INIT_PERIOD. At 8 cycles nearly every slot of every lane
  carries INIT, and the merge passes one INIT per cycle. Lane skew makes it
  worse, because slot-first order then holds a lane whose head is an old slot
  4 behind the slot 0 INITs of the other lanes (top_cover_init_reorder).
* Replays of numbers lost on one lane. With eight lanes the plain round robin
  puts numbers 8 apart on one lane, so they all lie in one bank, and both copies of
  each replay share that bank too. New DATA on seven lanes behaves the same
  way under skew, since each lane's bank then steps by 3 from slot to slot and
  the right skews line every lane up on one bank.

Slot alternation
^^^^^^^^^^^^^^^^

We close both at the sprayer with one rule, which the interface specification
states under Transmit: a lane never sends two flits of one kind in consecutive
slots. The kinds are DATA of each bank (seq[1:0]) and NAK, which are the
classes the merge cannot pair. NULL and STATUS pair with everything and break
a run. INIT now pairs with INIT as well, because a side in INIT fills every
empty slot with an INIT, and the merge keeps the first of two. The sprayer
still spaces the INITs it queues, which costs nothing and keeps the scheduled
INITs of every lane apart.

The rule bounds the queues for any lane skew:

* Each lane delivers a flit of one kind at most every other slot. Two slots
  span at least 12 beats (flits end at beats 6, 12, 19, 25, 31 and 40), so
  eight lanes deliver at most 8 flits of one kind in 12 cycles, 0.67 per cycle
  against the one per cycle that the merge passes.
* Behind a flit that cannot pair, a lane holds a flit of another kind or
  nothing, so one kind never holds a lane for two slot rounds in a row.
* The rule is about each lane's own slot order, and skew only shifts a lane
  against the others.

The model checks the rule on seven and eight lanes with random kind sequences
that obey it, lane skews of 0 to 110 beats (the decoder buffer and the
aligner) and random gaps between codewords, 2,000 cases in all, and with a
local search from 100 starting points that moves one lane's skew or one
flit's kind at a time toward a deeper queue. No case needs more than 2
entries, and two kinds alternating on all eight lanes in step need 2 as well.
The depth stays at 2 flits per lane, and a_no_overflow in the extractor's
bound checker states it. gfl_spray_checker asserts the rule on every lane
queue write and the replay ready that goes with it.

The sprayer keeps the rule as follows.

* Every gfl_spray_lane keeps the kind of its tail, which is the last flit
  written into its queue, or the last flit sent while the queue is empty. A
  NULL slot, a STATUS, a lane stop and a flush clear it.
* Dispatch leaves out every lane whose tail is DATA of a flit's bank when it
  picks the lanes for that flit, for replays and new flits alike. A new flit
  that no lane with room may take waits, and the flit after it waits behind
  it, so new DATA stays in sequence order.
* gfl_spray_ctrl writes a NAK or an INIT only into a lane whose tail is of
  another kind. A lane blocked this way is not held for the control flit, so
  DATA or STATUS goes first or a NULL slot clears the tail, and the control
  flit waits at most one more slot of its lane.
* Replay ready is still worked out a cycle ahead. Port 0 is ready when a lane
  with room will admit the bank of the next offer, port 1 when, in addition,
  two such lanes will admit the bank of port 1's offer. The next offer is the
  present one when it is not taken in this cycle. Otherwise it is not known
  yet, and ready then asks this of every bank, so after a taken offer the
  next one can wait a cycle.

With eight lanes the round robin would put numbers 8 apart, and with them one
bank, on every lane. The rule moves each new flit to a lane whose tail is
another bank, and a slot is lost only when a lane's slot is due with an empty
queue and the next flit may not go on it. top_goodput (seed 1) gives 98.79%
of the error-free goodput with errors at the 1 us loop with the rule in
place.

Lane health
~~~~~~~~~~~

gfl_rx_health keeps one health window per RX lane beside the lane ID logic.
It takes the verdict of every codeword (dec_valid & dec_last) with dec_uncorr
and dec_corr_count, the count gfl_regs adds to LANE_CNT_CORRECTED.
al_ev_lock_loss marks a loss of lock by the receive rules, and cfg_lane_rst
covers the unlock of a lane soft reset, so both clear the health bit while an
unlock by rst_n leaves it set.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Register
     - Bits
     - Holds
   * - codewords_q
     - 12
     - codewords of the current window
   * - corr_q
     - 16
     - corrected symbols of the window, at most 4095 x 15
   * - uncorr_q
     - 12
     - uncorrectable codewords of the window
   * - bad_q
     - 1
     - the window is already bad
   * - run_q
     - 4
     - clean windows in a row, held at 15
   * - health_q
     - 1
     - the health bit
   * - healthy_q
     - 1
     - locked with the health bit set, ex_lane_healthy (LOCAL_LANES)

Each lane takes, in this order of priority:

* rst_n: the window and the run restart and the bit is set.
* cfg_lane_rst: the window and the run restart and the bit clears, so the
  lane counts HEALTH_CLEAN clean windows after it relocks.
* al_locked low: the window is held restarted, and with al_ev_lock_loss the
  run restarts and the bit clears. Codewords that the decoder still sends
  after a loss of lock therefore count in no window.
* al_cw_stale high: the verdict is of a codeword passed before the last loss
  of lock and is ignored, even when the lane has relocked.
* a verdict: a codeword that makes the window bad clears the bit and the run,
  the one that ends the window included. A window that ends clean adds one to
  the run and sets the bit once the run reaches HEALTH_CLEAN.

A verdict costs a 17-bit addition and compare against HEALTH_CORR, a 12-bit
one against HEALTH_UNCORR and a 12-bit compare of the count against
HEALTH_WINDOW, all ending in health_q. The limits are read at every verdict, so
an APB write applies from the next codeword. HEALTH_WINDOW 0 and HEALTH_CLEAN 0
act as 1 because both ends are found by a count plus one being at least the
register.

healthy_q is registered from al_locked and health_q, and the masks by far lane
ID are registered from healthy_q, so the compare and the 8 by 8 lane ID match
sit in different cycles. ex_lane_healthy follows a bad verdict after two cycles
and ex_local_healthy after three, and link control queues a STATUS on the mask
change. healthy_q also follows al_locked one cycle late, so at a loss of lock
LOCAL_LANES falls a cycle after LANE_LOCK. The healthy mask by far lane ID
takes healthy_q ANDed with al_locked, so both masks drop the lane in the cycle
after LANE_LOCK falls and no STATUS reports a lane healthy and not locked.
Each lane keeps the count of its last good codeword with a valid bit. The
verdict's count waits a cycle in candidate_count_q for al_cw_kept, so the
count of the first correctable codeword after lock is loaded at the edge that
raises the lane's bit of ex_local_locked, and the STATUS that link control
queues on that change carries both. The valid bit clears while the lane is
unlocked, in the same cycle as the mask bit. ex_local_last takes the count of
the first lane in order that learnt each far lane ID, through a mux from
flops.

id_q and its valid bit id_valid_q are loaded together by the first correctable
codeword of a locked lane whose valid bit is low and whose verdict is not
stale, and the valid bit clears while the lane is unlocked. Later lane fields
are ignored, because no CRC covers them and a miscorrected codeword would
otherwise move the lane ID and both masks.

Interrupts
~~~~~~~~~~

The interrupts and the counters sit in gfl_regs_events, which gfl_regs
instantiates. gfl_regs keeps the APB phases, the configuration registers, the
status read decode and pslverr. gfl_regs_events decodes the same word address
for the counters and the four interrupt registers and returns event_hit and
event_read, which gfl_regs ORs into the read data it registers in the setup
cycle, so the APB timing is that of one block. gfl_regs_events keeps the
interrupt causes in two W1C registers and drives irq from a flop.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Register
     - Bits
     - Holds
   * - irq_status_q
     - 8
     - IRQ_STATUS, bit 2 rewritten every cycle
   * - irq_enable_q
     - 8
     - IRQ_ENABLE
   * - lane_irq_status_q
     - 3 x NUM_LANES
     - LANE_IRQ_STATUS, lock gained, lock lost and health changed, NUM_LANES
       bits each from bit 0
   * - lane_irq_enable_q
     - 3 x NUM_LANES
     - LANE_IRQ_ENABLE in the same packing
   * - lane_locked_q, lane_healthy_q
     - NUM_LANES each
     - sts_lane_locked and sts_lane_healthy of the last cycle
   * - irq_q
     - 1
     - irq

The lane causes are the edges of sts_lane_locked (al_locked, LANE_LOCK) and
sts_lane_healthy (ex_lane_healthy, LOCAL_LANES) against their copies of the
last cycle. The other causes come from the event ports.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Cause
   * - 0
     - ev_link_up
   * - 1
     - ev_link_down
   * - 3
     - ev_ack_err or either ev_seq_err
   * - 4
     - ev_ack_timeout
   * - 5
     - ev_nak_drop
   * - 6
     - either ev_crc_err
   * - 7
     - ev_lane_uncorr of a lane not in lane soft reset, as LANE_CNT_UNCORR
       counts it

The next value of every W1C bit is its value with the written ones cleared,
ORed with its cause, so a cause wins over a clear in the same cycle. IRQ_STATUS
bit 2 is loaded with the OR of the next LANE_IRQ_STATUS & LANE_IRQ_ENABLE, and
irq_q with the OR of the next IRQ_STATUS & IRQ_ENABLE. Both therefore equal, in
every cycle, the OR of the registers as they read in that cycle, and still leave
from flops. The longest of these paths runs from a lane edge through the W1C
merge and the 24-bit AND-OR into bit 2 and on through the 8-bit AND-OR into
irq_q, about ten gates beside the APB address decode. With NUM_LANES below 8
the read mux places the three fields at bits 0, 8 and 16, so the bits of
missing lanes read 0 and ignore writes.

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
     - 4 flits, each offered twice
     - FIFO, 2 reads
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

The new-flit buffer is built from four gfl_spray_newbuf instances, each
holding one 256-bit slice (GFL_NEWBUF_SLICE_W) of all eight entries with its
two write ports and four read ports. gfl_spray_ingress is a wrapper of these
slices and gfl_spray_intake, which holds the rest of the ingress: acceptance,
the ingress stage, the two CRC engines, ready, the replay buffer write and
the write and read pointers. The intake decodes the two one-hot write selects
and gives every slice the same selects and pointers. The slices drive
new_flit and sp_rb_wr_flit directly, so no flit passes back through the
intake. The slices are identical, so the layout of one covers all four, and
the intake has its own layout target. The split adds no logic and no cycle on
any path.

The RX lane queues hold 16 kbit over eight lanes and stay in
flops because each is only two entries deep and is read by the merge in every
cycle. A RAM of two 1024-bit words per lane would cost more than the flops and
add a read cycle to the latency path. The lane assembly registers hold 8.7 kbit
over eight lanes and are flops as well, because all six words of a flit are
read in the cycle of its last beat.

Goodput and the window
----------------------

The second release must deliver at least 98% of the error-free goodput with
eight PAM4 lanes, a complete loop of 1 us (360 cycles) and one uncorrectable
codeword in 200 per lane. The budget below counts what errors take away from
the error-free figure. STATUS flits and markers are left out, because the
error-free run carries them as well.

We use these figures:

* C = 1.085 flits per cycle, the summed capacity of eight PAM4 lanes.
* p = 1/200, the chance that a codeword, and with it each flit it carries, is
  lost. Each lane sends 0.922 / 34 = 0.027 codewords per cycle, so the eight
  lanes lose one codeword about every 920 cycles (1.09 x 10^-3 per cycle).
* W = 1022 flits, the most that can be outstanding, which lasts
  W / C = 942 cycles at full rate.

The terms per direction are:

* Replays. Every lost flit is replayed twice, so the replays take 2p of the
  slots, and the client gets 1 / (1 + 2p) = 99.0% of C.
* NAK flits. The five numbers of a lost codeword normally become lost
  together, when the lane's next codeword moves its mark past them, so one NAK
  flit covers them. Every NAK is placed twice on the other direction's lanes,
  2 x 1.09 x 10^-3 = 2.2 x 10^-3 flits per cycle, 0.2% of C. With both
  directions loaded, each direction carries the NAKs of the other.
* Recovery of one loss. A lost flit is acked about two loops plus its
  detection after its first send, 765 to 820 cycles. The window lasts 942
  cycles from that send, so a single loss never stalls the window and costs
  nothing beyond its replays.
* Second NAK round. A loss needs a second round only if both copies of its
  NAK, or both copies of one of its up to five replays, are lost. That is
  about 6 p^2 = 1.5 x 10^-4 per lost codeword with independent lanes, and we
  budget one in 4,000 to allow for copies that share a codeword pair. The far
  RX NAKs the number again one to two NAK periods later, so at the reset
  NAK_PERIOD of 1024 the loss is recovered after 1,790 to 2,870 cycles and the
  window stalls for 850 to 1,930 cycles, about 1,400 on average. The cost is
  1.09 x 10^-3 / 4000 x 1400 = 0.04% of the cycles.
* Ack timeout. O waits for ACK_TIMEOUT only when every NAK for it has been
  lost, which is far rarer than a second round, so it is left out.

The expected goodput is then 0.990 x (1 - 0.002) x (1 - 0.0004), about 98.8% of
the error-free figure, a margin of 0.8 points. Without the second copies a
second round followed about 3% of losses and cost about 4.5% by itself.
