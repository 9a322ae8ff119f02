Design review
=============

The architecture plan was given, with the requirements, to reviewers who had no part in it. They worked concrete cases through it and reported only faults they could show. A second reading of the plan later added six cases (R1 to R6), and the protocol models found four more (M1 to M4). Rows T1 to T13 are faults found after the release by cases with legal input at the ports. Each row below gives the failing case, its severity, the fix now in the design and the test or run that covers it. "Planned" means the test is named but does not yet exist or does not yet reach that case, and the README's known-issues list names every planned row. A test named here that fails on the design is in that list too. Two later changes to the architecture were reviewed the same way, and their rows, some with the fix still open, are under *Later changes*. The review of pair coding across rounds, the first later-work feature, is in the last section.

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
     - ``release_bitmap`` (two d = 25 bitmap patches from two links on one port)
   * - 2
     - Input 0 asks ports 1 and 2, both grant, it accepts port 1. Decrementing at grant leaves VOQ(0,2) at zero with its final cell still stored, so that pair erases every round from then on.
     - high
     - Occupancy is decremented only for the accepted match, and an assertion ties each counter to its list length.
     - ``xbar_*`` (multi-grant cycles counted); ``cell_store_*`` and the cell store assertions in every run
   * - 3
     - Sixteen patches on one port are released at T to T + 15, not at exactly L.
     - high
     - One release word at exactly T(r) with a 4-bit record per slot. Counts move to the patch beats.
     - ``release_basic``; release-cycle check of the top-level runs, at full width in ``top_full_width``, ``top_full_hot`` and ``top_full_pairs``
   * - 4
     - The marker at a block start would have to point at a header the coder has not sized yet, so the transmitter would hold a whole block.
     - medium
     - The pointer names the first byte after the segment in flight, or carries the no-boundary code.
     - top-level runs, the checker parses every marker pointer
   * - 5
     - A d = 25 RAW segment with 25 defects reserves the worst case of 157 cells, which no useful VOQ cap allows.
     - medium
     - The segment checker counts RAW set bits while it stores the segment, so the reservation is exact.
     - top-level RAW runs at d = 25 (``top_raw_d25``), forced RAW on two lanes (``top_forced_modes``), and forced RAW at d = 25 and 4% from two links into one port (``top_forced_raw_4pct``). Its VOQ_CAP of 7 cells is the exact reservation of a round with 25 to 28 defects, so those rounds must be delivered with the queue at its cap and every denser round must be refused. A reservation one cell high would refuse about a third of the rounds, and the worst case of 157 cells all of them
   * - 6
     - A header hit sends the receiver to the next marker, losing about six good segments, and a replay landing at the pointer resets E, so segments are delivered twice.
     - high
     - Byte-wise search for a header whose number lies just ahead of E, the gap rule for skipped numbers, replays never rebase E behind it, relock keeps E.
     - protocol model; segment checker unit tests of the search, false candidates and a replay found by the search (``rxlink_*``); top-level header errors ``top_hdr_crc7_old_seq``, ``top_hdr_proactive_copy``, ``top_hdr_last_segment``, and random word errors in ``top_link_errors_all`` and ``top_link_errors_lane0``
   * - 7
     - The single LANE message is corrupted, so the transmitter keeps striping over a dead lane, and an inactive lane sends nothing, so it never comes back.
     - high
     - LANE repeats every return-lane block while the marker mask differs, and inactive lanes carry markers and idle.
     - ``rxlink_mask_change`` and ``rxlink_mask_change_skew`` (the first two LANE messages ignored); ``top_lane_loss``, ``top_lane0_loss_mid``, ``top_lane1_loss_mid``; ``top_link_errors_return`` (LANE messages lost while a lane is down)
   * - 8
     - With a 300-cycle channel the forwarded round number reaches the transmitter one strobe late, so rounds are labelled one low and wrong data is released.
     - high
     - The readout's tags number the rounds, the transmitter keeps no round counter, the receiver sets its counter locally, and a segment that arrives before its strobe is an error.
     - ``top_wrap``
   * - 9
     - A NAK retry costs three channel trips, so with L = RTT + 384 only about 75% of retries fit at D = 100 and 4%.
     - high
     - The retry-fit condition is stated, and late segments get one proactive copy in spare lane cycles.
     - ``top_uc4_short_1pct`` and ``top_uc4_short_4pct`` print the recovery rate, and ``make accept`` runs both at 10,000 rounds. At 1% 99.90% of the hit segments are recovered over 10,000 rounds and all of them over the 300 rounds of ``make test``. At 4% the rate stays below 99% (known issue, with its lane-time budget)
   * - 10
     - One lane at 2% runs at 92% before markers, replays and status, so the worst round takes 422 to 511 cycles.
     - medium
     - Status goes only in idle cycles, lane priority is fixed, and the density sweep sets L near 3P.
     - ``top_density_8l_1l_020`` (2% on one lane, 200 rounds in CI); ``make sweep`` at 2,000 rounds per point on the release RTL (commit a918853): 2.0% passes on one lane and 2.5% fails, 5.5% passes on two lanes and 6.0% fails
   * - 11
     - The request, grant and accept loop through the 9-bit VOQ counter takes about 2.55 ns of the 2.78 ns clock before wires.
     - medium
     - Registered empty and two-or-more flags keep the adder out of the loop, and credits work the same way.
     - ``make synth`` of the receive build at 8 x 8
   * - 12
     - A header byte error equal to the CRC-7 polynomial passes the check with an old sequence number. The CRC-32 fails, the old number is set pending, and its replay delivers it twice.
     - high
     - A CRC failure may only touch E, numbers ahead of E or missing entries. A received entry never returns to pending.
     - protocol model; proof ``window.once`` (``make formal``); ``rxlink_case2``; no-duplicate check of the top-level checker
   * - 13
     - Decoder 0 holds TREADY low, its VOQs fill, reconstruction stalls, and every other port of that link loses data.
     - high
     - A stall holds one beat, passed patch rounds are dropped and counted, round r is freed by T(r) + P, and reconstruction never stalls.
     - ``release_stall``; ``top_decoder_stall``
   * - 14
     - One corrupted marker drops a lane for good, and the rest of a 4% run becomes drops.
     - high
     - A lane goes down after K bad markers and up after M good ones, and two-lane mode is asked for again automatically.
     - ``rxlink_phy_loss*``, ``rxlink_marker_loss*`` and ``rxlink_slow_relock``; ``top_uc1_short`` (word errors on both lanes of 8 links also hit markers); the 20,000-round use case 1 run of ``make accept``
   * - 15
     - Remapping a patch onto a port renumbers the ranks, so untouched patches move.
     - medium
     - Every patch has a programmed slot, unique on its port, and a clash refuses the commit.
     - ``control_*`` (slot clash refused); ``top_config_change``
   * - 16
     - A second commit inside the four open rounds of the first needs a third map version.
     - medium
     - A new commit is held, with a pending bit, until the previous switch round is four rounds old.
     - ``control_*`` (second commit held four rounds)
   * - R1
     - A readout-flagged round is an erasure, but its untrusted results become the history, so the next round's events are computed from them and released as DATA.
     - high
     - A flagged round leaves the history invalid, so the next round is a HISTORY erasure.
     - ``top_erasures``
   * - R2
     - Sixteen d = 25 patches on one port in an 8% burst need 416 beats after their release word, but only 359 cycles remain before the next one, so the last slots are cut off.
     - medium
     - At the cut-off the release unit adds up the beats in slot order and announces every slot that can't finish as OVERFLOW.
     - ``release_budget``
   * - R3
     - After an outage of 64 or more numbers, good new originals fall behind E and are discarded as duplicates for many rounds.
     - high
     - Originals are sent once, so a good original behind E is delivered, E moves past it and the window is cleared without NAKs.
     - ``top_outage_64``; protocol model, which reaches an outage of a whole window only across a transmitter reset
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
     - ``top_latency_8l_2l_010`` (worst 66 cycles against 96 over its 300 rounds)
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
   * - T1
     - P = 400, L = 600, and ROUND is written with 8 (or with 1) during round 4. With round slots given by number mod 4, round 8 takes round 4's slot 200 cycles before T(4), and after the write of 1 the rounds still open are counted as numbering errors and the new round 1 as the oldest, so round 4 is lost or a release word announces data that never follows.
     - high
     - Rounds get an internal index, a count of strobes that is never written, and the index mod 4 picks the slot and measures age. A header round is extended by the youngest open round whose number matches its 4 bits, so a repeated number goes to the newer round and the older one is released by the usual rules.
     - ``top_round_write_forward``, ``top_round_write_back``, ``rxlink_round_write_back``, ``rxlink_round_write_forward``, ``rxlink_round_write_repeat``, ``recon_aged_renumber``, ``release_round_ahead``, ``release_round_back``, ``release.timebase``
   * - T2
     - A strobe comes in the cycle that the TLAST beat of the open round is taken. The ingest closed the open round on the strobe before it looked at the beat, so the round went out INCOMPLETE and the next one HISTORY.
     - high
     - A strobe does not close the open round when a beat of that round with TLAST is taken in the same cycle. That beat ends the round.
     - ``txlink_strobe_tlast``, ``txlink_ingest_strobe_last``
   * - T3
     - A commit names a history reset (or a distance change) for round 5, the patch sends nothing until round 10, and a second commit comes first. The pending reset was derived from the two versions, so the second commit lost it and round 10 went out HISTORY.
     - high
     - The ingest keeps a pending reset and a pending enable per patch for each version, and a commit moves what the retired version still owed to the old one.
     - ``txlink_commit_reset_carry``, ``txlink_ingest_reset_carry``
   * - T4
     - A COMMIT for round 11 is forwarded again with its tag and applied again in round 3. The second application made the old version a copy of the new one, so rounds 4 to 10 were coded at the new distance.
     - high
     - A COMMIT right behind an applied COMMIT with the same tag and switch round is acknowledged and leaves the versions and pending resets as they are.
     - ``txlink_commit_repeat``, ``txlink_ingest_commit_repeat``, ``txlink_regs_commit_repeat``
   * - T5
     - One lane, 87-byte RAW segments, a segment that would end 6 cycles before its deadline. The scheduler added a fixed pipeline and marker allowance to the decision cycle, so it sent a DROP in its place.
     - medium
     - The scheduler counts the lane cycles to the deadline from the lane's own block position, with a marker only where one falls inside the span, for new segments, retransmissions and copies.
     - ``txlink_deadline_edge``, ``txlink_deadline_cases``, ``txlink_deadline_random``
   * - T6
     - A PAIR NONE segment padded with zeros to its RAW length. The PAIR engine ends after the mask and leaves the padding words untaken, and the assertion ``PairTakesEveryWord`` took that for a lost word. The records were right.
     - low
     - The assertion asks only for the words that hold bits of the stream.
     - ``recon_pair_none_padded``, ``recon_ref_padded``
   * - T7
     - After reset, patch 0 is enabled by a COMMIT for round 0 and rounds follow with tags 0, 1, 2 and so on. The ingest picked the version by the signed 16-bit distance of the tag to the switch round, so from tag 32,768 on every beat took the version from before the commit, in which every patch is disabled, and nothing was sent for 2^15 rounds. A tag jump from 5 to 32,765 did the same from 32,768.
     - high
     - Once the ingest has taken a round whose tag lies 4 to 2^15 - 1 after the switch round, every later round takes the new version until the next COMMIT.
     - ``txlink_long_run``, ``txlink_long_run_wrap``, ``txlink_tag_jump``, ``txlink_tag_jump_edge``, ``txlink_ingest_long_run``, ``txlink_ingest_tag_jump``, ``txlink_ingest_silent_pending``
   * - T8
     - P = 400, a COMMIT for round 1, ROUND written with 32,776 in round 7, then a COMMIT for round 32,781 in round 32,779. The receiver measured the hold by the signed distance of the round number to the old switch round, so the commit stayed pending until the number came round again and was then refused. 33,073 rounds without a ROUND write did the same, and every unit picked the version by the same distance.
     - high
     - A commit's switch is counted in strobes when it is applied, and the hold ends four strobes after the switch strobe. Every unit picks the version by the strobe index of its round.
     - ``control_2x2_hold_round_write``, ``control_8x8_hold_round_write``, ``control_2x2_hold_long_run``, ``control_8x8_hold_long_run``, ``control_2x2_switch_round_back``, ``control_8x8_switch_round_forward``, ``top_commit_far_switch_2x2``, ``top_commit_far_switch``, ``top_commit_long_run``, ``top_commit_round_write_between``, ``top_commit_held``
   * - T9
     - CTRL.enable cleared after T(7) while the strobes go on to round 33,076, then set, and round 33,077 sent with data. The port's last release word was 33,070 strobes back, and the scheduler and the port ordered rounds by the signed distance of their indices to it, so the new round was taken as stale: its word said DATA and its group never came.
     - high
     - A round is stale only while it lies one to three rounds behind the last release word's round, or is that round after its window, and only until the fourth strobe after that word. Every other round is new.
     - ``release_pause``, ``release_pause_unused``, ``top_port_pause``, ``top_commit_long_run``
   * - T10
     - Two lanes, eight RAW segments of 87 bytes, SEND_DEADLINE = 255 and a LANE message for lane 0 alone that takes effect at the next block start. The scheduler counted every lane cycle up to the deadline at the current block's width, so a segment started before the block start ended on one lane 14 cycles after its deadline. From one lane to two it dropped segments that could have ended in time.
     - medium
     - The deadline checks count the rest of the current block at its width and every later block at the width of the next block's mask.
     - ``txlink_deadline_lane_cases``, ``txlink_deadline_lane_burst``, ``txlink_deadline_lane_random``, ``txlink_lane_narrow``, ``txlink_lane_widen``, ``txlink_lane_narrow_copies``, ``txlink_lane_widen_copies``
   * - T11
     - After reset, patch 0 is enabled with distance code 1 by a COMMIT for round 0 and CTRL is set. Rounds 0 to 3 bring one beat each with strobes 360 cycles apart, 32,768 strobes follow without a beat, and the rounds go on with tags 32,772, 32,773 and so on. The ingest settled only on accepting a beat 4 to 2^15 - 1 rounds after the switch round, so without one it fell back on the signed 16-bit distance of the tag to the switch round. Every beat after the pause was discarded as for a disabled patch, and 4 of 24 rounds were sent. Tags carried from 3 to 32,772 at the fifth strobe did the same at once (8 of 24 rounds with two patches).
     - high
     - The transmitter follows the round begun by the strobes after the last accepted tag, and a round 4 to 2^15 - 1 after the switch round settles the pick whether a beat or a strobe began it. Round 32,772 is then a HISTORY erasure and the rounds after it are DATA.
     - ``txlink_silent_after_switch``, ``txlink_jump_at_switch``, ``txlink_jump_at_switch_2p``, ``txlink_silent_before_switch``, ``txlink_jump_at_switch_same_cycle``, ``txlink_tag_jump_edge`` (changed for the strobes), formal check ``ingest.version``
   * - T12
     - Sixteen patches at distance code 12 (d = 25, ten beats a round) with mixed compression modes and 30 to 70% of the results set, strobes 400 to 406 cycles apart and beats back to back, so the coder falls behind and TREADY lets a beat through about every third cycle. In cycle t a strobe comes while patch 9's round is open and a beat of that round without TLAST is taken in the same cycle, and in cycle t + 3 a beat of patch 4's next round is taken. The ingest's 8-word event queue held 5 words and each of the two beats pushes a closing word and a first word, which would make 9. ``QueueNoOverflow`` fired, and without it the word stream into the coder was corrupted. The room check reserved nothing for the decode stage.
     - high
     - The room check counts every stage between its decision and the queue (the input stage, the decode stage and the beat accepted in the cycle of the check), and the queue holds 10 words, so TREADY goes low no earlier than it did with 8. The rules at the ports are unchanged.
     - ``txlink_ingest_queue_cut``, ``txlink_ingest_queue_random``, ``txlink_top_overrun``, formal check ``ingest.queue``
   * - T13
     - Ten bursts of 40 back-to-back segments of 57 to 78 bytes on two lanes fill the framer's 2,048-byte transmit store. The store took a new segment while three words were free, which covers the two words written while the free count catches up, but every RAM write covers its whole word, zeros above the write pointer included. When the oldest byte still needed lay in that word, up to 7 of its bytes were cleared. The first bytes of the next unsent segment went out as zeros under a good CRC-32. The case was found at the framer's own ports, in its store testbench, and was not shown at the transmit build's ports.
     - high
     - The store takes a new segment only while four words are free, so no RAM write reaches a byte still needed. ``StoreWordFree`` checks every write in simulation.
     - ``txlink_store_fill``, ``txlink_store_fill_seed26``

Later changes
-------------

Two changes to the architecture came after the plan was reviewed. The receive segment buffer grew from 256 bytes and 8 descriptors per link to 512 bytes and 32 descriptors, and the header search now follows two candidates at once, lets a third replace the older of the two, and also takes retransmissions whose number lies behind E. They got the same review, from a reader who had only the requirements, this page, the interface specification, the replay protocol and the architecture page, and who wrote tests through the existing testbenches without opening the RTL.

The budgets use the reconstruction rate that the interface specification gives under *Receive path delay*: two SPARSE or RICE codes, or one RAW payload word, per cycle, one cell every 2 cycles, and about 7 cycles per segment that do not overlap the next one. Rows L1 and L2 depend on that rate. Reconstruction has since been rebuilt as a pipeline with a four-code decoder: L1 now passes, and L2, which only loses a segment that is then retransmitted, was not worked again.

At 4% on two lanes a d = 25 segment carries about 25 defects in 19.5 payload bytes (3 words). It takes 14.5 cycles on the lanes and 19.5 in reconstruction. The readout hands over a patch round every 10 cycles, so the lanes carry a round as one burst of about 232 cycles while reconstruction needs 312. The queue is longest at the end of the burst, with about 80 cycles of work waiting: 5 segments, 15 words and 5 descriptors. The worst round of 2,000 (3.5 standard deviations, 469 defects) takes 259 cycles on the lanes and 347 in reconstruction, which leaves 6 segments and about 22 words waiting, and reconstruction still ends inside the period. A search adds its two 10-word regions, 42 of 64 words in all, and a NAK retransmission inside the burst adds about 5 cycles of queue. A proactive copy of a segment that arrived is a duplicate and holds only its own region while it arrives. At 2% on one lane a segment takes 20.7 cycles on the lane and 13.3 in reconstruction, so at most one segment waits. With the earlier 6 free descriptors and 32 words the worst 4% round would have filled the buffer, so the change is needed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - One d = 25 patch full of defects (624, sent RAW) shares a link with 15 empty patches at P = 360. Reconstruction needs 7 + 312 cycles for it and 7 for each empty segment, 424 cycles per 360-cycle round, so the queue grows by about 64 cycles every round and no buffer size holds it. From round 9 on, clean segments of the empty patches are lost to the full buffer, and from round 12 the full patch is released late.
     - high
     - Fixed in reconstruction, not in the buffer. Reconstruction now overlaps each segment with the one before and decodes four RAW defects per cycle, so the full segment takes about 166 cycles and each empty one 2, about 200 cycles per round.
     - ``top_one_patch_full_16`` passes on the pipelined reconstruction. Before it the test lost 177 segments to the buffer in 24 rounds and released 204 patch rounds MISSING and 12 LATE. Copies of the case run by hand for 40 rounds on the earlier design agreed with its rate: 6 patches (354 cycles) passed, and 10 (382 cycles) released clean patch rounds MISSING from round 35
   * - L2
     - Lane 1 of a link at 4% is lost for 3,000 cycles. The transmitter falls behind on one lane, and when both lanes return it drains its backlog over two saturated lanes. Segments then arrive every 14.5 cycles and leave every 19.5, so the queue grows by a quarter of a segment per segment until the backlog is gone, and by the stated rate the 64 words fill once the transmitter is about 29 segments behind.
     - low
     - None. The lost segment is counted, NAKed and retransmitted like any other loss. The margin comes back with a faster reconstruction.
     - ``top_failover_2l_040``: no clean segment lost to the buffer in 40 rounds on the pipelined reconstruction, against one on the design before it. The model check would pass with such a loss, because the specification allows it, so the figure is read from its summary
   * - L3
     - Segment 10 arrives with 0x89, the CRC-7 polynomial, on its last header byte, so its header passes the check and shows a length one byte too long. Segment 11 follows with no idle byte. The checker follows the false length, the CRC-32 fails, the next header is framed one byte late and fails its check, and the search starts behind the real header of 11, which is lost and NAKed although it arrived clean. The two-candidate rule never sees it, because a header that passed its check is followed outside the search.
     - medium
     - Fixed. The search runs beside every header taken at its place, from its second byte, in the second tracker only, so the parsed header is never replaced. When its CRC-32 fails, an open candidate goes on as the search, and with none open a header that ends on the last byte of the failed span or started in its last four bytes is still taken. On two lanes a failed header can end on the first byte of a cycle and the candidate beside it pass on the second, and the failed header's record was then lost. The second end of such a cycle now goes to the window a cycle later. A real header inside a false span is now lost only if one further candidate starts after it before the false span ends, or if it is not a candidate (replay protocol, *Header search*). A segment whose CRC-32 fails no longer reserves buffer words, so the candidate beside it keeps its region.
     - ``rxlink_search_length_long``, ``rxlink_search_length_long_two_lane`` pass, with no header-check failure counted. A length one byte short still counts one (``rxlink_search_length_short``). A length 32 bytes too long with 11 wholly inside the span (``rxlink_search_length_far``, ``rxlink_search_length_far_two_lane``) and three false candidates inside a clean segment (``rxlink_search_beside_clean``, ``rxlink_search_beside_clean_two_lane``) pass. Lengths 1 to 32 bytes too long, each followed at once by a clean segment, pass on one lane and on two lanes at both byte positions of the cycle (``rxlink_search_length_sweep``, ``rxlink_search_length_sweep_two_lane``, ``rxlink_search_length_sweep_two_lane_odd``), and so does five bytes alone (``rxlink_search_length_five``). In each the clean segment is delivered once and never NAKed. The sweep draws the clean segment's payload again when five of its bytes after the header pass the CRC-7, because such a false header while the false span is open is the stated bound. Before that, the sweep failed this way on one seed in each simulator, with the clean segment lost and NAKed. The simulator's seed now runs as ``rxlink_search_length_sweep_seed67``, and Verilator's is that of ``rxlink_search_length_sweep`` itself. The bound itself is planted in ``rxlink_search_false_in_clean`` and ``rxlink_search_false_in_clean_two_lane``: a false header starts 7 bytes into the clean 11 and ends 8 bytes before a span 20 bytes too long, so 11 is lost, 10 and 11 are NAKed, and both retransmissions are delivered once, as the header search rules give
   * - L4
     - On one lane, PHY valid drops right after the header of a false candidate in the hit segment 10. The 64 cycles before the lane is declared down do not use up the candidate's 82 bytes, so it is still open after the relock. A marker pointer ends the search only while no candidate is open, and the segments after the relock are 21 numbers ahead of E, beyond the 16 a candidate may show. The first 9 clean segments are passed over until the next marker and end as NAKs. On two lanes the same loss passes, because the candidate runs out during those 64 cycles.
     - low
     - Fixed. The lane receiver flags every cycle in which it drops logical bytes (a lane down, a pair out of step, or a block whose mask names a lane that is not streaming). The checker then ends a cut segment as a CRC-32 failure, drops both candidates and waits for the next marker pointer.
     - ``rxlink_search_lane_loss`` and ``rxlink_search_lane_loss_clean`` pass, and so do the relock and mid-segment tests (``rxlink_phy_loss*``, ``rxlink_marker_loss*``, ``rxlink_mid_segment*``)
   * - L5
     - The first header after a transmitter restart is hit while E = 40 from the old run. No number of the new run lies 0 to 15 ahead of the old E, so the search passes over 9 clean segments until the next marker, and because the rebase sends no NAKs they end as erasures.
     - low
     - Fixed. The parser keeps its own copy of the armed restart flag, set by the same marker and cleared by the same first original or DROP as the window's, and while it is armed an original or DROP of any number is a candidate.
     - ``rxlink_search_restart`` passes
   * - L6
     - Four false candidates, each covering the real header of 11, start inside the hit segment 10, and a block starts while they are open.
     - holds
     - The third and fourth replace the oldest, the real header replaces the next, and 11 is delivered once.
     - ``rxlink_search_four_false``, ``rxlink_search_four_false_two_lane``
   * - L7
     - A false candidate covers the real header of 11, and a second one starts inside 11 itself.
     - holds
     - The second replaces the first, 11 ends first and is taken.
     - ``rxlink_search_inside_real``, ``rxlink_search_inside_real_two_lane``
   * - L8
     - While 7 is missing, the hit segment 10 holds a false retransmission of 7, and the real retransmission of 7 follows 10.
     - holds
     - The real one is followed beside the false one, delivered once, and 10 is NAKed when 11 arrives.
     - ``rxlink_search_replay_behind``, ``rxlink_search_replay_behind_two_lane``
   * - L9
     - Two false candidates are open when a corrupted idle byte and the real header of 11 make candidates at adjacent positions (``19 08 02 C2 C0`` passes the CRC-7), in one cycle or in consecutive cycles on two lanes.
     - holds
     - The real header is followed and taken, and 11 is delivered once.
     - ``rxlink_search_same_cycle``, ``rxlink_search_adjacent``
   * - L10
     - The hit segment 10 holds a false candidate that covers a STATUS carrying N = 11, which follows 10.
     - holds
     - The STATUS is taken beside the false candidate, 10 becomes missing and is NAKed, and 11 is delivered.
     - ``rxlink_search_status``, ``rxlink_search_status_two_lane``
   * - L11
     - A block starts inside the hit segment 10 before any candidate is open, and a false candidate lies further on in 10.
     - holds
     - The marker pointer ends the search, the false candidate is never followed, and 11 is parsed at its own header.
     - ``rxlink_search_marker_pointer``, ``rxlink_search_marker_pointer_two_lane``
   * - L12
     - The reader stops while 17 segments of 3 words (51 of 64 words), or 29 empty segments (one descriptor short of the 30 that queued segments may hold), queue up, and a search then follows a false 78-byte candidate and the real header of the next segment behind it.
     - holds
     - The real segment is written into the second region without touching the queued ones, and every payload leaves intact.
     - ``rxlink_search_buffer_full``, ``rxlink_search_descriptors``. The testbench lets original 9 drain before the reader stops, because on two seeds a long 9 was still queued and the last fill segments then found no room, as the rule allows. Those seeds run as ``rxlink_search_buffer_full_seed76``, ``rxlink_search_buffer_full_seed80``, ``rxlink_search_descriptors_seed76`` and ``rxlink_search_descriptors_seed80``
   * - L13
     - The same with 18 segments queued (54 words). The 6-byte real segment, found beside the false candidate, needs 10 words more than its own payload for the second region, so it is dropped, counted in BUFFER and NAKed, although 10 words are free and it needs one.
     - low
     - None needed, this is the stated rule. It costs a retransmission only when the buffer is nearly full, which the budget above reaches only in the overloads of L1 and L2.
     - ``rxlink_search_region_room`` (expects the drop)
   * - L14
     - Budget of the 512-byte buffer at 4% on two lanes and at 2% on one lane, as worked out above.
     - holds
     - None needed.
     - ``density_2lane_040.json`` and ``density_1lane_020.json`` (one link, 2,000 rounds, strict timing) run by hand through the test runner (``dv/run_tests.py --list``), ``top_copies_2l_040`` (4% with word errors, 531 retransmissions and proactive copies in 300 rounds) and ``top_copies_1l_020`` (2% on one lane, 455 in 300 rounds): no segment lost to the buffer. Outside a search a segment needs only its own words, and queued segments fill all 64 (``rxlink_buffer_last_word``). Room is judged at the header for the whole length, so the testbench leaves 100 idle bytes after the reader resumes before the next original, which on seed 78 was 75 bytes long and found the buffer still full. That seed and the two of L12 run as ``rxlink_buffer_last_word_seed78``, ``rxlink_buffer_last_word_seed76`` and ``rxlink_buffer_last_word_seed80``
   * - L15
     - Two lanes with lane 1 skewed by 4 words (either sign) are both lost for 3 blocks and relock. The data of the first block after the relock never reaches the checker, while with the lanes in step, and on one lane, it does.
     - low
     - Changed. Each lane comes up at its own ``M``-th good marker, so the later lane is not yet up at the block start of the other. The aligner now flags a lane that is one good marker short of its lock while that marker is due within the deskew range and four words, and the lane receiver waits for such a lane as it does for one that is up. With ``M`` = 1 there is no such flag and the block is still dropped, as the interface specification states. A first version raised the flag for the whole block before the locking marker. When the flagged lane led, the streaming lane then waited 18 words for a marker a block away, and blocks sent on both lanes were dropped until its buffer drained (rounds 30 to 39 lost in ``top_relock_skew_16``). The window on the aligner's position removed that. In a synthesis of the lane receiver alone the first version added 60 cells (7,420 against 7,360) and no register, and the worst slack, on the aligner's marker check, moved from 614.8 to 564.0 ps by the layout estimate. The window compare was not synthesized alone.
     - ``rxlink_relock_*``, in which data resumes in the block whose markers lock both lanes, at skews of 0, 4, 16 and -16 words and on one lane. The four skewed ones fail on the design before the change. ``top_relock_skew_00``, ``top_relock_skew_04`` and ``top_relock_skew_16`` lose each lane alone and then both together, and every round after the relock must be exact. All of them pass
   * - L16
     - At P = 360 and L = 3P a round fills its beat budget of P - 1 cycles, and the decoder stalls from T(r + 1) - 39 to T(r + 1) - 15. The stall begins after the 40-cycle cut point, so the round is not cut, and its unsent lists are dropped only from T(r + 1), the cycle in which its slot reopens for round r + 4.
     - high
     - Fixed. A stall that begins after the cut point cuts the live round one cycle later. An assertion checks in every run that a round cut for a stall holds no list once its window ends.
     - ``release_stall_late`` (fails on the design before the fix with the slot-reopen assertions), ``release_stall_words``, ``top_decoder_stall``, ``top_stall_long_bitmap``

In every case above the testbench compares each delivered descriptor and payload with its model and counts duplicates, and no segment was delivered twice or wrong. What was not checked: the stated bounds themselves (two further candidates inside the real segment lose it during a search, one further candidate beside a header taken at its place), a false candidate whose CRC-32 passes, the 8-link budget at full width, and the reconstruction rate of the reworked design.

Pair coding across rounds
-------------------------

The architecture's section on pair coding was reviewed the same way before any design work, first across ordinary operation, limits and mode changes, and budgets (rows P1 to P3), then once more with those fixes in (P4 to P8). The tests named below are in ``dv/tb/pair.tests`` (make test), ``dv/tb/pair_full.list`` (``make pair-full``, outside CI) and the unit test lists. Each top-level test also checks, through the model, that it reached the corner it is named for (for example, that the retransmission really landed after two later originals, or that the VOQ really refused a PAIR round behind the stall), and fails when it did not. Every test named here passed on commit bd11ceb (``make test``, ``make pair-full`` and ``make formal``, two jobs), except where the row says otherwise, and those of the test command passed again in its run on commit 609bc02, after reconstruction was rebuilt for the PAIR decode pace. A test that fails is a known issue.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - P1
     - d = 9, round r − 1 holds 6 events and round r repeats 3 of them and adds none. PAIR is 3 + 6 bits in 2 bytes with an empty SPARSE list, and the 7 zero padding bits read as a SPARSE field of index 0, so {0, 10, 30, 50} is delivered with a good CRC-32.
     - high
     - The inner coding NONE for an empty new set; the payload ends after the mask and its padding is ignored.
     - ``coder_pair`` (NONE rounds at d = 3 to 11 against the testbench's encoder), ``recon_ref_mixed`` (NONE decoded), ``top_pair_none_small_d``; the one-step round trip of the specification's codings with PAIR at d = 3 (``roundtrip.pair_d3`` in ``make formal``)
   * - P2
     - The reference tags are cleared only by reset. After a ROUND write that moves the counter back by 16, or a patch disabled at the receiver for 65,536 rounds, a PAIR round finds a slot whose tag names its previous round but holds events of another, and is delivered wrong.
     - high
     - Slot q mod 4 of every patch is invalidated at the strobe of round q, and every slot at the strobe that takes a ROUND write's number, so no slot outlives four rounds.
     - ``recon_ref_mixed`` (strobe and counter-write cases, tag-age assertion in every run), ``top_pair_round_write``, ``top_pair_rx_disable``, ``formal_front_d3_round_write`` (a counter write between a segment's head and the start of its capture, which left a slot of the old numbering valid until the store dropped captures more than three rounds old at their start, commit 0d21bda)
   * - P3
     - D = 200, P = 360, L = RTT + 384: round r − 1 is hit and NAKed, round r is pair-coded before the NAK arrives and reaches reconstruction before the retransmission of r − 1, so it is erased although its reference arrives in time. Every recovered round would cost the next one.
     - high
     - Round r may pair only when its patch is pair-ready (NAK_WAIT after the original of r − 1 ended), and a missing reference releases REFERENCE and sends a NAK_REPORT, so the next round is a key round.
     - ``txlink_pair_keys`` (pair-ready after NAK_WAIT, no pairing with NAK_WAIT above the period), ``top_pair_nak_after_next`` (one REFERENCE, then a key round), ``top_pair_nak_lost`` and ``top_pair_report_lost`` (a lost NAK and a lost NAK_REPORT), ``top_pair_report_lost_interval`` (the NAK and the NAK_REPORT both lost with KEY_INTERVAL 2, so that the KEY_INTERVAL key round two rounds after the hit ends the chain after one REFERENCE; added after the commit named above, and passed in the simulator and in Verilator on commit cba0acb), ``top_pair_retx_older_slot`` (a retransmission decoded from the older slot after the originals of rounds r + 1 and r + 2). These cases run under pair mode ALWAYS, and ``top_pair_retx_older_slot_auto``, ``top_pair_nak_after_next_auto``, ``top_pair_nak_lost_auto`` and ``top_pair_report_lost_auto`` (``make pair-full``) run the same four under AUTO (passed in the simulator and in Verilator on commit 8329ddf). ``top_pair_long_delay`` shows pairing stop at D = 200 (no round of 9,600 pair-coded) and, with RETRY_HORIZON set by the rule of the replay protocol's recovery budget, recovers all 15 hit segments. ``top_pair_long_delay_h32`` (``make pair-full``) runs the same channel on another seed
   * - P4
     - 1%, d = 25, round r − 1 has 6 events, round r repeats 3 and adds 3. A 5-byte PAIR payload holds 6 events (2 cells), while the SPARSE length bound gives 1 cell, so with the VOQ at its cap reconstruction would have to stall or drop a cell.
     - high
     - A PAIR reservation from the reference's event count and the inner coding's shortest code, capped at ceil(n / 4).
     - ``recon_ref_refusals`` (reservation sizes, no cell past the reservation), ``top_pair_voq_cap_stall`` (``make pair-full``: bitmap patches fill the port's release store behind three decoder stalls, and a PAIR round whose events outnumber what a SPARSE payload of its length holds is refused at the VOQ cap while 373 such rounds are delivered)
   * - P5
     - Patches 0 and 1 at d = 25 back to back, both paired: pass one of patch 1 fills the one mask buffer while pass two of patch 0 has yet to emit its mask, and pass two has no copy of D(r − 1). Patch 0 goes out with patch 1's mask and a good CRC-32.
     - high
     - Two 32 x 64 rings beside the event ring, for the previous round's events and the mask bits, addressed like it.
     - ``coder_pair`` (16 paired d = 25 patches back to back at full rate, each payload its own; ring assertions in every run), ``top_pair_d25_back_to_back``, which is exact at both ends since reconstruction decodes PAIR at the architecture's pace (``recon_ref_pace``)
   * - P6
     - NAK_WAIT counted from the last original that ended lets round r pair while round r − 1 still waits in the store, so a later DROP or NAK of r − 1 erases the intact round r. A lane change or a full NAK queue hides losses the same way.
     - medium
     - Pair-ready is cleared when the patch's DATA segment is built and set NAK_WAIT after its original ends; a LANE message or a NAK that finds the NAK queue full sets every patch's key-needed flag.
     - ``txlink_pair_keys`` (each cause, DROP notices, a full NAK queue, the return lane unlocked), ``top_pair_1lane_limit`` (``make pair-full``), ``top_pair_drop`` (``make pair-full``: rounds coded while round r − 1 still waits in the store and is dropped after go out as key rounds and are delivered), ``top_pair_failover_040`` (pairing before the lane loss and after the lane returns, with LANE messages)
   * - P7
     - A patch enabled at the receiver alone: its earlier segments were discarded without writing the reference, so its first PAIR round is erased although it arrived intact.
     - medium
     - Every CRC-good DATA segment inside the round window is decoded into the reference store, whatever its map entry or reservation.
     - ``recon_ref_mixed`` (disabled and refused segments write the reference), ``top_pair_rx_disable`` (the first round released after the enable is PAIR and delivered)
   * - P8
     - The replay index has no patch field, so a NAK can't set its patch's flag, and the STATUS payload has no room for a PAIR count.
     - low
     - A 4-bit patch per index entry; the PAIR and REFERENCE counts are kept at the receiver only.
     - ``txlink_pair_keys`` (a NAK_REPORT sets only its own patch, a NAK of a retired entry sets nothing), ``top_pair_crc_late`` (a NAK_REPORT and no NAK for a CRC failure too late to retry, then a key round), ``control_2x2`` and ``regs_header_*`` (the two counters and IRQ_REFERENCE)
