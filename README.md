# Kagu-SCL

Kagu-SCL is a syndrome compression link for surface-code error correction, delivered as SystemVerilog RTL in two builds that share one package. The transmit build (`ksc_tx_top`) takes the measurement results of up to 16 surface-code patches, turns them into detection events and sends each patch round as one CRC-protected segment over one or two 8-bit lanes. The receive build (`ksc_rx_top`) terminates up to 8 such links, checks and rebuilds every segment, and releases each patch round on one of 8 decoder ports exactly L cycles after the round's strobe, or an erasure record in that same cycle.

```text
 readout ──AXI4-S──> ingest ─> coder ─> framer/replay ─> lane tx ═══ 1 or 2 lanes ═══> lane rx ─> segment checker ─> recon ─> VOQ store ─┐
 (64 bit)            history   RAW/       CRC-32,        markers,        (channel)      deskew    CRC, window,       cells     8 queues   │
                     XOR       SPARSE/    replay index   striping                                 NAK decision                          │
                               RICE k          ^                                                        │                               v
                                               └──── NAK, WRITE, LANE ◄═══ return lane ◄═══ return tx ◄─┘          decoders ◄── release ◄── SBRG crossbar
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
- Frame builder with sequence numbers, CRC-7 header check and CRC-32, a 16-kbit transmit and replay store with cut-through, send deadlines with DROP notices, NAK retransmission and proactive copies.
- Lane transmitter and receiver with block markers, bit and word alignment, deskew of up to 16 words, one- and two-lane modes with automatic LANE requests.
- Segment checker with a byte-wise header search that follows two candidates (a third replaces the older one), a 512-byte store-and-forward buffer per link, and the sequence window of the replay protocol.
- Reconstruction of all three codings into defect records or dense bitmaps, exact VOQ admission, never stalling.
- 8 x 8 VOQ store and crossbar with the SBRG scheduler, a guaranteed slot for every link-to-port pair every 8 cycles.
- Release unit with one release word per port at exactly T(r) = ts(r) + L, erasure causes per slot, a port beat budget, late beats and the decoder-stall rule.
- APB4 control with a staged patch map committed by round, slot-clash refusal, forwarded transmit writes with acknowledgement and retry, counters and interrupts, and a C register header checked against the RTL.

## Running the checks

The test command, which `.ci/run` runs on a clean clone:

```sh
make lint test elab coverage formal mutants
```

`make lint` runs Verilator and slang on both builds, `make test` runs every unit and top-level test in the simulator (`SIM=verilator` runs the same testbenches in Verilator, and `TESTS` takes one or more globs), and `make elab` runs the synthesis front end's structural checks. `make coverage` runs the same tests in Verilator with line, branch and cover-point counts (`dv/coverage/README.rst`), `make formal` runs the proofs that end within the CI budget and `make mutants` the mutation table, which takes the clean tree's results from the `make test` before it. `.ci/run` runs these targets in this order, with coverage and formal side by side (`make -j2 coverage formal`), and prints the time of each step. These run outside CI: `make accept` (the long acceptance runs of use cases 1 and 4), `make sweep` and `make latency` (use cases 2 and 3 at full width), `make model` (protocol models), `make formal-open` (the open proofs), `make synth` and `make pnr`. The tool commands behind every target are in `tools/`.

On 8 cores a run of the test command took 46 minutes, above the half hour aimed for.

## Measured results

Each figure names the target that measured it. Targets that are not met are in the known issues below.

| item | result | target |
| --- | --- | --- |
| raw coding, one lane, one port, 2,000 rounds each at d = 3, 5 and 25 | every release word at its exact cycle, every delivered defect set equal to the model, every segment CRC checked with zlib | `make test TESTS='top_raw_*'` |
| erasures for missing, incomplete and readout-flagged rounds, round counter wrap | released in their cycle with the cause the model allows | `make test TESTS='top_erasures top_wrap'` |
| reset of each build alone in mid-traffic, access in the first cycle after it | release cycles exact, first-cycle transfer taken | `make test TESTS='top_tx_reset top_rx_reset rx_top_reset_*'` |
| decoder stall, lane loss, lane lost in mid-segment on lane 0 and on lane 1 | other ports exact, passed rounds dropped and counted; failover to one lane and every later round exact | `make test TESTS='top_decoder_stall top_lane_loss top_lane*_loss_mid'` |
| targeted header errors: a CRC-7 alias carrying an old and a new number, a segment that relies on its proactive copy, a round's last segment | every hit segment recovered, none delivered twice | `make test TESTS='top_hdr_*'` |
| outage of 123 sequence numbers, then good originals | exact | `make test TESTS=top_outage_64` |
| corrupted final segment whose retransmission lands one cycle after the cut-off, and its twin that lands in time | CORRUPTED with a LATE beat, and DATA | `make test TESTS='top_final_replay_*'` |
| forced RAW, SPARSE and RICE on two lanes with a bitmap port, one patch full of defects, all distances with bursts on two lanes | exact | `make test TESTS='top_forced_modes top_one_patch_full top_auto_2lane'` |
| full width: 8 links of 16 patches at mixed distances on 8 ports with bursts, 8 inputs contending for one port, two patches of every link on each port | every release word at its exact cycle, every delivered defect set equal to the model | `make test TESTS='top_full_*'` |
| word errors at one in 10,000 on both lanes and on lane 0 of 8 links, and on the return lanes (lost NAK, WRITE and LANE messages, forwarded writes retried) | exact, 90 of 90 hit segments recovered in the forward-lane case | `make test TESTS='top_link_errors_*'` |
| use case 1 at full width, 2,000 rounds of mixed traffic with bursts and word errors at one in 10,000 on both lanes | zero release deviation, every delivered defect set equal to the model, 276 of 276 hit segments recovered | `make test TESTS=top_uc1_short` |
| distance change, history reset and remap at a round boundary | no other patch misses a round or gets one late | `make test TESTS=top_config_change` |
| highest density without a late, dropped or missing round, 8 links of 16 patches at d = 25, P = 360 | 4.0% on two lanes and 2.0% on one lane at 200 rounds per point (4.5% and 2.5% fail). At 2,000 rounds 4.0% on two lanes passes on the design as shipped (the sweep's own point run by `dv/tb/run_case.py --rounds 2000`), and 2.0% on one lane passed before the last reconstruction change. The 500-round tests of both points pass | `make sweep SWEEP_ROUNDS=200`, `make test TESTS='top_density_8l_*'` |
| latency from the last measurement beat into the encoder to the last cell out of the crossbar, 1%, two lanes, 8 links, patches spread evenly over 8 ports, channel delay excluded | worst 97, mean 64.0 cycles over 2,000 rounds (target 96) | `make test TESTS=top_latency_8l_2l_010` |
| recovery of corrupted segments, one forward-lane word in 10,000, L = RTT + 384, 8 links, two lanes | 1%: 100% (192 of 192) over 1,000 rounds; 4%: 44.1% (157 of 356). Corrupted segments delivered as data: 0 in both | `make test TESTS='top_uc4_short_*'` |
| register header against the RTL, 8 x 8 and 2 x 2 | 253 names equal to the RTL packages, every reset value read back over APB, writable fields and the ROUND, COMMIT, IRQ and FWD_STATUS bits exercised (the acknowledged and refused bits, and TX_STATUS's STATUS flags, compared by name only) | `make test TESTS='regs_header_*'` |
| crossbar worst wait with credit, 8 x 8 | 7 cycles (bound 8) | `make test TESTS=xbar_n8` |
| crossbar throughput, all VOQs backlogged | 8.000 cells per cycle | `make test TESTS=xbar_n8` |
| transmit latency, last beat in to last byte on the lane, 1%, two lanes, 16 patches at d = 25 | worst 42, mean 32.2 cycles | `make test TESTS=txlink_top_density` |
| receive path delay, last byte at the lane pins to the final cell at the release unit, K cells of each of 8 links landing on one port | 20 + 8K cycles (76 at K = 7), stated in `doc/interface.rst` and used as the checker's window | derived from the RTL, probe on `density_2lane_040` |
| proofs at 4 links and 4 ports | crossbar wait bound and routes, the window's no double delivery, and the window's E rule under the transmitter's numbering rules, proved unbounded; VOQ order to depth 9, four stores with the crossbar to depth 8, coder and reconstruction round trip at d = 3 to depth 32 (bounded) | `make formal` |
| release word timing at P = 32, L = 64, without cells | no counterexample to depth 100 (two rounds), 46 minutes | `make formal-open` |
| mutation table, 30 one-line faults | 27 killed, 2 proved equivalent with eqy, 1 waived with its reason (`dv/mutants/mutants.rst`) | `make mutants` |
| coverage, 81 of 101 tests, top-level tests at 2 links and 2 ports | lines 97.9%, branches 95.6% overall; every unit at 90% or more but reconstruction's branches (86.6%); 50 of 54 cover points | `make coverage` (collected in groups, see `dv/coverage/README.rst`) |
| protocol models | no duplicate delivery, no wrong data, quiescence always reachable, at the model's size | `make model` |
| synthesis at the slow corner, 2.78 ns, layout estimate | transmit build 55,532 cells, 11,623 registers, 9 macros, +23.7 ps (ideal clock +139.2 ps), 49 s; receive build at 8 x 8 968,484 cells, 194,783 registers, 131 macros, +6.9 ps (ideal clock -395.8 ps), 12 minutes | `make synth` |
| layout, transmit build whole | every net routed, no DRC violation, setup +618.6 / +1,631.3 ps and hold +62.7 / +15.7 ps at WC / BC on extracted parasitics, routed netlist proved equivalent, netlist passes a back-to-back case and leaves reset from X with every control output known | `make pnr` and `make pnr-gate` (RTL before the last timing changes) |
| layout, receive build at 2 x 2 | every net routed, no DRC violation, setup +299.2 / +1,253.2 ps and hold +56.1 / +24.6 ps at WC / BC, routed netlist proved equivalent, both netlist simulations pass; the GDS merge ran past the time limit | `make pnr` and `make pnr-gate` (same RTL) |

## Known issues

Every test or check named here still runs where its target runs and is reported as KNOWN (see `dv/known_issues.txt`).

| issue | reason |
| --- | --- |
| reconstruction pace | Reconstruction takes one segment at a time. About 7 cycles of each segment (reservation, first word, end of the code stream, final cell) do not overlap the next segment, which the requirements do not allow where throughput is specified. The 512-byte segment buffer absorbs a round's backlog up to 4%, but the backlog sets the latency. Taking the next segment's head and reservation while the current one drains is the fix, and it is not built. |
| `top_latency_8l_2l_010`, use case 3 | The worst latency is 97 cycles against 96 (mean 64.0), because of the reconstruction pace. |
| `top_rice2_pace` | Reconstruction decodes 2 codes per cycle, and two lanes of RICE2 bring up to about 4 defects per cycle, so the backlog grows to hundreds of cycles and 856 of 7,200 patch rounds are released MISSING and 751 LATE in 100 rounds. The specification states the sustained rate. |
| `top_uc4_short_4pct`, use case 4 | At 4% only 157 of 356 hit segments are recovered (44.1% against 99%), with no clean segment lost to the segment buffer, so the copy and retry policy does not cover the later segments of a dense round. No corrupted segment is delivered as data. |
| `make accept` not run | The 20,000-round run of use case 1 and the 10,000-round runs of use case 4 exist as a target but were never run to the end, so use cases 1 and 4 have only their 2,000 and 1,000-round figures from `make test`. |
| density sweep length, use case 2 | `make sweep` reached 4.0% and 2.0% at 200 rounds per point. At the requirement's 2,000 rounds per point only the two target points were run, one at a time, and the whole sweep at 2,000 rounds has not been run. |
| open proofs (`make formal-open`) | VOQ order unbounded, the release word with cells and with P and L free, and the round trip at d = 5 gave no result within their limits, so they are not counted as proved. Each is a line in `dv/known_issues.txt`. The release timing without cells rests on the port giving the release word priority, which is not proved. |
| release cell in its slot's opening cycle | A cell of round r that reaches the release unit in the cycle in which r's slot opens is taken as late while the rest of its patch round is not. The pipeline makes such an arrival impossible (a segment before its round's strobe is discarded, and reconstruction and the crossbar add more than 10 cycles), but the release unit does not guard it. |
| timing margin | Both builds meet 2.78 ns by the layout estimate (+23.7 ps and +6.9 ps), but neither has the 100 ps margin aimed for. The worst paths are the segment buffer's reservation pointer, the parser's tracker, the timebase's release times and the transmit scheduler's job header. With an ideal clock and fan-out wires the receive build is negative (-395.8 ps, among others the release store's offer pick and the reconstruction decoder). |
| `make pnr` | The receive layout's flow ran past its two-hour limit in the GDS merge, after routing and sign-off. The layouts were made from the RTL before the last timing, segment checker and control changes, and `make pnr` was not run end to end with its final recipe. |
| area | The receive build at 8 x 8 has 968,484 cells and 194,783 registers. The release store's next-pointer array (36,864 registers) needs three write and two read ports and stays in flops. The segment buffer doubled to 512 bytes per link (about 3,300 registers each). The transmit build has 11,623 registers. |
| coverage not in CI | `make coverage` is ready to join the test command, but no end-to-end run of it finished on the design as shipped (the one in CI stopped on a fault of the test runner that is now fixed, and the rerun had not finished its builds), so it stays out of CI until one does. Its known misses are `coverage:branches:recon` (86.6%: the coverage simulator records no count inside two lookup functions) and `coverage:cover_properties` (4 of 54 not hit). The figures come from tests collected in groups on a loaded machine, and the full-width tests are left out of the coverage run because it builds 2 links and 2 ports. |
| review of the changes | The segment buffer's size and the header-search rule changed the architecture and have not had an independent review. |
| receive path bound | The stated bound leaves out the deskew wait (up to 16 cycles) and queueing behind earlier segments of the same link. |
| CI time | Lint, test, elab, formal and mutants took 46 minutes on 8 cores. The full-width tests and the longer mutant runs are most of it. |
| transmit reset check | The transmit top has no concurrent assertion that its ports are quiet in reset; the netlist reset test checks it from X. |
