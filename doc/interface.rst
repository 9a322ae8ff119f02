Kagu-SCL interface specification
================================

Kagu-SCL carries the detection events of up to 16 surface-code patches from a cryogenic transmit build (``ksc_tx_top``) to a room-temperature receive build (``ksc_rx_top``). The transmit build turns measurement results into detection events, codes each patch round as one segment and sends it over one or two 8-bit lanes. The receive build terminates up to 8 such links, checks and rebuilds every segment, switches the defects through a crossbar and releases each patch round on its decoder port at a fixed cycle. This document fixes what is seen at the ports, on the link and in the registers. Field layouts are also written down in ``rtl/common/ksc_pkg.sv``, and the names used here are the names used there. The replay rules are in the companion document *Kagu-SCL replay protocol* (``doc/replay.rst``).

All multi-byte fields on the link are sent in the order given in their tables. Bit 0 is the least significant bit. A "cycle" is one cycle of the build's clock, the PHY word clock (360 MHz nominal).

Clocks and resets
-----------------

Each build has one clock (``clk_i``) and one active-low asynchronous reset (``rst_ni``) whose release is synchronized inside the build. The two builds never share a clock or a reset, and each can be reset alone.

While a build is in reset and during the two cycles of its reset synchronizer, none of its ports accepts or offers a transfer: ``s_axis_tready_o``, ``pready_o`` and every ``m_axis_tvalid_o`` are low, and lane outputs carry idle bytes (``0xFF``). In the first cycle after the synchronized release every port works normally, and a transfer offered in that cycle is taken: a stream beat with its valid high in that cycle is accepted, and an APB transfer whose setup phase is in that cycle completes in the next one.

What a reset of one build alone does is described in `Reset of one build`_.

Transmit build ports
--------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - PHY word clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``round_strobe_i``
     - in
     - 1
     - one-cycle pulse at the start of every round, from the common timing system
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1, 1
     - measurement stream handshake (AXI4-Stream)
   * - ``s_axis_tdata_i``
     - in
     - 64
     - 64 measurement results, bit j is stabilizer 64b + j of beat b
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a patch round
   * - ``s_axis_tuser_i``
     - in
     - 21
     - ``ksc_ingest_user_t``: readout erasure flag [20], patch [19:16], round tag [15:0]
   * - ``phy_tx_data_o``
     - out
     - 2 x 8
     - one word per lane per cycle, lane 0 in [7:0]
   * - ``ret_rx_data_i``
     - in
     - 8
     - return-lane word
   * - ``ret_rx_valid_i``
     - in
     - 1
     - return-lane PHY valid (clock and data recovery locked)

Receive build ports
-------------------

``ksc_rx_top`` has the parameters ``NUM_LINKS`` and ``NUM_PORTS`` (8 and 8 at full size).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``, ``rst_ni``, ``round_strobe_i``
     - in
     - 1 each
     - as for the transmit build
   * - ``phy_rx_data_i``
     - in
     - NUM_LINKS x 2 x 8
     - one word per lane per cycle, ``[link][lane]``
   * - ``phy_rx_valid_i``
     - in
     - NUM_LINKS x 2
     - PHY valid per lane
   * - ``ret_tx_data_o``
     - out
     - NUM_LINKS x 8
     - return-lane word per link
   * - ``paddr_i``, ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 requester signals
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 completer signals
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - NUM_PORTS each
     - decoder port handshake (AXI4-Stream)
   * - ``m_axis_tdata_o``
     - out
     - NUM_PORTS x 64
     - beat data
   * - ``m_axis_tuser_o``
     - out
     - NUM_PORTS x 19
     - ``ksc_port_user_t``: beat kind [18:16], full round number [15:0]
   * - ``m_axis_tlast_o``
     - out
     - NUM_PORTS
     - last beat of a release word, a patch group or a late beat
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of enabled ``IRQ_STATUS`` bits

Patches and detection events
----------------------------

A patch of distance d (odd, 3 to 25) has n = d² − 1 stabilizers. The distance is carried as the code c = (d − 1) / 2, from 1 (d = 3) to 12 (d = 25). Index i below n/2 is an X stabilizer (type 0) and the rest are Z (type 1). Within a type, j = i mod (n/2) gives the row y = j / W and the column x = j mod W, with W = (d + 1) / 2 and d − 1 rows. For example, at d = 5 (n = 24, W = 3), index 16 is a Z stabilizer with j = 4, so x = 1 and y = 1.

.. list-table:: Sizes by distance
   :header-rows: 1

   * - d
     - code
     - n
     - beats
     - RAW bytes
     - index bits
   * - 3
     - 1
     - 8
     - 1
     - 1
     - 3
   * - 5
     - 2
     - 24
     - 1
     - 3
     - 5
   * - 7
     - 3
     - 48
     - 1
     - 6
     - 6
   * - 9
     - 4
     - 80
     - 2
     - 10
     - 7
   * - 11
     - 5
     - 120
     - 2
     - 15
     - 7
   * - 13
     - 6
     - 168
     - 3
     - 21
     - 8
   * - 15
     - 7
     - 224
     - 4
     - 28
     - 8
   * - 17
     - 8
     - 288
     - 5
     - 36
     - 9
   * - 19
     - 9
     - 360
     - 6
     - 45
     - 9
   * - 21
     - 10
     - 440
     - 7
     - 55
     - 9
   * - 23
     - 11
     - 528
     - 9
     - 66
     - 10
   * - 25
     - 12
     - 624
     - 10
     - 78
     - 10

The detection event of stabilizer i in round r is its result in round r XOR its result in round r − 1 of the same patch. After a history reset the previous results are taken as zero, so the events are the results themselves.

Measurement stream
------------------

Each patch round arrives as ceil(n/64) beats in index order. Beat b carries stabilizers 64b to 64b + 63 in bits 0 to 63. Bits at or above n in the last beat are ignored. ``TLAST`` is set on the last beat. ``TUSER`` carries the patch number, the readout's round tag (the same on every beat of a patch round) and a readout erasure flag, which may be set on any beat. One patch round is sent at a time. The stream accepts one beat per cycle unless the transmit buffer is full.

The round tags number the rounds. The deadline reference of a patch round is the last ``round_strobe_i`` pulse at or before its first beat.

Each patch keeps a history state: *reset* (the next round is XORed against zero), *valid* or *invalid*. Every patch is in *reset* after a transmit reset. The outcome of a patch round is decided in this order:

1. A beat for a patch that is disabled in the configuration version of its round is discarded. Nothing is sent, and the beat does not end another patch's open round. The transmitter keeps no count of discarded beats.
2. The round is *incomplete* if ``TLAST`` comes before beat ceil(n/64) − 1, if the expected last beat comes without ``TLAST``, if a beat of another patch or another round tag arrives before the round ends, or if ``round_strobe_i`` pulses while the round is open. An incomplete round is sent as an ERASURE segment with cause INCOMPLETE and leaves the history *invalid*. After a missing ``TLAST``, further beats of the same patch and tag up to and including ``TLAST`` are discarded. Further beats of a round cut by a strobe are taken as a new round of the same patch and tag, which ends INCOMPLETE too.
3. If the history was *invalid*, or the round tag is not the previous tag of the patch plus one (modulo 2^16) while the history is *valid*, the round is sent as an ERASURE with cause HISTORY. Its results are written to the history, which becomes *valid*, unless a beat of the round carried the readout erasure flag, in which case the history stays *invalid*.
4. If any beat carried the readout erasure flag, the round is sent as an ERASURE with cause READOUT. Its results are written to the history, which becomes *invalid*, so the next round of the patch is an ERASURE with cause HISTORY. The results of a flagged round can't be trusted, and without this rule the next round would be delivered as data computed from them.
5. Otherwise the round is sent as DATA. If the history was *reset* the segment carries the reset flag. The results are written and the history becomes *valid*.

The reset flag is set only on DATA segments. A strobe in the same cycle as the beat that carries ``TLAST`` does not cut that round short.

A history reset named in a configuration commit, or a change of the patch's distance, puts the patch in *reset* for its first round that takes the configuration of that commit or of a later one (see *Transmit registers*).

Link byte stream
----------------

The link is a stream of logical bytes carried by one or two lanes. Every 256 words each lane starts a block with a 4-byte marker in its words 0 to 3, on all lanes in the same cycle, active or not. The other 252 words of a block carry logical bytes. In two-lane mode logical byte i of a block goes to lane i mod 2, lane 0 first, so one cycle carries two bytes. In one-lane mode every logical byte goes to the active lane, and the inactive lane carries idle bytes. The active-lane mask in a block's markers applies to that whole block, and it can change only at a block start.

Logical bytes are segments and idle fill. The idle byte is ``0xFF``, which can never start a segment header. Segments may follow each other without idle bytes.

.. list-table:: Marker (4 bytes, byte 0 first)
   :header-rows: 1

   * - byte
     - bits
     - field
   * - 0
     - 7:0
     - sync, ``0xF6``
   * - 1
     - 7
     - restart: set in the first 8 blocks after a reset of the sending build
   * - 1
     - 6:5
     - active-lane mask of this block (bit 0 lane 0)
   * - 1
     - 4
     - lane number
   * - 1
     - 3:2
     - reserved, 0
   * - 1, 2
     - 1:0, 7:0
     - pointer [9:8], [7:0]
   * - 3
     - 7:0
     - check, CRC-8 of bytes 0 to 2

The pointer counts logical bytes from the first logical byte of the block. It points to the first byte after the segment in flight at the block start, which is a header or an idle byte. If no segment is in flight the pointer is 0. If the first byte after the segment in flight is not within the block, the pointer is ``0x3FF``. A receiver that lost its place uses the pointer to find the next header. For example, if 40 bytes of a 60-byte segment were sent before the block starts, the pointer is 20.

The CRC-8 has the polynomial x⁸ + x² + x + 1, initial value 0, no reflection and no final XOR, and takes bytes most significant bit first. For example, the marker of lane 0 in a two-lane block with no segment in flight is ``F6 60 00 E4``.

The receiver finds markers at any of the 8 bit offsets within a word. Bits are counted least significant first within a word, so a stream shifted by s bits is ``{w[t][7-s:0], w[t-1][7:8-s]}``. A lane is *up* after ``M`` good markers in a row at 256-word spacing and *down* after ``K`` bad or missing markers in a row, or after ``phy_rx_valid_i`` has been low for the set number of cycles (``LANE_CFG``). Deskew between the two lanes of a link covers up to 16 words.

After a relock, data is received from the first block whose markers find every lane named in the block's mask up. Each lane comes up at its own ``M``-th good marker, so when both lanes of a link relock together with some skew between them, the lane that locks later is not yet up at the block start of the other one. The receiver holds that block start while the other lane is one good marker short of its lock, and pairs the two lanes if that marker comes within the deskew range. The block whose markers lock both lanes is then received, as it is on one lane and with the lanes in step. With ``M`` set to 1 a lane locks at the first marker it finds, so the receiver can't tell that the other lane is about to come up. There the block is dropped after a skewed relock, and data is received from the next block on. The segments of a dropped block are NAKed as missing by the next segment taken, as after any loss.

Lane modes
~~~~~~~~~~

The receiver wants the lanes that are up and allowed by ``LANE_ALLOW``. While the mask in the received markers differs from the wanted mask, it sends a LANE message in every return-lane block. The transmitter applies a LANE message's mask from its next block start. A transmitter leaves reset in two-lane mode. A lane lost in mid-segment corrupts the segments in flight, which then end as NAKs or erasures.

Segments
--------

A segment is one patch round: a 5-byte header, a payload of at most 78 bytes and a CRC-32.

.. list-table:: Segment header (40 bits, most significant byte first)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 39:38
     - kind
     - 0 DATA, 1 ERASURE, 2 DROP, 3 CONTROL
   * - 37:35
     - coding
     - DATA: 0 RAW, 1 SPARSE, 2 to 6 RICE k = 2 to 6, 7 PAIR. ERASURE: cause, 0 READOUT, 1 INCOMPLETE, 2 HISTORY. DROP: 0. CONTROL: type, 0 STATUS, 1 WRITE_ACK
   * - 34
     - replay
     - set on a retransmission
   * - 33
     - reset
     - first round after a history reset
   * - 32:29
     - patch
     - patch number (CONTROL: 0)
   * - 28:25
     - distance
     - distance code, 1 to 12 (CONTROL: 0)
   * - 24:21
     - round
     - low 4 bits of the round tag (CONTROL: 0)
   * - 20:14
     - sequence
     - sequence number (CONTROL: the next number the transmitter will assign)
   * - 13:7
     - length
     - payload bytes
   * - 6:0
     - check
     - CRC-7 of bits 39:7

The header check is a CRC-7 with the polynomial x⁷ + x³ + 1, initial value 0, no reflection and no final XOR, over the 33 field bits from bit 39 down to bit 7. A header is valid only if its check matches, its coding is defined for its kind, and its length is the one its kind allows: ERASURE and DROP 0, CONTROL 8 (STATUS) or 4 (WRITE_ACK), DATA RAW exactly the RAW bytes of its distance, DATA SPARSE and RICE at most the RAW bytes, DATA PAIR at least 1 and at most the RAW bytes. A DATA, ERASURE or DROP header needs a distance code from 1 to 12.

The CRC-32 is the IEEE 802.3 CRC as zlib's ``crc32`` computes it, over the header and payload bytes in link order. It follows the payload, least significant byte first.

Example: patch 3, d = 3, round tag 10, sequence 5, RAW coding with defects at indices 2 and 5 is the 10-byte segment ``00 63 41 40 C5 24 7C D9 EC B6``.

Payload codings
~~~~~~~~~~~~~~~

A payload is a bit stream. Stream bit k is bit k mod 8 of payload byte k / 8. Every field is written least significant bit first.

RAW
   The n event bits in index order, padded with zeros to a byte. Payload word w is bits 64w to 64w + 63 of the events.
SPARSE
   The indices of the defects in strictly ascending order, each in ceil(log2 n) bits, padded with zeros to a byte. A decoder reads fields while a whole field remains and stops at the first field that is not greater than the one before it. Zero padding can therefore never add an index, even at d = 3 where the padding can hold two whole fields.
RICE k
   For each defect, the gap g (the number of quiet stabilizers since the previous defect, or since index 0 for the first) as a Rice code: g >> k ones, a zero, then the k low bits of g. The stream is padded with ones to a byte. A decoder stops when the stream ends inside a unary run. A stream that ends inside a code's k low bits also ends there, and that code gives no index. For SPARSE and RICE alike, the receiver also stops at an index of n or more, which a correct payload never holds, and keeps the indices before it.

The coder sizes all seven codings of a DATA round and sends the shortest payload in bytes. Ties go to the lowest coding number, so RAW wins over SPARSE and SPARSE over every RICE k. A round with no defects is therefore SPARSE with length 0. The per-patch compression mode can force a coding: RAW sends RAW, SPARSE sends SPARSE and RICE sends the shortest RICE k (ties to the smaller k), but a forced SPARSE or RICE longer than RAW is sent as RAW.

.. list-table:: Worked examples
   :header-rows: 1

   * - case
     - coding
     - bytes
     - payload
   * - d = 3, defects 2 and 5
     - RAW
     - 1
     - ``24``
   * -
     - SPARSE
     - 1
     - ``2A``
   * -
     - RICE2, RICE3
     - 1, 1
     - ``E4``, ``44``
   * -
     - sent
     - 1
     - RAW (tie, lowest coding number)
   * - d = 25, defects 0, 311, 312, 623
     - RAW
     - 78
     - ``01 00`` ... (bits 0, 311, 312, 623 set)
   * -
     - SPARSE
     - 5
     - ``00 DC 84 D3 9B``
   * -
     - RICE4, RICE5, RICE6
     - 8, 6, 5
     - ``E0 FF FF 0C FC FF 9F FD``, ``C0 7F 16 F8 CF FE``, ``80 67 03 9E FD``
   * -
     - sent
     - 5
     - SPARSE (tie with RICE6)

Pair coding
~~~~~~~~~~~

A measurement error flips one stabilizer's result in one round, so it shows as an event at the same stabilizer in two consecutive rounds. PAIR codes round r of a patch against D(r − 1), the set of events of the same patch in round r − 1, so the second event of such a pair costs one bit. Let m be the number of events in D(r − 1) and N(r) the events of round r that are not in D(r − 1). The payload is one bit stream with the usual bit order:

.. list-table:: PAIR payload
   :header-rows: 1

   * - stream bits
     - field
   * - 0 to 2
     - inner coding of N(r): 0 NONE (N(r) is empty), 1 SPARSE, 2 to 6 RICE k = 2 to 6
   * - 3 to 2 + m
     - repeat mask. Bit 3 + j is set if the j-th smallest index of D(r − 1) (counting from 0) is an event of round r again
   * - 3 + m on
     - N(r) in the inner coding, with the fields, stop rules and padding of that coding, read from bit 3 + m to the end of the payload. With NONE the payload ends after the mask and its padding (zeros) is ignored

A decoder therefore needs m from its own copy of D(r − 1). The events of round r are the masked elements of D(r − 1) together with N(r). NONE exists because zero padding after the mask would otherwise read as a SPARSE field of index 0. The inner code 7 is never sent, and a receiver reads it as NONE.

The coder sizes PAIR beside the seven independent codings. The inner coding is the one of SPARSE and RICE 2 to 6 that codes N(r) in the fewest bits, ties to the lowest inner code, and the PAIR length is ceil((3 + m + inner bits) / 8) bytes. The per-patch pair mode decides when PAIR is sent, and only in a round that may pair (the replay protocol document, *Key rounds*):

.. list-table:: Pair modes (``PATCH_CFG`` [9:8])
   :header-rows: 1

   * - value
     - mode
     - PAIR is sent when the round may pair and
   * - 0
     - OFF
     - never
   * - 1
     - AUTO
     - it is strictly shorter in bytes than the coding that the compression mode would send
   * - 2
     - ALWAYS
     - it is not longer than the RAW bytes of the distance

A round may pair only if round r − 1 of the patch reached the coder as a DATA round with tag r − 1, no history reset or distance change falls on round r (a PAIR segment never has the reset bit set), and the transmitter's key rules allow it. Under AUTO, uniform noise without pairs selects PAIR only in the rare rounds where events of two consecutive rounds coincide by chance.

.. list-table:: Worked examples, d = 5, D(r − 1) = {2, 7, 11, 20}
   :header-rows: 1

   * - round r
     - PAIR
     - best independent coding
     - sent under AUTO
   * - {2, 7, 11, 20}
     - NONE, mask 1111, 1 byte ``78``
     - RICE2, 2 bytes ``0C 8F``
     - PAIR ``78``
   * - {7, 11, 15, 16}
     - RICE2 (9 bits, tie with RICE3), mask 0110, 2 bytes ``B2 1B``
     - RICE2, 2 bytes ``6D E3``
     - RICE2 ``6D E3`` (PAIR is not strictly shorter); ALWAYS sends ``B2 1B``

Segment kinds
~~~~~~~~~~~~~

DATA carries a patch round. ERASURE reports a round that can't be trusted, with its cause in the coding field. DROP replaces a segment that could no longer finish before its send deadline, with the same sequence number. CONTROL carries a status or a write acknowledgement and consumes no sequence number.

.. list-table:: CONTROL payloads (little-endian fields)
   :header-rows: 1

   * - type
     - bytes
     - content
   * - STATUS
     - 8
     - byte 0: restart [0] (the transmitter is in its first 8 blocks after reset), return lane locked [1], active-lane mask [3:2], enabled [4]. Byte 1: 0. Bytes 2 and 3: DROP notices sent. Bytes 4 and 5: NAKs ignored, counting also each booked retransmission that was dropped before it started. Bytes 6 and 7: replays sent, NAK retransmissions and proactive copies together. Counters are 16 bits and wrap. The counts and flags are those held in the cycle in which the STATUS segment is taken for the lanes.
   * - WRITE_ACK
     - 4
     - byte 0: tag, byte 1: transmit register address, byte 2: status (0 done, 1 unknown address, 2 commit refused, 3 value refused), byte 3: 0

The transmitter makes a STATUS segment due once its queue of new segments has stayed empty for 16 cycles after a new segment was taken for the lanes. A STATUS segment is also due 3,842 cycles after the previous one was taken for the lanes. It then waits for its priority, so it comes within 4,096 cycles of the previous one only while higher priorities leave the lanes free. The wait keeps STATUS segments out of the gaps between the segments of one round, where they would delay the next segment. Its sequence field lets the receiver notice a lost last segment of a round within the round, in time for a retry.

Transmitter order and deadlines
-------------------------------

The transmitter numbers DATA, ERASURE and DROP segments in the order it builds them, from 0 after reset, modulo 128. On the lanes it sends, in this priority: retransmissions answering NAKs, new segments, proactive copies, write acknowledgements, status, idle. The priority holds for every segment that has not yet been taken for the lanes, so a retransmission waits only for the segment on the lanes and at most one more that was taken just before its NAK. The replay protocol document gives the figures.

A new segment starts on the lanes only if it can end before its deadline reference plus ``SEND_DEADLINE`` cycles. Otherwise a DROP notice with the same sequence number is sent in its place. A segment that ends after its deadline reference plus ``RETRY_HORIZON`` is sent a second time with the replay flag set, as a proactive copy, in cycles that nothing else needs. Copies go out newest first. A retransmission or a copy starts only if its first byte leaves before its deadline reference plus ``SEND_DEADLINE``. The transmitter works out these cycles exactly: the segment's bytes leave back to back behind those already queued for the lanes, and a marker counts only when one falls before its last byte (or, for a replay, before its first). Lane cycles up to the next block start carry bytes at the width of the current block's mask. Every later cycle is counted at the width of the mask that the next block start will take, as known when the segment is decided, which is the mask of the last LANE message received by then. A LANE message that arrives after the decision and changes that mask again is not taken into account, so a segment decided just before it can end after its deadline, or be dropped although it could have ended in time. A DROP notice starts in the cycle in which the segment would have started, so the segment's end can be counted from the DROP's first byte. NAK handling, and how a NAK takes the place of a copy still waiting, are in the replay protocol document.

Return lane
-----------

The return lane carries one byte per cycle from the receiver to the transmitter of a link, with the same block and marker format on one lane (lane 0, mask ``01``). Its restart flag is set in the first 8 blocks after a receiver reset. Between messages it carries idle bytes (``0xFF``). Each message ends with the CRC-8 of its earlier bytes.

.. list-table:: Return-lane messages
   :header-rows: 1

   * - message
     - bytes
     - layout
   * - NAK
     - 3
     - ``01``, sequence, check
   * - WRITE
     - 8
     - ``02``, tag, address, data [7:0], [15:8], [23:16], [31:24], check
   * - LANE
     - 3
     - ``03``, wanted lane mask, check
   * - NAK_REPORT
     - 3
     - ``04``, sequence, check

A NAK_REPORT reports a loss that the receiver will not have retried (the replay protocol document, *Key rounds*). The transmitter never retransmits for it and does not count it among the ignored NAKs of its STATUS segment. A message with a bad check or an unknown type is dropped. For example, a NAK of sequence 5 is ``01 05 0E``.

The receiver sends waiting messages in this order: NAKs, then NAK_REPORTs, then WRITEs. LANE follows its own rule above.

Transmit registers
------------------

The transmitter has no host bus. Its registers are written by WRITE messages that software sends through the receiver's forwarding registers. A write is applied and then acknowledged by a WRITE_ACK segment. Writes are idempotent, so a repeated write (same tag) is applied and acknowledged again.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - fields
     - reset
   * - ``0x00``
     - CTRL
     - [0] enable. While clear, the ingest stream is accepted and discarded.
     - 0
   * - ``0x01``
     - SEND_DEADLINE
     - [15:0] cycles after the deadline reference, at most 965, the time two lanes take to send what the transmit store holds for replays (the replay protocol document, *Transmit side*). A larger value is refused (status 3) and the register keeps its value.
     - 965
   * - ``0x02``
     - RETRY_HORIZON
     - [15:0] cycles after the deadline reference
     - 0xFFFF
   * - ``0x04``
     - COMMIT
     - [15:0] switch round R, the first round of the staged patch configuration
     - 0
   * - ``0x05``
     - KEY_INTERVAL
     - [3:0] pair-coded rounds of a patch in a row before a key round, 1 to 15. A write of 0 is refused (status 3).
     - 8
   * - ``0x06``
     - NAK_WAIT
     - [15:0] cycles from the end of a patch's original DATA segment on the lanes until the patch may pair again
     - 1024
   * - ``0x10`` + p
     - PATCH_CFG p
     - [0] enable, [4:1] distance code, [6:5] compression mode (0 AUTO, 1 RAW, 2 SPARSE, 3 RICE), [7] history reset, [9:8] pair mode (0 OFF, 1 AUTO, 2 ALWAYS, 3 read as OFF). Staged.
     - 0

Each transmitter keeps two configuration versions, the old and the new, and the switch round R of the last COMMIT. Which one a beat takes depends on the rounds that the transmitter knows to have begun. The transmitter takes round t to have begun when it accepts a beat with round tag t. Each ``round_strobe_i`` pulse begins the round after the last one known to have begun before the pulse's cycle, so after a beat with tag t the k-th strobe begins round t + k, until a later beat gives a new tag. A strobe in the same cycle as an accepted beat begins the round after the one known before that cycle, and the beat then sets the round to its own tag. Until the first beat after a transmit reset, strobes begin no known round. Beats are accepted, and their tags count, also for disabled patches and while CTRL is clear.

A beat takes the new version if its round tag lies 0 to 2^15 − 1 rounds after R (modulo 2^16), or if a round 4 to 2^15 − 1 rounds after R (modulo 2^16) has begun since the COMMIT was applied, including by a strobe in the cycle in which the beat is accepted. Otherwise it takes the old version. Once such a round has begun, every round takes the new version, whatever its tag, until a later COMMIT changes the versions. A committed configuration thus stays in force however many rounds pass without a beat, past R + 2^15 and across a jump of the tags. Until the first COMMIT every round takes the old version, in which every patch is disabled. For example, one patch is enabled by a COMMIT with R = 0, rounds 0 to 3 bring one beat each, 32,768 strobes follow with no beat, and then come rounds with tags 32,772, 32,773 and so on. The fifth strobe begins round 4, so round 32,772 takes the new version. It is sent as an ERASURE with cause HISTORY, because its tag is not 3 + 1, and the rounds after it are sent as DATA.

A COMMIT with the tag and switch round of the COMMIT applied just before it, with no other write between them, is taken as that write sent again. It is acknowledged and leaves both versions, the switch round and every pending history reset as they were, and the rounds begun since the first of the two still count for the version pick. A COMMIT whose staged configuration enables a patch with an invalid distance code is refused (status 2). Software must not commit again until round R + 4 of the previous COMMIT has begun at the transmitter and every beat of the rounds before it has been accepted. The receiver's own commit rule, which holds a commit until four strobes after the previous switch strobe, gives the same spacing for its map.

Timebase and release
--------------------

The receiver counts ``round_strobe_i`` in a 16-bit round counter. After reset it holds ``0xFFFF``, so the first strobe starts round 0. Software sets it through ``ROUND``: the written number is given to the next strobe. The receiver also keeps a free-running 24-bit cycle counter and the strobe cycle ts(r) of the last four rounds.

Inside the receiver every round also has an index, the count of strobes since reset (the first strobe gives index 0), which a ``ROUND`` write never changes. A round's slot is its index mod 4, and its age is measured by index, so the four open rounds always sit in four different slots, even when a write makes their numbers jump back, forward or repeat. Without a write the index and the number differ by a constant, and every rule below reads the same by either.

A segment's 4-bit round is extended by the open rounds, the current round and the three before it by index: it belongs to the youngest open round whose number has those low 4 bits, and takes that round's number and index. When two open rounds carry the same number or the same low 4 bits after a ``ROUND`` write, the younger one gets every later segment of that tag, and the older one gets none and is released by the usual rules. For example, with ``ROUND`` written with 1 during round 4 and L > P, a segment of round 4 that arrives after the strobe of the new round 1 is still taken as round 4 in its own slot. A segment that matches no open round is discarded and counted (``LCNT_WINDOW``), unless its round tag is 1 to 3 ahead of the current round's low 4 bits (modulo 16). Such a segment is a numbering error: it arrived before its strobe, so it is discarded, counted (``LCNT_NUMBERING``) and raises ``IRQ_NUMBERING``. Until the first strobe after a receiver reset there is no current round, so every segment that would be delivered is a numbering error.

Under overload a segment can wait in the segment buffer for more than a round, so reconstruction looks at its round again when it takes the segment's head. If the current round index is then 3 or more past the segment's own (modulo 2^16), the cut-off of its round has passed, because L ≤ 3P, and the segment is discarded without a reservation or a cell and counted (``LCNT_WINDOW``). Its cells could otherwise reach the release store after the round four strobes later has taken its round slot. The release unit then announces the patch round MISSING or LATE by the rules below.

Round r of every patch mapped to port o is due at T(r) = ts(r) + L, where L is the latency of the configuration version of round r. The cut-off is T(r) − C with C = 32 cycles. A patch round is delivered only if its final cell reached the port's release store before the cut-off.

The strobes open the four round slots in turn: strobe k after reset, counted from 0, opens slot k mod 4, the low two bits of its round index. A round slot belongs to the round of the strobe that opened it, whatever number a ``ROUND`` write gave that round. A cell carries only its round slot, so the release unit counts it to the round that holds that slot. The release unit also orders open rounds by their strobes and not by their numbers, so a round that a write numbered back is still younger than the rounds before it. At a port, a round has passed only if its index lies one to three rounds before that of the port's last release word, or is that word's round after its time is over. Every other round is still to come, however many rounds the port has gone without a release word (``CTRL.enable`` clear, or no used slot on the port), and is released like any other. Round r holds the slot from the cycle of its own strobe on, and a cell of round r that arrives in that very cycle is checked against r's cut-off like every later cell. The cut-off therefore passes once in the life of a patch round. The cells that arrive before it are kept and those after it are freed, so the release unit either takes a patch round whole or announces it with an erasure record and frees every one of its cells (LATE when its cells started to arrive before the cut-off but its final cell did not).

Receive path delay
~~~~~~~~~~~~~~~~~~

The cut-off leaves the transmitter and the channel whatever L − C does not spend in the receiver, so here is the receiver's share. We count from the cycle in which a segment's last byte is on the lane pins (on two lanes, the lane whose word carries it last) to the cycle in which its final cell is presented to the port's release unit. That is the cycle in which the cell is checked against the cut-off, and the cell is written into the release store one cycle later.

The worst case is a patch round of K cells on each of the 8 links, all mapped to the same port and all arriving together, with nothing else queued for that port and credit in the port's release store. The crossbar then serves each link exactly once every 8 cycles, in its preferred slot, so the links' cells leave in turn.

.. list-table:: Receive path delay of a patch round of K cells
   :header-rows: 1

   * - stage
     - cycles
     - what it covers
   * - lane receiver and segment checker
     - 7
     - deskew and de-striping, CRC-32 and sequence window, hand-over of the head word to reconstruction
   * - reconstruction, to the first cell
     - 10
     - head and reservation (2), then eight records through the decoder and the record mapper, since a full cell of a compressed payload waits until the next record shows that it is not the last
   * - crossbar, first cell to last match
     - 8K
     - the first cell waits at most 8 cycles for its pair's slot, and each further cell 8 more
   * - VOQ read and switch register
     - 3
     - from the match to the release unit's input

The bound is 20 + 8K cycles. It holds while reconstruction enqueues the last cell at most 8K − 8 cycles after the first, which it does, because the decoder yields the four records of a cell in fewer than 8 cycles. At the 4% design point a patch round averages about 26 defects, which fit in K = 7 cells, giving 76 cycles. The largest patch round in 2,000 rounds of the 4% density case had 52 defects (K = 13), giving 124 cycles.

The bound assumes that the segment finds its link's reconstruction empty and its lanes aligned. Two waits that depend on the traffic come on top of it, and with them the delay is at most 20 + 8K + S + Q cycles:

- S is the deskew wait. When the lanes are skewed and the segment's last byte travels on the leading lane, it waits in the deskew buffer for the other lane's word, so S is at most 16 cycles on two lanes and 0 on one.
- Q is the wait behind the earlier segments of the same link. A segment's head is taken as soon as the previous segment's last word has gone into the decoder, and its decoding starts, with its first word, in the decoder's last cycle of the previous segment at the earliest. Q is therefore at most the sum, over the earlier segments still in reconstruction when the segment arrives, of the time each one holds the link's reconstruction, given below. Each cell of the same link already queued for the port adds 8 cycles more at the crossbar.

Reconstruction on each link decodes up to four indices per cycle. SPARSE reads four fields a cycle, and a field of zero padding that ends the stream counts as one of them. RICE k reads four codes a cycle when each of them is at most 8 bits long. Codes of up to 16 bits also go four at a time while the bit buffer holds them, a code over 16 bits takes a cycle of its own, and so does every 64 ones of a unary run. RAW reads the next four set bits of a payload word a cycle and takes at least one cycle for each word. A segment may start in the cycle that ends the one before, with its first word. A SPARSE or RICE segment of C such codes then takes max(1, ceil(C/4)) + 1 cycles in the decoder, and a RAW segment with s_w set bits in word w takes the sum of max(1, ceil(s_w/4)) over its words (``make test TESTS='recon_decode_*_rate'`` checks every clean segment against these counts).

Around the decoder, the front end needs a head cycle and a reservation cycle for every segment, and it can take the next segment's head only after the last word of the one before has gone into the decoder. A DATA segment therefore holds its link's reconstruction for the larger of its decoder time and L + 2 cycles, where L is the number of cycles from its start to the cycle its last word goes in (w − 1 for w words when the decoder takes a word every cycle). A status segment, a disabled entry and a failed reservation take 2 cycles and no decoder time. The record mapper, the last cell and the return of unused cells overlap the next segment. For example, a SPARSE segment of 8 codes in 2 words takes 3 cycles in the decoder and L + 2 = 3, so such segments can follow each other every 3 cycles, or every 5 cycles with an ERASURE segment after each (``make test TESTS='recon_pace_*'`` checks these and two more cases against this rule). A segment of a bitmap-mode patch is not overlapped. It starts once every earlier cell of its link has been enqueued, which is at most 8 cycles after the decoder's last cycle of the DATA segment before it, plus one cycle for each status segment in between. It then holds the link for its decoder time (one cycle per word for RAW) and one cycle for each of its ceil(n/64) + 1 cells, and the next segment's head is taken in the cycle after its FINAL cell.

Two lanes bring two payload bytes a cycle, which a RICE2 payload turns into about four codes. Forced RICE2 at d = 25 is the densest payload a link can carry, and near its top density it arrives slightly faster than it decodes. At 20% density the decoder takes 0.965 of the time that two lanes take to bring the same segments, headers and CRC included, and at 26% it takes 1.057 (``make test TESTS='recon_decode_4_rice2_*'``). A RAW payload with more than 16 set bits in a word also arrives faster than it decodes. Segments that arrive faster than reconstruction takes them wait in the link's segment buffer, so a burst of dense rounds is only delayed. If the excess lasts until the buffer is full, a segment that finds no room is discarded, counted and NAKed as described in `Receive datapath rules`_, and if its copy finds no room either, its patch round is released as an erasure.

Port beats
~~~~~~~~~~

At exactly T(r) a port that has at least one used slot in the version of round r presents its release word. No other beat is presented in that cycle. The release word holds one 4-bit record per slot, slot s in bits [4s+3:4s].

.. list-table:: Release records
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - UNUSED
     - no patch is mapped to the slot
   * - 1
     - DATA
     - the patch round follows
   * - 2
     - DATA_RESET
     - the patch round follows, and it is the first after a history reset
   * - 3
     - MISSING
     - nothing arrived for the patch round
   * - 4
     - CORRUPTED
     - only a copy with a bad CRC-32 arrived
   * - 5
     - DROPPED
     - the transmitter sent a DROP notice
   * - 6
     - READOUT
     - ERASURE, readout erasure flag
   * - 7
     - INCOMPLETE
     - ERASURE, incomplete round
   * - 8
     - OVERFLOW
     - the receiver had no room for it, or the port has no time to send it before the next release word
   * - 9
     - LATE
     - its cells started to arrive but its final cell missed the cut-off
   * - 10
     - HISTORY
     - ERASURE, previous round unusable or round tag out of order
   * - 11
     - REFERENCE
     - a PAIR segment arrived intact, but the receiver did not hold round r − 1 of the patch to decode it

After the release word, in every cycle that carries no release word, the port sends the DATA slots of round r in ascending slot order. Each slot sends one patch beat and then ceil(count/2) defect beats, or ceil(n/64) bitmap beats if the patch is mapped in bitmap mode. ``TLAST`` marks the last beat of each slot's group (the patch beat itself when the count is 0 in record mode) and every release word and late beat. ``TUSER`` carries the beat kind (0 release word, 1 patch, 2 defect, 3 bitmap, 4 late) and the full round number.

.. list-table:: Patch beat (``ksc_patch_beat_t``)
   :header-rows: 1

   * - bits
     - field
   * - 63:61
     - link
   * - 60:57
     - patch
   * - 56:41
     - round
   * - 40:37
     - distance code
   * - 36:33
     - slot
   * - 32
     - reset flag
   * - 31
     - bitmap mode
   * - 30:21
     - defect count (also in bitmap mode)
   * - 20:0
     - 0

A defect beat holds two 32-bit records, the first in bits [31:0]. A record is valid [31], type [30], patch [29:26], round [25:10], y [9:5], x [4:0]. Records are in ascending stabilizer index. In an odd count the second record of the last beat is all zero. A bitmap beat holds 64 event bits in the RAW layout, zero above n.

A port can send at most P − 1 beats between two release words. At the cut-off, the release unit adds up the beats of the DATA slots in slot order. A slot whose beats would not end before the next release word is announced as OVERFLOW, and its data is freed and counted (``PCNT_BUDGET``). An OVERFLOW slot uses no beats, so a smaller slot after it can still be sent. At the 4% design point a round needs about 225 beats, so this happens only in bursts.

Data that reaches the release store after its cut-off is freed, and a late beat (``ksc_late_beat_t``: link [63:61], patch [60:57], round [56:41], slot [40:37], status [36:33]) is sent in the next cycle that carries no release word and no data beat. A patch round gets at most one late beat, for its first final cell after the cut-off, and its status is the release record that cell carries (DATA, DATA_RESET or the erasure cause).

Decoder stalls
~~~~~~~~~~~~~~

A decoder must accept every beat when it comes. When it holds ``TREADY`` low, the port keeps the beat it presents (AXI4-Stream rules), counts fault cycles (``PCNT_FAULT_CYCLES``) and raises ``IRQ_DECODER_FAULT``. Release words that fall due during a stall wait behind the held beat and are presented one after another, in round order, as soon as it is taken. Up to four words can wait. A fifth pushes the oldest waiting word out, which takes a stall of more than four periods. Each word lost this way is counted (``PCNT_WORD_DROP``) one cycle later and raises ``IRQ_WORD_DROP``. For example, a beat held from just after T(r) until T(r) + 6P + 200 keeps the words of rounds r + 1 to r + 6 waiting, so the words of rounds r + 1 and r + 2 are lost, the count rises by 2, and the words of rounds r + 3 to r + 6 are presented one after another when the beat is taken.

Round r's data can go out from its release word until round r + 1's word falls due at T(r + 1) = T(r) + P. Every patch round of round r that has not been sent by then is dropped, freed and counted (``PCNT_STALL_DROPS``), and its beats that are already queued for the port are discarded. If the decoder held ``TREADY`` low at any time after round r's word fell due, the patch rounds of round r that are still in the release store 40 cycles before T(r + 1) are dropped at that point instead, and a stall that starts after that point drops them one cycle after its first stall cycle. The 40-cycle lead leaves time to free all 16 lists one per cycle. A later cut has fewer cycles but also fewer lists, because the budget keeps the beats still to send within the cycles that remain. Round r's data is thus freed by T(r) + P at the latest and its round slot is empty when it opens again. This matters most at L = 3P, where the fourth strobe after round r's opens the slot again at T(r + 1) itself while a round that fills its budget sends beats until then. A group that is cut ends without ``TLAST``. A stalled decoder therefore never holds a round slot, and the other ports keep their exact cycles.

The release store can still fill behind a stall, because a round is held until T(r) + P while later rounds arrive. Four rounds of one port must then fit in its 512 cells, or admission sends OVERFLOW and MISSING records for the rounds that arrive during the stall (see Receive datapath rules). For example, 16 bitmap patches at d = 25 on one port need 176 cells a round, and four such rounds need 704 cells.

Receive datapath rules
----------------------

The segment checker forwards only segments that passed both checks. The window rules decide which segments are delivered (see the replay protocol document). Each link's checker holds 512 payload bytes and 32 segment descriptors, two of which are kept for segments still arriving, which absorbs a burst that arrives faster than reconstruction takes it. Room is judged once, when the header is taken, so a segment finds room only if a descriptor is free and enough of the 64 eight-byte words are free at that cycle for the whole length its header shows, and words that reconstruction frees while the segment arrives do not count. A segment that finds no room is discarded and counted (``LCNT_BUFFER``), its number is NAKed like a lost one, and if its copy finds no room either, the release shows an erasure, never wrong data. A segment that passes is looked up by (link, patch) in the map version of its round. If the entry is disabled the segment is discarded and counted (``LCNT_DISABLED``).

Reconstruction reserves the segment's cells in its link's cell store and under the VOQ's cap before it writes the first cell: exactly ceil(count/4) defect cells for RAW in record mode, ceil(n/64) bitmap cells plus a final cell in bitmap mode, and a bound from the length for SPARSE and RICE. The last defect cell carries the patch round's final information, and a separate final cell is sent only for a round with no defect cells. If the reservation fails, the segment is discarded and counted (``LCNT_OVERFLOW``), only a final cell with status OVERFLOW is sent, and the release shows OVERFLOW. If not even that cell fits, nothing is sent and the release shows MISSING. The count rises once per segment in both cases.

Reconstruction keeps a reference store per link for PAIR segments: 4 round slots by 16 patches, each holding the events of one patch round as up to 10 words, with a tag of the full round number, the distance code, the event count and a mask of the words that hold an event. The reference store is keyed by round number, not index. Every DATA segment that passed the CRC-32, was not discarded for its round (``LCNT_WINDOW``, ``LCNT_NUMBERING``) and whose number r is at most 2 behind the current number when reconstruction takes its head writes its events into slot r mod 4 of its patch, whatever happens to its cells: admitted, refused for overflow, released late, or discarded because the map entry is disabled. At the strobe of round q, slot q mod 4 of every patch is invalidated. A write of ``ROUND`` invalidates every slot at the strobe that takes the written number, which is when the round numbers change. Until then the slots still hold rounds of the old numbering, which the rounds in flight may need. Round q's slot held round q − 4, which only round q − 3 could need, and round q − 3's cut-off lies before ts(q) because L ≤ 3P.

A PAIR segment of round r is decoded only if slot (r − 1) mod 4 of its patch is valid and its tag names round r − 1 at the segment's distance, and the mask fits the payload (3 + m ≤ 8 x length). Otherwise the patch round is released as REFERENCE (``LCNT_REFERENCE``, ``IRQ_REFERENCE``) through a final cell, writes no reference, and reconstruction asks for a NAK_REPORT of the segment's sequence number. This holds for a disabled map entry too, which releases nothing but still counts the segment and asks for the report, so that the patch's next round is a key round when the entry is enabled again. A decoded PAIR segment counts in ``LCNT_PAIR`` and is delivered like any other DATA segment, as records or bitmap words. Two segments of one patch can reach reconstruction back to back (a retransmission of round r − 1 right before the original of round r), and the second sees the reference that the first wrote.

A PAIR segment in record mode reserves max(1, ceil((m + floor((8 x length − 3 − m) / c)) / 4)) cells, capped at ceil(n / 4), where m is the event count in the reference tag and c the inner coding's shortest code: the index width for SPARSE and k + 1 for RICE k. With NONE the new-event term is 0. A bitmap port reserves its fixed bitmap cells as for every coding.

A PAIR segment waits at reconstruction until the events of earlier segments of its patch are in the store, which takes at most one cycle per word with an event after their decoding ends; a tag set in the cycle of the check is used at once. It is then checked and reserved, so a retransmission of round r − 1 followed at once by the original of round r is decoded from the reference the retransmission wrote. A PAIR segment of a disabled map entry is decoded for the store like any other DATA segment. If its reference is missing, reconstruction still asks for the NAK_REPORT, because the next round of the patch would fail in the same way, but it counts no REFERENCE erasure, since no patch round is released. A REFERENCE erasure whose final cell finds no room counts in ``LCNT_OVERFLOW`` as well and is released as OVERFLOW or MISSING. A PAIR segment discarded for its age is counted in ``LCNT_WINDOW`` only.

A decoded PAIR segment holds its link's front end for 3 cycles of head, reference check and reservation and one cycle for each further payload word. The walk of the reference words, the inner decoding and the merge run while the payload comes in and overlap the next segments' heads, and the merged words that hold an event go through the RAW decoding at one word a cycle (more for a word with more than four events). In a burst, a PAIR segment on a record port therefore takes one cycle per merged word (a word of D(r − 1)'s mask or a word that holds new events) plus 1, or plus 2 when its last two words are not both ready together, which at d = 25 is within about 1.5 cycles of one cycle per word of the mask plus a quarter cycle per event. ``make test TESTS='recon_ref_pace'`` checks three bursts of 16 PAIR segments at d = 25 against that pace, with 1.5 cycles per segment and 20 cycles for the whole burst to spare, and ``recon_ref_mixed`` prints the time of bursts on record and bitmap ports beside the same rounds coded as RICE3. A bitmap port still writes its fixed cells one a cycle after the earlier cells of its link.

Status that reaches the release store for one patch round is combined: DATA or DATA_RESET overrides every erasure cause, and among erasure causes the latest one wins.

Receive registers
-----------------

The APB4 completer decodes a transfer in its setup phase and answers in the access phase with no wait state. The one exception is a transfer whose setup phase was not seen because it fell in reset or in the two synchronizer cycles. Such a transfer completes in the second cycle after the synchronized release. A transfer whose setup phase comes in the first cycle after the synchronized release completes in the next cycle. Every register is 32 bits wide and must be written with ``pstrb_i`` all ones. A write with other strobes, to an unmapped or read-only address, to a busy forwarding queue or to ``COMMIT`` while a commit is pending is ignored and answered with ``pslverr_o``. A read of an unmapped address returns 0 with ``pslverr_o``. ``pprot_i`` is ignored.

Software takes the addresses, fields and reset values below, and those of the transmit registers, from the C header ``sw/include/ksc_regs.h``. The tests ``regs_header_*`` compare that header with the RTL's packages and read the reset values back over APB.

.. list-table:: Global registers
   :header-rows: 1

   * - address
     - name
     - access
     - fields
     - reset
   * - ``0x000``
     - ID
     - RO
     - ``0x4B534331``
     - ``0x4B534331``
   * - ``0x004``
     - CTRL
     - RW
     - [0] enable. While clear, arriving segments are discarded and no release words are sent.
     - 0
   * - ``0x008``
     - PERIOD
     - RW
     - [12:0] round period P in cycles, staged
     - 360
   * - ``0x00C``
     - LATENCY
     - RW
     - [13:0] release latency L in cycles, staged
     - 1024
   * - ``0x010``
     - ROUND
     - RW
     - write [15:0]: number of the next strobe's round. Read: [15:0] current round number, [16] a set is pending. The internal round index and the round slots are never written.
     - 0xFFFF
   * - ``0x014``
     - RETRY_BUDGET
     - RW
     - [15:0] cycles a NAK retry needs. A number last seen with a bad CRC-32 is NAKed, when its gap opens, only if now + RETRY_BUDGET <= T(r) − C
     - 512
   * - ``0x018``
     - LANE_CFG
     - RW
     - [3:0] K bad markers, [7:4] M good markers, [15:8] PHY-invalid cycles
     - K 3, M 2, 64
   * - ``0x01C``
     - LANE_ALLOW
     - RW
     - [2l+1:2l] lanes allowed on link l
     - all ones
   * - ``0x020``
     - VOQ_CAP
     - RW
     - [8:0] cells per VOQ
     - 256
   * - ``0x024``
     - IRQ_STATUS
     - W1C
     - [0] restart, [1] lane down, [2] lane up, [3] decoder fault, [4] forwarded write failed, [5] configuration error, [6] numbering error, [7] release word lost, [8] reference erasure
     - 0
   * - ``0x028``
     - IRQ_ENABLE
     - RW
     - same bits
     - 0
   * - ``0x02C``
     - COMMIT
     - RW
     - write [15:0]: switch round R of the staged map, PERIOD and LATENCY. Read: [15:0] switch round, [16] pending, [17] refused, [18] a version is active.
     - 0
   * - ``0x030``
     - LANE_STATUS
     - RO
     - [2l+1:2l] lanes up on link l
     - 0
   * - ``0x034``
     - CYCLE
     - RO
     - [23:0] free-running cycle counter
     - 0
   * - ``0x038``
     - FWD_CFG
     - RW
     - [15:0] acknowledgement timeout in cycles, [19:16] retry limit
     - 4096, 3

.. list-table:: Patch map, staged, at ``0x100`` + 4 x (16 x link + patch)
   :header-rows: 1

   * - bits
     - field
   * - 0
     - enable
   * - 1
     - bitmap mode
   * - 5:2
     - slot on the port
   * - 8:6
     - port

A read returns the staged value. Every entry is 0 after reset.

Commits
~~~~~~~

A write to ``COMMIT`` asks for the staged map, PERIOD and LATENCY to apply from round R. The receiver keeps two versions and the strobe from which the newer one applies, the switch strobe. Every unit picks the version by the round index of the data it handles, so a change at a round boundary never disturbs another patch.

When a commit is applied in round q, the switch strobe is the strobe (R − q) mod 2^16 strobes after the strobe of round q. Without a ``ROUND`` write in between it carries round number R. A ``ROUND`` write, whether it is pending at the apply or written later, changes the numbers of the rounds but not the switch strobe. For example, a commit for round 23 applied in round 20 switches at the third strobe after round 20's. If ``ROUND`` is written with 5 during round 20, that strobe carries round 7, and rounds 5 and 6 still use the older version.

A commit is held, with the pending bit set, until the fourth strobe after the previous switch strobe, when no open round uses the older version any more. It is then checked and applied, or refused with the refused bit and ``IRQ_CONFIG_ERROR``. A commit written after that strobe is not held, however many strobes or ``ROUND`` writes have come since. The check reads one map entry a cycle, so it is decided at the earliest 16 x ``NUM_LINKS`` + 1 cycles after the access phase of the write, the cycle in which ``pready_o`` completes it (16 x ``NUM_LINKS`` + 2 cycles after its setup phase). A held commit is decided two cycles after the ``round_strobe_i`` pulse that ends its hold, or at that earliest cycle if it is later. It is refused if two enabled patches share a slot on one port, if an enabled patch names a port at or above ``NUM_PORTS``, if L > 3P, if L < 64, if P is outside 360 to 4,096, or if R is not after the current round q when it is decided, that is, if (R − q) mod 2^16 is 0 or at least 2^15. A ``COMMIT`` for the next round is therefore applied only if the strobe of that round comes at least 16 x ``NUM_LINKS`` + 1 cycles after the access phase of the write. At two links, a strobe 33 cycles after the access phase (34 after the setup phase) is accepted, and one 32 cycles after it is refused. A ``ROUND`` write while a commit is held changes the values of R that it accepts. A refused commit leaves the active versions as they were. Until the first commit is applied, no slot is used on any port.

Forwarding to the transmitter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each link has a one-deep forwarding queue at ``0x400`` + 16 x link.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - ``0x0``
     - FWD_DATA
     - RW
     - [31:0] data of the next write
   * - ``0x4``
     - FWD_ADDR
     - RW
     - write [7:0]: send FWD_DATA to this transmit register. Read: last address.
   * - ``0x8``
     - FWD_STATUS
     - RO
     - [0] busy, [1] acknowledged, [2] failed, [3] refused by the transmitter, [15:8] tag of the last write, [19:16] attempts
   * - ``0xC``
     - TX_STATUS
     - RO
     - the link's last STATUS payload: byte 0 in [7:0] (restart [0], return lane locked [1], active-lane mask [3:2], enabled [4]) and DROP notices (bytes 2 and 3) in [31:16]

Every forwarding register reads 0 after reset. The refused bit is set by any WRITE_ACK status other than 0 (done).

A write to FWD_ADDR takes a new tag and sends a WRITE message. The transmitter applies the write before it sends the acknowledgement, so once the acknowledged bit is set the write has taken effect. If no WRITE_ACK with that tag arrives within the timeout, it is sent again, up to the retry limit, and then the failed bit and ``IRQ_FWD_FAIL`` are set. A write is thus sent at most retry limit + 1 times, and the attempts field counts the sends, up to 15.

Counters
~~~~~~~~

Counters are 32 bits, start at 0 after reset and saturate. A write of any value clears a counter. If a clear and an increment meet in one cycle, the clear wins. Link l's counters are at ``0x800`` + 64 x l + 4 x index and port o's at ``0xC00`` + 32 x o + 4 x index.

.. list-table:: Link counters
   :header-rows: 1

   * - index
     - name
     - counts
   * - 0
     - SEGMENTS
     - segments that passed both checks
   * - 1
     - HEADER_BAD
     - headers that fail the header check (CRC-7 or field rules) where a header is expected, at the first byte that is not idle after a segment or after a marker pointer that ends a search. Candidates tried during the search that follows are not counted, so a failed header followed by idle bytes and a good segment counts once.
   * - 2
     - CRC_BAD
     - CRC-32 failures after a good header
   * - 3
     - MISSING
     - numbers marked missing by the gap rule
   * - 4
     - DUPLICATE
     - duplicates discarded
   * - 5
     - NAK_SENT
     - NAKs sent (NAK_REPORTs are not counted)
   * - 6
     - REPLAY_OK
     - replays delivered
   * - 7
     - NUMBERING
     - segments before their strobe
   * - 8
     - WINDOW
     - segments of rounds outside the window
   * - 9
     - OVERFLOW
     - segments that failed VOQ admission
   * - 10
     - LANE_DOWN
     - lane-down events
   * - 11
     - RESTART
     - restart flags seen, one per transmitter reset including the first after power-up
   * - 12
     - BUFFER
     - segments lost because the segment buffer was full
   * - 13
     - DISABLED
     - segments of patches not enabled in the map
   * - 14
     - PAIR
     - PAIR segments decoded
   * - 15
     - REFERENCE
     - PAIR segments released as REFERENCE

.. list-table:: Port counters
   :header-rows: 1

   * - index
     - name
     - counts
   * - 0
     - FAULT_CYCLES
     - cycles with a beat presented and ``TREADY`` low
   * - 1
     - STALL_DROPS
     - patch rounds dropped because a stall passed their turn
   * - 2
     - LATE
     - late beats
   * - 3
     - ERASURES
     - release records other than UNUSED, DATA and DATA_RESET
   * - 4
     - DELIVERED
     - patch rounds sent as data
   * - 5
     - BUDGET
     - patch rounds announced OVERFLOW for lack of port cycles
   * - 6
     - WORD_DROP
     - release words pushed out of the port's word queue by a stall

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APB clear and hardware increment of one counter in a cycle
     - the clear wins
   * - APB write to IRQ_STATUS and a new event on the same bit in a cycle
     - the bit stays set
   * - ``ROUND`` write and a strobe in one cycle
     - the strobe takes the old counter rule, and the written number goes to the next strobe
   * - ``COMMIT`` write while a commit is pending
     - refused with ``pslverr_o``
   * - two forwarded writes to one link
     - the second is refused with ``pslverr_o`` while the first is busy; writes to different links proceed independently
   * - NAK replay, new segment, proactive copy, acknowledgement and status ready in one cycle
     - taken in that priority order
   * - two NAKs for one sequence number
     - the first queues one retransmission; the second is ignored and counted
   * - release word and a data or late beat due in one cycle
     - the release word goes out; the other waits
   * - cells of two links for one port in one cycle
     - the crossbar passes one; the other waits, and every waiting pair is served at least once every N cycles while the port has credit
   * - two patch rounds on one port
     - sent in slot order, whatever their arrival order
   * - staged map write and a commit in one cycle
     - the write is taken into the staged map before the commit copies it

Reset of one build
------------------

A reset of the transmitter alone looks to the receiver like a lane loss. The receiver's open rounds of that link end as erasures, its lanes relock, and it sees the restart flag in the markers. It then takes the next original segment's number as its new expected number, with no NAKs, counts ``LCNT_RESTART`` and raises ``IRQ_RESTART``, so software can rewrite the transmit registers, which reset to their defaults.

A reset of the receiver alone leaves the transmitter sending. The transmitter sees its return lane drop and sends no retransmissions until it relocks. The receiver's registers return to their reset values, so software must configure and commit again. Until the first commit no release words are sent.
