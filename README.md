# grums-ldpc

grums-ldpc is a QC-LDPC codec and read-recovery subsystem for SSD controllers, written in SystemVerilog. It decodes rate-8/9 4 KiB codewords of run-time loadable codes with 512-bit circulants, walks a failing page from the default read through read-retry to a soft read of 3, 7 or 15 senses without firmware in the loop, and encodes payloads in place in host memory. Firmware submits jobs through rings in host memory and configures the block over APB4.

This is release 1.1 of the RTL, its testbench and its documents, in a client and an enterprise build. It adds the 15-sense (4-bit) soft read to the enterprise build, and the client build keeps the behaviour, ports and register map of release 1.0. Every feature of the specification is built and tested at the top level. The layout rule of a release is not yet met in full (see Known issues).

```
          APB4               AXI4 256-bit
           |                     |
      +----v---------------------v----+      +----------------+
      |            grl_hif            |<---->| grl_code_table |
      | registers, rings, 64 tags,    |      | 2 banks, flip, |
      | abort, AXI master, encode path|      | code loads     |
      +---+-----------^-------^---^---+      +-------+--------+
     jobs |       cpl |       |   | columns/parity   | edge lists
      +---v-----------+-+  +--+---v----------+  +----v-----+
      |     grl_seq     |<>|    grl_disp     |  | grl_enc  |
      | job table, steps|  | banks, buffers  |  +----------+
      +---+-------------+  +--^---+-----^----+
          | senses            |   |load |drain      +------------+
      +---v-----------+ cols  |   |     +---------->|  grl_chk   |
NAND<-| grl_comb (xS) |-------+   |                 | syndrome,  |
NAND->| soft merge,   |       +---v-------+  +-----+ CRC-32C    |
      | LLR mapper    |       | grl_hdec  |  |     +------------+
      +---------------+       | 1,024 lane|  |
                              +-----------+  |  +--------------+
                              | grl_sdec  |--+  | grl_stats    |
                              | x1 or x2  |     | counters,    |
                              +-----------+     | histograms   |
                                                +--------------+
```

## Builds

One top parameter, `ENTERPRISE`, selects the build.

| | client | enterprise |
|---|---|---|
| NAND channel streams | 1 | 2 |
| soft decoder cores | 1 | 2 |
| soft reads | 3 senses | 3, 7 or 15 senses |
| LLR tables | by page type and sense count, 8 entries | by page type, sense count and wordline group, 8 entries for 3 and 7 senses and 16 for 15 |
| NAND request (`nand_req`, per stream) | 65 bits, the release 1.0 layout | 67 bits, the release 1.0 layout in bits 64 to 0 with the high bits of position (bit 65) and group size (bit 66) above it |

Integrators of the enterprise build must widen the NAND channel interface's request to 67 bits. A 15-sense group carries positions 0 to 14 and a group size of 15, which need the two high bits. Every field of the release 1.0 request keeps its place, and both high bits are zero in every request of a hard read or of a 3- or 7-sense soft read, so an interface that decodes bits 64 to 0 as in release 1.0 serves firmware that never turns the 15-sense read on.

## Features

- Host interface: APB4 registers for the code-table window, retry, soft, widest-soft (`SOFT_WIDEST`) and LLR tables (`LLR`, `LLR_WIDEST`), statistics and interrupts, submission and completion rings in host memory with a phase bit, 64 jobs in flight by tag completing out of order, refusal completions (tag in use, invalid descriptor, bad code) and abort by tag.
- AXI4 master with 64-bit addresses and 256-bit data, INCR bursts of up to 16 beats that never cross 4 KiB, 8 reads and 8 writes outstanding, fatal status on a fetch or completion-write error and host-error completions on job data errors.
- Code table of two banks of 8 codes, with bank flips taking effect at the submission tail recorded at the request, per-bank job counts, refusal of writes into a bank in use, and loads into every consumer's local copy.
- Read-recovery sequencer: default read, up to 8 retries from per-page-type tables, a soft read of 3, 7 or 15 senses centred on the read with the lowest initial syndrome weight and chosen by two thresholds and the budget left, saturating offsets of its own step for 15 senses, a sense budget, start-at-soft and stop-after-default jobs, and completion only once a job holds no resource.
- Combiner per stream: sense requests, soft merge of up to 15 senses into 3- or 4-bit region indices, LLR mapping through 8- or 16-entry tables latched per group, ones counts and region histograms, and defined outcomes for data-channel faults.
- NAND channel time-out per stream (`NAND_TIMEOUT`), which withdraws an offered request, cuts the page on the wire, completes the caught jobs once they hold nothing and sets `NAND_FAULT` until a clear.
- Dispatcher: bank grants for the hard decoder and every soft core, round robin between streams and cores, drain through the checker into two output buffers, and payload writes.
- Hard decoder: weighted bit flipping over two circulants per cycle (1,024 lanes), flip thresholds by syndrome-weight band and column weight, double-buffered banks, early stop at a zero syndrome and stop on request.
- Soft decoder core: layered offset min-sum on 512 lanes, one circulant per cycle, 5-bit channel LLRs, 6-bit messages, 8-bit posteriors, per-iteration offsets, two posterior banks, a column scoreboard with forwarding, early termination that squashes the speculative layer, and stop at a layer boundary.
- Checker: syndrome recomputed from the decisions with its own shifters and edge copies, and CRC-32C over the payload.
- Encoder: one column per cycle, CRC-32C and dual-diagonal back-substitution, with in-place encode jobs that read the payload and write back the CRC and parity.
- Statistics: per-status counters, senses and corrected bits, weight and iteration histograms, soft-read records of 8 or 16 region counts with a suggested reference offset and, in the enterprise build, their sense count, snapshot and clear.
- Bound checker modules on every handshake, FIFO, AXI and APB port, and on the decoders' register and code copies.

## Repository layout

| folder | content |
|---|---|
| `rtl/` | the design, one folder per unit, `client.f` and `enterprise.f` per build, `sva.f` for the bound checkers |
| `dv/` | the reference model (`dv/model`), the NAND plant (`dv/plant`), unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), test inputs (`dv/tests/cases`) |
| `doc/` | interface specification, architecture, design review, verification, layout |
| `include/` | C register header |
| `syn/` | synthesis constraints and flow configuration |
| `scripts/` | lint, elaboration, test and mutant scripts |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs. It runs the five CI phases (`make lint`, `make coverage`, `make formal`, `make elab`, `make mutants`) side by side, each with its own log in `build/ci`, closes with each phase's verdict and wall time, and fails if any phase fails or does not run. It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices, Verible, ccache and Python 3 with NumPy, galois and crc32c.

| target | what it does |
|---|---|
| `make ci` | the five CI phases side by side (`scripts/ci.sh`) |
| `make lint` | Verilator and slang on both builds, and Verible's format of every RTL, testbench and formal file |
| `make test` | every unit and top-level test, with a closing count |
| `make coverage` | the same test list with line, branch and cover-point counters, failing on a failed test or a missed figure |
| `make formal` | the SymbiYosys proofs and cover tasks of `dv/formal` |
| `make elab` | Yosys elaboration, failing on latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make regress` | the top-level tests on other seeds (outside CI) |
| `make synth-client`, `make synth-enterprise` | stock OpenROAD flow synthesis of a whole build on ASAP7 (outside CI) |
| `make pnr PNR_UNIT=<module>` | the layout of one unit (outside CI) |

The other targets and the CI phases' times are described in the verification document (Running the checks), and the synthesis, layout and gate-level targets in the layout document. `dv/model/compile_codes.py` turns code files into the bank image that firmware writes through `CT_ADDR` and `CT_DATA`, and the register header is `include/grl_regs.h`.

## Measured results

The rows of lint, tests, coverage and mutants come from one run of `.ci/run` on a clean clone of this release (commit 16894a2), with an empty HOME, which shared the machine with three gate-level runs for about 13 of its 55 minutes. The rows of the 15-sense read, the top-level cycle counts, the RAM macro reads and the units that the 15-sense read changed were taken on this release with the make target named. The synthesis rows of the whole builds and the soft core, the release 1.0 figures of the two rows of tests on other seeds, the row of mixed interactions and the model sweeps of the hard decoder and of the 5-bit and 7-sense inputs (`make hdec-sweep`, `make sdec-sweep`) are from earlier releases (see Known issues).

| figure | target | measured | make target |
|---|---|---|---|
| soft decoder matches the fixed-point model at every iteration | 2,000 codewords, model-exact | 2,039 of 2,039 compared codewords (the others are stopped or cut by reset), 12,216 iterations, and 231 of 231 codewords (2,712 iterations) of codes with a row of 65 edges or of 79, the longest the interface specification allows | `make test-sdec test-sdec-b`, `make test-sdec-rows` |
| soft decode, default code, five iterations, back to back, at the core's ports | 1,700 cycles | 1,147 cycles | `make sdec-cycles` |
| soft decode, start-at-soft default-code jobs, five iterations, at the top level | 1,700 cycles per core | 1,147 cycles (client), 1,109.8 cycles per core with both cores busy (enterprise) | `make sdec-top-cycles sdec-top-cycles-enterprise` |
| fixed point against floating-point layered sum-product, Eb/N0 at frame error rate 1e-2, binary-input AWGN, default code, 20 iterations, 5,000 codewords a point | within 0.3 dB | 3.710 dB against 3.643 dB, gap 0.067 dB, and 3.822 dB on the 7-sense (3-bit) path | `make sdec-sweep` |
| the same on the 15-sense (4-bit) channel, both models fed the same 15 senses, with the gain over the 7-sense path at the same point | within 0.3 dB | 3.780 dB against 3.682 dB, gap 0.098 dB, 0.041 dB better than the 7-sense path (3.822 dB) | `make sdec-sweep-widest` |
| combiner, 15-sense group of the default code, no backpressure | 15 x 144 beats plus a fixed latency, no stall of its own | 2,168 cycles, 15 x 144 + 8, the latency of the 3-sense group, which the test limits to 16, 0 stalls (7 senses: 1,016 cycles) | `make comb-cycles` |
| recovery of retention-aged plant pages, default read at a raw bit error rate of 1.0% | 99% (enterprise) | enterprise 1,000 of 1,000 (100%), client 1,000 of 1,000 (100%), both RTL runs taken again on this release, the RTL equal to the model on every page, 100 of 100 in CI, and with 15-sense reads programmed 1,000 of 1,000 in the model and in the RTL on this release, equal on every page, and 100 of 100 in CI | `make uc3-enterprise uc3-client`, `make test-top-uc3-enterprise test-top-uc3-client`, `make uc3-model`, `make uc3-widest`, `make test-top-uc3-widest` |
| recovery of a harder set, most pages aged to a default read of 1.5 to 2.5% | none stated | enterprise 958 of 1,000 (95.8%), client 877 of 1,000 (87.7%), both RTL runs taken again on this release, the RTL equal to the model on every page, 38 of 38 model-exact in CI in each build (see Verification, Recovery sets) | `make uc3-stress-model uc3-stress-enterprise uc3-stress-client`, `make test-top-uc3-stress-enterprise test-top-uc3-stress-client` |
| recovery of the harder set with 15-sense reads programmed (enterprise, budget 18) | at least the pages of the 7-sense flow, the RTL equal to the model, misses printed | 964 of 1,000 (96.4%) against 958 by the 7-sense flow, 6 pages gained and none lost, the RTL equal to the model on every page, 32 of 38 in CI against 30 | `make uc3-stress-model`, `make uc3-stress-widest`, `make test-top-uc3-stress-widest` |
| hard decode, default code, three iterations, back to back, at the decoder's ports | 600 cycles | 504 cycles | `make hdec-cycles` |
| hard decode, default code, three iterations, back to back, at the top level | 600 cycles | 504 cycles | `make hdec-top-cycles` |
| hard decoder matches the model at every pass | model-exact | 2,000 of 2,000 codewords | `make test-hdec` |
| hard decoder frame error rate, default code, raw bit error rate 1e-3 (300 codewords) | none stated | 3.0%, was 16.7% with one threshold per band | `make hdec-sweep` |
| encoder, default code, back to back, at the encoder's ports | one column per cycle (64) | 64 cycles per codeword | `make enc-cycles` |
| encode jobs, default code, back to back, no backpressure | the AXI read rate, 128 beats | 128.0 cycles per codeword | `make enc-top-cycles` |
| encoded codewords, H c = 0 in NumPy, parity equal to the model's | every codeword | every codeword of the unit and top-level tests | `make test-enc`, `make test-top-enc-*` |
| checker, default code, back to back | about 110 cycles | 111 cycles | `make test-chk` |
| parity part rank of every table code | full rank | full rank, 5 codes | `make rank-check` |
| top-level tests of mixed interactions (`dv/tb/sc_mix.py`) | none stated | 16 targets, each on seeds 1 to 3, 48 of 48 runs pass, no RTL fault found | `make test-top-tags-full-client` and the others, `make regress SEEDS="1 2 3"` |
| top-level tests on other seeds | none stated | release 1.0: client 541 of 541 runs, enterprise 390 of 390 runs; this release: 782 of 784 runs of both builds (the 15-sense targets on seeds 2 to 10, soft, abort, NAND, time-out, statistics and tag targets on 2 to 6, the other targets on 2 to 4, the recovery slices in the client build only), the two failures in the scenario generator (fixed) and the testbench's host model (fixed), no RTL fault found (see Verification, Other seeds) | `make regress` |
| unit tests on other seeds | none stated | 424 runs, every unit test on 5 to 40 new seeds (20,000 more soft codewords), 12 failures, all in testbenches or model self-tests and fixed, no RTL fault found; this release: the combiner, sequencer, statistics and host interface tests on seeds 2 to 11, 50 of 50 | `make test-<unit> UNIT_SEED=n SIM_SEED=n` |
| lint, tests, formal, elaboration | pass | lint 0 findings, 224 of 224 tests, 55 of 55 formal tasks and the elaboration of both builds with the check of the stores kept through reset pass, in 55.0 minutes for the whole `.ci/run` against the aim of half an hour (listed in Known issues) | `make ci` |
| client build against release 1.0 | the release 1.0 behaviour | the combiner proved equal to release 1.0's in every cycle, in the client build and in the enterprise build without 15-sense groups (16 lanes, region buffer of 16 words), and equal in every cycle of 1.2 million simulated cycles in each build at full size; bounded equivalence of the statistics unit to 18 cycles and the sequencer to 8; release 1.0's enterprise top gave the same completions, payloads, sense requests and statistics on the command file of the release 1.0 register test, scenario seeds 1 to 5 | `make equiv-client`, `make lockstep-comb`, `make rel10-top REL10_SEED=n` |
| RAM wrappers' macro bodies against the plain bodies | every read equal | 160,000 of 160,000 reads, held data and undefined reads checked | `make test-ram-macros test-ram-macros-reads` |
| line and branch coverage of the RTL | 90% | 99.4% (2,481 of 2,497 points, 30 excluded), every unit 97.9% or more (see Verification, Coverage), bound checkers apart 96.7% or more, 67 of 67 cover points hit, the 12 of the 15-sense read among them | `make coverage` |
| deliberate test bugs killed | 30, at most two waived | 70 rows: 62 killed, 6 proved equivalent, M07 and M27 waived | `make mutants` |
| synthesis of the whole client build, ASAP7, before placement | 400 MHz, no negative slack | 1,648,128 cells, 464 platform macros, 356,597 square microns, setup +530.7 ps at the slow corner, hold +47.3 ps at the slow corner and -2.3 ps at the fast corner (no clock tree) | `make synth-client` |
| synthesis of the whole enterprise build, ASAP7, before placement | 400 MHz, no negative slack | 2,497,481 cells, 868 platform macros, 581,676 square microns, setup +499.7 ps at the slow corner, hold +47.3 ps at the slow corner and -2.3 ps at the fast corner (no clock tree) | `make synth-enterprise` |
| synthesis of one soft decoder core, ASAP7, slow corner, before placement | 400 MHz, no negative slack | 659,184 cells, 372 register-file macros, setup +1,051.9 ps (shortest period 1,448 ps), hold +47.3 ps, the first run gave -2,673.5 ps | `make synth-sdec` |
| synthesis of every other unit alone, same flow and constraints | 400 MHz, no negative slack | every unit meets setup but the dispatcher at the enterprise setting, -81.7 ps on a path from input to output through the unit (listed in Known issues), and the least slack of the others +29.1 ps in the dispatcher of the client build (see Layout, Synthesis) | `make synth-unit-grl_comb` and so on |
| the synthesized netlist passes one top-level test | one test | `test-top-hard-soft-client` (a hard decode and a soft read against the model) passes with every unit of the client top but the soft core replaced by its full-size netlist, in runs of a few units at a time, the combiner with the sequencer and the host interface with the statistics unit taken again on this release in the client build; `test-top-widest-read` (15-sense reads of both streams, against the model) passes with the enterprise combiner and sequencer netlists (165,339 and 123,212 cells) and fails with a gate of a 16-entry table swapped; `test-top-widest-stats` (15-sense statistics records read back over APB, against the model) passes with the enterprise host interface and statistics unit netlists (136,439 and 52,358 cells) and fails with a gate of the 16-region record swapped; `test-top-widest-read` also passes with the enterprise dispatcher netlist (127,884 cells); the soft core's unit test passes on its 64-lane netlist (104,234 cells, previous release); the code table's routed netlist passes `test-top-hard-soft-client` and its own unit test and fails each with a gate swapped; the soft core's unit test passes with the auxiliary unit's routed netlist in its place and fails with a gate of it swapped | `make gl-top GL_UNITS=grl_code_table GL_ROUTED=grl_code_table`, `make gl-test PNR_UNIT=grl_code_table`, `make gl-test PNR_UNIT=grl_sdec_aux`, `make gl-top GL_UNITS=...`, `make gl-top GL_BUILD=enterprise GL_UNITS="grl_comb grl_seq"`, `make gl-top GL_BUILD=enterprise GL_UNITS="grl_hif grl_stats" GL_TEST=test-top-widest-stats`, `make gl-top GL_BUILD=enterprise GL_UNITS=grl_disp`, `make gl-test PNR_UNIT=grl_sdec` |
| netlists started from X leave reset with every control output known | every control output | the ten units (full size, the soft core at 64 lanes) and the reset synchronizer pass, covering the top's ten control outputs, the combiner, sequencer, host interface and statistics unit taken again on this release at full size and the combiner also on its routed netlist with the 15-sense merge; the four taken again at full size and the enterprise top's parameters, the combiner in a second run after its synthesis failed in the first; the code table's routed netlist on this release | `make gl-reset`, `make gl-reset GL_BUILD=enterprise`, `make gl-reset PNR_UNIT=grl_code_table` |

### Unit layout

The table is written by `make pnr-report` from the finished runs, here from runs in several checkouts. A run replaces its own unit's row and keeps the others. The layout document gives each unit's setting and lists every run so far, finished or not, and the gate-level runs.

| unit | size | cells | macros | area (square microns) | setup WC | hold WC | setup BC | hold BC | unrouted nets | router violations |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| `grl_chk` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 16,364 | 2 | 2,739 | +1,035.8 ps | +68.6 ps | +1,267.7 ps | +10.3 ps | 0 | 0 |
| `grl_code_table` | whole | 35,895 | 4 | 18,113 | +5.2 ps | +81.1 ps | +269.0 ps | +31.6 ps | 0 | 0 |
| `grl_comb` | WIDEST=1 Z_MAX=64 Z_HALF=32 SHIFT_W=6 NAND_BEAT_W=32 | 37,406 | 6 | 6,136 | +412.7 ps | +73.1 ps | +941.9 ps | +17.3 ps | 0 | 0 |
| `grl_cshift` | LANE_W=8 Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 11,212 | 0 | 1,375 | +668.1 ps | +47.9 ps | +1,050.1 ps | +51.4 ps | 0 | 0 |
| `grl_disp` | STREAMS=2 CORES=2 Z_MAX=64 Z_HALF=32 SHIFT_W=6 AXI_DATA_W=32 | 30,960 | 4 | 4,830 | +16.8 ps | +46.6 ps | +274.9 ps | +1.1 ps | 0 | 0 |
| `grl_enc` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 28,508 | 2 | 4,156 | +71.4 ps | +88.6 ps | +301.0 ps | +1.4 ps | 0 | 0 |
| `grl_hdec` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 35,191 | 6 | 6,298 | +620.2 ps | +78.1 ps | +1,065.7 ps | +33.4 ps | 0 | 0 |
| `grl_hif` | ENTERPRISE=1 TAGS=8 TAG_W=3 DESC_DEPTH=4 AXI_OUTSTANDING=4 | 51,689 | 0 | 6,782 | +34.6 ps | +69.1 ps | +282.4 ps | +31.6 ps | 0 | 0 |
| `grl_sdec_aux` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 39,063 | 0 | 4,960 | +13.6 ps | +83.8 ps | +211.6 ps | +48.4 ps | 0 | 0 |
| `grl_sdec_banks` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 1,052 | 0 | 120 | +227.2 ps | +31.8 ps | +376.1 ps | +36.3 ps | 0 | 0 |
| `grl_sdec_copies` | CORE=1 Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 2,747 | 4 | 1,460 | +926.6 ps | +18.9 ps | +1,134.6 ps | +36.6 ps | 0 | 0 |
| `grl_sdec_drain` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 5,338 | 0 | 664 | +298.0 ps | +33.7 ps | +408.5 ps | +40.6 ps | 0 | 0 |
| `grl_sdec_issue` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 4,255 | 0 | 514 | +114.7 ps | +30.1 ps | +320.8 ps | +41.1 ps | 0 | 0 |
| `grl_sdec_kernel` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 22,510 | 0 | 2,632 | +813.4 ps | +64.8 ps | +1,179.5 ps | +49.6 ps | 0 | 0 |
| `grl_sdec_ram` | WIDTH=512 DEPTH=80 SLICE_W=64 HOLD_READ=1 | 10,962 | 8 | 3,399 | +783.8 ps | +56.4 ps | +1,036.5 ps | +11.3 ps | 0 | 0 |
| `grl_sdec_result` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 2,280 | 0 | 291 | +976.9 ps | +31.5 ps | +1,264.7 ps | +25.0 ps | 0 | 0 |
| `grl_sdec_slots` | MSG_SLICES=2 Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 21,838 | 0 | 3,151 | +25.8 ps | +68.2 ps | +286.9 ps | +31.8 ps | 0 | 0 |
| `grl_seq` | STREAMS=2 TAGS=16 TAG_W=4 | 37,317 | 0 | 4,465 | +18.4 ps | +76.9 ps | +283.5 ps | +36.9 ps | 0 | 0 |
| `grl_stats` | STREAMS=2 | 67,306 | 0 | 8,982 | +230.9 ps | +81.4 ps | +931.1 ps | +36.3 ps | 0 | 0 |

## Known issues

Targets missed or not yet measured:

- The clean-clone `.ci/run` of this release took 55.0 minutes, against the aim of half an hour and within the limit of 120 minutes. Its coverage phase alone took 54.7 minutes (3,272 s of tests at five a time), the elaboration with the check of the stores kept through reset 33.7 minutes, the mutants 35.7 minutes, and lint and formal 38.6 minutes in their shared lane (see Verification, CI time). The tests that make the coverage phase longer than the 21.9 minutes of an earlier release are not measured.
- The layout rule (every unit routed with no router violation and no negative slack at either corner) is not met for this release, so no build may be taped out yet. Every unit has finished layout clean before the 15-sense read, the soft core in ten module runs and the host interface in its third run, with the exceptions of the next item. Of the units that the 15-sense read changed, the combiner (``WIDEST=1``), the sequencer and the statistics unit (two streams, whole) routed clean with it. Of the units that the soft core's rows of 79 edges and the code table's write stages changed, the soft core's issue stage, slots and auxiliary unit and the code table routed clean with them. The host interface's clean run predates its 15-sense registers. Its run with them, at 35% utilization for the 5,830 pins of its 16-entry tables, was stopped in detailed routing once to leave the machine to the CI run and, resumed, was killed in detailed routing when its router reached 19.0 GB, 3.9 GB more than the unit's clean run, with 16,249 violations after the first pass. After these two attempts the miss is listed here with its best figures, those after global routing, setup +4.4 ps WC and hold +28.9 ps BC. The host interface meets 400 MHz in synthesis with the change (see Layout, Layout runs and Synthesis). These are layout figures, not logic faults.
- The hard decoder's layout and its gate-level runs used the bank table from before its done-order fix, and the encoder's layout came before its parity set flops were given a reset (see Layout, Layout runs). Each change touches one or two flops, and the soft core's bank control, which shares the table, routed clean with the fix.
- The dispatcher synthesized alone at the enterprise setting (`make synth-unit-grl_disp SYNTH_BUILD=enterprise SYNTH_PARAMS="-G STREAMS=2 -G CORES=2"`) has -81.7 ps of setup slack at the slow corner, from the input `sdec_disp_done` through the done arbitration to the output `disp_hdec_done_ready` (see Layout, Synthesis). The path runs from an input to an output through the unit and is timed against the input and output budgets of a unit alone, and the whole enterprise build's synthesis met every path between units with +1,062.2 ps or more, but no later synthesis of the whole build has run. The fix, arbitration from registered state, has not been made, so the figure is listed as a miss of this release.
- Paths from an input straight through a unit to an output end close to zero setup slack in layout, +5.2 ps in the code table, +16.8 ps in the dispatcher and +25.8 ps in the soft core's slots, because a unit laid out alone launches its inputs from an ideal clock (see Layout, Unit layout). The slack is positive, so these paths meet timing.
- The host interface's layout size has a 3-bit tag, so its descriptor and completion fields are not in the specified places (see Layout, Unit settings). Only the layout's copy of the package is reduced, and the product's builds keep the specified fields.
- Both whole builds have -2.3 ps of hold slack at the fast corner, because their clocks are ideal and no hold repair has run on a whole build (see Layout, Synthesis). It is a figure before clock tree synthesis and hold repair, not a logic fault.
- A whole build is synthesized in parts to fit the machine's memory, so no logic moves across the decoders' boundaries (see Layout, Synthesis). This can cost area or timing but not function.
- No whole-build netlist has been simulated, and the top-level test has run with a few units at a time replaced by their full-size netlists, never the soft core, and without delays (see Layout, Gate-level runs). The gate-level check is weaker, and no run found a fault.
- The soft core's gate-level unit test and reset test run on its 64-lane netlist, because its full-size synthesis takes two hours and 12.7 GB (see Layout, Gate-level runs). The gate-level check is weaker, and no run found a fault.
- The soft core's auxiliary unit runs at gate level only in the soft core's unit test at 64 lanes, its layout size, because the top's soft core has 512 lanes, and it has no reset, so `make gl-reset` has nothing to check in it (see Layout, Gate-level runs). The gate-level check is weaker, and no run found a fault.
- The gate-level top-level test has two jobs and no encode job, so the default planted gate of `make gl-top-planted` in the checker or the statistics unit is not reached (see Layout, Gate-level runs). The check is weaker, and a planted gate on the checker's syndrome weight is caught.
- `make gl-reset` holds every unit input at zero, so it does not show a control output staying known beside a neighbour's unknown data (see Layout, Gate-level runs). The check is weaker, and every control output it checks was known.
- The bodies of `grl_sdec` and `grl_sdec_core` outside their submodules (18,077 and 9,211 cells) have no layout run, because each is past 40,000 cells with its submodules and laying a body out around its submodules would need every submodule run again as a macro (see Layout, Unit settings). Their logic is timed only in the soft core's synthesis (`make synth-sdec`), and only their layout figures are missing.
- The synthesis figures of the whole builds and of the soft core, the runs on other seeds of the unit tests other than the combiner, sequencer, statistics unit and host interface tests, the gate-level top-level runs of units that the 15-sense read did not change and the soft core's gate-level unit test were not taken again on this release, because the synthesis of the whole builds and of the soft core takes hours and 12.7 GB and the runs on other seeds take hours too, which did not fit beside the layout runs (see Layout, Synthesis, and Verification, Other seeds). They come from earlier releases, and the RTL changes since (the 15-sense read, the encode queue of one entry per tag, the sequencer's sense stage, the reset of a few control flops, the soft core's rows of up to 79 edges and the code table's write stages and flip rule) are not in them. The rows of 79 edges widen the soft core's row-state word from 17 to 18 bits a lane, so the core's count of 372 register-file macros rises by 8, from arithmetic only. The four units that the 15-sense read changed were synthesized alone again at the setting that holds it, and each meets 400 MHz (see Layout, Synthesis).
- The gate-level runs of the 15-sense logic are two top-level tests, `test-top-widest-read` with the enterprise combiner and sequencer netlists and with the dispatcher's, and `test-top-widest-stats` with the enterprise host interface and statistics unit netlists, and `make gl-reset` on the combiner's routed `WIDEST=1` netlist and on the full-size enterprise netlists of the four changed units. The other 15-sense tests have not run at gate level (see Layout, Gate-level runs). The check is weaker, and the 15-sense logic is simulated at the RTL in every unit and top-level test of the enterprise build.
- The release 1.0 outcome that `test-top-widest-release10` expects comes from the model with the widest threshold at its reset value, and release 1.0 itself runs its command file only in `make rel10-top`, which is outside CI because it needs the git history (see Verification, Client build against release 1.0). In those runs, on scenario seeds 1 to 5, release 1.0's enterprise top gave the same completion entries, payload, sense requests and statistics as this release, and it differed only in the ID version, the `SOFT_WIDEST` addresses and the sense count of a statistics record, which this release added. The comparison covers one scenario on five seeds.
- The recovery run with 15-sense reads gives its jobs a budget of 18 where the 7-sense flow has 10, because a 15-sense read needs 15 senses left after the retries (see Verification, Recovery sets). The comparison is between two firmware settings of the same pages, and both were run in RTL on this release.
- The plant draws no difference between wordline groups, so the 16-entry tables of the four wordline groups of a page type differ only by the design rate the generator is given (see Verification, Recovery sets). The test data is weaker, and the tests still check that every group's table is used.
- `make equiv-client` checks the sequencer against release 1.0 for only 8 cycles, before any job completes, and the statistics unit for 18, while it proves the combiner equal in every cycle, in the client build and in the enterprise build without 15-sense groups, at 16 lanes with a region buffer of 16 words (see Verification, Client build against release 1.0). The bounded checks are weak, and no difference was found, and the combiner was also equal to release 1.0's in every cycle of `make lockstep-comb`.
- M46's equivalence proof assumes the sequencer's sense order and the time-out register rules, which no proof covers (see Verification, Mutants). The order is asserted in every simulation, and only the verdict on a deliberate test bug rests on the proof.
- M13 is proved equivalent, because its extra loop pass writes nothing (see Verification, Mutants). The mutant behaves as the design does, so no fault hides behind it.
- M07 and M27 are waived, because their faults change only values that are overwritten before they are read (see Verification, Mutants). The mutant target allows two waived rows.

Not built:

- Synthesis builds arrays below the macro threshold as flops (`--no-implicit-memories`), so a plain array over 4,096 bits in unit RTL would become flops instead of being refused. It would cost area, not function.
- The RAM wrappers' read-hold select (`HOLD_READ`) has no reset, because the wrappers have no reset port, so the held word is undefined until the first read (see Architecture, Conventions inside the block). Every user of `HOLD_READ` reads a bank or row only after writing it, so no undefined word is used.

Weaknesses found:

- A retry's first sense waits for the buffer command of its failed check, up to 63 cycles at 64 tags (see Verification, Formal). The wait is bounded, so it is latency only.
- A descriptor whose record was read in the bank a flip has just left sends its code again and waits two cycles (see Architecture, Host interface). It is two cycles of latency at a flip point only.
- A pending flip takes effect when the submission ring is seen empty, which firmware that only advances the tail reaches away from the flip point only through a ring size write (see Architecture, Code table). A tail write that takes back submitted descriptors and empties the ring would also take the flip there, which the interface specification does not define, because its producer only advances the tail.
- The retry, soft and LLR tables take their write address and data from flops without reset, but their write enable is the decode of the register file's access state (`apb_state_q == APB_TABLE`). In the RTL's binary encoding a reset in the cycle after an access answered without a table cycle could pass through the table state's code, and a table write refused for partial strobes would then be written. Synthesis recodes the state one-hot (Yosys `fsm` in the flow's `synth`), so the enable is one flop that reset only clears, and the host interface was left unchanged.
- An edge-window register read is answered a cycle later, because accesses reach the code table's RAMs a cycle after acceptance (see Layout, Unit settings). It is one APB wait state, which every register may add.
- An access to the retry, soft and LLR tables takes two APB wait states in both builds, one more than in release 1.0, because the tables sit in their own module behind a registered address and data (see Architecture, Host interface). Every register may add wait states, and the client build's values and refusals are those of release 1.0.
- A combiner whose fault is cleared while a group cut by a time-out still has senses queued finishes that group from region buffer words that were never written, in this release as in release 1.0 (see Verification, Client build against release 1.0). The host interface refuses such a clear until every caught job has completed, so the product never does it.
- The testbench's host model could leave completions in the ring. Its consumer cleared the completion interrupt and then skipped the drain when a slow-host toggle turned it off in between, and no later completion raised the interrupt again, so `test-top-tags-full-client` waited forever on seed 6 although the design had written all 64 completions. It was a testbench fault and has been fixed. A cleared interrupt now leaves a drain owed, which the consumer makes as soon as it runs again. With the fix, `make test-top-tags-full-client` passed on seeds 1 to 10 and the other targets whose scenarios stop the consumer or slow the host memory passed on seeds 1 to 3 (see Verification, Other seeds).
- The top declares `nand_req` as a plain vector of 65 or 67 bits a stream, where release 1.0 declared it as the packed request struct, because a port's type cannot follow the build parameter. The client build's bits and width are those of release 1.0, so a connection by port is unchanged, but a hierarchical reference or a bind to a field of the port no longer compiles.
- `test-seq-grid` reaches some pairs of weight and budget on some seeds only, because the read given the lowest weight is drawn at random (see Verification, Weaknesses). Every plan line runs on every seed and is replayed with the model.
- The dispatcher drains the default code in about 136 cycles, two a column at Z = 512, hidden behind the other bank's decode (see Architecture, Dispatcher). It costs no throughput.
- A soft group that has begun runs to its end after an abort or a NAND error, as the specification says, because the combiner merges whole groups (see Architecture, Sequencer). It is latency of at most 14 senses (six in a 7-sense group), and a time-out still ends the group.
- The proofs run at small sizes, and two soft core properties are bounded to 20 cycles only (see Verification, Formal). The checks are weaker, and the same properties are asserted in every simulation.
- The untimed sequencer proofs assume the one-buffer rule that the timed proof shows (see Verification, Formal). The check is weaker, and the rule is asserted in every simulation.
- The host interface proof assumes no completion within two cycles of acceptance, which the sequencer's checker asserts (see Verification, Weaknesses). The sequencer's stages take at least four cycles, so the assumption holds in the product.
- The hard decoder proof cuts the datapath, so it covers control but not decisions (see Verification, Formal). The decisions are compared with the model at every pass in `test-hdec`.
- The sequencer proofs see the decoder banks and output buffers only through the dispatcher's busy flag (see Verification, Formal). The check is weaker, and a completion while the flag is raised is asserted against in every simulation.
- The completion check that no corrected count is given unless the status is OK, and that no step or sense count passes the job's limits, runs only in the host-side scenarios, and the older tests compare NAND_ERROR and ABORTED completions by tag, status and cookie only (see Verification, Weaknesses). The checks are weaker in those tests, and `test-top-early-fields-*` compares every field of such completions with the model.
- No assertion compares the decoders' code copies with the code table word by word (see Verification, Weaknesses). A wrong copy word cannot give wrong data reported as OK, because the checker tests every result with its own edge lists and the CRC.
- The RAM tests' check of undefined reads is statistical, because Verilator has no X (see Verification, Weaknesses). The check is weaker, and the RTL is unchanged.
- The first recovery set does not separate the options, and the second set's miscorrections come from foreign pages only (see Verification, Weaknesses). These are limits of the test data, and every page of both sets matches the model.
- Outside the time-out tests no top-level test bounds a completion by its budget, and the 99% rate is checked outside CI only (see Verification, Weaknesses). A job that never completes still fails every test's wait for completions.
- The sequencer unit test accepts two outcomes for some jobs caught by a time-out (see Verification, Weaknesses). Both are completions the specification allows, and the top-level time-out tests check every job against the model.
- The time-out tests allow the interrupt eight cycles, because the specification does not fix its path (see Verification, NAND channel time-out). The fault's effect on the NAND ports is checked from the fifth cycle after the limit.
- A decoder may show a freed bank busy for 4 cycles before its checker fires, against the decoders' one (see Verification, Weaknesses). The bound is looser, and a decoder that never frees a bank still fires it.
- No test requires a clear refused while a caught job holds a decoder bank (see Verification, Weaknesses). The refusal follows from the caught bit, which stays set until the job's completion, and the completion waits until the job holds no bank.
- A snapshot taken while jobs complete is checked only in bits that cannot change, and counter saturation only in the unit test (see Verification, Weaknesses). No job's data or completion depends on the statistics.
- The abort tests reach the stages after the last sense by timing only (see Verification, Weaknesses). The sequencer's cover points show that each stage was reached.
- `test-top-reset-ct-*` places a reset against a `CT_DATA` write in a simulation without gate delays, so it cannot show a race between the asynchronous clear and the clock edge that accepts the write (see Verification, Host interface and errors). It checks what must hold after such a reset, and no gate-level run with delays covers the race.
- A reset pulse shorter than a clock period is tested only with the block idle, because the handshake checkers in Verilator take their reset at clock edges only (see Verification, Weaknesses). The reset synchronizer turns such a pulse into a reset of the whole block of at least two clock cycles.
- The host interface unit test runs its jobs in the client build only and has no encode cases, and only its register bench runs both builds (see Verification, Weaknesses). The enterprise build's job handling and the encode path are tested at the top level.
- The cover points of erased bits, saturated values, shortened and shared columns sit in the soft core's checker, and the saturated one cannot tell a wrong sign (see Verification, Corner cases). The top-level generators require each case, so only the cover point is weaker.
- CI runs each test on one fixed seed, and other seeds run outside CI (see Verification, Other seeds). The other seeds found no RTL fault.
- The recovery slices and runs set no AXI latency or backpressure and a fixed NAND latency, so their pages are read with one timing whatever the seed (see Verification, Other seeds). Backpressure and latencies are varied by the other top-level tests.
- Verilator 5.052 wraps a part-select write past the end of a packed value, so testbenches fill such values through a flat vector (see Verification, Weaknesses). It is a simulator fault worked around in the testbenches, and the RTL is unchanged.
- The code record words are read through packed structs whose fields take the package widths, so a reduced column, row or shortening width would move the fields above it away from the specified bit positions (see Verification, Weaknesses). No build or layout setting reduces those widths, and the reduced shift width of the layout runs narrows only the top field of its word, as the bit slices before did.
- Some testbench code departs from the house style (see Verification, Weaknesses). It is style only.
