Design review
=============

The architecture plan was given, with the requirements, to reviewers who had no part in it. They worked concrete cases through it and reported only faults they could show. A second reading of the plan later added six cases (R1 to R6), and the protocol models found four more (M1 to M4). Each row below gives the failing case, its severity, the fix now in the design and the test or run that covers it. "Planned" means the test is named but does not yet exist or does not yet reach that case, and the README's known-issues list names every planned row. A test named here that fails on the design is in that list too.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - Two d = 25 patches from two links share a bitmap port. With one list per round the crossbar interleaves their words, and a bitmap beat has no patch tag, so each patch's bitmap is half the other's.
     - high
     - The release store keeps one list per (round slot, patch slot) and drains them in slot order.
     - release unit test, bitmap case with two links
   * - 2
     - Input 0 asks ports 1 and 2, both grant, it accepts port 1. Decrementing at grant leaves VOQ(0,2) at zero with its final cell still stored, so that pair erases every round from then on.
     - high
     - Occupancy is decremented only for the accepted match, and an assertion ties each counter to its list length.
     - crossbar unit test, multi-grant cycles; the cell store assertions
   * - 3
     - Sixteen patches on one port are released at T to T + 15, not at exactly L.
     - high
     - One release word at exactly T(r) with a 4-bit record per slot. Counts move to the patch beats.
     - release unit test; release-cycle check of the top-level runs, at full width in ``top_full_width``, ``top_full_hot`` and ``top_full_pairs``
   * - 4
     - The marker at a block start would have to point at a header the coder has not sized yet, so the transmitter would hold a whole block.
     - medium
     - The pointer names the first byte after the segment in flight, or carries the no-boundary code.
     - top-level runs, the checker parses every marker pointer
   * - 5
     - A d = 25 RAW segment with 25 defects reserves the worst case of 157 cells, which no useful VOQ cap allows.
     - medium
     - The segment checker counts RAW set bits while it stores the segment, so the reservation is exact.
     - top-level RAW runs at d = 25 (``top_raw_d25``) and forced RAW on two lanes (``top_forced_modes``); the forced-RAW run at 4% is planned
   * - 6
     - A header hit sends the receiver to the next marker, losing about six good segments, and a replay landing at the pointer resets E, so segments are delivered twice.
     - high
     - Byte-wise search for a header whose number lies just ahead of E, the gap rule for skipped numbers, replays never rebase E behind it, relock keeps E.
     - protocol model; segment checker unit tests of the search, false candidates and a replay found by the search (``rxlink_*``); top-level header errors ``top_hdr_crc7_old_seq``, ``top_hdr_proactive_copy``, ``top_hdr_last_segment``, and random word errors in ``top_link_errors_all`` and ``top_link_errors_lane0``
   * - 7
     - The single LANE message is corrupted, so the transmitter keeps striping over a dead lane, and an inactive lane sends nothing, so it never comes back.
     - high
     - LANE repeats every return-lane block while the marker mask differs, and inactive lanes carry markers and idle.
     - segment checker unit test of a mask change with the first LANE messages ignored; ``top_lane_loss``, ``top_lane0_loss_mid``, ``top_lane1_loss_mid``; ``top_link_errors_return`` (LANE messages lost while a lane is down)
   * - 8
     - With a 300-cycle channel the forwarded round number reaches the transmitter one strobe late, so rounds are labelled one low and wrong data is released.
     - high
     - The readout's tags number the rounds, the transmitter keeps no round counter, the receiver sets its counter locally, and a segment that arrives before its strobe is an error.
     - ``top_wrap``
   * - 9
     - A NAK retry costs three channel trips, so with L = RTT + 384 only about 75% of retries fit at D = 100 and 4%.
     - high
     - The retry-fit condition is stated, and late segments get one proactive copy in spare lane cycles.
     - ``top_uc4_short_1pct``, ``top_uc4_short_4pct`` print the recovery rate (both below 99%, known issues); ``make accept`` holds the long runs, not yet run
   * - 10
     - One lane at 2% runs at 92% before markers, replays and status, so the worst round takes 422 to 511 cycles.
     - medium
     - Status goes only in idle cycles, lane priority is fixed, and the density sweep sets L near 3P.
     - ``make sweep`` (one lane reaches 2.0% at 200 rounds per point); ``top_density_8l_1l_020``
   * - 11
     - The request, grant and accept loop through the 9-bit VOQ counter takes about 2.55 ns of the 2.78 ns clock before wires.
     - medium
     - Registered empty and two-or-more flags keep the adder out of the loop, and credits work the same way.
     - ``make synth`` of the receive build at 8 x 8
   * - 12
     - A header byte error equal to the CRC-7 polynomial passes the check with an old sequence number. The CRC-32 fails, the old number is set pending, and its replay delivers it twice.
     - high
     - A CRC failure may only touch E, numbers ahead of E or missing entries. A received entry never returns to pending.
     - protocol model; proof ``window-once``; ``rxlink_case2``; no-duplicate check of the top-level checker
   * - 13
     - Decoder 0 holds TREADY low, its VOQs fill, reconstruction stalls, and every other port of that link loses data.
     - high
     - A stall holds one beat, passed patch rounds are dropped and counted, round r is freed by T(r) + P, and reconstruction never stalls.
     - release unit test, stall case; ``top_decoder_stall``
   * - 14
     - One corrupted marker drops a lane for good, and the rest of a 4% run becomes drops.
     - high
     - A lane goes down after K bad markers and up after M good ones, and two-lane mode is asked for again automatically.
     - segment checker unit tests of lane loss and relock; ``top_uc1_short`` (word errors on both lanes of 8 links also hit markers); the 20,000-round run of ``make accept`` is not yet run
   * - 15
     - Remapping a patch onto a port renumbers the ranks, so untouched patches move.
     - medium
     - Every patch has a programmed slot, unique on its port, and a clash refuses the commit.
     - control unit test (slot clash refused); ``top_config_change``
   * - 16
     - A second commit inside the four open rounds of the first needs a third map version.
     - medium
     - A new commit is held, with a pending bit, until the previous switch round is four rounds old.
     - control unit test (second commit held)
   * - R1
     - A readout-flagged round is an erasure, but its untrusted results become the history, so the next round's events are computed from them and released as DATA.
     - high
     - A flagged round leaves the history invalid, so the next round is a HISTORY erasure.
     - ``top_erasures``
   * - R2
     - Sixteen d = 25 patches on one port in an 8% burst need 416 beats after their release word, but only 359 cycles remain before the next one, so the last slots are cut off.
     - medium
     - At the cut-off the release unit adds up the beats in slot order and announces every slot that can't finish as OVERFLOW.
     - release unit test, beat budget case
   * - R3
     - After an outage of 64 or more numbers, good new originals fall behind E and are discarded as duplicates for many rounds.
     - high
     - Originals are sent once, so a good original behind E is delivered, E moves past it and the window is cleared without NAKs.
     - protocol model; segment checker window tests; ``top_outage_64``
   * - R4
     - A proactive copy arrives intact after its original's header was destroyed. The entry is neither pending nor missing, so the copy is discarded and the round erases.
     - high
     - A good replay ahead of E is handled like an original, with the gap rule.
     - protocol model; ``top_hdr_proactive_copy``
   * - R5
     - A header error in a round's last segment is seen only when the next round's first segment arrives, too late for a retry.
     - medium
     - A STATUS segment follows once the queue of new segments has been empty for 16 cycles, and its sequence field lets the gap rule see the loss within the round.
     - protocol model; ``rxlink_hint_budget``; ``top_hdr_last_segment``
   * - R6
     - With two patches of every link on each port, about 47 cells reach one port at once at 1%, so the latency budget is exceeded.
     - medium
     - The last defect cell carries the final information, and a separate final cell is sent only for rounds with no defect cells.
     - ``top_latency_8l_2l_010`` and ``make latency`` (worst 128 cycles against 96, a known issue)
   * - M1
     - After a transmitter reset with a lost restart marker, a NAK left over from the old run is answered before the new segment of that number has gone out. The retransmission is delivered, and the original then arrives behind E and is delivered again.
     - high
     - Only an entry whose original has started on the lanes answers a NAK.
     - protocol model (message model, case 1)
   * - M2
     - A segment with a bad payload carries a header that passes its check with a number a few ahead of E. Moving E there lets a pending copy of an older number land ahead of E, and it is delivered twice.
     - high
     - A CRC failure never moves E and sends no NAK of its own. Its number is kept as a hint for the retry budget.
     - protocol model (cases 2 and 2a)
   * - M3
     - A proactive copy waits behind newer segments while two of them are lost. When the gap rule moves E, the copy lies ahead of E and is delivered a second time.
     - high
     - Assigning number n retires entry n − 64, and number n is assigned only once n − 64 has started on the lanes.
     - protocol model (case 3)
   * - M4
     - If the window were read in one pipeline stage and written in the next, back-to-back originals would read a stale E and NAK a number that was just delivered.
     - medium
     - The segment checker reads and writes the window in the cycle a segment ends, and segment ends are at least 4 cycles apart. A pipelined window must bypass every stage-2 write.
     - protocol model (pipeline model, cases 4 and 5); the top-level checker fails a link whose NAKs of clean originals exceed its segment-buffer losses
