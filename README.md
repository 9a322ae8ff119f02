# Kagu-SCL

Version 1.0, with the first later-work feature, pair coding of detection events across rounds, added in both builds since. Its state is given under *Features*, *Measured results* and *Known issues*.

Kagu-SCL is a syndrome compression link for surface-code error correction, delivered as SystemVerilog RTL in two builds that share one package. The transmit build (`ksc_tx_top`) takes the measurement results of up to 16 surface-code patches, turns them into detection events and sends each patch round as one CRC-protected segment over one or two 8-bit lanes. The receive build (`ksc_rx_top`) terminates up to 8 such links, checks and rebuilds every segment, and releases each patch round on one of 8 decoder ports exactly L cycles after the round's strobe, or an erasure record in that same cycle.

```text
 readout ──AXI4-S──> ingest ─> coder ─> framer/replay ─> lane tx ═══ 1 or 2 lanes ═══> lane rx ─> segment checker ─> recon ─> VOQ store ─┐
 (64 bit)            history   RAW/       CRC-32,        markers,        (channel)      deskew    CRC, window,       cells,    8 queues   │
                     XOR,      SPARSE/    replay index   striping                                 NAK decision       reference          │
                     events    RICE k/PAIR     ^                                                        │            store              v
                                               └ return ◄ NAK, WRITE, LANE ◄═ return lane ◄ return tx ◄─┘          decoders ◄── release ◄── SBRG crossbar
                                                                                                                  (AXI4-S)    at T(r)     8 x 8
```

Each build runs on one clock, the PHY word clock (360 MHz target on ASAP7). The receive build is configured over APB4 and forwards the transmit registers over the return lane.

## Documents

| document | content |
| --- | --- |
| `doc/interface.rst` | ports, link format, segment codings, release timing and the receive path delay, registers, resets: everything needed to verify from |
| `doc/replay.rst` | the NAK and replay rules, the header search, and what the protocol models found |
| `doc/architecture.rst` | how each unit is built |
| `doc/design_review.rst` | faults found in the plan, their fixes and the tests that cover them |
| `sw/include/ksc_regs.h` | C register header of both builds as software sees them (receive registers on APB, transmit registers through forwarded writes) |
| `dv/README.rst`, `dv/model/README.rst`, `dv/model/FORMATS.rst` | tests, the reference model, the top-level file formats and the full-width results |
| `dv/formal/README.rst`, `dv/mutants/mutants.rst`, `dv/coverage/README.rst` | proofs, the mutation table and coverage |
| `syn/README.rst` | constraints, synthesis and layout, area by unit |
| `tools/README.rst` | which tool runs each step, with versions |

## Features

- Ingest of a 64-bit AXI4-Stream with patch, round tag and readout-erasure flag, XOR against the previous round in a 160 x 64 history RAM, per-patch history reset, and erasures for incomplete, out-of-order and readout-flagged rounds.
- Defect coder that sizes RAW, SPARSE and RICE k = 2 to 6 in parallel, up to 8 defects per cycle, and emits the shortest payload, or the coding that the per-patch mode forces.
- Frame builder with sequence numbers, CRC-7 header check and CRC-32, a 16-kbit transmit and replay store with cut-through, send deadlines with DROP notices, NAK retransmission and proactive copies. New segments are taken for the lanes only while at most eight lane cycles are queued, so a retransmission waits for the segment on the lanes and at most one more.
- Lane transmitter and receiver with block markers, bit and word alignment, deskew of up to 16 words, one- and two-lane modes with automatic LANE requests, and a relock of two skewed lanes that keeps the block whose markers lock them both when M is 2 or more.
- Segment checker with a byte-wise header search that follows two candidates (a third replaces the older one) and also runs beside every parsed header, so that a header length error of 1 to 32 bytes loses no clean segment, a 512-byte store-and-forward buffer per link, and the sequence window of the replay protocol.
- Reconstruction of all three codings into defect records or dense bitmaps, pipelined so that consecutive segments overlap, four codes decoded per cycle, and VOQ admission that reserves a segment's cells before the first one is written (exact for RAW and bitmaps, bounded by the length for SPARSE and RICE), so that a full store or a stalled decoder never holds it up.
- 8 x 8 VOQ store and crossbar with the SBRG scheduler, a guaranteed slot for every link-to-port pair every 8 cycles while the port's release store has credit.
- Release unit with one release word per port at exactly T(r) = ts(r) + L, erasure causes per slot, a port beat budget, late beats and the decoder-stall rule, with every release word lost to a stall of more than four periods counted. Round slots open in strobe order and open rounds are ordered by their strobes, so a ROUND write in mid-traffic, forward or back, neither puts two open rounds in one slot nor reorders them. A round counts as stale only within three rounds behind the port's last release word, so a port that has sent no word for any number of rounds takes the next round as new.
- APB4 control with a staged patch map committed by round, the switch and the hold of the next commit counted in strobes so that ROUND writes and long runs do not move them, slot-clash refusal, forwarded transmit writes with acknowledgement and retry, counters and interrupts, and a C register header checked against the RTL.
- Pair coding across rounds (`doc/interface.rst`, *Pair coding*; `doc/replay.rst`, *Key rounds*): a second 160 x 64 history RAM keeps each patch's previous events, the coder sizes PAIR (a repeat mask over round r - 1's events plus the new events in SPARSE or RICE, or NONE) beside the seven independent codings and sends it under the per-patch pair mode, and a per-patch key-needed flag and pair-ready state with KEY_INTERVAL and NAK_WAIT decide when a round may pair. The receiver keeps a 4-round reference store per link, decodes PAIR into ordinary records or bitmap words, releases REFERENCE when it holds no reference, and reports every loss it will not retry in a report-only NAK (NAK_REPORT), which makes the patch's next round a key round. Reconstruction merges a PAIR segment with its reference while the payload streams in and feeds the merged words to the decoder by itself while the front end takes the next segments, so a burst of PAIR segments at d = 25 costs about one cycle per mask word plus a quarter cycle per event, within about 1.5 cycles per segment at 1% (`recon_ref_pace`).
- SEND_DEADLINE is capped at 965 cycles, what the transmit store keeps for replays on two busy lanes, and a larger value is refused.

## Running the checks

The test command, which `.ci/run` runs on a clean clone:

```sh
make lint test elab coverage formal mutants
```

`make lint` runs Verilator and slang on both builds, `make test` runs every unit and top-level test in the simulator (`SIM=verilator` runs the same testbenches in Verilator, and `TESTS` takes one or more globs), and `make elab` runs the synthesis front end's structural checks. `make coverage` runs the same tests in Verilator with line, branch and cover-point counts (`dv/coverage/README.rst`), `make formal` runs the proofs that end within the CI budget and `make mutants` the mutation table, which takes the clean tree's results from the `make test` before it. `.ci/run` runs lint and elab side by side, then test, formal, coverage and mutants one after the other, each on every core that `nproc` reports, and prints the time of each step and the total. The long top-level scenarios run shortened in `make test`, and at their own length in the targets outside CI (`dv/README.rst`, *Test command and CI time*, lists both lengths of each). These run outside CI: `make accept` (use cases 1 and 4 and the full-length full-width and link-error scenarios), `make sweep` and `make latency` (use cases 2 and 3 at full width), `make pair-full` (the nine longer pair-coding tests), `make pairstats` (payload, PAIR share and highest density with pair coding off and AUTO; `PAIR=auto` runs `make sweep`, `make latency` and `make accept` with pair coding on), `make model` (protocol models, which need the `rumur` package), `make docs` (the register tables and packed formats of `doc/interface.rst` against the packages, and every test, target and proof that the README and `doc/` name), `make formal-open` (the open proofs), `make synth` and `make pnr`. The tool commands behind every target are in `tools/`.

The test command must end within 90 minutes on two cores and within about 30 on eight, because CI drops a run past 120 minutes. On eight cores (`.ci/run` on a clean clone of commit 365b9ab, which holds the current RTL and tests, with an empty HOME) it took 97 s for lint and elab, 549 s for test, 117 s for formal, 620 s for coverage and 221 s for mutants, 1,604 s (27 minutes) in all, with 768 passed, 0 failed and 1 known (`top_uc4_short_4pct`). The commits after 365b9ab change only documents. The run before, on commit 7c35c17, took 1,768 s with the same counts. On two cores (`.ci/run` on a clean clone of commit 4d9ab20 with an empty HOME, pinned to two cores with `taskset -c 6,7` while other jobs loaded the other six, and run at raised priority from its 40th minute so that those jobs could not take its cores) it took 173 s for lint and elab, 1,822 s for test, 232 s for formal, 1,565 s for coverage and 481 s for mutants, 4,273 s (71 minutes) in all, with 600 passed, 0 failed and 6 known. On eight cores on a quiet machine it took 2,145 s on commit 609bc02.

## Measured results

Release 1.0 is commit 2ac3284, and its figures were measured on its RTL (that of commit 9445fa4): synthesis and the acceptance runs on commit 9445fa4, the sweep, the latency run, the layouts and the protocol models on commit a918853. Pair coding, the SEND_DEADLINE cap, the one-register cell queue of reconstruction and the transmit scheduler's hold on new segments behind a queued lane came after it, and so did ten repairs (design review rows T1 to T10): round slots by strobe order at the receiver, a strobe on a TLAST beat, reset and distance changes carried past a later commit, a repeated COMMIT, the send deadline from the real lane timing, the PAIR padding assertion, the transmitter's version kept past 2^15 rounds, the receiver's commit hold and version picks by strobe index, the release unit's bounded staleness, the send deadline across a LANE change, the transmitter's version kept through rounds without a beat, the room of the ingest's event queue and the room of the transmit store (rows T11 to T13). A row measured since names its commit, and a row without one holds a release 1.0 figure that has not been rerun with pair coding in the RTL (the known issues list which). Each figure names the target that measured it. Targets that are not met are in the known issues below.

| item | result | target |
| --- | --- | --- |
| raw coding, one lane, one port, 2,000 rounds each at d = 3, 5 and 25 | every release word at its exact cycle, every delivered defect set equal to the model, every segment CRC checked with zlib | `make test TESTS='top_raw_*'` |
| erasures for missing, incomplete and readout-flagged rounds, round counter wrap | released in their cycle with the cause the model allows | `make test TESTS='top_erasures top_wrap'` |
| reset of each build alone in mid-traffic, access in the first cycle after it | release cycles exact, first-cycle transfer taken | `make test TESTS='top_tx_reset top_rx_reset rx_top_reset_*'` |
| decoder stall, lane loss, lane lost in mid-segment on lane 0 and on lane 1 | other ports exact, passed rounds dropped and counted; failover to one lane and every later round exact | `make test TESTS='top_decoder_stall top_lane_loss top_lane*_loss_mid'` |
| targeted header errors: a CRC-7 alias carrying an old and a new number, a segment that relies on its proactive copy, a round's last segment | every hit segment recovered, none delivered twice | `make test TESTS='top_hdr_*'` |
| outage of 123 sequence numbers, then good originals | exact | `make test TESTS=top_outage_64` |
| NAK retransmission with new segments waiting, one lane and two (commit 5083225) | no segment that starts more than 9 cycles after the NAK goes ahead of the retransmission, which follows the segment ahead of it with no idle byte; 6 cycles on idle lanes | `make test TESTS='txlink_nak_*'`, bounds of 12 and 8 cycles from the replay protocol document |
| corrupted final segment whose retransmission lands one cycle after the cut-off, and its twin that lands in time | CORRUPTED with a LATE beat, and DATA | `make test TESTS='top_final_replay_*'` |
| forced RAW, SPARSE and RICE on two lanes with a bitmap port, one patch full of defects (beside 3 and beside 15 empty patches), all distances with bursts on two lanes | exact | `make test TESTS='top_forced_modes top_one_patch_full* top_auto_2lane'` |
| forced RAW at 4% at d = 25 from two links of six patches into one port, VOQ cap of 7 cells (the exact reservation of a round of 25 to 28 defects), 500 rounds (design review row 5) | every release word at its exact cycle, every defect set equal to the model; 1,811 rounds at the cap delivered and 1,386 above it refused as OVERFLOW, which the link counters give exactly (695 + 691). A model cap of 6 or 8 cells fails on the same dumps. Commit 3ad01e3 | `make test TESTS=top_forced_raw_4pct` |
| full width: 8 links of 16 patches at mixed distances on 8 ports with bursts, 8 inputs contending for one port, two patches of every link on each port | every release word at its exact cycle, every delivered defect set equal to the model, at the CI lengths (300, 200 and 200 rounds) and at full length (1,000, 400 and 400 rounds) | `make test TESTS='top_full_*'`, `make accept` (`accept_full_*`) |
| word errors at one in 10,000 on both lanes and on lane 0 of 8 links, and on the return lanes (lost NAK, WRITE and LANE messages, forwarded writes retried) | exact at the CI lengths (300, 300 and 400 rounds) and at full length (600 rounds each) | `make test TESTS='top_link_errors_*'`, `make accept` (`accept_link_errors_*`) |
| use case 1 at full width, 300 rounds of mixed traffic with bursts and word errors at one in 10,000 on both lanes (CI length) | zero release deviation, every delivered defect set equal to the model, every hit segment recovered (48 of 48) | `make test TESTS=top_uc1_short` |
| use case 1 at full width, 20,000 rounds, same traffic | 160,000 of 160,000 release words at their exact cycle, every delivered defect set equal to the model, no late beat; 2,981 of 2,988 hit segments recovered (99.77%), none delivered as data. Run on commit 9445fa4, whose RTL is the release RTL; the simulator started the simulation anew once, which rewrites every dump. On commit f465b59, the RTL after the repairs of rows T1 to T13: 160,000 of 160,000 release words at their exact cycle, 2,544,816 of 2,544,816 delivered defect sets equal to the model, no late beat, 2,990 of 2,996 hit segments recovered (99.80%), none delivered as data, and the three full-width runs, the three link-error runs and the density run of the acceptance list exact | `make accept` |
| use case 1 at full width, 20,000 rounds, same traffic, pair mode AUTO with half the events from measurement errors | 160,000 of 160,000 release words at their exact cycle, 2,544,703 of 2,544,703 delivered defect sets equal to the model, 2,946 of 2,947 hit segments recovered (99.97%), none delivered as data, no REFERENCE erasure, 13.6% of the originals PAIR. Commit 4d9ab20 in Verilator (simulation 6,730 s on one core, model check about 13 minutes). The commits after it change the receive RTL only for PAIR payloads no transmitter sends and for captures outside the round window. The three full-width runs (1,000, 400 and 400 rounds) and the three link-error runs (600 rounds each) of the acceptance list also pass with pair mode AUTO, exact, on the same commit (`dv/README.rst`) | `make accept SIM=verilator PAIR=auto` |
| distance change, history reset and remap at a round boundary | no other patch misses a round or gets one late | `make test TESTS=top_config_change` |
| highest density without a late, dropped or missing round, 8 links of 16 patches at d = 25, P = 360, 2,000 rounds per point | two lanes: every point from 0.5% to 5.5% passes, 6.0% fails (an OVERFLOW record at port 0 in round 50), so 5.5% is the highest (target 4%); one lane: every point from 0.5% to 2.0% passes, 2.5% fails (a DROPPED round at port 0), so 2.0% is the highest (target 2%). Commit a918853, and again with the same highest points, the same first failing points (6.0%: OVERFLOW at port 0 in round 50; 2.5%: 4,809 patch rounds DROPPED, the first at port 0 in round 121) and the RICE2 pace point passing on commit f465b59, the RTL after the repairs of rows T1 to T13. The 200-round CI versions of the two target points pass as well | `make sweep`, `make test TESTS='top_density_8l_*'` |
| latency from the last measurement beat into the encoder to the last cell out of the crossbar, 1%, two lanes, 8 links, patches spread evenly over 8 ports, channel delay excluded | worst 68, mean 51.2 cycles per patch round over 2,000 rounds, 99.9th percentile 62 (target 96), commit a918853, and the same three figures on commit f465b59; worst 66, mean 51.2 over the 300 rounds of the CI version | `make latency`, `make test TESTS=top_latency_8l_2l_010` |
| recovery of corrupted segments, one forward-lane word in 10,000, L = RTT + 384, 8 links, two lanes | 10,000 rounds at 1%: 99.90% (2,012 of 2,014), every one of the 80,000 release words at its exact cycle, no late beat. 300 rounds (CI version): 100% (72 of 72) at 1% and 60.6% (60 of 99) at 4% on commit 609bc02 (target 99%). 10,000 rounds at 4%: 61.97% (2,275 of 3,671), every one of the 80,000 release words at its exact cycle, no late beat; the recovery rate is the model check's only mismatch. Both 10,000-round runs on commit 9445fa4, whose RTL is the release RTL. On commit f465b59: 99.90% (2,009 of 2,011) at 1% and 68.90% (2,526 of 3,666) at 4%, every release word at its exact cycle and every delivered defect set equal to the model in both, the recovery rate again the only mismatch at 4%. With pair mode AUTO and half the events from measurement errors, simulated on commit b66ce1e and checked by the model of commit d93cb2e: 10,000 rounds at 1%: 99.85% (1,953 of 1,956), every one of the 80,000 release words at its exact cycle, every delivered defect set equal to the model, no late beat, 29.1% of the originals PAIR and no REFERENCE erasure; 10,000 rounds at 4%: 64.97% (2,361 of 3,634), all else exact, 0.4% PAIR (known issues). The CI version at 1% with pair mode AUTO (`top_pair_uc4_1pct`, 300 rounds): 100% (66 of 66), 29.1% PAIR, commit 3ad01e3. Corrupted segments delivered as data: 0 in every run | `make accept`, `make accept PAIR=auto`, `make test TESTS='top_uc4_short_* top_pair_uc4_1pct'` |
| register header against the RTL, 8 x 8 and 2 x 2, both builds back to back | every name of the header equal to the RTL packages (the pair-coding registers, fields, release records, counters and IRQ_REFERENCE included), every reset value read back over APB, every word address of the map answering or refused as specified (no aliasing of the links and ports above the build's size at 2 x 2), read-only registers, partial strobes, the TX_STATUS and LANE_STATUS fields, every interrupt bit raised by its own cause and cleared, and the transmit registers through forwarded writes with their acknowledgement codes; current tree | `make test TESTS='regs_header_*'` |
| crossbar worst wait with credit, 8 x 8 | 7 cycles (bound 8) | `make test TESTS=xbar_n8` |
| crossbar throughput, all VOQs backlogged | 8.000 cells per cycle | `make test TESTS=xbar_n8` |
| transmit latency, last beat in to last byte on the lane, 1%, two lanes, 16 patches at d = 25 | worst 40, mean 32.3 cycles on commits f465b59 and 365b9ab, the same as on the RTL before the repairs of rows T11 to T13 (commit 25a33d6); worst 41, mean 32.4 in Verilator | `make test TESTS=txlink_top_density` |
| receive path delay, last byte at the lane pins to the final cell at the release unit | 20 + 8K + S + Q cycles (K cells of the port's inputs ahead at the crossbar, S the deskew wait, Q the wait behind earlier segments of the same link), stated in `doc/interface.rst` and used as the checker's window; every patch round of the reconstruction scenarios within it (worst 31 against 39 cycles in `top_recon_mixed`) | `make test TESTS='top_recon_*'` |
| reconstruction pace: back-to-back short segments, mixed codings with record and bitmap ports on one link, VOQ admission failures, distance changes, forced RICE2 just below and above the stated decode rate, and RICE2 at 20% on 8 links | exact, and 7,200 of 7,200 patch rounds DATA in `top_rice2_pace` | `make test TESTS='top_recon_* top_rice2_pace recon_*'` |
| header search: a header error equal to the CRC-7 polynomial with a length 1 to 32 bytes too long, on one lane and on two lanes with both byte alignments, false headers inside a clean segment, a lane lost while a candidate is open, a hit header after a transmitter restart, four false candidates over a real header | the real header found, no segment lost or delivered twice, no NAK of the clean segment; the three length sweeps pass on seeds 1 to 200 in both simulators. A false header planted in the clean segment's own payload beside a false span costs that segment, as the search rules state: it is NAKed and its retransmission is delivered once (`rxlink_search_false_in_clean`) | `make test TESTS='rxlink_search_*'` |
| release of a cell in the cycle its round slot opens | the patch round taken whole | `make test TESTS=release_opening` |
| ROUND written with 8 and, in a second run, numbered back by 16 during a round at P = 400, L = 600, at the top level; the same with a write back to 1 and a repeated number at the segment window, in reconstruction and at the release unit | every round released whole at its own T(r), the open round before the write included, and every group its word announces sent (commit 66a0eb8) | `make test TESTS='top_round_write_* rxlink_round_write_* recon_aged_renumber release_round_*'` |
| transmit build at its ports: a strobe in the cycle of a round's TLAST beat at d = 25 and d = 9, a reset and a distance change carried past a later commit, a COMMIT applied twice, and a one-lane send deadline at its edge with and without a marker in the span | rounds whole and DATA, the reset flag on the first round that uses it, the versions as after one COMMIT, every segment that ends in time sent and none late (commit 66a0eb8) | `make test TESTS='txlink_strobe_tlast txlink_commit_* txlink_ingest_* txlink_deadline_*'` |
| runs of 2^15 rounds and more, and LANE changes before a block start: the transmit build for 32,788 and 65,556 rounds at P = 360 after one COMMIT and with a tag jump from 5 to 32,765; a receive COMMIT after a ROUND write of 32,776 (2 x 2 and 8 x 8) and after 33,073 rounds without one; ROUND writes between a commit's apply and its switch; a port paused for 33,070 rounds and one unused for 65,533; LANE messages that narrow or widen the next block while a round's segments are decided, with and without proactive copies | every round sent (32,788 of 32,788 and 65,556 of 65,556); each COMMIT decided 16 x NUM_LINKS + 1 cycles after its access phase, or two cycles after the strobe that ends its hold, with the switch at the strobe counted at the apply; the first round after the pause released DATA with its group; no segment ending at or after its deadline and no DROP of a segment that could end before it. All pass on commit d773581, whose RTL is that of commits c658b0a and c2e095e, and each fails on the RTL before the repairs except `top_commit_held`, which checks the hold that already worked | `make test TESTS='txlink_long_run* txlink_tag_jump* txlink_ingest_long_run txlink_ingest_tag_jump txlink_ingest_silent_pending control_*_hold_* control_*_switch_round_* top_commit_* top_port_pause release_pause* txlink_lane_* txlink_deadline_lane_*'` |
| transmit build after one COMMIT: 2^15 strobes without a beat after round R + 3 and before round R, tags carried from 3 to 32,772 at the fifth strobe (one and two patches, and with that strobe in the beat's cycle), and the tags of an earlier jump case under the rule of rounds begun; rounds cut by strobes and by other patches while the coder is behind, at the ingest (320 directed trials and 4 random seeds of 3,000 rounds) and at the build's ports (16 patches at d = 25, strobes 400 to 406 cycles apart, 8 seeds of 100 rounds); the transmit store filled by bursts of 40 back-to-back segments | every round sent with the outcome the rules give (24 of 24 after the silence, round 32,772 a HISTORY erasure and the rest DATA; 20 of 20 after the silence before R, the first with its reset flag), no assertion fired, every segment decoded from the lanes equal to the testbench's rule model of the measurement stream, and every original sent with the payload it was built with. All pass in the test command's run on commit 365b9ab, whose RTL is the current one (that of aa54951). Each test failed on the RTL before the repairs: 4 of 24 and 0 of 20 rounds sent, 8 of 24 with two patches, `QueueNoOverflow` in every ingest run and in 7 of 8 top-level seeds (8 of 8 in Verilator), and zeroed payload bytes under a good CRC-32 in both store runs (23 of 40 seeds in a wider probe) | `make test TESTS='txlink_silent_* txlink_jump_at_switch* txlink_tag_jump_edge txlink_ingest_queue_* txlink_top_overrun* txlink_store_fill*'` |
| decoder stall of more than four periods, and a stall that starts after the 40-cycle cut point at L = 3P | each release word pushed out of the four-word queue counted in PCNT_WORD_DROP with IRQ_WORD_DROP (2 of 2 expected), the stalled round's lists free before its slot reopens | `make test TESTS='release_stall_*'` |
| relock of two lanes with lane 1 skewed by 0, 4 and 16 words, lane 0 lost, lane 1 lost, then both | every round after the relock exact, the block whose markers lock both lanes received (lane unit tests at 0, 4, 16 and -16 words), what fell inside the relock recovered or released as an erasure | `make test TESTS='top_relock_skew_* rxlink_relock_*'` |
| segments that reach reconstruction two and three rounds old, P = 360, L = 3P | 24 at age 2 (23 DATA, 1 LATE with its late beat), 28 at age 3 (dropped, released CORRUPTED, no cell and no late beat), WINDOW count in the model's range, every release word on its exact cycle; every cell taken by a release store finds its own round in its slot (assertion in every run) | `make test TESTS=top_aged_segments` |
| proofs at 4 links and 4 ports | crossbar wait bound and routes, VOQ store order (k-induction), the window's no double delivery and its E rule, the release records with P and L free, the release word timing at P = 360, L = 64 and at P = 32, L = 96, the timebase's due-cycle rules with P and L free, and the reconstruction packer's cell queue bound, context rules and reservation bound (k-induction), proved unbounded; four stores with the crossbar to depth 8 (bounded). The commit check `commit.bounded` (the map and the timebase with ROUND writes and commits at any time, bounded to depth 44) joined them, and so did the ingest's three checks (`ingest.queue`, the event queue's room; `ingest.words`, whole rounds and the word handshake; `ingest.version`, the version pick against a model of the rule of rounds begun; all unbounded, with the history RAMs cut out). All 40 checks of `make formal` pass in the test command's run on commit 365b9ab. All 36 passed on commit d37c46f, the reference store's `ref.store` (68 s) among them, the release tree's 13 among them, with the stage checks of the round trip (`dv/formal/README.rst`), the coder's PAIR choice, segment gate and pass two at d = 3, and the last cell's final information among them | `make formal` |
| release word timing at P = 360, L = 1,080 | proved unbounded by induction in an earlier run (24 minutes on a loaded machine). In the `make formal-open` run of commit a918853 it had no result within its 30-minute limit, on a machine whose load stood between 40 and 70 | `make formal-open` |
| coder against an encoder written from the specification's codings at d = 5, reconstruction fed by that encoder at d = 5 | RAW: no counterexample to depth 19 (the segment appears 13 to 15 cycles after reset); SPARSE: no counterexample to depth 14; reconstruction: depth 20 of 32. These were rerun as bounded checks to the same depths after the proof harnesses were merged into shared modules. The free mode reached depth 14 before that merge, and RICE and the automatic coding have not been run to a result | `make formal-open` |
| mutation table, 50 one-line faults | 46 killed, 2 proved equivalent with eqy (M04, M18), 2 waived with their reasons (M17, M36; `dv/mutants/mutants.rst`), all 50 run in the eight-core run of the test command on commit 365b9ab. M04 and M18 were proved equivalent again on the current ingest (2,424 and 2,472 partitions on commit aa54951, `dv/mutants/proofs.rst`). M17's waiver rests on the transmit store's room of four words, which the assertion `StoreWordFree` checks in simulation. M30 left the table with its line, when the release scheduler's signed order went. Ten rows were drawn on the pair-coding lines (M38 to M47), eight on reconstruction's PAIR decode-pace rebuild (M48 to M55) and six on the reference store and the scheduler's hold (M56 to M61); M44, M49 and M54 left with their lines | `make mutants` |
| coverage, unit tests and top-level tests at 2 links and 2 ports, in the eight-core run of the test command on a clean clone of commit 365b9ab | lines 99.3% (5,078 of 5,114), branches 98.9% (2,034 of 2,056) by the coverage tool's counts, every unit at 94.8% or more (the receive lanes lowest); 124 of 124 reachable cover points hit, those of the pair path among them, and `ksc_tx_framer.SegmentGap` unreachable by its assertion; 273 of 273 coverage runs pass | `make coverage` |
| protocol models | no duplicate delivery, no wrong data, quiescence always reachable, and no retransmission for a NAK_REPORT, at the model's size (first run cut to 5 segments to add NAK_REPORTs and window clears that withdraw unsent NAKs): the NAK and replay model explores 1,220,356 states in 218 s, the checker pipeline model 37,596 in 26 s; current tree | `make model` |
| synthesis at the slow corner, 2.78 ns, layout estimate | on the current RTL: receive build at 8 x 8 1,514,296 cells, 264,269 registers, 211 macros, area 267,388.3 um2, +4.9 ps (ideal clock -261.4 ps), 8 minutes on a loaded machine, commit c2e095e; transmit build 93,961 cells, 19,763 registers, 12 macros, 16,311.9 um2, +1.9 ps (ideal clock -66.8 ps), commit aa54951. The same logic with one more register gave +6.5 ps (ideal +112.2 ps) on commit f465b59, and without the transmit store's repair +21.6 ps (ideal +5.7 ps) on commit 7279132; the worst paths of these runs lie in the coder and the scheduler, whose RTL did not change. After the repairs of rows T7 to T10 (commit c658b0a): transmit +8.6 ps (ideal -60.8 ps). At 2 x 2 the layout's synthesis gives 380,314 cells and +0.6 ps (ideal clock -275.4 ps) on commit c2e095e. After the repairs of rows T1 to T6: receive at 8 x 8 +15.4 ps and -446.0 ps ideal (commit 66a0eb8), transmit +7.4 ps and +4.9 ps ideal (commit d504913). Before those repairs: receive at 8 x 8 +3.9 ps and -461.2 ps ideal (commit 0d21bda), transmit +61.4 ps and +188.9 ps ideal (commit 4d9ab20). Release 1.0 (commit 9445fa4): transmit 56,756 cells, 11,811 registers, 9 macros, +6.9 ps; receive 1,062,607 cells, 202,265 registers, 131 macros, +0.3 ps. Cells, registers, macros and area of every unit are in `syn/README.rst` | `make synth` (2 x 2 with `rx_PARAMS='-GNUM_LINKS=2 -GNUM_PORTS=2'`) |
| pair coding, transmit side, commit 609bc02 | every key-needed cause one at a time through the whole transmit build, checked at all 844 coding decisions against the key rules, pair-ready 301 cycles after the lane end with NAK_WAIT = 300, KEY_INTERVAL reached 48 times, a NAK_REPORT never retransmitted and setting only its own patch, a NAK of a retired entry setting nothing, KEY_INTERVAL 0 refused; the coder's PAIR payloads equal to an encoder written from the specification (worked examples, NONE at d = 3 to 11, ties, ALWAYS and AUTO under every compression mode), and 16 paired patches at d = 25 back to back through the coder in 10.0, 10.0 and 11.2 cycles per round at 1%, 2% and 4% (budget 22.5) | `make test TESTS='txlink_pair_* txlink_regs_pair coder_pair*'` |
| pair coding, receive side, commit 609bc02 | PAIR decoded into records and bitmap words at d = 3, 5 and 25 against the testbench's own encoder and store model, NONE at d = 3 to 11, REFERENCE for a missing reference, a distance mismatch and a mask that does not fit, slot invalidation at the strobe and at a ROUND write, a retransmission decoded from the older slot at L = 3P, back-to-back segments of one patch, disabled, refused and aged segments; three bursts of 16 PAIR segments at d = 25 on record ports against the pace of one cycle per mask word plus a quarter cycle per event (131, 230 and 240 cycles, where the rule gives 106, 205 and 238 and the test allows 20 cycles of pipeline fill and 1.5 cycles per segment more; over 20 further seeds the 1% burst had 7 to 23 cycles to spare); a CRC failure too late to retry sent as NAK_REPORT and no NAK, reconstruction's requests queued and a full queue dropping; PAIR headers of length 1 to the RAW bytes taken; REFERENCE records in the release unit; the PAIR and REFERENCE counters and IRQ_REFERENCE | `make test TESTS='recon_ref_* rxlink_report_* rxlink_pair_* rxlink_return_reports* release_reference control_*'` (the pace in `recon_ref_pace`) |
| pair coding, both builds back to back against the model, commits 609bc02 and 0d21bda | 17 tests in the test command (18 with `top_pair_uc4_1pct`, above) and 13 longer ones outside it. Every PAIR segment on the lanes decoded with the model's previous round and equal to it, the key rules and the reference store replayed by the checker, and each case's corner checked as reached. Exact: AUTO at 1%, 2% and 4% on two lanes and one with record and bitmap ports, one lane at its limit, lane failover at 4%, NONE rounds at d = 3 to 11, a retransmission decoded from the older slot after two later originals, a retransmission of round r - 1 followed at once by the PAIR original of round r on two lanes, a late NAK and a lost NAK (one REFERENCE each, then a key round), a lost NAK and NAK_REPORT (two REFERENCE), the same with KEY_INTERVAL 2 so that the KEY_INTERVAL key round ends the REFERENCE erasures, a CRC failure too late to retry, a DROP of round r - 1 after round r was coded, a VOQ at its cap behind a stalled decoder, a ROUND write, a patch disabled and enabled at the receiver, settings changed at round boundaries, each build reset alone, and the round counter wrap. All 16 of the test command pass on commit 609bc02, among them 16 paired patches at d = 25 back to back (87.4% PAIR) and the long channel delay (D = 200, no round paired, 15 of 15 hit segments recovered); the 9 of `make pair-full` pass on commit 3a1c419, whose RTL is that of 609bc02, use case 1 at 300 rounds with pair mode AUTO among them (38,180 patch rounds exact, 13.9% PAIR, 40 of 40 hit segments recovered). On commit 0d21bda the 18 `top_pair_*` tests of the test command pass with the reconstruction unit tests and the stage checks' simulation runs (49 of 49, `make test TESTS='formal_front_* formal_ref* recon_* top_pair_*'`), and the 13 of `make pair-full` pass on commit 259ee58, whose RTL differs only by the reference store's stale-capture drop; four of them are AUTO versions of the older-slot, late-NAK, lost-NAK and lost-NAK_REPORT cases, which ran under ALWAYS before, and `top_pair_config_change` now fails on any LATE, DROPPED or OVERFLOW record | `make test TESTS='top_pair_*'`, `make pair-full` |
| pair coding, latency at 1% with pair mode AUTO and half the events from measurement errors, 8 links, two lanes, 2,000 rounds | worst 81, mean 55.1 cycles, 99.9th percentile 74 over 256,000 patch rounds (target 96), all of them DATA, 33.9% of the originals PAIR, commit 609bc02, and the same three figures on commit 930b3af with the reference store's registered read address. Before reconstruction was rebuilt for the PAIR decode pace (commit c5fab0c) the worst was 157 cycles | `make latency PAIR=auto` |
| pair coding, uniform density with pair mode AUTO (PAIR_SHARE = 0), 8 links of 16 patches at d = 25, 2,000 rounds per point | two lanes: every point from 0.5% to 5.5% passes and 6.0% fails (an OVERFLOW record at port 0 in round 50, as with pair coding off), so 5.5% is the highest (target 4%); one lane: every point from 0.5% to 2.0% passes and 2.5% fails (4,807 patch rounds DROPPED, because the lane is full), so 2.0% is the highest (target 2%); the RICE2 pace point passes. Commit b66ce1e. The first runs of 5.5% and 6.0% lost their dumps to a full disk and were run again on their own; 6.5% was not run again | `make sweep PAIR=auto PAIR_SHARE=0`, then `SWEEP_ARGS="--no-pace --points 2:5.5,2:6.0"` |
| pair coding, mean payload bytes per patch round, 8 links of 16 patches at d = 25, half the events from measurement errors, 2,000 rounds per point | two lanes, pair coding off and AUTO: 6.48 and 6.03 at 1% (33.9% of the originals PAIR), 11.17 and 10.48 at 2% (44.7%), 18.85 and 18.05 at 4% (47.7%), every patch round delivered; both simulators give the same figures at 4%. Highest density under that noise: one lane, every point from 0.5% to 2.0% passes and 2.5% fails with pair coding off and AUTO (patch rounds DROPPED, the lane full), so 2.0% for both; two lanes, 1%, 2%, 4%, 4.5%, 5.0%, 5.5% and 6.0% pass and 6.5% fails with pair coding off and AUTO (an OVERFLOW record), so 6.0% is the highest of the points run for both, where 0.5%, 1.5%, 2.5%, 3.0% and 3.5% were not run (`dv/README.rst` has the runs). Commit 4d9ab20, whose pair-coding RTL differs from the current one only for payloads no transmitter sends and for the reference store's stale-capture drop. There is no target for the gain | `make pairstats` (`SWEEP_ARGS='--points ...'` for the two-lane points, `SWEEP_ARGS='--lanes 1'` for the one-lane search) |
| layout, transmit build whole, with pair coding and the repairs | every net routed, no DRC violation, all 115 ports with a minimum and a maximum delay, setup +600.2 / +1,665.6 ps and hold +65.1 / +7.1 ps at WC / BC on extracted parasitics, GDS merged in 12 seconds, routed netlist proved equivalent to the RTL, synthesized netlist passes a back-to-back case with RAW coding and one with pair mode AUTO and leaves reset from X with every control output known; 102,187 cells and macros, 46.9% utilization. Commit aa54951, the current transmit RTL, four flow threads, a new layout (no earlier one was patched, so there are no ECO scripts). On commit f465b59, the same logic with one more register: every check passes, setup +592.0 / +1,664.3 ps, hold +68.3 / +14.7 ps. On commit 7279132, without the transmit store's repair: every check passes, setup +563.8 / +1,676.2 ps, hold +62.4 / +17.4 ps. After the repairs of rows T7 to T10 (commit c658b0a): setup +478.1 / +1,672.5 ps, hold +60.7 / +18.5 ps. After the repairs of rows T1 to T6 (commit d504913): setup +581.0 / +1,563.8 ps, hold +56.1 / +17.6 ps. On commit b66ce1e, before those repairs: setup +593.6 / +1,609.9 ps, hold +63.5 / +20.4 ps | `make pnr LAYOUT_BUILDS=tx` |
| layout, receive build at 2 x 2, with pair coding and the repairs | every net routed, no DRC violation, 315 of 315 ports with a minimum and a maximum delay, setup +449.4 / +1,163.8 ps and hold +56.5 / +21.1 ps at WC / BC on extracted parasitics, GDS merged in 42 seconds, routed netlist proved equivalent to the RTL, both netlist cases (RAW, and pair mode AUTO) and the reset check pass; 415,062 cells and macros, 41.9% utilization. Commit c2e095e, the current receive RTL, three flow threads, the flow 415 s beside synthesis at 8 x 8. After the repairs of rows T1 to T6 (commit 66a0eb8): setup +348.0 / +1,234.5 ps, hold +49.1 / +19.6 ps. On commit 0d21bda, before those repairs: setup +264.6 / +1,292.0 ps, hold +55.3 / +18.0 ps | `make pnr LAYOUT_BUILDS=rx` |

## Known issues

Every test or check named here still runs where its target runs and is reported as KNOWN (see `dv/known_issues.txt`).

| issue | reason |
| --- | --- |
| `top_uc4_short_4pct`, use case 4 at 4% | 60 of 99 hit segments are recovered in the 300 rounds of the CI version on commit 609bc02 (60.6% against 99%). Over 10,000 rounds (`make accept`) 2,526 of 3,666 are recovered (68.90%) on commit f465b59, and 2,275 of 3,671 (61.97%) were on commit 9445fa4, the release RTL. At 4% on two lanes a round's 16 segments leave between about 54 and 270 cycles after the strobe. A NAK reaches the transmitter about 225 cycles after the segment it names ended, so with D = 100 and SEND_DEADLINE = 356 only the first four segments of a round can be retried in time, and the idle lane time between the end of the burst and the deadline holds five or six proactive copies, which go to the last segments. The middle segments of a dense round get neither (`doc/replay.rst`, "Recovery budget"). A faster NAK at the receiver, a larger L or a lower density would raise the figure; the policy alone cannot reach 99% in this lane budget. No corrupted segment is delivered as data. |
| open proofs (`make formal-open`) | The release word timing with P and L free is proved by composition in `make formal` (`release.timebase` for the timebase and its due-cycle rules, `release.timing_due` for the release unit behind any due cycles that keep them); the undivided check has no answer (35 minutes with yices, 43 with bitwuzla, 10 with boolector) and stays open. The round trip at d = 5 is taken stage by stage (`dv/formal/README.rst`, *The round trip by composition*). Proved: the specification's codings, extraction, sizing (at d = 5 in `make formal-open`, 43 and 46 minutes), the choice with and without PAIR, the coder's segment gate, the coder's pass two with its slice queue at d = 3 with and without PAIR, the coder's packer, the decoder for RAW and SPARSE, reconstruction's front end (its input rules at d = 3 and 5, the reservation rule at d = 3, for segments other than PAIR; in `make formal-open`, 10 to 17 minutes), the record mapper and packer, and the last cell's final information. Undecided after two attempts each: pass two at d = 5 (bounded to step 9 of 14), the front end's reservation rule at d = 5 (step 3), the decoder for RICE at d = 5, and the PAIR engine's merge against the specification's pair decoder (no counterexample to depth 8 on the encoder's payloads, induction not closed). The reference store has no stage proof (not attempted). So the undivided round trip at d = 5, which stalls at depth 23 of 42, stays open, and the RTL's round trip at d = 5 is not closed by composition. The release proofs hold the decoder ready, so no proof covers a decoder stall. Planted faults in twelve stages are each caught by their stage's check (`make formal-mutants`). |
| aged segment in reconstruction | Reconstruction drops a segment that is 3 or more rounds old when it reaches it (counted in LCNT_WINDOW). `top_aged_segments` brings retransmissions to reconstruction at ages 2 and 3, and an assertion checks in every run that each cell reaches a round slot that holds its own round. The model knows the receive timing only by its bounds, so near a round boundary it allows a range for the WINDOW count (30 to 32 in that test). Strobes closer together than P would drop a segment still in time. |
| release unit under long stalls | Any stall cycle in round r's window drops what is left of round r 40 cycles before T(r + 1), or one cycle after the first stall cycle if the stall starts later, even data that could still go out. That the dropped lists are all free before the slot reopens is argued from the pipeline and checked by an assertion in every run, not proved. A port with 16 bitmap patches at d = 25 behind a stall fills its release store, so VOQ admission fails with OVERFLOW records. |
| false header in a clean segment beside a false span | Beside a header taken at its place, the search follows one candidate and a newer one replaces it. A header that passes its CRC-7 with a false length opens such a span, so five bytes of the following clean segment's own payload that happen to form a header passing the CRC-7, the field rules and the number check replace the clean segment's candidate, and the clean segment is NAKed and recovered by its retransmission. Keeping the older candidate instead would lose a real header behind a false one in the hit segment, and only a third tracker would avoid both. The case is planted in `rxlink_search_false_in_clean`. |
| pair coding: reconstruction pace and cost | Reconstruction takes a PAIR segment at about one cycle per merged word plus one, so a burst of 16 PAIR segments at d = 25 on record ports takes 131, 230 and 240 cycles where the architecture's pace gives 106, 205 and 238, and `recon_ref_pace` allows 20 cycles of pipeline fill and 1.5 cycles per segment above the rule. A word that holds only new events is not a mask word but still costs the decoder a cycle; closing that gap would take a second 640-bit new-event bitmap per link. Every top-level pair test and the latency run with pair mode AUTO pass at this pace. The rebuild added about 385 registers per link (area below) and the receive build's worst ideal-clock path (timing margin below). |
| pair coding: acceptance and statistics runs | The acceptance runs with pair coding (use case 1 at 20,000 rounds, the full-width and link-error runs) ran on commit 4d9ab20 in Verilator, before the PAIR engine's exact stream end, the reference store's stale-capture drop and the repairs of rows T1 to T6, and were not run again on the current RTL. The highest density under half the events from measurement errors was searched in full on one lane only; on two lanes the points 1%, 2% and 4% to 6.5% were run and 0.5%, 1.5%, 2.5%, 3.0% and 3.5% were not (`make pairstats`, measured results). |
| runs outside CI after the repairs | `make sweep`, `make latency` and `make accept` ran on commit f465b59, the RTL after the repairs of rows T1 to T13, with the figures given above. The current RTL (commit aa54951) differs from it only by a decision-stage register of the ingest that always held the same value as the round tracker, which now serves in its place, and by the framer's free-space distances computed once for the registers and their assertion; those runs were not repeated on it. `make pair-full`, `make pairstats`, `make model` and the pair-coding versions of the sweep, latency and acceptance runs were not run on the RTL of rows T1 to T13 (commits 66a0eb8 and later), so their figures above are those of the commits they name. Their CI-length versions pass in the test command (the last run is under *Running the checks*). The model's commit rule changed with row T8 and its transmit version pick with row T11, which the acceptance runs do not exercise, because they commit once before the first round. |
| repairs after the release: limits | The release proofs and the timebase proof set the round counter only before the first round, and the front end and reconstruction harnesses tie the round index to the number. The commit check, which lets ROUND writes come at any time, is bounded (`commit.bounded`, depth 44, which does not reach the hold of a second commit) and its unbounded tasks (`commit.switch`, `commit.due`, `commit.hold`, `commit.pick` in `make formal-open`) have no result and were not run on the current map, so a ROUND write in mid-traffic rests on that bounded check and on the simulation tests. The send deadline counts every block after the next block start at the width of the mask known at the decision, so a second LANE message that arrives after a decision and before that block start can still end a segment late, or drop one that could have ended in time (`doc/interface.rst`, *Transmitter order and deadlines*; a probe with the second message 230 cycles into the block gave 10 late segments in a widening run). The release port's bounded stale check has no test that fails without it, because in the pause tests the scheduler's check has already cleared, and the stale bound rests on strobes at least P apart. After a ROUND write a segment whose number lies three or more behind the current number writes no reference, so the next PAIR round of its patch is released as REFERENCE. At the transmitter a COMMIT that software sends again through a new forwarded write carries a new tag and is applied as a new commit. The scheduler's correction for a held job taken from an idle emitter and the ingest's pending enable carried past a commit have no test that fails without them. The STATUS interval of 3,842 cycles in `doc/interface.rst` is read from the RTL, not measured. Verilator's lint of the receive build at 2 x 2, a size that is not shipped, warns three times (WIDTHTRUNC) about port indices of the top's simulation-only round check. |
| repairs of rows T11 to T13: limits | The transmitter learns which round has begun only from the tags of accepted beats and the strobes after them, so after a transmit reset the strobes before the first beat count no round, and a settled pick needs a beat of some round after the reset. The version-pick tests drive one COMMIT each, so a second COMMIT clearing the settled pick, a strobe in the cycle a COMMIT is applied and the same-cycle strobe with multi-beat rounds are not tested at the ports. The reference model takes a forwarded write as applied when its acknowledgement poll ends, later than the transmitter applies it, so where a COMMIT falls among beats and strobes is approximate in the model; no top-level test drives a long silence after a commit. The model also closes an open round at a strobe before it looks at a TLAST beat taken in the same cycle, which the specification says ends that round whole; no top-level scenario places a strobe on a TLAST beat, and the transmit testbenches check that case with their own rule model. The transmit store's fault (row T13) was found and is tested at the framer's own ports, and it was not shown at the transmit build's ports. The deadline checker of the transmit testbenches (`tb_tx_deadline_check.sv`) keeps a round's earlier strobe as the deadline reference when a strobe cuts the round and its beats open a new one, which is wrong for cut rounds (read, not run). The room of the store's start queue, the emitter's lead count and the pair state's outstanding count, and the receive build's rounds-decided queue and cell register, rest on rate arguments and assertions in simulation, not on proofs. |
| testbench copies | The transmit-top testbenches each write the transmit build's instance, clock and reset, the return-lane register writer, the lane parser and the segment decoder again: `tb_txlink_top.sv`, `tb_txlink_rules.sv`, `tb_txlink_pair.sv`, `tb_txlink_nak.sv`, `tb_txlink_store.sv`, the deadline checker `tb_tx_deadline_check.sv` and the newest, `tb_txlink_overrun.sv`. They should share one transmit-top harness in the common testbench package. The measurement-stream rule model (`tb_tx_stream_pkg.sv`) is already shared by the ingest and overrun testbenches. |
| pair coding: proofs | The specification's encoder and decoder include PAIR, and the one-step round trip covers it at d = 3 (`make formal`) and, split by the inner coding, at d = 5 (`make formal-open`). Of the RTL, the coder's sizing (`coder.size_d3`, and at d = 5 in `make formal-open`), its PAIR decision with pair-allowed free (`coder.select_pair`) and pass two's PAIR slices at d = 3 (`coder.emit_pair_d3`, in `make formal-open` for its 9 minutes on the loaded machine) are proved. The PAIR engine's walk and merge has a harness (`pair.sby`) but no unbounded result after two attempts, so it rests on the unit and top-level tests. The reference store is proved unbounded (`ref.store`, in `make formal`) against a model of the latest write to each slot and patch, under input rules of the rest of reconstruction that the check assumes and that no proof covers (`dv/formal/README.rst`, *The reference store*). The PAIR engine's harness was changed for the registered read address after its checks ran. Since then only its simulation runs and `pair.d3` (free payloads, bounded, no counterexample to depth 8 on commit 693a9b8) have been run. |
| pair coding: smaller points | A request for a NAK_REPORT that finds reconstruction's 16-entry report queue full is dropped without a register count, because the link counter block is full (the loss stays within the key-round bound). `NAK_WAIT = 2D + 128` is the specification's setting, taken from the budget, not from a measurement of the receiver's notice time. The model's summary counts each DATA original by its independent coding in its lines of segments by coding, also when it went out as PAIR, so those lines are the same with pair coding off and AUTO (the PAIR share is given on a line of its own). |
| SEND_DEADLINE cap | The cap of 965 cycles holds for two busy lanes. One-lane links could use about twice that and are refused above it, and a replay can still be given up before its deadline when the transmitter is offered more than its lanes carry. |
| file sizes | `ksc_rx_recon.sv` (612 lines of logic) and `ksc_rx_recon_decode.sv` (605) are just past the split guide of about 600. The parser's header candidates (`ksc_rx_segment_candidate.sv`) and the release scheduler's list frees (`ksc_rx_release_free.sv`) now sit in modules of their own, which brought `ksc_rx_segment_parse.sv` to 589 lines and `ksc_rx_release_sched.sv` to 586. `dv/coverage/report.py` leaves the merge, the line and branch records per file and the annotated sources to Verilator's coverage tool. It is still about 390 lines, most of them the exclusion rules and their checks against the assertions and the proofs. The tool's branch count leaves out `case` items and `else if` arms on lines of their own, which count as lines only (`dv/coverage/README.rst`). |
| timing margin | Both builds meet 2.78 ns by synthesis's layout estimate on the current RTL (transmit +1.9 ps on commit aa54951 and +6.5 ps on f465b59, receive at 8 x 8 +4.9 ps and at 2 x 2 +0.6 ps on commit c2e095e; transmit +8.6 ps on c658b0a; +7.4, +15.4 and +1.9 ps after the repairs of rows T1 to T6; +6.9 and +0.3 ps in release 1.0), but neither has the 100 ps margin aimed for. The transmit build's worst path by the estimate on aa54951 runs through the coder's pass two (`u_coder.u_emit`, `gap_side_q` to `code_length_q`, +1.9 ps), on f465b59 from the coder's round pick into its word store (+6.5 ps) and on 7279132 through the scheduler's deadline check (`block_q` to `job_header_q`, +21.6 ps). None of these units changed in the last repairs, so runs differ by more than the repairs could. With an ideal clock and fan-out wires both builds are negative on their last runs: the transmit build at -66.8 ps on aa54951 in the scheduler's ignored-NAK count (`time_q` to `ignored_q`), where f465b59 had +112.2 ps. The receive build's worst ideal path at 8 x 8 is the release scheduler's free pick (-261.4 ps), ahead of the link decoder (-232.1 ps) and the PAIR inner decoder's loop from its bit count through the buffer's shift (-218.0 ps on commit c2e095e, -446.0 ps on 66a0eb8, -461.2 ps on 0d21bda). None of these three changed in the last repairs. The inner decoder's loop got worse when the engine began to hand the decoder the exact bit count of each word (-267.7 ps on commit 4d9ab20 before it), and was not cut. Two runs differ by up to about 250 ps on units whose RTL did not change, so the order of these paths is not taken as real. The smallest margins in the layouts are the hold at BC of the transmit build (+7.1 ps on commit aa54951 and +14.7 ps on f465b59), into the write data of the ingest's history RAMs and the framer's replay index RAM, whose Liberty sets a 50 ps hold time on those pins, and of the receive build (+21.1 ps on commit c2e095e). |
| area | The receive build at 8 x 8 has 1,487,159 cells, 258,135 registers and 263,619.1 um2 with pair coding on commit 0d21bda (1,062,607 cells, 202,265 registers and 185,363.5 um2 in release 1.0). Most of the growth is in reconstruction, which gains a second decoder per link for the inner coding, two 640-bit capture buffers, the 640-bit payload and bitmap registers and 64 reference tags in flops beside the reference store's macros: the link decoder with the store and the PAIR engine hold 86,448.1 um2. The transmit build grows from 56,756 to 91,029 cells, most of it the coder's two 32 x 64 rings, which stay in flops because they are under the macro size. The release store's next-pointer array (36,864 registers) needs three write and two read ports and stays in flops. Every unit's cells, registers, macros and area are in `syn/README.rst` (`make synth`, `syn/unit_cells.py`). |
| coverage | The run builds 2 links and 2 ports, so the 13 full-width scenarios are left out, and the 8 x 8 builds of `rx_top_reset` and `regs_header` are left out because they take too long to compile in Verilator (their 2 x 2 twins run). 67 runs that add no line, arm or cover point to the others are left out too (`dv/coverage/coverage.mk`); 32 of them were run again in coverage on the release RTL and still add nothing, and the other 35 were not rerun. `xbar_n8` is kept although it added nothing either, because without the top-level tests no other run carries cells through the VOQ and the crossbar. Ten of the pair-coding top-level tests are left out for time, without a measurement of what they add, and three more top-level runs (`top_lane_loss`, `top_pair_auto_010_2l`, `top_relock_skew_00`) because the coverage tool's ranking of the complete run on commit db77090 shows that they add nothing. The reference-store testbench runs in the coverage build again, since a testbench race that stalled it in Verilator was fixed. The coverage simulator records no count inside some functions (the parser's header check among them), so those branches are not measured. |
| mutants | M36 (a signal that feeds only a cover point) survived 95 tests and is waived, the second waiver of the two allowed; its equivalence proof did not finish in 25 minutes. Eight rows were drawn on the lines of reconstruction's PAIR decode-pace rebuild and the transmit scheduler's hold (M48 to M55), all in reconstruction: the scheduler's nine lines came to under a fifth of a row in each half, so the hold had no row, and the reference store's lines were left out of the draw because its read address was being changed. M53 survived the reconstruction tests and is killed by the new `recon_ref_bitmap_early`. M54's line went with the registered read address, so M54 left the table. A later draw on the same lines gave the reference store four rows and the hold two (M56 to M61). M57 and M58, which take away the store's bypass so that a PAIR segment waits a cycle longer for its reference, survived the reconstruction tests and are killed by the new `recon_ref_bypass`. The rows whose lines moved follow their text. |
| receive path bound | The model's window leaves out the 8 cycles per cell already queued for the port, which it cannot see, and it takes the 8-cycle wait of a bitmap-mode segment for earlier cells from the RTL's structure, not from a measurement. |
| simulator restarts | The simulator can drop a long full-width run after an internal fault of its own and start it again from time 0 (`tools/README.rst` has the message). It was seen in `top_uc1_short`, `top_uc4_short_1pct` and both 10,000-round use case 4 runs, always in mid-simulation while the machine was short of memory, and the same `top_uc4_short_1pct` case ran to the end without it on a quieter machine. The new start rewrites every dump, so no result is lost, but the time before the fault is, and on a loaded machine a restarted test can pass its time limit and fail. `make sweep` and `make accept` say when it happened. |
| CI time | On two cores the test command took 4,273 s, 71 minutes, on commit 4d9ab20 (measured results), inside the 90-minute target; on commit db77090 it had taken 5,512 s. The checks added after 4d9ab20 (the reference store's proof, six mutant rows, `top_pair_report_lost_interval`, `recon_ref_bypass`, `formal_ref`, `formal_ref_seed2` and `formal_front_d3_round_write`, and their coverage runs) were not timed on two cores; from their run times on eight they add some 5 to 10 minutes. The 21 tests of the repairs of rows T1 to T6 (three top-level ROUND write runs, the rest unit tests of seconds), the 32 of rows T7 to T10 and the 23 tests and three proofs of rows T11 to T13 were not timed on two cores either. Of the last, `txlink_silent_after_switch` and `txlink_silent_before_switch` take about 11 to 19 s of processor time each, the proofs 2 to 20 s, and the others a few seconds. Of the latter, `top_port_pause` and `top_commit_long_run` (2^15 rounds each at the top level) take about 100 to 120 s of processor time each, `txlink_long_run_wrap` about 30 s and `txlink_long_run` about 17 s, and the others a few seconds; the six runs of 2^15 rounds and more are left out of coverage for their time there. On eight cores it took 1,604 s on commit 365b9ab, which holds all of them, and 1,886 s on commit d37c46f, which holds the checks after 4d9ab20, against about 30 minutes, and 3,566 s on commit 66a0eb8 with the receive layout and synthesis at 8 x 8 beside it on the same cores, so that figure does not measure the test command alone. |
