Interface specification
=======================

gfl_top is the link layer of one fabric port. Client flits enter at an
AXI4-Stream port two per beat, are numbered, kept for replay and sprayed as
128-byte flits over up to eight lanes. Every lane carries back-to-back
RS(544,514) codewords of five flits each on a 160-bit PMA port. The far
instance corrects each lane, checks every flit's CRC, puts the flits back in
sequence order and hands them to its own client. Acks are sent only for flits
the RX client has accepted, so RX backpressure throttles the far transmitter.
Configuration, status and counters sit behind APB.

Everything below is what can be seen at the ports and registers, and it is
meant to be enough to verify the block without reading the RTL. Every port is
synchronous to clk (360 MHz), except the assertion of rst_n.

Ports
-----

NUM_LANES is 8 in the product. Per-lane buses hold lane l in bits
[160l+159:160l] and [l].

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - core clock
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low, released through a two-stage
       synchronizer
   * - s_axis_tvalid
     - in
     - 1
     - TX client beat valid
   * - s_axis_tready
     - out
     - 1
     - TX client beat accepted
   * - s_axis_tdata
     - in
     - 1920
     - slot 0 in [959:0], slot 1 in [1919:960]
   * - s_axis_tuser
     - in
     - 2
     - slot-valid, bit k for slot k
   * - m_axis_tvalid
     - out
     - 1
     - RX client beat valid
   * - m_axis_tready
     - in
     - 1
     - RX client accepts the beat
   * - m_axis_tdata
     - out
     - 1920
     - slot 0 in [959:0], slot 1 in [1919:960]
   * - m_axis_tuser
     - out
     - 2
     - slot-valid, 01 or 11
   * - pma_tx_data
     - out
     - 160 x NUM_LANES
     - beat offered to the PHY on each lane
   * - pma_tx_strobe
     - in
     - NUM_LANES
     - the PHY takes the lane's beat in this cycle
   * - pma_rx_data
     - in
     - 160 x NUM_LANES
     - received beat on each lane
   * - pma_rx_valid
     - in
     - NUM_LANES
     - pma_rx_data holds a beat in this cycle
   * - psel
     - in
     - 1
     - APB select
   * - penable
     - in
     - 1
     - APB access phase
   * - pwrite
     - in
     - 1
     - APB write
   * - paddr
     - in
     - 12
     - APB byte address, [1:0] ignored
   * - pwdata
     - in
     - 32
     - APB write data
   * - prdata
     - out
     - 32
     - APB read data
   * - pready
     - out
     - 1
     - APB ready
   * - pslverr
     - out
     - 1
     - APB error
   * - irq
     - out
     - 1
     - interrupt, active high level

Client ports
------------

Both client ports are AXI4-Stream without tlast, tkeep or tid. A beat carries
two 960-bit payload slots. Slot bits [959:0] become flit bits [991:32], so slot
bits [7:0] are payload byte 0 and flit byte 4.

TX client
~~~~~~~~~

A beat is transferred in a cycle where s_axis_tvalid and s_axis_tready are both
high. The client must hold tvalid, tdata and tuser stable from the cycle tvalid
rises until the transfer.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - s_axis_tuser
     - Beat contents
   * - 11
     - two flits, slot 0 takes number N and slot 1 takes N+1
   * - 01
     - one flit from slot 0
   * - 10
     - one flit from slot 1, which takes number N
   * - 00
     - nothing, the beat is accepted and dropped

s_axis_tready comes from a register and is high only while all of these hold:

* the logic is out of reset (rst_n released and no link soft reset),
* the link is UP and not flushing,
* N - O + 2 <= W, with N - O taken mod 4096 and W the WINDOW value in use,
* the TX new-flit buffer, which holds 8 flits, has room for another beat.

It does not depend on tvalid or tuser, so a one-flit beat waits for room for
two. New DATA waits in the new-flit buffer until a lane that the far RX reports
locked can take it. Just after the link comes UP, before the first STATUS from
the far side has arrived, the buffer therefore fills and tready falls.

RX client
~~~~~~~~~

m_axis_tuser is 01 for one flit in slot 0 and 11 for two flits, where slot 0
holds the lower number. Slot 1 is not specified when tuser is 01. A beat takes
two flits when two are ready in order at the time the beat is formed, and one
otherwise. Once m_axis_tvalid is high, tvalid, tdata and tuser stay unchanged
until the cycle m_axis_tready is high. This also holds through a
re-initialization of the link. The only exception is rst_n, which drops tvalid
at once.

Flits leave in sequence order, each at most once. The delivered ack is the
number of the last flit of the last beat the client accepted. It is 4095 after
rst_n and after every re-initialization. A beat held across a
re-initialization does not move the new session's delivered ack.

Flit format
-----------

A flit is 1024 bits or 128 bytes. Flit bit i is bit i mod 8 of byte i/8, so
byte 0 holds bits [7:0]. The header is flit[31:0], held little-endian in bytes
0 to 3.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Flit bits
     - Meaning
   * - seq
     - [11:0]
     - sequence number (DATA) or lane mark (other types)
   * - ack
     - [23:12]
     - delivered ack of the sender's RX client
   * - type
     - [26:24]
     - flit type
   * - replay
     - [27]
     - 1 on a replayed DATA flit
   * - epoch
     - [29:28]
     - sender's epoch
   * - reserved
     - [31:30]
     - sent 0, ignored on receipt, covered by the CRC
   * - payload
     - [991:32]
     - 120 bytes, bytes 4 to 123
   * - CRC
     - [1023:992]
     - CRC-32, bytes 124 to 127

The CRC field holds zlib.crc32 over bytes 0 to 123 exactly as transmitted,
little-endian, so byte 124 holds CRC bits [7:0]. The check holds for every
flit type on the wire.

As a worked example, computed with Python's zlib, a DATA flit with seq 5, ack
4095, epoch 1, replay 0 and an all-zero payload has header word 0x11FFF005
(bytes 0 to 3 are 05 F0 FF 11). Its CRC is 0xAE750621, sent as bytes 21 06 75
AE. The same flit as stored for replay, with ack 0, has header 0x11000005 and
CRC 0x92EE1ACC. The slot stage stamps the ack and replay flag into the stored
flit and corrects the CRC to match, which is possible because CRC-32 is affine
in its input bits.

Types and header use
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 15 35

   * - Type
     - Code
     - seq field
     - replay
     - payload
   * - NULL
     - 0
     - lane mark G when the slot is formed
     - 0
     - zero
   * - DATA
     - 1
     - sequence number
     - 0 first, 1 replay
     - client payload
   * - NAK
     - 2
     - lane mark G when queued on its lane
     - 0
     - lost-number bitmap
   * - STATUS
     - 3
     - lane mark G when queued on its lane
     - 0
     - lane masks
   * - INIT
     - 4
     - lane mark G when queued on its lane, or when the slot is formed for an
       INIT in place of a NULL
     - 0
     - handshake fields

Codes 5 to 7 are not sent. On every flit the ack field is the sender's
delivered ack when the slot is formed. The epoch of a DATA flit is the sender's
epoch when its sequence number was assigned, and a replay keeps it. Every other
type carries the sender's epoch when the slot is formed. NAK, STATUS and INIT
are the control flits. They use no sequence number and are never held by the
window.

Control payloads
~~~~~~~~~~~~~~~~

Payload bit p is flit bit p + 32. Payload bits not listed are sent 0.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Type
     - Payload bits
     - Field
   * - NAK
     - [11:0]
     - base, a multiple of 32
   * - NAK
     - [543:32]
     - bitmap, bit 32+i set reports number (base + i) mod 4096 lost
   * - STATUS
     - [7:0]
     - locked mask, bit j set when the sender's RX has a locked lane whose
       lane ID, learnt as described under Lane ID and health, is j
   * - STATUS
     - [15:8]
     - healthy mask, indexed the same way
   * - STATUS
     - [31:16]
     - STATUS number, mod 65536 (INIT and STATUS flits)
   * - STATUS
     - [16j+43:16j+32]
     - last count of far lane ID j (0 to 7), the codeword count of the last
       good codeword the sender's RX decoded on that lane (Restarted lanes)
   * - STATUS
     - [16j+44]
     - valid bit of the last count of far lane ID j
   * - INIT
     - [1:0]
     - sender's epoch, equal to the header epoch
   * - INIT
     - [2]
     - echo valid
   * - INIT
     - [4:3]
     - echoed epoch, the peer epoch last received, valid only with bit 2
   * - INIT
     - [5]
     - sender is UP

STATUS masks are indexed by the lane ID received in the lane field, which is
the far TX lane number, so a receiver reads them by its own TX lane number and
crossed lanes need no setup.

Lane format
-----------

Codeword
~~~~~~~~

A codeword is 5440 bits sent as 34 beats of 160 bits. Codeword bit 160b + j is
bit j of beat b.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Contents
     - Codeword bits
     - Beats
   * - flit k (0 to 4), flit bit i at 1024k + i
     - [1024k+1023:1024k]
     - flit k starts in beat 0, 6, 12, 19, 25
   * - lane field
     - [5139:5120]
     - beat 32 bits [19:0]
   * - parity, symbols 514 to 543
     - [5439:5140]
     - rest of beat 32 and beat 33

The lane field follows the flits because its slot-valid bits are known only
once slot 4 is formed.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Lane field bits
     - Meaning
   * - lane ID
     - [2:0]
     - TX lane number 0 to 7
   * - slot valid
     - [7:3]
     - bit 3+k is 1 when slot k holds DATA or a control flit, 0 for NULL
   * - codeword count
     - [19:8]
     - +1 per codeword, wraps at 4096, 0 for the first codeword after rst_n,
       and runs on across a stop of the lane (Restarted lanes)

RS code and symbol order
~~~~~~~~~~~~~~~~~~~~~~~~

Symbol s (0 to 543) is codeword bits [10s+9:10s], bit 10s being the least
significant bit of the symbol value, and beat b holds symbols 16b to 16b+15.
Symbol s is the coefficient of x^(543-s) of the codeword polynomial. Symbols 0
to 513 are the message (five flits and the lane field) and symbols 514 to 543
the parity. The code is RS(544,514) over GF(2^10) with p(x) = x^10 + x^3 + 1,
alpha = x and generator roots alpha^0 to alpha^29, shortened from
RS(1023,993). It corrects up to 15 symbol errors. The codeword is exactly what
galois gives:

.. code-block:: python

   GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
   rs = galois.ReedSolomon(1023, 993, field=GF, alpha=GF(2), c=0)
   codeword = rs.encode(GF(message))  # 514 symbols in, 544 out, message first
   corrected, count = rs.decode(GF(received), output="codeword", errors=True)

decode returns -1 as the count for an uncorrectable word.

Two worked examples were computed with galois. The all-zero message has an
all-zero parity. The message whose only nonzero symbol is symbol 512 = 1 (lane
ID 1, all other bits zero) has this parity, symbol 514 first:

.. code-block:: text

   266 1eb 24c 2cc 151 253 285 0ff 114 277 00d 14f 2d6 2a6 178
   390 23f 1ee 110 28b 13f 2c1 0b3 3a2 1f9 243 382 2bd 08c 061

Beat 32 of that codeword holds 0x00001 in bits [19:0] and 0x266 in bits
[29:20], and beat 33 ends with 0x061 in bits [159:150].

Marker
~~~~~~

A marker beat precedes every Nth codeword, with N from MARKER_IVL (reset 1024,
range 1 to 4095). The first beat after a lane starts is a marker, so the lane
sends a marker, N codewords, a marker and so on, and a marker period is 34N+1
beats. The interval is taken at each marker, and both ends must be programmed
alike. Markers are not FEC-protected.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Beat bits
     - Contents
   * - [151:0]
     - 152'h77a9642b9ccbbfa353ea384f4e16a41d3b45f6
   * - [154:152]
     - lane ID
   * - [159:155]
     - 5'b10101

The receiver compares bits [151:0] only and accepts up to 8 bit errors. We
checked the pattern against every other alignment of a marker beat (any lane
ID) between all-zero or all-one neighbours, and the nearest is 60 bits away.

PMA ports
PMA ports
---------

Bit 0 of a PMA beat is the first in time. On TX, pma_tx_data of lane l holds
the beat the PHY takes in a cycle where pma_tx_strobe[l] is high, and the next
beat appears in the following cycle. The strobe may follow any pattern,
including every cycle, and the lane never stalls. A PAM4 lane (53.125 Gb/s)
strobes on 92.2% of cycles and an NRZ lane (26.5625 Gb/s) on 46.1%.

On RX, pma_rx_data of lane l holds a beat in every cycle where
pma_rx_valid[l] is high, with invalid cycles anywhere. The receiver finds the
bit alignment itself. At offset o (0 to 159) the aligned beat is bits
[o+159:o] of {newest valid beat, previous valid beat}, so a marker or codeword
beat may straddle two PMA beats with invalid cycles between them. If bit 0 of
every TX beat arrives as bit o of an RX beat, the lane locks at offset o. At
offset 0 the aligned beat is the whole previous beat, which costs one valid
beat of latency.

Lanes
-----

Transmit
~~~~~~~~

A TX lane runs while its LANE_TX_EN bit is 1 and its LANE_RST bit is 0. Take
cycle 0 as the first cycle in which it runs. pma_tx_data is zero up to cycle
4, the marker is offered in cycle 5, and beat 0 of the first codeword follows
it. Its codeword count is 0 after rst_n and otherwise runs on from the stream
that stopped (Restarted lanes).

A lane that stops running does so at once. In the first cycle with the lane
stopped, pma_tx_data shows the beat the lane would have offered had it kept
running (after a strobe in the cycle before, the next beat of the stream), and
a strobe in that cycle takes it. From the next cycle pma_tx_data is zero and
the framer keeps no state other than its codeword count. rst_n zeroes
pma_tx_data at once. The codeword in progress is cut. The far RX mostly loses
lock, because the zero stream decodes as a clean codeword whose count breaks
the count rule, but a short stop can leave it locked and decoding the
restarted stream (Restarted lanes). Flits queued for the lane
or already handed to its framer are discarded, and DATA among them is
recovered by replay. A NAK waiting for the lane moves to another lane, and
INIT and STATUS waiting for it are dropped.

Each running lane has a queue of two flits. A slot takes the head of the
queue. When the queue is empty, the slot is an INIT while the link is DOWN or
in INIT and a NULL while it is UP (see INIT and STATUS flits). Flits are
written into the queues as follows.

* A lane takes at most one write per cycle, in this order of priority: NAK,
  INIT, STATUS, replayed DATA, new DATA.
* At most two DATA flits are placed per cycle, on two different lanes, with
  replays ahead of new flits. New flits still go when no lane that may carry
  replays has room.
* New DATA goes to running lanes whose LANE_DATA_EN bit is 1 and that the far
  RX reports locked, in sequence order, by weighted deficit round robin with
  weight 2 for PAM4 and 1 for NRZ (LANE_RATE). A lane whose slot is due now
  with an empty queue is served first, and the deficits are refilled when no
  lane with room has any left. A lane spends one unit of deficit on every
  DATA flit it takes while it has deficit left, whether it was served for a
  due slot or for its deficit. Where several lanes of one kind can be served,
  the first in lane order after the lane served last goes first.
* Replays go to running lanes whose LANE_DATA_EN bit is 1 and that the far RX
  reports locked and healthy, or, when none of those is healthy, to any
  running far-locked lane whose LANE_DATA_EN bit is 1. NAK flits go to the
  same lanes as replays, or to any running far-locked lane when no lane with
  LANE_DATA_EN 1 is far-locked, so clearing LANE_DATA_EN also stops NAKs on a
  lane that is about to be removed.
* Every NAK is placed twice, on two different lanes whenever another lane may
  carry NAKs when the second copy is placed, so that one uncorrectable
  codeword does not cost a second NAK round.
* A lane that has stopped running takes no DATA and no NAK again until a
  STATUS shows that the far RX has locked it since the stop (Restarted
  lanes).
* INIT and STATUS go on every running lane.
* A lane never sends two flits of one kind in consecutive slots, where the
  kinds are DATA of each bank (seq[1:0]) and NAK. A flit that would follow
  one of its own kind goes to another lane that may take it, or waits until a
  flit of another kind or a NULL has taken the slot after. This keeps the far
  RX lane queues within two flits whatever the lane skew (Microarchitecture,
  Slot alternation). A queued INIT also never follows a queued INIT, but the
  INIT a side in INIT forms in an empty slot can, because the RX merge pairs
  INIT flits.

Restarted lanes
~~~~~~~~~~~~~~~

A far RX that has not yet noticed that a TX lane stopped still reports the
lane locked to the old stream, and flits placed on the restarted lane before
the far RX decodes the new stream would be lost. Neither a loss of lock nor a
report of one can be relied on. When the PHY takes few beats during a short
stop, the far RX can find the restarted stream's marker where it expects the
old one and keep lock into the restarted stream. A STATUS is sent once and
can be lost in one uncorrectable codeword, at an RX lane of ours in reset or
hunting, or for want of a running TX lane when the far end has stopped all of
its own. A restarted lane is therefore held until a STATUS names a codeword
that the far RX decoded from the restarted stream.

The codeword count of a TX lane runs on across a stop, whether LANE_TX_EN or
LANE_RST stopped it, and only rst_n sets it to 0. The first codeword after a
restart takes the count that the framer would have written into its next lane
field. The framer builds one beat ahead of the beat that pma_tx_data shows,
so this is the count of the codeword that the beat shown in the first stopped
cycle belongs to, or the next count when that beat is beat 31, 32 or 33. A
marker belongs to the codeword after it, and a lane that stops before its
first marker keeps its count. The far RX receives zeros in place of at least
beats 32 and 33 of a codeword whose lane field was never built, and such a
codeword decodes as correctable only by a miscorrection. A codeword of NULL
flits cut early holds few symbols other than zero and can decode as the
all-zero codeword, whose lane field is zero. Every codeword with a lane field
other than zero that the far RX decodes from the old stream therefore has a
count below that of the restarted stream's first codeword.

Between the last beat of the old stream that the PHY takes and the restarted
stream's marker, the PHY takes only zero beats. The far RX keeps lock through
the restart only when these zeros exactly complete the codeword the stop cut,
a marker is due after that codeword and the framer had built its lane field
(the beat shown in the first stopped cycle is beat 31 or later, or the marker
after it). The restarted stream then continues with the count the far RX
expects. Any other restart shifts the restarted stream against the far RX's
codewords, or fills whole codewords that decode with count 0 or leaves the
restarted stream's first count short of the expected one, and the far RX
loses lock. With a strobe in every cycle the restart alone gives five zero
beats, more than the three beats a late cut can leave, so every restart
breaks the far lock.

The RX keeps, for each lane, the count of its last good codeword, which is a
codeword passed to the decoder in the current lock, correctable, within the
count rule (equal to the expected count, or the first correctable codeword
after lock) and with a lane field other than zero. The count has a valid bit,
which sets with the first good codeword after lock and clears when the lane
leaves the locked mask. Both change in the cycle in which the locked mask
would change for the same codeword, so the STATUS that first shows a lane
locked carries the count of its first correctable codeword, unless that
codeword's lane field is zero. The zero lane field is left out because the zero
stream of a stopped lane decodes as the all-zero codeword, whose count 0 can
equal the expected count once. Every STATUS carries the count and valid bit
of each far lane ID, taken from the locked lane that learnt that ID, with the
masks (INIT and STATUS flits).

We keep the last counts of the STATUS that FAR_LANES was last taken from. A
flush clears them and their valid bits with FAR_LANES. For each TX lane l we
also keep a wait bit and a base count. The framer's next count is the count it
will write into its next lane field.

* In every cycle in which lane l is not running, the base takes the framer's
  next count, which is the count of the restarted stream's first codeword.
* While lane l runs, the base steps by one in every cycle in which the
  framer's next count is more than 2048 above it, mod 4096, so the base is
  never more than 2048 codewords behind.
* The wait bit sets when lane l stops running.
* The wait bit clears after a cycle in which lane l runs, FAR_LANES shows it
  locked and the kept last count of lane l is valid and lies from the base up
  to one below the framer's next count, mod 4096.

Only rst_n clears a wait bit otherwise, so a flush leaves it set. A lane whose
wait bit is set counts as not far-locked for DATA and NAK. When the wait bit
clears after cycle c, the lane can take DATA and NAK from cycle c+2. INIT and
STATUS are not held back.

A kept count in that range names a codeword of the restarted stream, because
every count of the old stream lies below the base. An old count comes round
into the range only when it was sent 4096 or more codewords of the lane before
the STATUS that carries it is taken, over 139,000 cycles, and a far RX that
decodes no good codeword loses lock within LOSS_UNCORR codewords, so this
takes a round trip far beyond 2 us or a lane that delivers no beat for that
long while NOBEAT_TIMEOUT keeps it locked. Such a lane would then take flits
that are lost and replayed, as on any failed lane.

The lane is therefore released by the first STATUS taken that the far RX
formed after decoding a codeword of the restarted stream, whether the far RX
lost lock on the way or not, and whatever STATUS before it was lost. When the
far RX lost lock, the STATUS that its relock sends at once releases the lane.
When it kept lock, its masks did not change, and the next periodic STATUS
releases the lane within STATUS_PERIOD cycles and a round trip.

Adding and removing a lane
~~~~~~~~~~~~~~~~~~~~~~~~~~

Lanes are added and removed while traffic runs, one end's TX at a time, and
the far end needs no register write. LANE_TX_DATA, LANE_LOCK and FAR_LANES
show each step.

To add TX lane l:

1. Set LANE_RATE bit l to the lane's rate and LANE_DATA_EN bit l to 1.
2. Set LANE_TX_EN bit l to 1. The lane sends a marker and then NULL
   codewords.
3. The far RX locks lane l (far LANE_LOCK bit, far LANE_IRQ_STATUS bit l) and
   reports it in its next STATUS, which it sends at once because its lock mask
   changed.
4. FAR_LANES bit l sets at this end, and new DATA is placed on lane l from
   the next cycle. A lane that has run and stopped since rst_n waits instead
   for a STATUS that names a codeword of its new stream (Restarted lanes). LANE_TX_DATA of lane l starts to
   count. Replays and NAKs follow once the far healthy bit sets, which for
   a lane the far RX had locked before takes HEALTH_CLEAN health windows of
   the far RX (Lane ID and health).

To remove TX lane l:

1. Clear LANE_DATA_EN bit l. No DATA is placed on lane l from the next cycle,
   and LANE_TX_DATA of lane l stops. Flits already in its queue go out, and
   the lane keeps sending NULL codewords, whose marks keep the far loss rule
   moving for every other lane.
2. Wait until the lane's queued flits have been sent, which takes at most two
   codewords of the lane, 150 cycles at NRZ.
3. Clear LANE_TX_EN bit l. The codeword in progress is cut, and the far RX
   loses lock at its count rule (far LANE_CNT_LOCK_LOSS) and drops the lane
   from its loss rule. Its next STATUS clears FAR_LANES bit l here.

A lane cleared from LANE_TX_EN without step 2, or one that fails, has DATA in
flight. Its codewords that reached the far decoder in full are delivered. The
rest are found lost through the marks of the other lanes, NAKed and replayed
on the remaining lanes, so no flit is lost, and the far RX's STATUS stops this
end from placing anything further on the lane. The last data lane must not be
removed while traffic runs, because new DATA then waits in the new-flit buffer
until a data lane is added.

Receive
~~~~~~~

After rst_n or a lane soft reset, a receive lane hunts from offset 0. At each
offset it checks exactly 34N+1 valid beats for the marker, where N is the
marker interval, and then slips one bit. A slip, a failed confirmation and a
loss of lock each drop the beat received in their cycle, so offset o is
reached after o(34N+1) to o(34N+2) valid beats. After a match it expects the
next marker exactly one period later. It locks after LOCK_GOOD consecutive
markers at the expected place, counting the first match, and a failed
confirmation restarts the hunt at the same offset. A locked lane drops markers
and passes codewords to its decoder, starting with the codeword after the
marker that completed the lock.

A locked lane loses lock on any of these:

* LOSS_BAD consecutive markers missing at the expected place,
* LOSS_UNCORR consecutive uncorrectable codewords,
* no valid beat for NOBEAT_TIMEOUT cycles,
* a correctable codeword whose count differs from the expected count.

The first correctable codeword after lock sets the expected count, and every
later codeword, uncorrectable ones included, advances it by one mod 4096. A
lane that loses lock counts one in LANE_CNT_LOCK_LOSS and hunts again from the
same offset. The loss rules, the expected count, the lane ID and the health
window take only codewords passed to the decoder in the current lock. A
codeword still in the decoder at a loss of lock counts in none of them, even
when it leaves after the lane has relocked, but its flits are delivered as
those of a locked lane. A lane soft reset unlocks the lane from the second
cycle after the access cycle of the write that sets its LANE_RST bit, and
rst_n unlocks it while asserted, neither counting a lock loss.

Every codeword of a locked lane is decoded. The decoder finds the error locator
by Berlekamp-Massey, and a codeword is uncorrectable when the locator degree L
exceeds 15 or the number of its roots among the 544 symbol positions differs
from L. This is galois's rule, so the verdict and the corrected word match
galois. A correctable codeword has its L symbols corrected and
adds L to LANE_CNT_CORRECTED. An uncorrectable codeword counts in
LANE_CNT_UNCORR and its five flits are dropped. A word with more than 15 errors
can be miscorrected, as with galois, and the CRC then catches its flits.

A good flit is one from a locked lane, in a codeword not flagged
uncorrectable, whose CRC matches. A codeword passed to the decoder while its
lane was locked counts as from a locked lane, so the flits of the codeword
that breaks the count rule, and of codewords still in the decoder when the
lane loses lock, are taken. Flits that fail the CRC are dropped and
counted in CNT_CRC_ERR in every link state, except a flit whose 1024 bits are
all zero, which is dropped without a count. No framer sends such a flit,
because the CRC of an all-zero header and payload is not zero. It is what a
TX lane that was cut or disabled leaves behind, since the zero stream decodes
as a clean codeword until its count breaks the count rule, so counting it
would report a CRC error at every lane removal.

A lane that loses lock leaves the loss rule at once, so its missing flits can
be found lost through the marks of the other lanes. Flits of its codewords
already decoded are still delivered, and since the lane no longer holds the
loss rule back, they can be NAKed first and their replays dropped as
duplicates.

Lane ID and health
~~~~~~~~~~~~~~~~~~

An RX lane learns the far TX lane ID from the lane field of the first
correctable codeword after lock and keeps it while the lane stays locked. Lane
fields of later codewords are not read, so a miscorrected field cannot move it.
LANE_ID shows the ID from the cycle after that codeword leaves the decoder.
While a lane is unlocked, and until its first correctable codeword after lock,
its LANE_ID bits read an unspecified value and the lane is in neither mask.
Both masks drop a lane in the same cycle, the cycle after its LANE_LOCK bit
falls, so a STATUS never reports a lane healthy and not locked.

Lane health is judged per RX lane over windows of HEALTH_WINDOW decoded
codewords, uncorrectable ones included. A window is bad once its corrected
symbols (as counted in LANE_CNT_CORRECTED) exceed HEALTH_CORR or its
uncorrectable codewords exceed HEALTH_UNCORR, and clean when it ends without
either. A lane is healthy while it is locked and its health bit is set:

* the bit clears at the codeword that makes the current window bad, when the
  lane loses lock and at a lane soft reset,
* it sets again at the end of the HEALTH_CLEAN-th clean window in a row while
  the lane is locked.

A bad window restarts the run of clean windows from zero. A loss of lock and a
lane soft reset restart the window and the run, so a lane that relocks counts
HEALTH_CLEAN clean windows before it is healthy again. A codeword that was
still in the decoder when the lane lost lock is counted in the lane counters
and can raise UNCORR, but it counts in no health window. rst_n restarts the
window and sets the bit, so every lane is healthy from its first lock after
rst_n. When a window ends in the codeword that makes it bad, it counts as
bad.

LOCAL_LANES changes in the cycle after the first cycle in which
LANE_CNT_CODEWORDS reads a count that includes the codeword that makes a
window bad or ends the last clean window of the run. It also falls in the
cycle after LANE_LOCK falls, and rises in the cycle after LANE_LOCK rises when
the health bit is already set, as at the first lock after rst_n. The health
bit of LANE_IRQ_STATUS follows LOCAL_LANES one cycle later, and the healthy
mask of the next STATUS follows it as described under INIT and STATUS flits.

The health registers are read at every codeword. A window whose count has
already reached a new HEALTH_WINDOW ends at the next codeword, new limits are
compared with the counts of the current window at the next codeword, and a
run at or above a new HEALTH_CLEAN sets the bit at the end of the next clean
window.

APB
---

The APB port is APB3 with 32-bit word accesses on a 12-bit byte address, and
paddr[1:0] is ignored. A transfer has a setup cycle (psel high, penable low)
and an access cycle (psel and penable high). pready is high in every access
cycle, so transfers have no wait states. prdata and pslverr are captured in the
setup cycle and driven in the access cycle, so a read returns the value the
register held in the setup cycle. A write takes effect at the clock edge that
ends the access cycle.

The register file is in reset while rst_n is asserted and until the second
rising edge of clk after its release. Meanwhile pready, prdata and pslverr
are 0, so no transfer completes. A transfer whose setup cycle is the first
cycle after that completes in its access cycle without a wait state.

A transfer that is in progress when the register file is in reset, whether
it started before or during the reset, waits in its access cycle with pready
low and is not lost. The first cycle after the reset acts as its setup
cycle: prdata and pslverr are taken then and driven in the next cycle, in
which pready is high and the transfer completes. A read therefore returns the
value the register held in the first cycle after the reset, and prdata and
pslverr stay 0 until then. A write takes effect at the edge that completes
it. A link soft reset or a lane soft reset does not affect APB.

pslverr is raised only in an access cycle. It flags an access to an unmapped
offset, where a read returns 0, and a write to ID or to a status register,
which has no effect. Writes to counters, IRQ_STATUS and LANE_IRQ_STATUS are not
errors. Unused bits read 0 and ignore writes. With NUM_LANES below 8, the
register bits of the missing lanes read 0 and their lane counters are unmapped.

Register map
------------

Values outside a register's range are not supported, except the following,
which read back as written and act as shown:

* WINDOW below 2 acts as 2 and above 1024 as 1024,
* MARKER_IVL 0 acts as 1,
* 0 in LOCK_GOOD, LOSS_BAD, LOSS_UNCORR, NOBEAT_TIMEOUT, NAK_PERIOD,
  HEALTH_WINDOW or HEALTH_CLEAN acts as 1.

Registers are reset by rst_n only.

Control and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 6 10 10 46

   * - Offset
     - Name
     - Access
     - Reset
     - Range
     - Meaning
   * - 0x000
     - ID
     - RO
     - 0x47460300
     -
     - identification, release 3.0
   * - 0x004
     - LINK_CTRL
     - RW
     - 0
     - [0]
     - link soft reset, a level
   * - 0x008
     - LANE_TX_EN
     - RW
     - 0xFF
     - [7:0]
     - bit l enables TX lane l's framer
   * - 0x00C
     - LANE_DATA_EN
     - RW
     - 0xFF
     - [7:0]
     - bit l lets TX lane l carry new DATA
   * - 0x010
     - LANE_RATE
     - RW
     - 0x00
     - [7:0]
     - bit l is 0 for PAM4 (weight 2), 1 for NRZ (weight 1)
   * - 0x014
     - LANE_RST
     - RW
     - 0x00
     - [7:0]
     - bit l holds lane l's framer, aligner and decoder in reset, a level
   * - 0x018
     - WINDOW
     - RW
     - 1024
     - 2 to 1024
     - replay window W in flits, [10:0]
   * - 0x01C
     - MARKER_IVL
     - RW
     - 1024
     - 1 to 4095
     - codewords per marker, [11:0]
   * - 0x020
     - LOCK_GOOD
     - RW
     - 2
     - 1 to 15
     - markers to lock, [3:0]
   * - 0x024
     - LOSS_BAD
     - RW
     - 3
     - 1 to 15
     - missing markers to lose lock, [3:0]
   * - 0x028
     - LOSS_UNCORR
     - RW
     - 8
     - 1 to 255
     - uncorrectable run to lose lock, [7:0]
   * - 0x02C
     - NOBEAT_TIMEOUT
     - RW
     - 1024
     - 1 to 2^20-1
     - cycles without a valid beat to lose lock, [19:0]
   * - 0x030
     - NAK_PERIOD
     - RW
     - 1024
     - 1 to 2^20-1
     - RX NAK timer period in cycles, [19:0]
   * - 0x034
     - HOLDOFF_PERIOD
     - RW
     - 256
     - 1 to 2^20-1
     - TX replay holdoff period in cycles, [19:0]
   * - 0x038
     - ACK_TIMEOUT
     - RW
     - 4096
     - 1 to 2^20-1
     - cycles without progress of O before O is replayed, [19:0]
   * - 0x03C
     - STATUS_PERIOD
     - RW
     - 4096
     - 1 to 2^20-1
     - cycles between STATUS flits, [19:0]
   * - 0x040
     - INIT_PERIOD
     - RW
     - 64
     - 1 to 2^20-1
     - cycles between INIT flits and between INIT answers, [19:0]
   * - 0x044
     - LINKDOWN_TIMEOUT
     - RW
     - 65536
     - 1 to 2^20-1
     - cycles with no lane locked before an UP side re-initializes, [19:0]
   * - 0x048
     - INIT_GUARD
     - RW
     - 1024
     - 1 to 2^20-1
     - length in cycles of the init guard and of the UP guard, which must
       exceed the complete round trip, [19:0]
   * - 0x04C
     - HEALTH_WINDOW
     - RW
     - 256
     - 1 to 4095
     - codewords per health window, [11:0]
   * - 0x050
     - HEALTH_UNCORR
     - RW
     - 2
     - 0 to 255
     - uncorrectable codewords allowed per health window, [7:0]
   * - 0x054
     - HEALTH_CORR
     - RW
     - 2048
     - 0 to 65535
     - corrected symbols allowed per health window, [15:0]
   * - 0x058
     - HEALTH_CLEAN
     - RW
     - 2
     - 1 to 15
     - clean windows in a row before a lane is healthy again, [3:0]

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 6 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x080
     - LANE_LOCK
     - RO
     - [7:0] bit l set while RX lane l is locked
   * - 0x084
     - LINK_STATUS
     - RO
     - [1:0] link state (0 DOWN, 1 INIT, 2 UP), [5:4] own epoch, [9:8] stored
       peer epoch, [10] peer epoch valid (echo-valid)
   * - 0x088
     - FAR_LANES
     - RO
     - [7:0] far locked, [15:8] far healthy, from the last STATUS that
       passed the STATUS number rule, by our TX lane number, 0 after rst_n
       and every re-initialization
   * - 0x08C
     - LOCAL_LANES
     - RO
     - [7:0] bit l set while RX lane l is healthy (Lane ID and health)
   * - 0x090
     - LANE_ID
     - RO
     - bits [3l+2:3l] hold the lane ID RX lane l receives, valid while the
       lane is locked from its first correctable codeword on, otherwise
       unspecified (Lane ID and health)

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 6 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0C0
     - IRQ_STATUS
     - W1C
     - 0
     - [7:0] causes below, writing 1 clears a bit, except bit 2
   * - 0x0C4
     - IRQ_ENABLE
     - RW
     - 0
     - [7:0] enable per cause
   * - 0x0C8
     - LANE_IRQ_STATUS
     - W1C
     - 0
     - bit l: RX lane l gained lock, bit 8+l: lost lock, bit 16+l: its
       LOCAL_LANES bit rose or fell, writing 1 clears a bit
   * - 0x0CC
     - LANE_IRQ_ENABLE
     - RW
     - 0xFFFFFF
     - [23:0] enable per bit of LANE_IRQ_STATUS

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Cause
     - Set in the cycle after
   * - 0
     - LINK_UP
     - the link enters UP
   * - 1
     - LINK_DOWN
     - the link leaves UP, for any reason
   * - 2
     - LANE
     - read-only, 1 while any bit of LANE_IRQ_STATUS & LANE_IRQ_ENABLE is 1
   * - 3
     - PROTOCOL
     - a resequencer window error (CNT_SEQ_ERR) or a peer ack past N-1
       (CNT_ACK_ERR) is counted
   * - 4
     - ACK_TIMEOUT
     - CNT_ACK_TIMEOUT increments
   * - 5
     - NAK_DROP
     - CNT_NAK_DROP increments
   * - 6
     - CRC_ERR
     - CNT_CRC_ERR increments
   * - 7
     - UNCORR
     - any LANE_CNT_UNCORR increments

A LANE_IRQ_STATUS bit is set in the cycle after the LANE_LOCK or LOCAL_LANES
bit of its lane rises or falls, for any reason, a lane soft reset included. A
loss of lock of a healthy lane sets both its lost-lock and health bits. A cause
sets its bit whether or not it is enabled, so software can poll with irq
masked.

irq is driven from a register and equals the OR of IRQ_STATUS & IRQ_ENABLE as
they read in the same cycle, bit 2 included. It is low while rst_n is
asserted.

IRQ_STATUS, LANE_IRQ_STATUS and the enables are cleared by rst_n only. Link
and lane soft resets leave them in place and raise the causes their effects
produce, such as LINK_DOWN or a lost lock.

To find the lanes behind bit 2, software reads LANE_IRQ_STATUS and writes back
the bits it has handled. Bit 2 then clears by itself.

Counters
~~~~~~~~

Counters are 32 bits, read-only except that a write of any value clears them,
and wrap from 2^32-1 to 0. The wrap itself raises no cause, and an increment
that wraps raises the cause of its counter like any other. They count in every
link state and are not cleared by a link or lane soft reset. Counters of
received flits count good flits unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Offset
     - Name
     - Counts
   * - 0x100
     - CNT_TX_FLITS
     - DATA flits accepted at the TX client port
   * - 0x104
     - CNT_RX_FLITS
     - DATA flits accepted by the RX client, a beat held across a
       re-initialization included
   * - 0x108
     - CNT_REPLAY_FLITS
     - replayed DATA flits placed on lanes
   * - 0x10C
     - CNT_NAK_DROP
     - received NAK flits whose record was dropped at a full NAK queue
   * - 0x110
     - CNT_NAK_TX
     - NAK flits queued for sending
   * - 0x114
     - CNT_NAK_RX
     - NAK flits received and taken
   * - 0x118
     - CNT_ACK_TIMEOUT
     - ack timeouts
   * - 0x11C
     - CNT_CRC_ERR
     - flits of codewords not flagged uncorrectable whose CRC failed, in every
       link state
   * - 0x120
     - CNT_STALE
     - flits other than INIT dropped while UP for an epoch other than the
       stored peer epoch
   * - 0x124
     - CNT_DUP
     - DATA flits dropped as duplicates by the resequencer
   * - 0x128
     - CNT_SEQ_ERR
     - DATA flits dropped as 1024 to 2047 numbers ahead of E
   * - 0x12C
     - CNT_ACK_ERR
     - peer acks past N-1
   * - 0x130
     - CNT_REINIT
     - re-initializations, link soft resets included (rst_n is not one)
   * - 0x134
     - CNT_LOST
     - numbers entered into the lost set
   * - 0x138
     - CNT_NOT_UP_DROP
     - flits other than INIT and STATUS dropped because the link was not UP,
       NULL and codes 5 to 7 included

Lane l has four receive counters at 0x200 + 16l and one transmit counter,
LANE_TX_DATA, at 0x300 + 4l.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Offset
     - Name
     - Counts
   * - +0x0
     - LANE_CNT_CORRECTED
     - symbols corrected in correctable codewords
   * - +0x4
     - LANE_CNT_UNCORR
     - codewords flagged uncorrectable
   * - +0x8
     - LANE_CNT_LOCK_LOSS
     - losses of lock by the receive rules
   * - +0xC
     - LANE_CNT_CODEWORDS
     - codewords decoded, uncorrectable ones included
   * - 0x300 + 4l
     - LANE_TX_DATA
     - DATA flits, first transmissions and replays, placed in TX lane l's
       queue

Link protocol
-------------

The handshake, loss and replay rules in this section were checked with the
two Murphi models described in the Protocol models document, which also lists
the counterexamples that shaped them. The STATUS number rule and the INIT of a
DOWN side came later and are argued here, not modelled.

Link states and epochs
~~~~~~~~~~~~~~~~~~~~~~

Link control is in one of three states, DOWN, INIT and UP. Each side keeps a
2-bit epoch and the peer epoch it has stored, with a valid bit that is also
the echo-valid bit of its INIT flits. rst_n sets the epoch to 0, clears the
stored peer epoch and leaves the side in INIT.

A re-initialization has one of these causes:

* LINK_CTRL bit 0 rising (link soft reset),
* a bad INIT taken while UP, once the UP guard has ended,
* no lane locked for LINKDOWN_TIMEOUT cycles while UP.

Causes in the same cycle make one re-initialization. The side goes DOWN two
cycles after the cycle in which the cause arises (the access cycle of the
LINK_CTRL write, the cycle in which a bad INIT is taken, or the cycle the
link-down timeout expires), and a cause in the cycle between is merged into the
same re-initialization. It increments the epoch mod 4, clears the stored peer
epoch, so that LINK_STATUS reads it as 0 with the valid bit low, and holds the
side DOWN while the link state is flushed. DOWN lasts two cycles, or for a link
soft reset from the cycle after LINK_CTRL bit 0 rises until two cycles after it
falls, and the side then enters INIT. CNT_REINIT counts every
re-initialization, link soft resets included. rst_n is not a re-initialization.

While DOWN, every slot carries an INIT with the new epoch, echo valid 0,
sender-is-UP 0, mark 4095 and ack 4095.

INIT and STATUS flits
~~~~~~~~~~~~~~~~~~~~~

A side in INIT sends an INIT on every running lane on entry and then every
INIT_PERIOD cycles, with sender-is-UP 0. A lane whose INIT has not been
written into its queue yet keeps only that one, which then carries the newer
fields, and a queued INIT never takes the slot right after another queued INIT
on its lane (Transmit). It also forms an INIT in every slot whose lane queue is
empty, in place of a NULL, with the fields as they stand when the slot is
formed. These need no spacing, because the RX merge lets two INIT flits through
in one cycle and keeps the first. An UP side sends INIT only as an answer, with
sender-is-UP 1. The echo fields of every INIT carry the stored peer epoch and
its valid bit.

A side sends STATUS only while UP: on every running lane on entering UP, every
STATUS_PERIOD cycles and whenever its local lock or healthy mask changes. It
sends none while DOWN or in INIT. Because a change of either mask sends a
STATUS at once, the period only refreshes FAR_LANES after every copy of a
STATUS was lost. Its reset value of 4096 cycles keeps STATUS to about 0.35% of
an NRZ lane (1.4% at 1024 cycles, which left all-NRZ lane sets too close to
the goodput target). The period also releases a restarted lane whose far RX
kept lock (Restarted lanes). Each STATUS carries a 16-bit number, 0 for the
first after entering UP and one more for each later STATUS. The copies of one
STATUS on different lanes carry the same number, masks and last counts, all
taken in the cycle the STATUS starts. A change of LANE_LOCK or LOCAL_LANES in
cycle c starts a STATUS in cycle c+1, and every STATUS copy written into a
lane queue from cycle c+3 on carries the new masks and last counts. A copy written in cycle c+1 or c+2 carries the old
ones, even when its number was taken after the change. A copy still waiting
to be written into a lane queue when the next STATUS is due is replaced by
the next one, and copies already in a queue go out as they are, with the mark
they took when written.

A side that is not UP therefore sends no flit from which its peer takes a mark
or an ack, only INIT. Its G and its delivered ack
are the flushed 4095, and after rst_n its epoch is 0, which can be the epoch
its UP peer still holds for it. Its NULL and STATUS flits would then be taken
as current, and mark 4095 would pass every number of the peer's window from
2048 up, so the peer would count them in CNT_LOST and NAK them. With the rule,
the peer moves no mark and takes no ack from a side after its rst_n until the
two have completed a new handshake, and it finds a number lost only through
marks the far side sent while UP. A number the far side never sent is never
counted in CNT_LOST or NAKed. The peer re-initializes on the first INIT it
takes after its UP guard, because that INIT has no valid echo.

A DOWN side sends INIT rather than NULL, for the same reason. A NULL from a
DOWN side carries mark 4095 and the new epoch, and after four quick link soft
resets the new epoch can equal the one its UP peer stored. An INIT from a DOWN
side never moves a mark or carries an ack, and it has no valid echo, so the
peer ignores it during its UP guard and re-initializes on the first one it
takes after the guard. Any number of re-initializations in a row therefore
leave no flit that the peer takes as current, whatever the epoch comes round
to.

A good STATUS whose epoch equals the stored peer epoch, with the valid bit
set, updates FAR_LANES only when its number is 0 to 32767 ahead of the last
STATUS number kept, mod 65536, or when no number is kept (the STATUS number
rule). It then keeps its number. An older copy that arrives late on a slower
lane leaves FAR_LANES alone, so FAR_LANES never goes back to an older STATUS.
Its mark and ack are taken as for any STATUS, because marks are in order on
each lane.

The kept number is forgotten at a flush, when the stored peer epoch is set to
a new value (the valid bit rises or the epoch changes), and once no RX lane
has been locked for INIT_GUARD + 1 cycles. The sender's numbers restart only
in a new session, which starts with INIT flits of a new epoch, and a STATUS of
the older session then fails the epoch check. A long loss of every lane would
otherwise leave the kept number more than 32767 behind. A STATUS checked in
the cycle the INIT that changes the stored peer epoch is taken, or in the
next cycle, is judged against the old epoch and the number kept before.

Both ends reset by rst_n, or both re-initialized, hold no UP state that could
take a flushed mark. A link soft reset of one end moves its epoch, and its
peer re-initializes on the first INIT it takes after its UP guard.

Guards
~~~~~~

After every re-initialization, rst_n included, a side ignores every INIT it
receives during its first INIT_GUARD + 1 cycles in INIT (the init guard), and
it keeps sending INIT meanwhile. An ignored INIT is not stored. The guard must
exceed the complete round trip, which is both lane latencies, the largest lane
skew and the delay of the peer's answer, so that no echo from before the
re-initialization can reach the side after it.

The UP guard covers the first INIT_GUARD + 1 cycles in UP. It must outlast
the lane latency plus the largest skew, which the init guard's bound already
covers.

Handshake
~~~~~~~~~

In INIT, a side stores the epoch of every INIT it takes as the peer epoch and
sets the valid bit. An INIT whose echo is valid and equal to the side's own
epoch takes it UP.

An UP side judges every INIT it takes. An INIT is bad when any of these holds:

* its epoch differs from the stored peer epoch,
* it has no valid echo,
* its echo differs from our epoch and its sender is UP.

During the UP guard a bad INIT is ignored, because it can be a late copy from
a slow lane. After the UP guard a bad INIT re-initializes the side, and that
INIT is not stored. An INIT that is not bad is answered with one INIT when its
sender is in INIT, whatever it echoes, and ignored when its sender is UP, so an
UP sender is never answered. Answers are limited to one per INIT_PERIOD, and an
answer that is due waits for the limit rather than being lost.

Received flits by link state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every good flit is handled by the state of the link when it is classified. A
dropped flit has no effect on the resequencer, the marks, the acks or the NAK
state. INIT never moves a mark and carries no ack.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 40

   * - Link state
     - INIT
     - STATUS
     - DATA, NULL, NAK, codes 5 to 7
   * - DOWN
     - dropped
     - dropped
     - dropped, counted in CNT_NOT_UP_DROP
   * - INIT
     - to the handshake, after the init guard
     - updates FAR_LANES by the STATUS number rule when its epoch equals the
       stored peer epoch and the valid bit is set, otherwise dropped without a
       count
     - dropped, counted in CNT_NOT_UP_DROP
   * - UP, flit epoch equal to the stored peer epoch
     - to the handshake
     - updates FAR_LANES by the STATUS number rule, and moves the lane mark
       and carries an ack whatever its number
     - DATA goes to the resequencer and NAK to the replay buffer. NULL and
       NAK move the lane mark and carry an ack. DATA carries an ack, and a
       first transmission of DATA moves the lane mark, only when its number is
       0 to 1023 ahead of E (Lane marks and the loss rule). Codes 5 to 7 are
       dropped without a count.
   * - UP, other epoch
     - to the handshake
     - stale, dropped, counted in CNT_STALE
     - stale, dropped, counted in CNT_STALE

Sequence numbers, window and acks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are 12 bits and wrap. The TX keeps N, the next number to
assign, and O, the oldest unacknowledged number, and keeps N - O <= W. Both are
0 after rst_n and after every flush. Every flit's ack field carries the
sender's delivered ack.

The TX judges each peer ack A by d = (A - (O-1)) mod 4096.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - d
     - A is
     - Effect
   * - 1 to N - O
     - in [O, N-1]
     - O becomes A+1 and the flits up to A are retired
   * - 0, or 2049 to 4095
     - O-1 or up to 2047 behind it, an older ack
     - ignored
   * - N - O + 1 to 2048
     - past N-1
     - ignored, and when carried by DATA or NAK a protocol error, counted in
       CNT_ACK_ERR, IRQ bit 3

Acks arrive on different lanes and overtake each other, which is why an ack up
to half the sequence space behind O-1 counts as older and not as an error.
Only DATA and NAK can carry an error, because a side sends them only while UP.
NULL and STATUS acks are judged by the same table without the error count.

Resequencer window
~~~~~~~~~~~~~~~~~~

The RX keeps E, the oldest number not yet read out for the client. It judges a
DATA flit with number S by d = (S - E) mod 4096.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Effect
   * - d < 1024, S not entered
     - entered
   * - S entered, or d >= 2048 (S in [E-2048, E))
     - duplicate, dropped, counted in CNT_DUP
   * - 1024 <= d < 2048
     - window error, dropped, counted in CNT_SEQ_ERR, IRQ bit 3

The duplicate range is half the sequence space because a replay can still be
in flight after E has moved more than a window past it. E advances as entered
flits are read out for the client, up to two per cycle. Up to 6 flits wait
between E and the client, so the delivered ack can trail E by up to 6.

Lane marks and the loss rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TX keeps G, the highest first transmission written into any lane queue,
which is 4095 after a flush. A NULL takes G as its mark when its slot is
formed, which happens only with its lane queue empty. A control flit takes G
when it is written into its lane queue, so data queued behind it is never
covered by its mark. Every running lane forms a slot every 6 to 10 beats, so
no mark falls far behind G.

The RX keeps a mark P per receive lane. P moves to the number of a good first
transmission (replay 0) or to the mark of a good NULL, NAK or STATUS, as the
table above allows. A DATA flit moves P and carries its ack only when its
number is 0 to 1023 ahead of E in the cycle the flit is classified, whether or
not the resequencer enters it. A window error and a DATA flit behind E move no
mark and carry no ack, because a mark taken from them could pass numbers of the
window. E moves by at most two before the resequencer judges a flit, so a mark
taken within the range is at most two behind E and passes none. A correct peer
loses nothing by this, because acks are cumulative and a late first
transmission behind E is past no number of the window either way. P moves in
the same cycle as the DATA flits ahead of the marking flit on the same lane are
entered. A lane is active while it is locked and has moved its mark since it
locked and since the last flush. P is at or past a number S when (P - S) mod
4096 < 2048.

A number S in [E, E+1024) that is not entered is lost when at least one lane
is active and the P of every active lane is at or past S. A number entered in
the cycle the marks pass it is not lost. Lost numbers are kept in a set of 1024
bits indexed by S[9:0], each counted once in CNT_LOST, and a number leaves the
set when E passes it.

NAK flits
~~~~~~~~~

The RX reports lost numbers in NAK flits over two regions of 512 numbers.
Region 0 starts at E rounded down to a multiple of 32 and region 1 follows it.
The bits of region 0 below E are 0, and a lost number past the end of region 1
waits until E moves. A receiver takes any base that is a multiple of 32.

A number is due for a NAK when it is in the lost set, not entered, and NAKed in
neither the current nor the last NAK period. The periods rotate every
NAK_PERIOD cycles, so a number still missing after its NAK is NAKed again one
to two periods later. Both timer bits of a number clear when E passes it.

The first NAK period after rst_n starts in the first cycle out of reset, which
is the first cycle in which an APB transfer can have its setup phase
(Resets). After a re-initialization it starts in the side's first cycle in
INIT. For a link soft reset that is the third cycle after the access cycle of
the write that clears LINK_CTRL bit 0. A period ends with the first cycle in
which it has lasted NAK_PERIOD cycles, that cycle included, with NAK_PERIOD
as it reads in that cycle, and the next period starts in the cycle after. A
write that sets NAK_PERIOD at or below the length the running period has
reached therefore ends that period in the cycle after the write's access
cycle.

Replay
~~~~~~

Lost flits are recovered by selective replay. The TX resends exactly the
numbers that a NAK names and that are still outstanding, plus O alone when
the ack timeout fires. A replay is the stored flit with the replay flag set,
so its sequence number, payload and epoch are those of its first
transmission. Replays are placed ahead of new DATA, on the lanes given under
Transmit, so a number is never held back for the lane it was lost on. Every
replay is placed twice and the far RX drops the later copy as a duplicate.
Both copies are offered in the same cycle. They go to two different lanes
when two lanes that may carry replays can take a flit of the replay's bank in
that cycle, and otherwise the second copy goes to the next lane that can take
it, which may be the lane of the first. One uncorrectable codeword in 200
per lane then costs a second NAK round for about one loss in 4,000 rather
than one in 40, and a second round stalls the window for more than a loop.

Every good NAK taken while UP becomes a NAK record (base and bitmap) at the
tail of a queue of 4 records. A NAK that arrives with the queue full is
dropped and counted in CNT_NAK_DROP. Nothing is lost by the drop, because the
far RX NAKs every number that is still missing again one to two NAK periods
later, and the ack timeout covers O. The queue holds the NAKs that can arrive
while one record is scanned, which is a few tens of cycles while replays can
use most lanes. Each number of a record waits for room in the replay output,
so when replays are confined to one or two healthy lanes a number can wait
about 20 cycles and a record of four or five numbers close to a hundred, and
NAKs can then be dropped.

The head record's bitmap is masked once, when it is loaded, with the numbers
in [O, N) and with the holdoff vectors. The remaining numbers are then taken
one per cycle, lowest map position first, so the numbers of one record leave
in map order, which is sequence order from the base. Each number is checked
again just before its replay buffer read, against O and N and the holdoff
bits as they stand in that cycle. A number that fails the check is skipped
without a read. A number therefore is replayed only while it is outstanding
and not held off, whatever acks and other records did after its record was
loaded.

Holdoff uses two 1024-bit vectors (replayed this period, replayed last
period) that rotate every HOLDOFF_PERIOD cycles. Every replay buffer read sets
the bit of its number, and an ack clears the bits of the numbers it retires,
so S+1024 never inherits the holdoff of S. A number replayed in this or the
last holdoff period is skipped by later records, so two NAKs that name a
replay still in flight cost one replay. Twice HOLDOFF_PERIOD, plus the delay
from a NAK's arrival to its replay read and the largest lane skew, must stay
below NAK_PERIOD, so that the far RX's repeated NAK for a replay that was
itself lost always finds the holdoff expired. The reset values, 256 and 1024,
meet this with room for a delay and skew of 500 cycles.

An ack clears the holdoff bits of the numbers it retires in the cycle after
it is taken, and that clear wins over a read setting the same bit in the same
cycle. A read sets a bit only for a number that is still in [O, N) in that
cycle, so no retired number keeps a holdoff bit.

The ack timeout fires when O has not changed for ACK_TIMEOUT cycles while N
differs from O. It replays O alone, ignoring holdoff, and its timer restarts
when O changes and when it fires. A timeout read that waits for its replay
buffer bank or for room in the replay output is dropped if an ack moves O
first. ACK_TIMEOUT should exceed the complete round trip plus two NAK periods,
so that it acts only when every NAK for O has been lost.

Note that long RX backpressure at the far side holds O, so the ack timeout
then replays O about every ACK_TIMEOUT cycles and the far RX drops those
replays as duplicates.

Each direction's NAK_PERIOD must exceed the complete round trip, so that a
replay answering a NAK normally arrives before the number is due again.

Delivery guarantee
~~~~~~~~~~~~~~~~~~

A flit is delivered at most once, in order, with its payload intact. A flit
accepted at one side's TX client is delivered by the far side unless the
accepting side re-initializes before it is delivered. A re-initialization of
the far side always leads to one of the accepting side, through a new peer
epoch, a missing echo or the link-down timeout. A flit that may be lost can
still be delivered, in order, until the delivering side re-initializes. It is
never delivered after that, except in an RX beat that was already offered.

Re-initialization
~~~~~~~~~~~~~~~~~

A re-initialization flushes:

* N, O and E, the replay buffer pointers, the NAK record queue, the record
  being scanned, the holdoff vectors,
* the ack timer and the highest peer ack taken,
* the new-flit buffer, the lane queues and the dispatch and replay pipelines,
  with RAM reads in flight cancelled,
* G, every P, the NAK request state, the lost set and the NAK timers,
* the resequencer occupancy,
* the far lane status (FAR_LANES), the far last counts and the last STATUS
  number taken,
* the stored peer epoch with its valid bit, a pending INIT answer and both
  guard timers.

It does not touch the registers, the counters, lane lock, the lane health
counts or the FEC state, and it leaves an offered RX beat in place. Slots
already formed before the flush are sent as formed.

Resets
------

There are three resets, and each is tested alone.

* rst_n resets everything, registers included, and sets the epoch to 0.
* The link soft reset (LINK_CTRL bit 0) re-initializes the link when it is
  set and holds the link DOWN and flushed while it stays set. Clearing it
  starts INIT. The peer sees a new epoch.
* A lane soft reset (LANE_RST bit l) holds lane l's framer, aligner and
  decoder in reset while it is set. Clearing it starts the lane as
  described under Transmit, and its aligner hunts from offset 0.

No port accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 20 27 27 26

   * - Port
     - rst_n asserted
     - Link soft reset
     - Lane soft reset of lane l
   * - s_axis_tready
     - low
     - low
     - unaffected
   * - m_axis_tvalid
     - low
     - low, except an offered beat, which stays until accepted
     - unaffected
   * - pma_tx_data
     - zero on every lane
     - lanes keep running and send INIT in every empty slot
     - zero on lane l
   * - pma_rx_data, pma_rx_valid
     - ignored
     - received flits dropped as in DOWN, lanes keep lock
     - ignored on lane l, lane l unlocked
   * - pma_tx_strobe
     - ignored
     - taken as usual
     - ignored on lane l
   * - APB
     - pready low, prdata and pslverr 0
     - normal
     - normal
   * - irq
     - low
     - normal
     - normal

After rst_n is released, the logic leaves reset at the second rising edge of
clk, and a transfer can start in the next cycle. Every lane starts as
described under Transmit, and the link is in INIT with epoch 0. After each
reset, s_axis_tready rises once the link is UP with room in the window and in
the new-flit buffer, and a beat offered then is taken in the first cycle tready
is high.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests
     - Outcome
   * - APB write to a counter in a cycle where it increments
     - the counter holds that cycle's increment, the clear applying first
   * - APB read of a counter or status bit that changes between the setup and
       access cycles
     - the value held in the setup cycle
   * - W1C write to IRQ_STATUS or LANE_IRQ_STATUS in a cycle where the same
       cause sets the bit
     - the bit stays set
   * - LINK_CTRL set in a cycle where a handshake re-initialization starts
     - one re-initialization, the epoch increments once
   * - Two re-initialization causes in one cycle
     - one re-initialization
   * - INIT or STATUS received during a flush
     - dropped without a count
   * - LANE_TX_EN or LANE_RST change in the middle of a codeword
     - takes effect at once, the codeword is cut, and the lane takes no DATA
       or NAK until a STATUS names a codeword of its restarted stream
       (Restarted lanes)
   * - LANE_DATA_EN or LANE_RATE change
     - applies to flits placed from the next cycle, flits already queued still
       go out
   * - WINDOW write with flits outstanding
     - applies from the next beat, outstanding flits are not affected
   * - MARKER_IVL write while a lane runs
     - taken at the lane's next marker, the far RX relocks once both ends
       agree
   * - Timer register write while its timer runs
     - the new value applies no later than the next period
   * - Ack and NAK for the same number in one cycle
     - the ack is applied first, so the NAK replays nothing the ack retires
   * - Two peer acks in one cycle
     - the newer one by the ack rule is taken, which is the same as applying
       them one after the other, and CNT_ACK_ERR counts at most one per cycle
   * - Two good STATUS flits in one cycle
     - each is judged by the STATUS number rule against the last STATUS
       taken before that cycle, and FAR_LANES takes the newer of those that
       pass, the second in merge order (higher slot, then higher lane) when
       their numbers are equal. Which STATUS flits that reach the ports a
       few cycles apart are judged in one cycle is not specified. The two
       outcomes differ only when the numbers are 32768 or more apart, which
       a correct sender never sends
   * - Lane loses lock in the cycle its health window ends
     - the window restarts without counting as clean, the lost-lock bit is
       set, and the health-changed bit is set when the lane was healthy
   * - Lane soft reset in the cycle its health window ends or its health bit
       would change
     - the reset wins: the window and the run restart and the health bit
       clears
   * - Codeword that makes a window bad in the cycle the window ends
     - the window counts as bad and the run of clean windows restarts
   * - Counter increment in the cycle it wraps from 2^32-1
     - reads 0 next, and raises its counter's cause like any increment
   * - Two good INIT flits in one cycle
     - the handshake takes the first in merge order (lower slot, then lower
       lane), and the other is dropped without a count
   * - Ack timeout and a NAK record's number due for a read in the same cycle
     - O is read first, and the record's number waits a cycle
   * - NAK arriving with the NAK queue full
     - dropped and counted in CNT_NAK_DROP, the far RX NAKs its numbers again
   * - Two NAK records naming the same number
     - one replay, the later record finds the holdoff bit set
   * - NAK naming a number whose replay is already queued or on the lanes
     - skipped by holdoff while the replay is in this or the last holdoff
       period
   * - Ack covering a number after its record was loaded and before its read
     - the number is skipped, no read is made
   * - Ack retiring a number in the cycle its replay read sets its holdoff bit
     - the bit ends clear
   * - The two copies of one NAK arriving a few cycles apart
     - the second finds the holdoff bits set and replays nothing more
   * - Ack covering a number whose replay is already queued on a lane
     - the replay is sent, and the far RX drops it as a duplicate
   * - Replay read and new flit write in the same replay buffer bank
     - the write goes first and the read waits a cycle
   * - Two resequencer writes in one cycle
     - always in different banks, since numbers in one bank leave the merge in
       different cycles, so a first transmission and its replay are entered
       once and the second is a duplicate
   * - Resequencer write and release read in the same bank
     - the release read waits while either write port addresses its bank
   * - Number entered in the cycle the marks pass it
     - not lost
   * - NAK request pending when a flush starts
     - discarded
   * - Client beat transferred in the cycle before a flush
     - numbered and then flushed, lost like any flit in flight
   * - RX client accepts a beat in the cycle a flush starts
     - delivered, and the new session's delivered ack stays 4095
   * - INIT and STATUS due on one lane in one cycle
     - both are sent, INIT first
