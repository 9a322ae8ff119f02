Kagu-SCL architecture
=====================

Kagu-SCL is two builds that share one package. The transmit build (``ksc_tx_top``) sits next to the readout of a cryogenic control ASIC. It turns measurement results into detection events, codes every patch round as one segment and sends the segments over one or two 8-bit lanes. The receive build (``ksc_rx_top``) terminates up to 8 links, checks and rebuilds every segment, switches the defects to 8 decoder ports through a crossbar and releases each patch round at a fixed cycle. Both builds run on one clock, the PHY word clock (360 MHz, 2.78 ns), with one active-low asynchronous reset each.

What is seen at the ports, on the link and in the registers is specified in *Kagu-SCL interface specification* (``doc/interface.rst``). The replay rules are in *Kagu-SCL replay protocol* (``doc/replay.rst``). This page explains how the blocks behind the ports are built.

.. code-block:: text

   transmit build                                   receive build (per link x NUM_LINKS)
   +---------+   +-------+   +--------+   +------+        +------+   +---------+   +-------+   +-----+
   | ingest  |-->| coder |-->| framer |-->| lane |==lanes=>| lane |-->| segment |-->| recon |-->| VOQ |--+
   | history |   | size  |   | replay |   | tx   |        | rx   |   | checker |   |       |   |store|  |
   +---------+   | emit  |   +--------+   +------+        +------+   +---------+   +-------+   +-----+  |
                 +-------+       ^                                       |                            |
                                 |  NAK            return lane           v NAK                         |
                 +--------+   +--------+   <=========================  +-----------+                  |
                 |  regs  |<--| return |                               | return tx |<-- control       |
                 +--------+   +--------+                               +-----------+                  |
                                                                                                      v
                                       per port x NUM_PORTS   +---------+   SBRG crossbar   +----------------+
                                     decoders <== AXI4-Stream | release |<=================| scheduler+switch|
                                                              +---------+                   +----------------+

Shared pieces
-------------

``ksc_pkg`` holds every width, enum and packed struct that crosses a unit boundary: the segment header, the marker, the cells and their tags, the release records, the port beats, the configuration versions and the register addresses. The units use these names, so a field is defined once.

The RAM wrapper ``ksc_ram_1r1w`` has one write and one registered read port. Up to 4,096 bits it is a flop array. Larger arrays are tiled from the ASAP7 ``fakeregfile`` macros when synthesis defines ``KSC_ASAP7_MACROS``, with our own simulation models of the macros in ``rtl/common/macros``. A read and a write of the same address in one cycle return the old word, which the ingest relies on for its read-modify-write of the history.

``ksc_cell_store`` keeps N linked-list queues over one data RAM, with a next-pointer flop array and a free list. It takes one enqueue and one dequeue per cycle, dequeues one queue in consecutive cycles, and splices a whole queue back onto the free list in one step. Its free list starts as a counter over never-used cells, so reset needs no loop over the RAM. It serves both the VOQ store (256 cells, 8 queues per input) and the release store (512 cells, 64 queues per port).

``ksc_lane_align`` finds the marker at any of the 8 bit offsets, locks after M good markers and drops after K bad ones or a long PHY-invalid stretch. It serves every receive lane and the transmitter's return lane.

``ksc_crc32`` is in the shared file list, but only testbenches use it. It runs a CRC-32 over up to ``BYTES`` bytes a cycle: ``start_i`` restarts the CRC with that cycle's bytes, ``valid_i[b]`` marks byte b of ``data_i`` as taken (in ascending order), crc_o is the finished CRC-32 of the bytes so far one cycle after them, and ``state_o`` is the register.

Transmit build
--------------

The **ingest** (``ksc_tx_ingest``) takes one 64-bit beat per cycle. It reads the previous round's word of the patch from the 160 x 64 history RAM and writes the new one in the same cycle, so the XOR needs no bypass. The per-patch history state (reset, valid, invalid) and last round tag decide each round's outcome in the order the specification gives. The ingest passes one event word per beat to the coder, with the round's status on the last word. A round cut short by a beat or a strobe gets a closing word of its own, which is pushed in the same cycle as the word of a beat taken with it. The words wait in a 10-word queue in front of the coder, which an empty queue passes straight through. The room check that drives TREADY counts two words for every beat or strobe between its decision and the queue (in the input stage, in the decode stage and taken in the cycle of the check), and keeps room for one more beat and for a strobe that closes a round.

Each beat's configuration version is picked in the input stage from its tag's distance to the switch round and a registered settled bit. The ingest follows the round known to have begun, which takes the tag of every accepted beat and steps by one at each strobe after it, with a strobe in the cycle of a beat counted ahead of that beat's tag. The settled bit is set once that round lies 4 to 2^15 − 1 rounds past the switch round, and the registers' commit pulse clears it. After a transmit reset no round is known until the first beat, so the strobes before it settle nothing.

For pair coding the ingest also hands the coder the previous round's events of the same beat. They come from a second 160 x 64 RAM, the event history, which is read at the beat's address in the same cycle as the measurement history. It can only be written one cycle later, once the XOR has produced the new events. A read that meets that write at the same address, which happens only when a one-beat round of a patch follows its previous round in the next cycle, takes the written word from a bypass register. A per-patch bit records that the event history holds the patch's last round as DATA. With the tag check and the reset and enable of the round it gives ``prev_data``, which is fixed at a round's first beat, and ``prev_events`` is zero whenever ``prev_data`` is clear, so unwritten RAM words never reach the coder. The pair mode of the round's configuration version goes along, with the unused value 3 read as OFF. Both history RAMs and the event stage sit in ``ksc_tx_ingest_history``.

The **coder** (``ksc_tx_coder``) works in two passes over a 32-word ring of event words. Pass one extracts up to 8 defects per cycle with a pipelined priority structure and accumulates the bit counts of SPARSE and RICE k = 2 to 6 (RAW is fixed by the distance). When a round's last word is in, it picks the shortest coding. Pass two reads the words again and emits the chosen payload through a bit packer, 8 bytes per word. A 10-word gate holds a segment's words until its last word is in and then passes them on consecutive cycles, so the framer can start a segment on the lanes as soon as its first word is stored (cut-through) without ever running dry. Erased rounds become zero-length ERASURE segments with their cause.

The **framer** is split three ways. ``ksc_tx_framer`` writes payloads into the 256 x 64 transmit store, a circular byte store, and fills the 128-entry replay index. ``ksc_tx_sched`` picks the next thing to send in the fixed priority (NAK replays, new segments, proactive copies, acknowledgements, status) and applies the send deadline, replacing a segment that can no longer finish in time by a DROP notice. It has two parts of its own: ``ksc_tx_sched_queue`` holds the NAK queue, the copy stack and the replayed and booked flags of the index, and ``ksc_tx_sched_prefetch`` keeps one prefetched index entry for each of the NAK head, the next new segment and the copy head, and sweeps the index for passed deadlines in the read cycles those leave free. The decision, the job register, the live flags and the tracking of originals on the lanes stay in ``ksc_tx_sched``. For the deadline the scheduler follows the lane transmitter's block word. The prefetch keeps beside each entry its deadline in lane time, so the decision only counts the lane cycles without a marker from now to that limit, turns them into bytes and compares those with the bytes queued ahead and the segment's own bytes. The cycles left in the current block count at its width and every later one at the width of the mask the lane transmitter will take at the next block start (``next_mask_o``, the mask of the last LANE message). The scheduler registers the free words left in the block and a flag for the block's first word a cycle ahead, so that each check adds only a constant picked by the block count and the limit's own free words to that registered room. In its first word a block still reports the previous block's mask, so there the check takes the next mask for the current block as well. ``ksc_tx_emit`` builds the header with its CRC-7, streams the payload from the store, computes the CRC-32 on the fly and appends it.

Beside the index RAM the framer keeps the patch of every entry in flops (128 x 4 bits), with a held bit that is set when the entry is written and cleared when its number is retired, 65 numbers later. The lookup runs on the return lane's sequence field in every cycle, so a NAK of either kind finds its patch one cycle after it arrives without a read port of the RAM, and a NAK_REPORT never enters the scheduler. A deadline that has passed does not stop the lookup, because the receiver may still lack that round. The scheduler reports the DROP notices it decides with their patch, a NAK that finds the NAK queue full, and the end of each DATA original on the lanes (or of the DROP notice sent in its place) with its patch, from the tracking of originals that already books the proactive copies.

The **lane transmitter** (``ksc_tx_lane``) inserts the 4-byte markers at every 256-word block on both lanes, stripes bytes over two lanes or sends them all on one, fills idle cycles with ``0xFF`` and changes the lane mask only at a block start. The **return lane** (``ksc_tx_return``) aligns the return lane and parses NAK, NAK_REPORT, WRITE and LANE messages. A NAK_REPORT has the NAK's length and check and leaves on its own valid signal with the shared sequence field. The **registers** (``ksc_tx_regs``) apply WRITE messages, keep two configuration versions with the switch round, and queue the acknowledgements. KEY_INTERVAL refuses a write of 0 with status 3 and keeps its value, and the pair mode is staged and committed with the other patch fields.

The **pair state** (``ksc_tx_pair_state``) decides which patches the coder may pair. Per patch it keeps the key-needed flag, the run of pair-coded rounds and the pair-ready state, and it drives ``pair_allowed`` from registers loaded with the next state, so a decision or a cause in one cycle already acts on a decision in the next. The flag is set at reset and by every cause of the replay protocol's key rules in the cycle it is seen. The causes that belong to a round (pair mode OFF, the reset bit, a first enabled round, a previous round that was not DATA with the previous tag, and any erasure) are taken from the round's last event word as the coder accepts it, so they make that round itself a key round, and an erased round, which has no decision, leaves the flag for the next DATA round. A NAK of either kind, a DROP notice, a full NAK queue, a LANE message and an unlocked return lane come from the framer and the return lane. A coding decision that did not pair clears the flag and the run unless a cause falls in the same cycle. A decision that paired extends the run, and the flag is set once the run reaches KEY_INTERVAL.

Pair-ready is cleared at every DATA decision of the patch. We count the patch's DATA rounds that are decided but whose original has not yet ended on the lanes, because the coder and the store can hold several rounds of one patch. When that count returns to zero the time is stamped, and the patch is ready again once the free-running time has moved NAK_WAIT past the stamp. A stamp per patch against the shared time takes the place of 16 running counters, and the comparison runs every cycle, so the 16-bit time cannot wrap past it.

Receive build
-------------

Each link has its own lane receiver, segment checker, return-lane transmitter, reconstruction engine and VOQ store. The crossbar, the ports and the control are shared.

The **lane receiver** (``ksc_rx_lane``) runs two aligners, deskews the lanes by up to 16 words by lining up their block starts, and de-stripes by the mask in each block's markers into up to two logical bytes per cycle.

The **segment checker** (``ksc_rx_segment``) parses headers at two bytes per cycle, checks the CRC-7 and the field rules, and stores each segment in a 512-byte flop buffer with 32 descriptors while it computes the CRC-32 and counts the set bits of a RAW payload. The parser (``ksc_rx_segment_parse``) gets its headers from ``ksc_rx_segment_candidate``, which treats the five bytes ending at every byte position as a header, checks them and registers the result, so a header can be taken wherever it ends. Only a segment whose CRC-32 passed leaves the buffer. The buffer is sized for the backlog behind a dense round: a RAW round at 50% density decodes at four defects per cycle, half the lane rate, and the small segments of the next rounds queue behind it. A round of 12 patches of distance 3 to 25 left at most 39 words and 25 descriptors in use (``top_auto_2lane``), where the earlier 256 bytes and 8 descriptors dropped 9 clean segments. The sequence window (``ksc_rx_segment_window``) applies the replay rules in the cycle a segment ends, so it needs no bypass when ends come in consecutive cycles. That happens when a header with a false length fails its CRC-32 one byte before the real segment beside it passes. If both bytes fall in one cycle, the parser holds the second end for a cycle, because the window takes one end per cycle. After a header-check failure, and beside every header it takes at its place, the parser searches byte by byte for a header just ahead of E or for the retransmission of a number the window still waits for (the window's missing and pending entries), following two candidates at once by the rule of the replay protocol's header search, and falls back to the next marker's pointer. When the lane receiver drops bytes, the parser ends a cut segment as a CRC-32 failure and waits for the next marker's pointer. Each tracker writes its payload into its own 10-word region past the buffer's reservation pointer and reserves its words only when its segment ends with a good CRC-32, so a failed segment or candidate leaves nothing to free. A segment taken from the second region carries a flag that makes the buffer skip the first, so a second candidate needs room for 10 words more than its own payload. A segment's last byte at the PHY reaches reconstruction 7 cycles later on one lane, with its sequence number in the descriptor so that reconstruction can ask for a NAK_REPORT of it.

The **timebase** (``ksc_rx_timebase``) counts strobes in a round index that a ``ROUND`` write never touches, and loads slot index mod 4 at each strobe with the strobe cycle, the due cycle and the round number. The window extends a header's 4 round bits by comparing them with the low bits of the four slots' numbers and picking the youngest match, which gives the descriptor both the full number and the index. The compare depends only on registers and the header, so it adds four 4-bit comparators and a 2-bit priority pick to the end cycle. Reconstruction ages segments and tags cells by index, and every unit picks the configuration version by index. The number keys the reference store, so that a PAIR lookup compares full numbers.

The window keeps a second request bit per entry beside the NAK request. When a gap covers the hint of a CRC-32 failure whose retry no longer fits the budget, the entry becomes pending and its report bit is set instead of its NAK bit. One picker serves both, NAK bits first and report bits only when no NAK is waiting, oldest number first, so the NAK handshake to the return lane carries a flag that marks the NAK as a NAK_REPORT. Report bits are withdrawn and cleared by the same events as NAK bits, and with one bit per entry no report is lost for lack of room.

The **return-lane transmitter** (``ksc_rx_return_tx``) sends markers, NAKs, NAK_REPORTs, forwarded WRITEs and, in every block while the transmitter's mask differs from the wanted one, a LANE message. Reconstruction's report requests are one-cycle pulses with no ready, so they go into a 16-entry FIFO (``ksc_fifo``), and a pulse that finds it full is dropped and shown on ``report_drop_o``. Sixteen entries hold one request for every patch of a round, which is what a link sends when a whole round was lost while NAKs still hold the return lane. A waiting NAK from the checker goes first, then the checker's own NAK_REPORT, then the head of the FIFO, then a WRITE.

**Reconstruction** (``ksc_rx_recon``) looks the patch up in the map version of the segment's round, reserves its cells in the VOQ store, and decodes RAW, SPARSE or RICE into cells of four compact records, or into bitmap cells. The last defect cell carries the patch round's final information, so a separate final cell is needed only for a round with no defect cells. A reservation that fails turns into a single OVERFLOW final cell, so reconstruction never stalls on a full store.

Reconstruction is a pipeline of a front end and a back end, so a segment's head, lookup and reservation overlap the previous segment's last codes, records and cells. The front end takes the head word in one cycle and reserves in the next, which is also the cycle in which it starts the decoder (``ksc_rx_recon_decode``) and hands it the first word, if the decoder is free or in its last cycle of the previous segment. Otherwise the segment waits, reserved, for that cycle. The back end (``ksc_rx_recon_pack``) maps each index to (type, row, column) in three stages and packs four records per cell. Every stage carries the layout of its own segment, and the decoder's last cycle sends an end marker down the stages with its records. The tag, port and reservation of each segment wait in a queue of four segment contexts, filled by the front end in segment order. When an end marker leaves the mapper, the packer closes the oldest context: it writes the segment's last cell, or a FINAL cell for a round without defects, and returns the unused part of the reservation one cycle later.

A full cell waits in the packer until the next record or the end marker shows whether it is the last, so the close of a segment can make two cells in one cycle. A four-entry cell queue in front of the enqueue port takes the second. The first cell of a cycle goes straight to the VOQ store when the queue is empty, so the queue adds no cycle unless cells are already waiting. The return of unused cells can then reach the store before the segment's last cell, which is harmless because the cells still queued stay reserved.

A status segment (any status other than DATA and DATA_RESET), a disabled entry and a failed reservation cost the front end two cycles each, the head and the reservation, and the payload word is dropped in the second. A status segment or an OVERFLOW answer puts its context in the queue and an end marker without records into the mapper as soon as the decoder holds no earlier segment, so its FINAL cell follows the earlier segment's cells. A DATA segment behind it starts at the earliest in the cycle that marker goes in. For example, with a RICE segment still decoding, an ERASURE segment and a SPARSE segment can both be looked up and reserved. The ERASURE marker enters the mapper one cycle behind the RICE segment's end marker, and the SPARSE segment starts in that same cycle, one cycle later than it would without the ERASURE segment.

A bitmap segment runs alone. It waits until the back end, the decoder and the PAIR engine are empty and a reference bitmap is free, then decodes into a 640-bit register and writes its bitmap cells and FINAL cell itself (``ksc_rx_recon_bitmap``), since none of its cells can leave before the whole payload is decoded. A RAW payload or a PAIR segment's merged words go out as bitmap cells as they come.

A PAIR segment goes to the **PAIR engine** (``ksc_rx_recon_pair``) instead of the decoder. In the head cycle the front end also looks up the reference tag of round r − 1 of the patch, unless an earlier segment of the same patch is still on its way into the reference store, in which case it waits. A tag that the store sets in the cycle of the lookup is taken at once, which is the bypass for a retransmission of round r − 1 followed at once by the original of round r. The next cycle works out from the tag and the length how many new events the inner code can hold, the reservation's cycle adds the reference's count and caps the sum at the stabilizer count, and the engine takes the segment with its first word in the reservation's cycle, or as soon as it is free. Three things then run side by side. The payload streams into a 640-bit register at one word a cycle. The walk reads the reference words named in the tag's mask, one a cycle, ranks each word's events and deposits the repeat mask bits on them as soon as those payload bits are in. A second decoder reads the new events from bit 3 + m into a 640-bit bitmap as soon as their payload words are in, and an inner stream that ends in the first word starts with that word. The decoder gets a bit count with each word, so the inner stream ends at the payload's last bit, even inside a byte, and its stop rules are those of an independent payload. The engine merges the words in order, each as soon as the walk and the new events are both past it, and hands them to the link's decoder as RAW words, which become records; on a bitmap port the front end writes them as the bitmap cells. The front end is free for the next segment once the payload is in.

The **decoder stage** (``ksc_rx_recon_feed``) keeps the segment order around the one decoder. The engine claims the decoder when it takes a segment and starts it when the first merged word is out and every earlier segment and status marker has gone in, and the engine takes the next PAIR segment in the cycle it merges the last word of the one before. Once the walk and the new events are done, the last two words of a segment on a record port merge in one cycle into a three-entry output queue. A PAIR segment on a record port therefore costs one cycle per merged word, a word of the mask or a word with new events (more where a word holds more than four events), plus one or two cycles of start-up that the next segment does not overlap: at d = 25 and 1% that is within about 1.5 cycles of the architecture's pace of one cycle per mask word plus a quarter cycle per event, the difference being mostly the words that hold new events alone (``recon_ref_pace``). The **reference store** (``ksc_rx_recon_ref``) fills one of two 640-bit bitmaps for each decoded DATA segment, from the decoder's indices or from RAW words, and writes the words with an event into its 640 x 64 RAM through a write register, one a cycle, setting the tag in flops with the last word. With two bitmaps one segment's words drain while the next segment decodes. The RAM's read address comes from a register in the store, so the macros' address pins are driven from a flop. The engine loads it a cycle ahead with the address of its next read, picking among four candidates (the first or second mask word of the segment at its inputs, and the current or next word of the walk under way) with the late start and read signals last. While no walk is under way the register holds the first mask word of the segment waiting at the engine's inputs, which stay put from the sizing cycle on, so the first read still falls in the cycle the engine takes the segment and the pace is unchanged.

The decoder of reconstruction (``ksc_rx_recon_decode``) turns a payload into ascending stabilizer indices, up to four per cycle. For RAW it counts the set bits below every bit of the current word in a log-depth prefix and hands out the four lowest that are left. SPARSE and RICE go through a 128-bit bit buffer that takes a payload word whenever it has room for one, and a first stage cuts up to four codes a cycle from its lowest 64 bits. SPARSE fields have a fixed width, so they are cut at fixed offsets. A RICE code has to be found before the next one can start, so we work out, for every bit of the window, where a code of at most 16 bits that started there would end, and follow the codes from bit 0 through a chain of four one-hot steps. Each step is a narrow AND-OR, which keeps the buffer's shift and the chain inside one cycle. A first code that is longer comes from a scan for the first zero of the window, and a unary run longer than the window is carried over in a counter. A second stage adds the gaps to the last index, applies the stop rules of the interface specification and, once a rule has fired, drains the rest of the segment. It also stops at an index at or above n, which a correct payload never holds. The decode rate of each coding is given in the interface specification's "Receive path delay". The first word of a segment may come with its start and the start may come in the cycle that ends the previous segment, so the decoder itself loses one cycle per segment. Synthesized alone with four lanes (``make synth BUILDS=dec dec_TOP=ksc_rx_recon_decode dec_FILES=dv/unit/recon_decode/recon_decode.f dec_PARAMS=-GIndexPerCycle=4``), the decoder meets 2.78 ns at the slow corner with 22.9 ps of slack by the layout estimate.

The **VOQ store** (``ksc_rx_voq``) answers a reservation in the cycle it is asked, from registered free and reserved counts, and gives back the unused part of a bound after the segment's last cell. The **crossbar** (``ksc_rx_xbar``) runs the SBRG scheduler every cycle: output o prefers input (o − t) mod N, an input with a cell for its preferred output asks only for that one, outputs fall back to the oldest requester by an age matrix, and inputs accept their preferred output or round robin. Occupancy drops only for the accepted match. The request logic reads registered empty and two-or-more flags, so the occupancy adders stay out of the request, grant and accept loop. A cell enqueued in cycle t can be matched at t + 1 and leaves the switch at t + 4. Every waiting pair is served within N cycles while its port has credit.

The **release unit** (``ksc_rx_release``) keeps a 512-cell store with one list per (round slot, patch slot), so each patch round's cells are contiguous and are drained in slot order, and a status table of 4 rounds by 16 slots. At the cut-off T(r) − 32 it decides every slot's record and adds up the beats in slot order against the P − 1 cycles before the next release word. The release word is presented from a registered compare, exactly at T(r). The port holds one beat during a decoder stall and drops the patch rounds whose turn has passed. The scheduler (``ksc_rx_release_sched``) hands the lists that will not be sent, and those of a round whose time has run out, to ``ksc_rx_release_free``, which gives them back to the store one list per cycle. A round's lists and queued beats are dropped as stale only while its index lies one to three behind that of the port's last release word, or equals it after that round's window. The scheduler keeps this as a registered flag per round slot, and it stops judging anything stale at the fourth strobe after the word, by which time every beat of that round is gone. A port that has sent no word for 2^15 rounds or more therefore takes the next round as new. Records travel as 4-bit codes and only DATA and DATA_RESET are told apart, so REFERENCE (11) is stored, combined, counted as an erasure and sent in late beats like every other erasure cause.

**Control** (``ksc_rx_control`` with ``ksc_rx_map``, ``ksc_rx_forward`` and ``ksc_rx_counters``) is the APB4 register file. A commit copies the staged map, period and latency, scans the 128 map entries one per cycle into an 8 x 16 occupancy bitmap to catch slot clashes, and is applied once the previous switch is four strobes old. At the apply the map turns R into the strobe index of the switch, the current index plus (R − round) mod 2^16, so a later ROUND write moves the numbers but not the switch. Two registered flags follow the switch: ``switch_reached`` rises once the timebase's index has been the switch index, and ``settled`` four strobes later, when the map releases a held commit and copies the new version over the old one. Before ``switch_reached`` only the round of the switch index itself takes the new version (the flag rises one cycle after that round's strobe shows). After it the units order a round's index against the switch index by signed distance, which is exact while it matters, because every open round lies within four strobes of the switch until ``settled`` makes the two versions equal. The timebase picks at a strobe with the index it loads and afterwards with each slot's own index, reconstruction with the segment's index and the release scheduler with the index of the round it walks. The 184 counters (16 per link and 7 per port at 8 x 8) live in a RAM with a 9-bit accumulator per counter that is written back round robin, and a read adds the two. Reconstruction feeds the PAIR and REFERENCE counters of its link, and any REFERENCE count raises ``IRQ_REFERENCE``. With 16 counters the link block is full, so its address decode accepts every index. Both blocks check the index against a table of the indexes in use, which stays correct when a block is full. Forwarded writes are sent by address, so KEY_INTERVAL, NAK_WAIT and the pair mode of PATCH_CFG need nothing new at the receiver, and any WRITE_ACK status other than 0 sets the refused bit. The **timebase** (``ksc_rx_timebase``) keeps the round counter, the cycle counter, and the strobe cycle and release time of the four open rounds. It also flags the strobe whose round number came from a ROUND write, in the cycle the new number shows, and that flag clears every slot of the reference stores.

Verification
------------

The transaction-level model in ``dv/model`` is written from the specification. It generates each scenario's stimulus and checks the dumps of the back-to-back testbench in ``dv/tb``: every segment on the lanes with zlib's CRC-32, every release word's cycle, and every delivered defect set. The hardest units have their own testbenches in ``dv/unit``. The replay protocol is model-checked in ``dv/murphi``, the proofs are in ``dv/formal`` and the mutation table is in ``dv/mutants``.
