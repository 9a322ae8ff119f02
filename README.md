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
| `doc/interface.rst` | ports, link format, segment codings, release timing, registers, resets: everything needed to verify from |
| `doc/replay.rst` | the NAK and replay rules, and what the protocol models found |
| `doc/architecture.rst` | how each unit is built |
| `doc/design_review.rst` | faults found in the plan, their fixes and the tests that cover them |
| `dv/README.rst`, `dv/model/README.rst`, `dv/model/FORMATS.rst` | tests, the reference model and the top-level file formats |
| `dv/formal/README.rst`, `dv/mutants/mutants.rst` | proofs and the mutation table |
| `syn/README.rst` | constraints, synthesis and layout |
| `sw/include/ksc_regs.h` | C register header of both builds as software sees them (receive registers on APB, transmit registers through forwarded writes) |
| `tools/README.rst` | which tool runs each step, with versions |

## Features

- Ingest of a 64-bit AXI4-Stream with patch, round tag and readout-erasure flag, XOR against the previous round in a 160 x 64 history RAM, per-patch history reset, and erasures for incomplete, out-of-order and readout-flagged rounds.
- Defect coder that sizes RAW, SPARSE and RICE k = 2 to 6 in parallel, up to 8 defects per cycle, and emits the shortest payload, or the coding that the per-patch mode forces.
- Frame builder with sequence numbers, CRC-7 header check and CRC-32, a 16-kbit transmit and replay store with cut-through, send deadlines with DROP notices, NAK retransmission and proactive copies.
- Lane transmitter and receiver with block markers, bit and word alignment, deskew of up to 16 words, one- and two-lane modes with automatic LANE requests.
- Segment checker with byte-wise header search, store-and-forward buffer and the sequence window of the replay protocol.
- Reconstruction of all three codings into defect records or dense bitmaps, exact VOQ admission, never stalling.
- 8 x 8 VOQ store and crossbar with the SBRG scheduler, a guaranteed slot for every link-to-port pair every 8 cycles.
- Release unit with one release word per port at exactly T(r) = ts(r) + L, erasure causes per slot, a port beat budget, late beats and the decoder-stall rule.
- APB4 control with a staged patch map committed by round, slot-clash refusal, forwarded transmit writes with acknowledgement and retry, counters and interrupts.

## Running the checks

The test command, which `.ci/run` runs on a clean clone:

```sh
make lint test elab formal mutants
```

`make lint` runs Verilator and slang on both builds, `make test` runs every unit and top-level test in the simulator (`SIM=verilator` runs the same testbenches in Verilator), and `make elab` runs the synthesis front end's structural checks. `make formal` runs the proofs that end within the CI budget and `make mutants` the mutation table. `make model` (protocol models), `make formal-open` (the open proofs), `make coverage`, `make synth` and `make pnr` run outside CI. The tool commands behind every target are in `tools/`.

## Measured results

Each figure names the target that measured it. Targets that are not met are in the known issues below.

| item | result | target |
| --- | --- | --- |
| raw coding, one lane, one port, 2,000 rounds each at d = 3, 5 and 25 | every release word at its exact cycle, every delivered defect set equal to the model, every segment CRC checked with zlib | `make test TESTS='top_raw_*'` |
| erasures for missing, incomplete and readout-flagged rounds, round counter wrap | released in their cycle with the cause the model allows | `make test TESTS=top_erasures`, `top_wrap` |
| reset of each build alone in mid-traffic, access in the first cycle after it | release cycles exact, first-cycle transfer taken | `make test TESTS=top_tx_reset`, `top_rx_reset` |
| decoder stall, lane loss | other ports exact, passed rounds dropped and counted | `make test TESTS=top_decoder_stall`, `top_lane_loss` |
| forced RAW, SPARSE and RICE on two lanes with a bitmap port, one patch full of defects, 1% on two lanes with 16 patches at d = 25 | exact | `make test TESTS=top_forced_modes`, `top_one_patch_full`, `top_density_2l_010` |
| register header against the RTL, 8 x 8 and 2 x 2 | 253 names equal to the RTL packages, every reset value read back over APB, writable fields and the ROUND, COMMIT, IRQ and FWD_STATUS bits exercised (the acknowledged and refused bits, and TX_STATUS's STATUS flags, compared by name only) | `make test TESTS='regs_header_*'` |
| distance change, history reset and remap at a round boundary | no other patch misses a round or gets one late | `make test TESTS=top_config_change` |
| crossbar worst wait with credit, 8 x 8 | 7 cycles (bound 8) | `make test TESTS=xbar_n8` |
| crossbar throughput, all VOQs backlogged | 8.000 cells per cycle | `make test TESTS=xbar_n8` |
| transmit latency, last beat in to last byte on the lane, 1%, two lanes, 16 patches at d = 25 | worst 42, mean 32.2 cycles | `make test TESTS=txlink_top_density` |
| proofs at 4 links and 4 ports | wait bound and routes of the crossbar, and no double delivery by the window, proved unbounded; VOQ order to depth 9, four stores with the crossbar to depth 8, coder and reconstruction round trip at d = 3 to depth 32 (bounded) | `make formal` |
| mutation table, 30 one-line faults | 26 killed, 2 proved equivalent with eqy, 2 waived with their reasons (`dv/mutants/mutants.rst`) | `make mutants` |
| protocol models | no duplicate delivery, no wrong data, quiescence always reachable, at the model's size | `make model` |
| synthesis at the slow corner, 2.78 ns | transmit build 49,020 cells, +45.4 ps; receive build at 8 x 8 845,717 cells, -0.5 ps (estimate), measured before the reconstruction decoder was pipelined | `make synth` (transmit), the synthesis script (receive) |

## Known issues

Every test named here still runs and is reported as KNOWN (see `dv/known_issues.txt`).

| issue | reason |
| --- | --- |
| `formal_window_expected` and proof `window-expected` | The property states the plan's first rule (a replay never moves E), which the replay protocol replaced. It must be restated with the transmitter's retirement rule as an assumption. |
| open proofs (`make formal-open`) | VOQ order unbounded, the release word in its cycle, and the round trip at d = 5 gave no result within hours, so they run outside CI and are not counted as proved. |
| receive build timing | Synthesis of the full-size receive build missed 2.78 ns by 0.5 ps (estimate) and 442 ps (ideal clock). The reconstruction decoder has since been pipelined (+71 ps alone), but the full build has not been synthesized again. Other late paths: segment buffer reservation, release tables, window NAK request. The counter write-back and the timebase were restructured after that run; the synthesis script on `ksc_rx_control` alone at 8 x 8 gives the write-back +1,318 ps (was +136 ps) and the counter read to `prdata_o` +660 ps (was +318 ps), and on `ksc_rx_timebase` alone the due cycle +151 ps (was -67 ps), all with ideal clock. |
| `make pnr` | Both layouts route every net but leave router DRC violations at the pins of the `fakeregfile_128x64` macro, so sign-off fails. A trial with every RAM tiled from `fakeregfile_64x64` routed clean and was proved equivalent. The receive layout at 2 x 2 was not signed off, and no gate-level simulation was run. |
| latency, use case 3 | Worst 128 cycles against 96, mean 78.4, from the last beat into the encoder to the last cell out of the crossbar at 1% on two lanes, 8 links (`make latency`, 2,000 rounds). The receiver's per-segment pace causes it (see dv/README.rst). |
| density sweep and recovery rate, use cases 2 and 4 | The full-width sweep (`make sweep SWEEP_ROUNDS=200`, 200 rounds per point, not the 2,000 of the acceptance) reached 4.0% on two lanes (4.5% loses segments to a full segment buffer) and 2.0% on one lane (2.5% sends DROP notices). Over 2,000 rounds the 2.0% one-lane point passes and the 4.0% two-lane point fails (468 segments lost to a full segment buffer, 6 patch rounds MISSING). Reconstruction can't keep pace with two lanes of RICE2 (segments lost to a full segment buffer). The recovery rate is not yet measured. |
| coverage | `make coverage` exists but has not joined CI, because every test builds its own Verilator binary and the top-level testbench takes about 30 minutes to build. Over the 76 unit tests that ran (no top-level test), lines were 93.9% and branches 90.2% overall, with ingest, framer and segment checker under 90% in both, the lane transmitter and reconstruction under 90% in branches, and 51 of the 81 RTL cover properties hit (`dv/coverage/README.rst`). |
| Verilator runs | The transmit link testbench's window-retirement case fails under Verilator (it passes in the simulator), and the full back-to-back testbench was not rerun in Verilator after its last change. |
