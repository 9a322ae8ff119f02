Kagu-SCL replay protocol
========================

Every link runs its own replay loop. The transmitter can replay a segment from its transmit store until the segment's deadline has passed or newer segments have been written over it, and the receiver tracks sequence numbers in a window below the next number it expects. When a number goes missing or a segment fails its CRC-32, the receiver sends a NAK on the return lane and the transmitter answers it with one retransmission. Segments that end late in their round are also sent a second time without being asked. A segment is never sent more than twice, and one that still does not arrive becomes an erasure at release. It is never delivered twice.

The rules below are the ones the RTL must implement. We model-checked them before the RTL was written, and the checker found three ways in which the first version of the rules could deliver a segment twice. The rules here already contain the fixes, and the section *What the models found* shows each failing case. Frame formats, registers and the timing of STATUS segments are in *Kagu-SCL interface specification*.

Transmit side
-------------

DATA, ERASURE and DROP segments are numbered in the order they are built, from 0 after reset, modulo 128. CONTROL segments consume no number. Every number has an entry in the 128-entry replay index:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - start, length
     - where the segment lies in the transmit store
   * - round
     - the round whose deadline applies to the segment
   * - sent
     - the first byte of the original has gone out on the lanes
   * - replayed
     - a retransmission or a proactive copy has been booked for this entry
   * - copy booked
     - a proactive copy has been booked and not yet taken for the lanes
   * - live
     - the entry can still be retransmitted. It stops being live when its deadline reference plus ``SEND_DEADLINE`` has passed, when it was sent as a DROP, or when 64 newer numbers have been assigned.

A NAK for number n books exactly one retransmission, with the replay flag set, if entry n is live and sent, and either not yet replayed or replayed only by a copy that is still booked. In the second case the copy is withdrawn and the retransmission goes out in its place, at NAK priority. The entry then becomes replayed. Every other NAK is ignored and counted in the STATUS payload, and so is a NAK that finds the transmitter's queue of 8 NAKs full. A booked retransmission or copy that has not started when its entry stops being live is dropped, and a dropped retransmission is counted there as well, as an ignored NAK. So a replay is taken for the lanes only if its first byte can leave before the deadline reference plus ``SEND_DEADLINE``.

The transmit store is a circular store of 2,048 bytes, and the writer waits only for segments that have not yet gone out and for the replay being read. A replay is therefore also given up when more than 1,930 bytes have been written since its segment's first byte, because the writer could overtake it while it is read. A retransmission given up this way is counted as an ignored NAK.

The deadline must end a segment's replays before the store does, so ``SEND_DEADLINE`` is capped at 965 cycles, the time in which two lanes send 1,930 bytes at two bytes a cycle. The transmitter refuses a larger value with WRITE_ACK status 3 and keeps the value it had, and the register resets to the cap. The store holds only payloads, while the lanes also carry the header and CRC of every segment and the markers, so at full rate the stored bytes take longer than that to go out. With 78-byte payloads back to back on both lanes they take about 1,090 cycles. Within the cap a live entry can still be overwritten before its deadline if more than 1,930 bytes of payload are written behind it in that time. That needs the lanes to carry originals nearly all the time from its start to its deadline with more segments still waiting, or DROP notices that skip stored payload, and both mean that the transmitter is offered more than its lanes carry. No use case comes near that, since three rounds at 4% on two lanes hold about 940 payload bytes. For example, with ``SEND_DEADLINE`` = 965, both lanes full of 78-byte segments and two more waiting, a NAK that arrives 120 cycles before a segment's deadline still gets its retransmission out 77 cycles before it (``make test TESTS=txlink_store_deadline`` on commit ``5083225``). The same testbench run with ``SEND_DEADLINE`` = 1,150 on the RTL before the cap, which took any value, lost the retransmission.

A segment that ends after its deadline reference plus ``RETRY_HORIZON`` gets one proactive copy, unless a NAK has already booked a retransmission. The copy is booked, and the entry marked replayed, when the original ends. Booked copies go out newest first, in cycles that nothing of higher priority needs. A dense round leaves too short a gap before its deadline for all of its copies, and newest first spends that gap on the last segments of the round, which are the ones that no NAK can save. An older copy that is still waiting when its NAK arrives gives way to it, as above. Like every segment but a retransmission, a copy is taken for the lanes only when little is queued ahead of it (see below), so a NAK that arrives while copies go out waits behind one copy at most. The transmitter keeps the numbers of the last 16 bookings, and a booking pushed out of them keeps only its NAK. A segment that can no longer end before its deadline is replaced by a DROP notice with the same number and no payload. Its entry answers no NAK.

Number n is assigned only once the segment with number n − 64 has started on the lanes, and assigning n retires entry n − 64. Together with the rule that only sent entries answer NAKs, this keeps every copy of a number that can still be on the link within the receiver's window.

The lanes carry, in this priority: NAK retransmissions, new segments, proactive copies, write acknowledgements, STATUS, idle. A STATUS segment is sent only when no new segment is waiting, and its sequence field holds the next number the transmitter will assign, so every lower number has already gone out. After a transmitter reset the index is empty, numbering starts again at 0, and the markers of the first 8 blocks carry the restart flag.

The priority applies to every segment that has not yet been taken for the lanes. The framer passes segments to the lane transmitter through a byte queue, and it takes a new segment, a copy, a write acknowledgement or a STATUS segment only once 8 bytes or fewer are queued on one lane, or 16 on two. That is eight lane cycles in both cases, which covers the few cycles from the decision to the first byte on the lanes, so segments still leave back to back. A retransmission is taken as soon as the NAK queue and the index read let it, three cycles after the return-lane receiver passes its NAK on. Counted from the cycle in which the receiver passes the NAK on, the retransmission waits only for the following:

* the segment that is on the lanes when the NAK arrives,
* at most one more segment, which was taken before the NAK and starts on the lanes within 12 cycles of it.

It then follows the segment ahead of it with no idle byte between them. On idle lanes its first byte leaves within 8 cycles of the NAK. A marker that falls in between adds its 4 words to each of these figures. For example, a NAK that arrives 10 cycles into a segment of 49 bytes (40 of payload) on one lane, with new segments waiting, has its retransmission start right behind that segment, about 39 cycles later. Had it arrived in the last few cycles of that segment, the next new segment would already have been taken, and the retransmission would follow that one instead.

``make test TESTS='txlink_nak_*'`` checks these bounds on one lane and on two, with short segments waiting and STATUS segments between bursts. On commit ``5083225`` the latest that a segment ahead of a retransmission started was 9 cycles after the NAK, and on idle lanes the retransmission started 6 cycles after the NAK, on one lane and on two.

Recovery budget
---------------

A hit segment is saved either by a NAK retransmission or by its proactive copy. ``RETRY_HORIZON`` decides which of the two a segment relies on, so it must be set where NAK retries stop fitting. Take a segment that ends on the lanes t_end cycles after its deadline reference, on a channel with a delay of D cycles each way. Its NAK reaches the transmitter about t_end + 2D + 24 cycles after the reference. The 24 cycles are the NAK loop: the gap shows at the receiver only when the next segment or STATUS ends, the NAK then waits its turn on the return lane, and its retransmission waits for the segment already on the lanes. A retry therefore starts in time only if t_end + 2D + 24 <= ``SEND_DEADLINE``, and ``RETRY_HORIZON`` must be at most ``SEND_DEADLINE`` − 2D − 24, so that every segment ending later gets a copy. A lower horizon only books more copies, which use idle lane cycles.

The default ``SEND_DEADLINE`` is L − D − 128, the one-way delay and the receive allowance of 128 cycles (the receive pipeline and C) taken from L. With L = 2D + 384 the rule becomes t_end + D + 24 <= 256, so the horizon is at most 232 − D: 132 cycles at D = 100 and 32 at D = 200. Note that the shorter form t_end + D + loop <= 384 − C holds only when C stands for the whole allowance of 128 cycles. With C read as the release cut-off alone (32 cycles) it allows 96 cycles more. The use case 4 cases at D = 100 set 90, which is inside both forms, but at D = 200 a horizon of 90 leaves the segments that end 33 to 90 cycles after the reference with neither a retry nor a copy, because their NAKs arrive about 420 cycles after they end, past ``SEND_DEADLINE`` = 456 (``top_pair_long_delay`` runs this channel with the horizon of the rule). The 24 cycles hold at 1% on two lanes. Longer segments lengthen the loop, because the next segment takes longer to show the gap and a retransmission waits longer for the lanes, so at higher density the retries stop fitting earlier still.

At the densest point of use case 4 the retries and the copies both run out of time within the round. Take 4% density on two lanes, a channel delay of 100 cycles each way, L = 584 and ``SEND_DEADLINE`` = 356. The 16 segments of a round leave each link back to back, the first ending about 54 cycles after the strobe and each later one about 14 cycles after the one before, so the lanes are busy until about 270. A NAK leaves the receiver about 123 cycles after the segment it names ended on the lanes, because the gap shows only when the next segment ends, and it reaches the transmitter about 100 cycles later. Its retransmission then starts behind the segment on the lanes and at most one more (*Transmit side*), so it can start before 356 only for the first four segments of the round. The copies have to fit between about 270 and 356, which holds five or six of them, and newest first gives those to the last segments. Segments 5 to 10 of the round get neither. Over 10,000 rounds (``make accept``) 61.97% of the hit segments were recovered at 4% and 99.90% at 1%, and the 300 rounds of ``make test TESTS='top_uc4_short_*'`` gave 60.6% and 100% on commit ``687120e``. None was delivered corrupted. A single copy per segment also means that a segment whose original and copy are both hit is lost, which is rare at one word in 10,000.

Receive side
------------

For every link the segment checker keeps E, the next number it expects, and the state of the 64 numbers below E: received, pending (its segment arrived with a bad CRC-32) or missing (nothing arrived). A number s is *ahead* when (s − E) mod 128 is 0 to 63 and *behind* when it is one of the 64 numbers below E. After reset E is 0 and all 64 entries are received.

.. list-table:: Arrivals at the segment checker
   :header-rows: 1
   :widths: 22 39 39

   * - arrival, number s
     - s ahead of E
     - s behind E
   * - good original, or DROP
     - E to s − 1 become missing, each NAKed once. s is delivered (a DROP is recorded, nothing is delivered) and becomes received. E = s + 1.
     - s is delivered and E = s + 1. The window is cleared to received, with no NAK.
   * - first good original or DROP after a marker with the restart flag
     - E = s + 1, the window is cleared to received, s is delivered, no NAK
     - the same
   * - good replay
     - as a good original
     - delivered if the entry is pending or missing, and the entry becomes received. Otherwise discarded as a duplicate.
   * - header check good, CRC-32 fails
     - no change, s is kept as a hint
     - a missing entry becomes pending, otherwise no change
   * - good CONTROL carrying N
     - if N ≠ E, E to N − 1 become missing, each NAKed once, and E = N
     - E = N and the window is cleared to received, with no NAK
   * - CONTROL whose CRC-32 fails
     - discarded
     - discarded
   * - header check fails
     - no change, the search for the next header goes on
     - no change

A good original behind E can only follow an outage of 64 or more numbers, because originals are sent once. Delivering it and clearing the window keeps a healthy link delivering after such an outage. The restart flag matters for the other case, where the first numbers after a transmitter reset happen to lie ahead of the old E. Without it the receiver would NAK numbers of the old run.

A CRC failure never moves E and sends no NAK of its own, because a header with a bad payload can carry any number that passes its 7-bit check. The number it shows is kept as a hint. When a later good segment or STATUS marks that number missing, its entry is marked pending instead, and its NAK is sent only if now + ``RETRY_BUDGET`` <= T(r) − C. Every other missing number is NAKed unconditionally, and the transmitter applies the deadline. The hint can only change an erasure's cause or hold back a NAK, never a delivery, so a corrupted hint is harmless.

Each number is NAKed once. A NAK that finds the return-lane queue full is dropped and counted like a lost one. A received entry never returns to pending. A lost NAK or a lost retransmission ends as an erasure at release.

A NAK is sent only while its entry is missing or pending. The checker keeps one NAK request per window entry and sends them one at a time, so the NAKs of a long gap take a while to go out, and in the meantime an arrival can make their entries received. A NAK still waiting for a number that has arrived is withdrawn, and so is every waiting NAK when the window is cleared. For example, take a transmitter restart whose marker has arrived. A good CONTROL carrying a number 11 ahead of the old E marks 11 numbers missing, and three NAKs have gone out when, four cycles later, the first original of the new run clears the window and withdraws the other eight. Nothing is lost by this. The withdrawn numbers belong either to the old run, which the restarted transmitter can no longer replay (its index is empty, and it ignores a NAK of a number it has not sent), or to the new run ahead of its first segment to arrive, which the restart rule gives up anyway. Every entry is received after the clear, so a retransmission that such a NAK brought back would be discarded as a duplicate, as the three that did go out may be. The other two clears, a good original and a CONTROL behind E, follow an outage of 64 or more numbers or a lost restart marker, so a waiting NAK then names an entry that the transmitter has retired or never sent. A withdrawn NAK is not sent as a NAK_REPORT either. Under pair coding a segment lost this way can cost the next round of its patch a REFERENCE erasure, the bound that a lost NAK has too (*Key rounds*). The case is the Verilator run of ``rxlink_disabled_two_lane_seed34``, which withdraws those eight NAKs. The simulator draws another stream from the same seed, in which no NAK is withdrawn.

For example, take E = 10 with segment 10 ending late, so its copy is booked. Segment 10 arrives and is delivered, so E = 11. Segment 11 is lost and 12 arrives intact, so 11 becomes missing and is NAKed, 12 is delivered and E = 13. The copy of 10 arrives next and is discarded because entry 10 is received. The retransmission of 11 then arrives and is delivered.

Header search
-------------

The checker expects a header right after each segment, or after idle bytes. When the header found there fails its CRC-7 or the field rules, the checker counts a header-check failure and searches the following bytes for the next header. A *candidate* is any five bytes that pass the CRC-7 and the field rules and carry either a number 0 to 15 ahead of E (``KSC_SEARCH_AHEAD``), or the replay flag and a number behind E whose entry is missing or pending. The second kind lets a retransmission that arrives during a search be taken, since otherwise its number ends as an erasure although a clean copy arrived. While the restart flag is armed, an original or DROP of any number is also a candidate, because E still belongs to the old run and none of the new run's numbers need lie ahead of it. Candidates are tested at every byte position, two positions per cycle. A candidate is taken only when the CRC-32 at the end of the length it shows passes, and a failed candidate changes nothing in the window.

A false candidate's length can cover the real header behind it, so the checker follows two candidates at once:

* The first candidate found is followed from its header on. A candidate found while one is open is followed beside it.
* A candidate found while two are open replaces the older of the two.
* A candidate whose CRC-32 passes is taken, and any other open candidate is dropped. One whose CRC-32 fails is dropped, and a younger one goes on alone.
* With no candidate open, a marker with a pointer ends the search (see the block format in *Kagu-SCL interface specification*).

So a real header is found however many false candidates ahead of it cover it, because each newer candidate pushes out the oldest. The bound is on the other side. A real header is lost only if two further candidates start inside its own segment before it ends, that is, if its payload and CRC bytes hold two false headers that pass all three checks. A search that loses its header goes on to the next header, or to the next marker pointer, and the numbers it skipped are NAKed by the next segment taken, as for any loss.

For example, take E = 20 with the header of segment 20 hit. A candidate F1 with number 22 starts 10 bytes into segment 20 and shows 60 bytes. A second candidate F2 starts 20 bytes in and shows 70 bytes. The real header of segment 21 follows segment 20 at byte 35, while both are open, and replaces F1. The CRC-32 of segment 21 passes at its end, so it is taken, F2 is dropped, and 20 is NAKed as missing.

A header taken at its expected place can also be false. A byte error equal to the CRC-7 polynomial on its last byte passes the check and changes the length by one, and errors in three or more bits can change it by more. A segment that follows with no idle byte then starts inside the span of the false length. For that reason the search also runs beside every header taken at its place, from the header's second byte on:

* A candidate found while such a header is open is followed in the second tracker. A newer candidate replaces it there, and the header taken at its place is never replaced, so a clean segment can't be lost to false headers in its own payload.
* If the header's CRC-32 passes, it is taken and the candidate is dropped. If the candidate's CRC-32 passes first, the candidate is taken and the header is dropped without a record.
* If the header's CRC-32 fails, it goes to the window as a CRC-32 failure (its number is kept as the hint). An open candidate then goes on as the search. With none open, a candidate whose header ends on the last byte of the failed span, or started in its last four bytes, is still taken, and otherwise the checker expects the next header at the next byte.

The real header of the next segment is then found wherever the false length ends: inside the span it is followed beside the false header, on the last byte of the span or across its end it is taken when the span ends, and past the end it is found at its place or by the search after a header-check failure. The bound beside a header taken at its place is one candidate, not two. A real header inside the span is lost if a further candidate starts after it while the false header is still open, and five random bytes of its own payload that pass the three checks are enough for that. It is also lost if it is not a candidate, for example a segment more than 15 numbers ahead of E.

For example, take E = 10 and segment 10 of 29 bytes with 0x89 on its last header byte, so it shows a length one byte too long and ends on the first byte of segment 11's header. Its CRC-32 fails, 10 becomes the hint, and four bytes later the header of 11 ends and is taken. 11 opens the gap at 10, which becomes pending and is NAKed. No header-check failure is counted. Had the length been five bytes too long, the span of 10 would end on the last header byte of 11, and 11 would be taken on that byte as 10 fails.

When the lanes drop logical bytes (a lane going down, a lane pair falling out of step, or a block whose mask names a lane that is not streaming), the checker has lost its place. A segment that was cut ends at once as a CRC-32 failure, both candidates are dropped, and the checker waits for the next marker pointer, whatever was open. A marker without a pointer (``0x3FF``, or a marker that failed its check) starts a search there instead.

Key rounds
----------

A PAIR segment (pair coding, *Kagu-SCL interface specification*) can be decoded only by a receiver that holds round r − 1 of the same patch. A lost round r − 1 would therefore cost round r too, and every round after it, unless the transmitter hears of the loss in time and codes round r independently, as a *key round*. So every loss is reported, and the transmitter pairs a round only when any report about the round before it would have arrived.

The transmitter keeps two bits of state per patch. The *key-needed* flag makes the next DATA round a key round. It is set at reset and by any of these:

- the patch's pair mode is OFF for the round;
- the round has the reset bit (history reset or distance change), or is the patch's first round after it is enabled;
- round r − 1 was not a DATA round with tag r − 1 (an ERASURE, or a tag break);
- a DROP notice of any segment of the patch;
- a NAK or NAK_REPORT naming a segment of the patch, found through the patch number kept in the replay index entry (a NAK of a number that has left the 64-number window counts as overwritten and sets nothing, while a passed deadline does not matter);
- KEY_INTERVAL pair-coded rounds of the patch in a row;
- the return lane is not locked (every patch, for as long as it lasts);
- a LANE message, or a NAK that arrives while the NAK queue is full, whether or not it would have been queued (every patch, because the transmitter can no longer tell which rounds the receiver holds).

It is cleared when a key round of the patch is coded. The first three causes belong to the round being coded, so they make that round itself a key round, and its next round may pair again. An ERASURE has no coding decision, so the flag it sets waits for the next DATA round. The *pair-ready* state is cleared when the patch's DATA segment is built, and set again NAK_WAIT cycles after that segment's original has ended on the lanes. When several DATA segments of the patch are built before the first has ended, it waits for the last of them, and a DROP notice sent in place of an original counts as that original's end. Round r may pair only if, at its coding decision, the flag is clear and the patch is pair-ready. The coding decision falls 9 cycles after the round's last beat is accepted when the coder is free and that beat's event word holds at most eight events. The coder takes one slice of up to eight events a cycle, so every further slice of that word or of a word still waiting ahead of it adds a cycle, and the coder stops while the framer takes no payload. The decision therefore has no fixed upper bound, but it always comes before the round's segment is built. A flag set after that decision acts on round r + 1, and so does a cause that falls in the cycle of the decision. A retransmission or a proactive copy changes neither bit.

NAK_WAIT must cover a NAK's trip: the receiver's decision on a segment, a loss that shows only at the next header or STATUS segment, the NAK's wait on the return lane, and the channel delay D each way. We set NAK_WAIT = 2D + 128. When the round trip is longer than the spacing of a patch's rounds, pairing simply stops, which is the price of a bounded loss.

The receiver reports every loss that it will not retry. A CRC-32 failure with a good header check whose NAK is held back by the retry budget, and every number marked missing or pending that the rules above do not NAK, is sent as a NAK_REPORT instead, and a PAIR segment that finds no reference at reconstruction asks for a NAK_REPORT of its own number. A NAK_REPORT takes the return lane after the NAKs that are waiting and before WRITE messages. It is sent once, and the transmitter never retransmits for it.

The checker's NAK_REPORTs wait in the window beside its NAKs, one per entry, so none is lost for lack of room. Like a NAK, one that is still waiting when its number arrives (a proactive copy, for example) is not sent, and one that is still waiting when the window is cleared is withdrawn. Reconstruction's requests wait in a queue of 16 per link, one for every patch of a round. A request that arrives while 16 are waiting is dropped. The receive build has no counter for such drops, because the link counter block is full. The REFERENCE erasure behind a dropped request is still counted, unless its map entry is disabled and nothing is released, and the loss stays within the bound below.

For example, take RETRY_BUDGET = 512. Segment 7 of round r arrives with a bad CRC-32, and segment 8 arrives intact 300 cycles before T(r) − C. Segment 8 opens the gap at 7, which becomes pending. The retry can't fit, so 7 is sent as the NAK_REPORT ``04 07 41`` and no NAK of 7 is sent. Had segment 8 arrived 600 cycles before T(r) − C, 7 would have been NAKed as before.

The loss is bounded as follows. A lost round r costs only round r when its NAK or NAK_REPORT arrives, since round r + 1 is then a key round. If that message is lost on the return lane, round r + 1 is released as REFERENCE and its own NAK_REPORT makes round r + 2 a key round. Only if that is lost too do more rounds follow, and KEY_INTERVAL ends the run. A retransmission of round r − 1 that arrives after the original of round r + 1 still decodes from the older slot of the receiver's reference store, which holds four rounds. Nothing is ever delivered from a wrong reference, because a slot's tag names the full round and the distance, no slot outlives four rounds, and the CRC-32 covers the payload.

What the models found
---------------------

The cases below are given at the model's size, with numbers modulo 8 and a window of 4, so "ahead" means 0 to 3 and "behind" means 1 to 4 below E. At full size the same cases occur with 64 in place of 4. Each case is also a directed test for the segment checker and the transmitter.

.. list-table::
   :header-rows: 1
   :widths: 5 45 15 35

   * - case
     - stimulus
     - expected
     - seen, and the rule now in force
   * - 1
     - The receiver is at E = 0. The old run's segment 0 is lost and the STATUS behind it (N = 1) makes the receiver NAK 0. The transmitter resets, builds its new segment 0 and takes the NAK before that segment has gone out. The restart marker is lost.
     - new segment 0 delivered once
     - The retransmission goes out ahead of its original, because NAK replays come first. Entry 0 is missing, so the replay is delivered, and the original then arrives behind E and is delivered again. Only sent entries now answer NAKs.
   * - 2
     - E = 5. Segment 5 ends late and gets a copy. Segment 5 arrives, so E = 6. Segment 6 arrives with a bad payload and a header that passes its check with number 1.
     - segment 5 delivered once
     - Under the first rule the bad header marked 6, 7 and 0 missing and set E = 2. The copy of 5 then lies 3 ahead of E, is taken as new and is delivered again. A CRC failure now never moves E.
   * - 2a
     - A weaker fix for case 2 was tried, which moves E by one on a CRC failure at exactly E. E = 5. Segments 5, 6 and 7 end late, get copies and arrive, so E = 0. The copies of 6 and 7 arrive with bad payloads and headers that show exactly E (0, then 1). The copy of 5 follows.
     - segment 5 delivered once
     - The two bad headers move E to 2, past numbers the transmitter has not sent, and the copy of 5 lands 3 ahead of E and is delivered again. We kept the stricter rule. At full size one such header is enough when a retransmission 64 numbers back is in flight.
   * - 3
     - E = 5. Segment 5 ends late and gets a copy. Segments 6, 7, 0 and 1 go out before the copy, because new segments come first. Segments 7 and 0 are lost.
     - segment 5 delivered once
     - 5 and 6 are delivered, 1 opens the gap and sets E = 2, and the copy of 5 then lies 3 ahead of E and is delivered again. Assigning a number now retires the entry 64 numbers back, which drops the copy.
   * - 4
     - Pipeline without a bypass. Originals 0 and 1 arrive in consecutive cycles at E = 0.
     - 1 delivered, no NAK
     - Segment 1 reads E = 0 before segment 0 writes E = 1, so it marks 0 missing and NAKs it. A later copy of 0 would then be delivered twice.
   * - 5
     - Pipeline with a bypass of E and of the same number only. Original 1 and then a replay of 0 arrive in consecutive cycles at E = 0.
     - replay of 0 delivered
     - Original 1 marks 0 missing, but the replay read entry 0 before that write, when 0 was still outside the window, so its decision rests on a stale value. The model stops at that read. The bypass must carry every write of stage 2.

Models
------

Both models are Murphi files in ``dv/murphi`` and are run by ``make model`` (see *Running the models*).

The message model, ``ksc_nak.m``, holds one link. The transmitter has its replay index, a queue of built segments, deadlines that pass in build order at any moment, proactive copies, DROP notices, STATUS segments and resets with restart markers. The forward lane delivers in order and may lose a segment (which also stands for a destroyed header), corrupt its payload, or corrupt its header so that the check still passes with another number. The receiver may send a NAK_REPORT in place of the NAK of the first number of a gap, for a loss whose retry does not fit, and the transmitter answers a report with no retransmission. The model's return queue stands for the messages that wait at the receiver as well as those on the lane, oldest first, and a clear of the window may withdraw any number of the newest ones, which the receiver has not sent yet. The return lane may lose NAKs and NAK_REPORTs. Each message carries, for the scoreboard only, the run and build index of the segment it holds. The model checks five properties:

* No segment is delivered twice, counted per segment over the whole run, a DROP included.
* A delivered payload is the one built for that number. The receiver never takes an older segment of a number after a newer one, nor a segment of an older transmitter run after a newer one.
* A received entry never returns to pending.
* A NAK_REPORT never causes a retransmission. Every retransmission that the transmitter sends for a NAK was booked by a NAK.
* From every state the link can reach quiescence, with both lanes empty and every transmitter entry resolved (rumur's liveness check), and no state is stuck.

.. list-table:: Sizes of the message model
   :header-rows: 1
   :widths: 40 30 30

   * - parameter
     - design
     - model
   * - sequence numbers, window
     - 128, 64
     - 8, 4
   * - segments per run
     - unbounded
     - 5 from number 5 (one wrap), then one transmitter reset and 3 from 0
   * - forward lane, return lane, built segments waiting
     - set by delay and rate
     - 2 segments, 2 NAKs or NAK_REPORTs, 2 segments
   * - lane faults and lost return-lane messages per run
     - unbounded
     - 2 in all

Three constants in the model, ``NAK_NEEDS_SENT``, ``CRC_FAIL_KEEPS_NEXT`` and ``RETIRE_BEYOND_WINDOW``, select the fixes of cases 1, 2 and 3. Setting one to false makes the run fail again with that case. A fourth, ``NAK_TAKES_COPY``, lets a NAK take the place of a booked copy that has not been sent. It is a rule of the protocol rather than a fix. Set to false, it gives the earlier rule, under which such a NAK is ignored. A fifth, ``REPORT_RETRANSMITS``, set to true makes the transmitter answer a NAK_REPORT like a NAK, and the run then fails on the report property.

The pipeline model, ``ksc_checker_pipe.m``, checks the window update of the segment checker as a two-stage pipeline. Stage 1 reads E, the restart flag and the entry of s. Stage 2 makes the writes of the rules above using the values that stage 1 read. A reference takes the same segments in one step, and after every write the model compares the decision (delivered or not, the NAKed range), E, the restart flag and every entry inside the window. The input is any sequence of originals, replays, CRC failures, CONTROL segments and restart markers, one per cycle or with idle cycles between them. The RTL's pipeline had not been written when this was modelled, so this model states the requirement that the RTL must meet. Stage 1 must see everything stage 2 writes in the same cycle: E, the restart flag, the single entry, the range of a gap and the clearing of the window. ``BYPASS`` selects what stage 1 sees (``BYPASS_FULL``, ``BYPASS_SAME_NUMBER`` for case 5, ``BYPASS_NONE`` for case 4). Only the full bypass passes. Segments on the link end at least 4 cycles apart, so one segment per cycle is a stricter load than the link can present.

Decisions taken in the models
-----------------------------

The rules leave some cases open. The models fix them as follows, and the RTL must make the same choices.

* A replay that arrives while the restart flag is armed is handled against the old E and leaves the flag armed. Only an original or a DROP rebases E.
* A CONTROL segment that arrives while the restart flag is armed is handled by the CONTROL rule against the old E and leaves the flag armed.
* A CONTROL segment whose CRC-32 fails changes nothing, because its sequence field is no segment number.
* A proactive copy is booked, and its entry marked replayed, when the original ends. A DROP entry answers no NAK.
* A NAK that finds a copy booked and not yet sent withdraws the copy and books a retransmission, so the number still goes out at most twice. The RTL withdraws the copy until the cycle in which the copy is taken for the lanes.
* The first restart marker goes out before any segment of the new run. A second one may follow later segments.
* Several booked retransmissions may go out in any order. The RTL may use a FIFO.
* At power-up both ends start at the same number (5 in the first run of the message model, so that its numbers wrap).
* A clear of the window withdraws the NAKs that the receiver has not sent yet, and a withdrawn NAK is not sent as a NAK_REPORT either.
* A NAK_REPORT books nothing at the transmitter, whatever the state of its entry. It only sets the key-needed flag of the entry's patch, which the model leaves out.

What the reduced sizes leave out
--------------------------------

The message model explores 1,220,356 states and the pipeline model 37,596. Through ``make model`` on a shared 8-core machine they took 218 and 26 seconds while other jobs loaded it (load average 22 to 31), inside the five-minute limit of each run. Report-only NAKs and the withdrawal of waiting NAKs made the message model larger. With 6 segments in the first run, as before them, it passed 1,660,000 states in 184 seconds and was still growing, where it had 905,237 states without them, so the first run now has 5 segments. That still wraps the numbers, and at this size each of the three fix constants set to false still ends in a segment delivered twice. To stay that small, the message model leaves out the following.

* Runs longer than 5 segments, more than one transmitter reset and more than 2 faults in one run. An outage of 4 or more numbers therefore happens only across a transmitter reset.
* The builder's wait for the segment 64 numbers back. At most 2 built segments wait, which is fewer than the window, so the wait never applies.
* Time itself. Deadlines pass in build order at any moment, so rounds, release times, the retry budget and the round window of the receiver are not modelled.
* The CRC-failure hint. It only relabels a missing entry as pending and may hold back its NAK, which then becomes a NAK_REPORT. The model lets a NAK_REPORT take the place of the first NAK of any gap, which covers that case and more.
* The order and pace of the receiver's messages. A gap's messages enter the return queue in number order at once, and a clear withdraws them all, some or none. A NAK withdrawn because its own number arrived is left out, since all it spares is a duplicate. The key-needed flag and pair coding are left out too, so the model checks that a report books no retransmission, not which round becomes a key round.
* Everything below the segment level, namely header search, relock, LANE and WRITE messages, write acknowledgements, markers other than the restart markers, and a receiver reset.

The pipeline model uses numbers modulo 6 with a window of 3, which still allows gaps of two numbers and clears. It does not model the NAK queue, stalls or the lane receiver.

Running the models
------------------

``make model`` translates each file in ``dv/murphi`` with rumur, compiles the result with ``gcc -O2 -mcx16`` and runs it with a five-minute limit. Each model passes when its log ends with "No error found". A failing run prints the trace that led to the error, one rule and its changed variables per step. To see a case of the table again, set its constant as described above and run ``make model``.
