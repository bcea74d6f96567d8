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

s_axis_tready is high only when the logic is out of reset (rst_n released and
no link soft reset), the link is UP and not flushing, and N - O + 2 <= W (mod
4096 arithmetic on N - O, W from the WINDOW register). It can also be low for
internal backpressure. It does not depend on tvalid or tuser, so a one-flit
beat waits for room for two.

RX client
~~~~~~~~~

m_axis_tuser is 01 for one flit in slot 0 and 11 for two flits, where slot 0
holds the lower number. Slot 1 is not specified when tuser is 01. Once
m_axis_tvalid is high, tvalid, tdata and tuser stay unchanged until the cycle
m_axis_tready is high. This also holds through a re-initialization of the
link. The only exception is rst_n, which drops tvalid at once.

Flits leave in sequence order, each at most once. Whether two entered numbers
leave in one beat or in two is not specified. The delivered ack is the number
of the last flit of the last beat the client accepted. It is 4095 after rst_n
and after every re-initialization, and a beat held across a re-initialization
does not move the new session's delivered ack.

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
     - lane mark G when queued on its lane
     - 0
     - handshake fields

Codes 5 to 7 are not sent, and a received flit with one of them is dropped
without effect. On every flit the ack field is the sender's delivered ack when
the slot is formed. The epoch of a DATA flit is the sender's epoch when its
sequence number was assigned, and a replay keeps it. Every other type carries
the sender's epoch when the slot is formed. NAK, STATUS and INIT are the
control flits. They use no sequence number and are never held by the window.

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
     - locked mask, bit j set when the sender's RX has a locked lane that
       receives lane ID j
   * - STATUS
     - [15:8]
     - healthy mask, indexed the same way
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
     - +1 per codeword, wraps at 4096, 0 for the first codeword after the lane
       starts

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
---------

Bit 0 of a PMA beat is the first in time. On TX, pma_tx_data of lane l holds
the beat the PHY takes in a cycle where pma_tx_strobe[l] is high, and the next
beat appears in the following cycle. The strobe may follow any pattern,
including every cycle, and the lane never stalls. A PAM4 lane (53.125 Gb/s)
strobes on 92.2% of cycles and an NRZ lane (26.5625 Gb/s) on 46.1%.

On RX, pma_rx_data of lane l holds a beat in every cycle where
pma_rx_valid[l] is high, with invalid cycles anywhere. The receiver finds the
bit alignment itself. If bit 0 of every TX beat arrives as bit o of an RX beat,
the lane locks at offset o (0 to 159). The aligned beat is bits [o+159:o] of
{newest valid beat, previous valid beat}, so a marker or codeword beat may
straddle two PMA beats with invalid cycles between them.

Lanes
-----

Transmit
~~~~~~~~

A TX lane runs while its LANE_TX_EN bit is 1 and its LANE_RST bit is 0. A lane
that is not running outputs all-zero beats and carries no flits. A lane that
starts running begins with a marker and codeword count 0. A lane that stops
does so at once, cutting the codeword in progress, and the far RX then loses
lock because the zero stream decodes as a clean codeword whose count does not
follow. Flits waiting for a lane that stops running are discarded, and any
DATA among them is recovered by replay.

Each slot of a running lane is filled in this order of priority: a control
flit, a replay, a new DATA flit, and otherwise a NULL. Flits are placed on
lanes as follows.

* New DATA goes to running lanes whose LANE_DATA_EN bit is 1 and that the far
  RX reports locked, by weighted deficit round robin with weight 2 for PAM4
  and 1 for NRZ (LANE_RATE).
* Replays and NAK flits go to running lanes that the far RX reports locked and
  healthy, or to any running far-locked lane when none is healthy.
* INIT and STATUS go on every running lane.

New DATA flits are placed in sequence order, and a NULL is formed only when its
lane has nothing queued.

Receive
~~~~~~~

A receive lane hunts for the marker at one bit offset for one marker period
(34N+1 valid beats) and then slips one bit, so a hunt over all 160 offsets can
take 160 periods. After a match it expects the next marker exactly one period
later. It locks after LOCK_GOOD consecutive markers at the expected place,
counting the first match. A locked lane passes codewords to its decoder and
drops markers. It loses lock on any of these:

* LOSS_BAD consecutive markers missing at the expected place,
* LOSS_UNCORR consecutive uncorrectable codewords,
* no valid beat for NOBEAT_TIMEOUT cycles,
* a correctable codeword whose count is not the previous correctable one's
  plus 1 mod 4096 (the first after lock is taken as it is).

A lane that loses lock returns to hunt and counts one lock loss. A lane soft
reset or rst_n also unlocks the lane but is not counted as a lock loss.

Every codeword of a locked lane is decoded. A codeword with up to 15 symbol
errors is corrected. One the decoder cannot correct is flagged uncorrectable,
and its five flits are dropped. Like galois, the decoder is bounded-distance,
so a word with more than 15 errors can be miscorrected, and the CRC then
catches the flits. A good flit is one from a locked lane, in a codeword not
flagged uncorrectable, whose CRC matches. Flits that fail the CRC are dropped
and counted.

A lane is healthy while it is locked and neither the current window of
HEALTH_WINDOW codewords nor the previous one has more than HEALTH_UNCORR
uncorrectable codewords.

APB
---

The APB port is APB3 with 32-bit word accesses on a 12-bit byte address, and
paddr[1:0] is ignored. A transfer has a setup cycle (psel high, penable low)
and an access cycle (psel and penable high). pready is high in every access
cycle, so transfers have no wait states. A read returns the value the register
held in the setup cycle. A write takes effect at the clock edge that ends the
access cycle. prdata and pslverr are valid in the access cycle.

The register file is in reset while rst_n is asserted and until the second
rising edge of clk after its release, and pready stays low meanwhile, so no
transfer completes. A transfer whose setup cycle is the first cycle after that
completes in its access cycle without a wait state. A transfer must not start
earlier. A link soft reset or a lane soft reset does not affect APB.

pslverr is raised for an access to an unmapped offset, where a read returns 0,
and for a write to a read-only register, which has no effect. Writes to
counters are not errors. Unused bits read 0 and ignore writes. With NUM_LANES
below 8, the bits and counters of the missing lanes read 0.

Register map
------------

Values outside a register's range are not supported, except three cases that
read back as written and act as the nearest legal value: WINDOW below 2 acts
as 2, WINDOW above 1024 acts as 1024, and MARKER_IVL 0 acts as 1. Registers
are reset by rst_n only.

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
     - 0x47460100
     -
     - identification, release 1.0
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
     - 512
     - 1 to 2^20-1
     - TX replay holdoff period in cycles, [19:0]
   * - 0x038
     - ACK_TIMEOUT
     - RW
     - 4096
     - 1 to 2^20-1
     - cycles without progress of O before go-back, [19:0]
   * - 0x03C
     - STATUS_PERIOD
     - RW
     - 1024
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
     - cycles after going UP before an INIT without a valid echo
       re-initializes, [19:0]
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
     - [7:0] far locked, [15:8] far healthy, from the last good STATUS, by
       our TX lane number, 0 after rst_n and every re-initialization
   * - 0x08C
     - LOCAL_LANES
     - RO
     - [7:0] bit l set while RX lane l is healthy
   * - 0x090
     - LANE_ID
     - RO
     - bits [3l+2:3l] hold the lane ID RX lane l receives, valid while the
       lane is locked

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
     - [3:0] event bits, writing 1 clears a bit
   * - 0x0C4
     - IRQ_ENABLE
     - RW
     - 0
     - [3:0] enable per event bit

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Bit
     - Event
   * - 0
     - the link went UP
   * - 1
     - the link left UP
   * - 2
     - any bit of LANE_LOCK changed, for any reason
   * - 3
     - protocol error, a resequencer window error (CNT_SEQ_ERR) or a peer ack
       past N-1 (CNT_ACK_ERR)

irq is driven from a register and equals the OR of IRQ_STATUS & IRQ_ENABLE as
they read in the same cycle. It is low while rst_n is asserted.

Counters
~~~~~~~~

Counters are 32 bits, read-only except that a write of any value clears them,
and wrap. They count in every link state and are not cleared by a link or lane
soft reset. Counters of received flits count good flits unless the row says
otherwise.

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
     - DATA flits accepted by the RX client
   * - 0x108
     - CNT_REPLAY_FLITS
     - replayed DATA flits placed on lanes
   * - 0x10C
     - CNT_GOBACK
     - go-back replays started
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
     - flits of codewords not flagged uncorrectable whose CRC failed
   * - 0x120
     - CNT_STALE
     - flits other than INIT dropped while UP for an epoch other than the
       stored peer epoch
   * - 0x124
     - CNT_DUP
     - DATA flits dropped as duplicates by the resequencer
   * - 0x128
     - CNT_SEQ_ERR
     - DATA flits dropped as outside both resequencer windows
   * - 0x12C
     - CNT_ACK_ERR
     - peer acks past N-1
   * - 0x130
     - CNT_REINIT
     - re-initializations (rst_n is not one)
   * - 0x134
     - CNT_LOST
     - numbers entered into the lost set
   * - 0x138
     - CNT_NOT_UP_DROP
     - flits other than INIT and STATUS dropped because the link was not UP,
       NULL included

Lane l has four counters at 0x200 + 16l.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Offset
     - Name
     - Counts
   * - +0x0
     - LANE_CNT_CORRECTED
     - symbols corrected
   * - +0x4
     - LANE_CNT_UNCORR
     - codewords flagged uncorrectable
   * - +0x8
     - LANE_CNT_LOCK_LOSS
     - losses of lock by the receive rules
   * - +0xC
     - LANE_CNT_CODEWORDS
     - codewords decoded, uncorrectable ones included

Link protocol
-------------

The rules in this section are checked against a Murphi model of the messages
(Protocol model). Where the model's results change a rule, the Protocol model
document records the change and this section is brought in line. The points
still open are listed at the end of the section.

Link states and the INIT handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link control is in one of three states, DOWN, INIT and UP. Each side keeps
a 2-bit epoch, the peer's epoch as last received and an echo-valid bit. rst_n
sets the epoch to 0, clears echo-valid and leaves the side in INIT. Every other
re-initialization increments the epoch mod 4, clears echo-valid and flushes the
link state, and the side passes through DOWN to INIT. The side is DOWN while
the flush lasts and for as long as the link soft reset is held. While DOWN it
sends only NULL flits.

* A side in INIT sends an INIT on every running lane once on entry and then
  every INIT_PERIOD cycles, with sender-is-UP 0.
* Every INIT received in INIT stores its epoch as the peer epoch and sets
  echo-valid. An INIT whose echo is valid and equal to the own epoch moves the
  side to UP.
* An UP side re-initializes when no lane has been locked for
  LINKDOWN_TIMEOUT cycles.

An UP side handles a received INIT by the first of these rules that applies:

1. an INIT carrying a peer epoch other than the stored one re-initializes the
   side,
2. an INIT without a valid echo of the own epoch that arrives INIT_GUARD
   cycles or more after going UP re-initializes the side,
3. an INIT whose sender is in INIT is answered with one INIT (sender-is-UP 1),
4. any other INIT is ignored, so an UP sender is never answered.

Answers are limited to one per INIT_PERIOD, and an answer that is due waits
for the limit rather than being lost. The INIT that causes a
re-initialization is not taken as received afterwards, so it sets neither the
peer epoch nor echo-valid.

Until the link is UP, a side drops every received flit except INIT and STATUS,
with no effect on the resequencer, the marks, acks or NAK state, and counts it
in CNT_NOT_UP_DROP. A good STATUS updates FAR_LANES in INIT without an epoch
check. While UP, a flit other than INIT whose epoch differs from the stored
peer epoch is stale, dropped and counted in CNT_STALE. INIT flits never move a
mark or an ack.

Sequence numbers, window and acks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are 12 bits and wrap. The TX keeps N, the next number to
assign, and O, the oldest unacknowledged number, and keeps N - O <= W. Both are
0 after a flush. Every flit's ack field carries the sender's delivered ack.

A peer ack A from a good flit other than INIT, received while UP with the
current peer epoch, is taken when A lies in [O, N-1] mod 4096. Then O becomes
A+1 and the flits up to A are retired. If (A - (N-1)) mod 4096 is in
[1, 2047], the ack is past N-1, and it is counted in CNT_ACK_ERR, raises IRQ
bit 3 and is otherwise ignored. Any other ack is old and ignored.

The RX keeps E, the oldest number not yet delivered. A DATA flit with number S
is entered when (S - E) mod 4096 < 1024 and S is not yet entered. It is a
duplicate (CNT_DUP) when it is already entered or (E - S) mod 4096 is in
[1, 1024], and otherwise a window error (CNT_SEQ_ERR, IRQ bit 3). Duplicates
and window errors are dropped. Entered flits are released to the RX client in
order from E.

Lane marks and the loss rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TX keeps G, the highest first transmission placed on any lane, which is
4095 after a flush. A NULL takes G as its mark when its slot is formed, which
happens only with its lane queue empty. A control flit takes G when it is
queued on its lane, so data queued behind it is never covered by its mark.

The RX keeps a mark P per receive lane. P moves to the number of a good first
transmission (replay 0, duplicates included) or to the mark of a good NULL or
control flit other than INIT. It moves in the same cycle as the DATA flits
ahead of that flit on the same lane are entered. A lane is active while it is
locked and has moved its mark since it locked. P is at or past a number S when
(P - S) mod 4096 < 2048.

A number S in [E, E+1024) that is not entered is lost when at least one lane
is active and the P of every active lane is at or past S. A number entered in
the cycle the marks pass it is not lost. Lost numbers are kept in a set of 1024
bits indexed by S[9:0], each counted once in CNT_LOST, and a number leaves the
set when E passes it.

NAK flits
~~~~~~~~~

The RX asks for NAK flits that report lost numbers. The first release covers
aligned regions of 512 numbers, so its bases are multiples of 512, and a
receiver takes any base that is a multiple of 32. A bitmap bit is set only for
a number in the lost set. A number is NAKed once when it is lost, and again
when it is still missing one to two NAK periods after its last NAK. The RX
keeps two 1024-bit vectors (NAKed this period, NAKed last period) that rotate
every NAK_PERIOD cycles, and a number is due when neither holds it. Both bits
of a number are cleared when E passes it.

Replay (first release)
~~~~~~~~~~~~~~~~~~~~~~

The first release replays by go-back. The TX resends O to N-1 in order with
the replay flag set and the stored payload, sequence number and epoch. A flit
that an ack retires before it is read for replay is skipped.

* A good NAK starts a go-back when its bitmap, masked to [O, N), holds a
  number that is not in holdoff.
* The ack timeout starts a go-back, regardless of holdoff, when O has not
  changed for ACK_TIMEOUT cycles while N differs from O. The timer restarts
  when O changes and when a go-back starts.
* A go-back that starts while another is running restarts from O.

Note that long RX backpressure at the far side holds O, so the ack timeout
then repeats the go-back every ACK_TIMEOUT cycles and the far RX drops the
replays as duplicates.

Holdoff uses two 1024-bit vectors (replayed this period, replayed last period)
that rotate every HOLDOFF_PERIOD cycles. A replayed number is set in the
current vector, and an ack clears the bits of the numbers it retires, so
S+1024 never inherits the holdoff of S.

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

* N, O and E, the replay buffer pointers and the holdoff vectors,
* the ack timer and the highest peer ack taken,
* the lane queues and the dispatch and replay pipelines, with reads in flight
  cancelled,
* G, every P and the NAK request state,
* the resequencer occupancy, the lost set and the NAK timers,
* the far lane status (FAR_LANES),
* echo-valid.

It does not touch the registers, the counters, lane lock or the FEC state, and
it leaves an offered RX beat in place. Slots already formed before the flush
are sent as formed.

Open points
~~~~~~~~~~~

The protocol model currently explores these variants, and the rules above may
change with its results:

* whether the guard time after going UP also covers an INIT with a new peer
  epoch,
* whether an INIT from an UP sender that echoes a wrong epoch re-initializes,
  while one from a sender in INIT with a wrong echo is answered,
* whether a side in INIT forms INIT flits in place of NULL flits,
* whether a side ignores every received flit for a guard time after a
  re-initialization.

Resets
------

There are three resets, and each is tested alone.

* rst_n resets everything, registers included, and sets the epoch to 0.
* The link soft reset (LINK_CTRL bit 0) re-initializes the link when it is
  set, increments the epoch at that point and holds the link DOWN and flushed
  while it stays set. Clearing it starts INIT. The peer sees a new epoch.
* A lane soft reset (LANE_RST bit l) holds lane l's framer, aligner and
  decoder in reset while it is set. Clearing it starts the lane with a marker
  and codeword count 0, and its aligner hunts from offset 0.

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
     - lanes keep running and send NULL flits
     - zero on lane l
   * - pma_rx_data, pma_rx_valid
     - ignored
     - received flits dropped as not UP, lanes keep lock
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
clk, and a transfer can start in the next cycle. Every lane starts with a
marker, and the link is in INIT with epoch 0. After each reset, s_axis_tready
rises once the link is UP with room in the window, and a beat offered then is
taken in the first cycle tready is high.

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
   * - W1C write to IRQ_STATUS in a cycle where the same event sets the bit
     - the bit stays set
   * - LINK_CTRL set in a cycle where a handshake re-initialization starts
     - one re-initialization, the epoch increments once
   * - Two re-initialization causes in one cycle
     - one re-initialization
   * - INIT or any other flit received during a flush
     - dropped as not UP
   * - LANE_TX_EN or LANE_RST change in the middle of a codeword
     - takes effect at once, the codeword is cut and the far RX loses lock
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
     - applied in port order, the same as taking the newer valid one, and
       CNT_ACK_ERR counts at most one per cycle
   * - Ack timeout and a NAK start in the same cycle
     - one go-back
   * - NAK received while a go-back runs
     - the go-back restarts from O when the NAK starts one
   * - Ack covering a number whose replay read has not been issued
     - the replay of that number is dropped
   * - Ack covering a number whose replay is already queued on a lane
     - the replay is sent, and the far RX drops it as a duplicate
   * - Replay read and new flit write in the same replay buffer bank
     - the write goes first and the read waits a cycle
   * - Two resequencer writes in one cycle
     - always in different banks, since numbers in one bank leave the merge in
       different cycles, so a first transmission and its replay are entered
       once and the second is a duplicate
   * - Resequencer write and release read in the same bank
     - the write goes first and the release waits
   * - Number entered in the cycle the marks pass it
     - not lost
   * - NAK request pending when a flush starts
     - discarded
   * - Client beat transferred in the cycle before a flush
     - numbered and then flushed, lost like any flit in flight
   * - RX client accepts a beat in the cycle a flush starts
     - delivered, and the new session's delivered ack stays 4095
   * - STATUS and INIT due on one lane in one cycle
     - both are sent, in either order
