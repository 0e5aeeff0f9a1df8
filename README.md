# grums-ldpc

grums-ldpc is a QC-LDPC codec and read-recovery subsystem for SSD controllers, written in SystemVerilog. It decodes rate-8/9 4 KiB codewords of run-time loadable codes with 512-bit circulants, walks a failing page from the default read through read-retry to a 3- or 7-sense soft read without firmware in the loop, and encodes payloads in place in host memory. Firmware submits jobs through rings in host memory and configures the block over APB4.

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

## Features

- Client build (one NAND channel stream, one soft core, 3-sense soft reads) and enterprise build (two streams, two soft cores, 7-sense soft reads, per-wordline LLR tables) from one top parameter, `ENTERPRISE`.
- APB4 register file with the code-table window, retry, soft and LLR tables, statistics and interrupts; submission and completion rings in host memory with a phase bit; 64 jobs in flight named by tag, completing out of order; tag-in-use, invalid-descriptor and bad-code completions; abort by tag.
- AXI4 master with 64-bit addresses and 256-bit data, INCR bursts of at most 16 beats that never cross 4 KiB, up to 8 reads and 8 writes outstanding, a fixed ID per client; fatal status on a descriptor-fetch or completion-write error, host-error completions on job data errors.
- Code table of two banks with 8 codes each, bank flips that take effect at the submission-ring tail recorded at the request, per-bank job counts, refusal of writes into a bank in use, code loads into every consumer's local copies and invalidation of stale copies.
- Read-recovery sequencer: default read, up to 8 read-retries from per-page-type tables, a soft read of 3 or 7 senses centred on the read with the lowest initial syndrome weight, the sense-budget rule, start-at-soft and stop-after-default jobs, miscorrections caught by the CRC, completion only once a job holds no resource.
- Combiner per stream: sense requests and page data, soft merge of up to 7 senses into region indices in a region buffer, LLR mapping through tables chosen by page type, sense count and wordline group, latched per group; ones counts and region histograms; defined outcomes for data-channel faults (wrong echoed tag, misplaced last flag).
- Dispatcher: bank grants of the hard decoder and every soft core, round robin between streams and cores, drain through the checker into two output buffers, payload writes, ended-job rules for aborts and NAND errors.
- Hard decoder: weighted bit flipping over two circulants per cycle (1,024 lanes) with flip thresholds by syndrome-weight band and column weight, double-buffered banks, early stop at a zero syndrome, stop on request.
- Soft decoder core: layered offset min-sum, one circulant per cycle on 512 lanes in eight 64-lane kernel slices, 5-bit channel LLRs, 6-bit messages, 8-bit posteriors, compressed check-node state, per-iteration offsets, two posterior banks with their own rotation files, column scoreboard with stall and forwarding, early termination with the speculative layer squashed, stop at a layer boundary.
- Checker: syndrome recomputed from the decisions with its own shifters and edge copies, CRC-32C over the payload.
- Encoder: one column per cycle, CRC-32C, circulant accumulation into two accumulator sets, dual-diagonal back-substitution; in-place encode jobs that read the payload and write back the CRC and parity.
- Statistics: per-status counters, senses and corrected bits, initial-weight and iteration histograms, per-stream and page-type soft-read records with a suggested reference offset, snapshot and clear.
- Bound checker modules on every handshake, FIFO and AXI and APB port, and on the register copies and code copies of the decoders.

## Layout

| folder | content |
|---|---|
| `rtl/` | the design, one folder per unit, `client.f` and `enterprise.f` per build, `sva.f` for the bound checkers |
| `dv/` | the reference model (`dv/model`), the NAND plant (`dv/plant`), unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), test inputs (`dv/tests/cases`) |
| `doc/` | interface specification, architecture, design review, verification |
| `include/` | C register header |
| `syn/` | synthesis constraints and flow configuration |
| `scripts/` | lint, elaboration, test and mutant scripts |

## Building and testing

The test command is `make lint test formal elab mutants`, which `.ci/run` calls after installing what it needs. It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices, Verible and Python 3 with NumPy, galois and crc32c.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and on both builds with the RAM wrappers' macro bodies and the macro models |
| `make test` | every unit and top-level test, with a closing count |
| `make formal` | SymbiYosys proofs of the FIFO, the tag pool, the dispatcher's bank table and the round-robin arbiter, with their cover tasks (`dv/formal`) |
| `make regress` | the top-level tests on other seeds, `SEEDS` (default 2 3 4) and `REGRESS_BUILDS` (default both), two runs at a time (outside CI) |
| `make coverage` | the test list again with line, branch and cover-point coverage, a figure per unit (outside CI, about two hours) |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make rank-check` | full rank of every code's parity part with galois, H c = 0 in NumPy (also in `make test`) |
| `make hdec-sweep` | frame error rate of the hard decoder model against raw bit error rate (outside CI) |
| `make sdec-sweep` | fixed-point and floating-point soft decoder models on binary-input AWGN, Eb/N0 at frame error rate 1e-2 (outside CI, about 30 minutes) |
| `make uc3-model`, `make uc3-client`, `make uc3-enterprise` | the recovery set of 1,000 aged plant pages through the model and through the RTL (outside CI; the RTL runs take hours) |
| `make uc3-stress-model`, `make uc3-stress-client`, `make uc3-stress-enterprise` | a harder set of 1,000 pages (most aged to a default read at 1.5 to 2.5%, about 9% read at 0.05 to 0.3%, about 2% holding another codeword of the code, LLR tables and soft steps per page type and wordline group, 5 retries, budget 10) in which every step of the flow decides some pages, through the model and the RTL (outside CI, about an hour a build) |
| `make test-sdec-macros`, `make test-top-macros-client`, `make test-top-macros-enterprise` | the soft decoder testbench and two top-level scenarios on the RAM wrappers' macro bodies with the macro models (outside CI, each simulator build takes 4 to 6 minutes) |
| `make synth-sdec` | stock OpenROAD flow synthesis of one soft decoder core (outside CI, about two hours) |
| `make synth-unit-<module>` | the same flow on any other unit alone, for example `make synth-unit-grl_comb` |
| `make synth`, `make synth-client`, `make synth-enterprise` | the same flow on a whole build, in parts: the two decoder cores alone, the rest of the top with the cores as black boxes, then the netlists joined and timed as one design; a part is made again only when one of its sources changed (outside CI, about five hours from nothing) |
| `make pnr`, `make pnr PNR_UNIT=grl_code_table` | the layout of every unit, or of the units named, each in `build/pnr/<module>`, then the checks of `make pnr-report` without writing the readme (outside CI) |
| `make pnr-report PNR_UNIT=...` | reads the runs' reports into the unit layout table of the measured results (`scripts/pnr_report.py`) and fails on a missing report, an unparsed line, negative slack, an unrouted net or a router violation |
| `make pnr-test PNR_UNIT=...` | the unit's own test at its layout sizes |
| `make gl-reset PNR_UNIT=...` | the routed netlist in Icarus Verilog with the platform's cell models, every flop and macro unknown at the start and every input held at zero; fails if a control output (valid, ready, error or any other one-bit output) is unknown in the 32 cycles after reset |

`dv/model/compile_codes.py` turns code files into the bank image that firmware writes through `CT_ADDR` and `CT_DATA`. The register header is `include/grl_regs.h`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| soft decode matches the fixed-point model (decisions, iterations, final weight, every iteration's check weight and sign changes, corrected count) | 2,000 codewords, model-exact | 2,039 of 2,039 compared codewords (the others are stopped or cut by reset and checked by the stop rules), 12,216 iterations | `make test-sdec test-sdec-b` |
| soft decode, default code, five iterations, back to back, at the core's ports | 1,700 cycles | 1,147 cycles | `make sdec-cycles` |
| soft decode, start-at-soft default-code jobs, five iterations, at the top level | 1,700 cycles per core | 1,147 cycles (client), 1,110 cycles per core with both cores busy (enterprise) | `make sdec-top-cycles sdec-top-cycles-enterprise` |
| fixed-point against floating-point layered sum-product, Eb/N0 at frame error rate 1e-2, binary-input AWGN, default code, 20 iterations, 5,000 codewords a point | within 0.3 dB | 3.710 dB against 3.643 dB, gap 0.067 dB; the 7-sense (3-bit) path 3.822 dB | `make sdec-sweep` |
| recovery of retention-aged plant pages, default read at a raw bit error rate of 1.0% | 99% (enterprise) | enterprise 1,000 of 1,000 (100%), client 1,000 of 1,000 (100%), the RTL equal to the model on every page; 100 of 100 in CI | `make uc3-enterprise uc3-client`, `make test-top-uc3-enterprise test-top-uc3-client` |
| recovery of a harder set of pages, most aged to a default read of 1.5 to 2.5%, with LLR tables and soft steps per page type and wordline group | none stated | the RTL equal to the model on every page: enterprise 958 of 1,000 (95.8%), client 877 of 1,000 (87.7%); in the enterprise build 46 pages recovered by the default read, 121 by a retry and 791 by a soft read (85 only with 7 senses), 26 not recovered, and 16 miscorrected and caught by the CRC; 38 of 38 model-exact in CI in each build | `make uc3-stress-model uc3-stress-enterprise uc3-stress-client`, `make test-top-uc3-stress-enterprise test-top-uc3-stress-client` |
| hard decode, default code, three iterations, back to back, at the decoder's ports | 600 cycles | 504 cycles | `make hdec-cycles` |
| hard decode, default code, three iterations, back to back, at the top level | 600 cycles | 504 cycles | `make hdec-top-cycles` |
| hard decoder matches the model (decisions, every pass's weight, iterations) | model-exact | 2,000 of 2,000 codewords | `make test-hdec` |
| hard decoder frame error rate, default code, raw bit error rate 1e-3 (300 codewords) | none stated | 3.0%, was 16.7% with one threshold per band | `make hdec-sweep` |
| encoder, default code, back to back, at the encoder's ports | one column per cycle (64) | 64 cycles per codeword | `make enc-cycles` |
| encode jobs, default code, back to back, no backpressure | the AXI read rate, 128 beats | 128.0 cycles per codeword | `make enc-top-cycles` |
| encoded codewords, H c = 0 in NumPy, parity equal to the model's | every codeword | every codeword of the unit and top-level tests | `make test-enc`, `make test-top-enc-*` |
| checker, default code, back to back | about 110 cycles | 111 cycles | `make test-chk` |
| parity part rank of every table code | full rank | full rank, 5 codes | `make rank-check` |
| top-level tests on other seeds | none stated | client 541 of 541 runs (every target on seeds 2 to 6, the soft, abort, flip, reset, NAND-error and fatal targets on 7 to 22, the others on 7 to 10), enterprise 390 of 390 runs (every target on 2 to 10, the soft, abort, flip, reset and NAND targets on up to 15), each pass after one generator fix; no RTL fault found | `make regress` |
| unit tests on other seeds | none stated | 424 runs, every unit test on 5 to 40 new seeds (20,000 more soft codewords); 12 failures, all in testbenches or model self-tests, fixed; no RTL fault found | `make test-<unit> UNIT_SEED=n SIM_SEED=n` |
| lint, test, formal, elaboration | pass | lint 0 findings in both builds with either RAM body, 99 tests pass, 17 of 17 formal tasks pass, elaboration passes in both builds | `make lint test formal elab` |
| RAM wrappers' macro bodies against the plain bodies, every shape of both builds and odd shapes | every read equal | 156,000 of 156,000 reads, held data and undefined reads checked | `make test-ram-macros test-ram-macros-reads` |
| line and branch coverage of the RTL | 90% | 99.1% (2,569 of 2,592 points, 31 excluded), every unit 97.9% or more, 45 of 45 cover points hit; measured in parts (see Known issues) | `make coverage` |
| deliberate test bugs killed | 30, at most two waived | 45 rows: 38 killed, 4 proved equivalent (loop bounds past an array), 3 waived (their faults reach no port) | `make mutants` |
| synthesis of the whole client build, ASAP7, before placement | 400 MHz, no negative slack | 1,648,128 cells, 464 platform macros, 356,597 square microns; setup +530.7 ps at the slow corner, hold +47.3 ps at the slow corner and -2.3 ps at the fast corner (no clock tree) | `make synth-client` |
| synthesis of the whole enterprise build, ASAP7, before placement | 400 MHz, no negative slack | 2,497,481 cells, 868 platform macros, 581,676 square microns; setup +499.7 ps at the slow corner, hold +47.3 ps at the slow corner and -2.3 ps at the fast corner (no clock tree) | `make synth-enterprise` |
| synthesis of one soft decoder core, ASAP7, slow corner, before placement | 400 MHz, no negative slack | 659,184 cells, 372 register-file macros, setup +1,051.9 ps (shortest period 1,448 ps), hold +47.3 ps; the first run gave -2,673.5 ps | `make synth-sdec` |
| synthesis of every other unit alone, same flow and constraints | 400 MHz, no negative slack | setup slack comb +587.0 ps, enc +268.7 ps, stats +686.8 ps, hif +226.6 ps, disp +29.1 ps, seq +388.5 ps, code table +40.6 ps, chk +935.9 ps, hdec +687.0 ps (229,850 cells) | `make synth-unit-grl_comb` and so on |

The worst setup paths of both builds are inside the combiner, from its beat counter into the sense queue and error flags. Every register-to-register path outside the combiner has at least +1,151.7 ps in the client build and +1,062.2 ps in the enterprise build, the paths between units included.

### Unit layout

Layout runs one unit at a time through the stock OpenROAD flow, from synthesis to the finished design, with the configuration and constraints of synthesis (`syn/config.mk`, `syn/constraints.sdc`): a 2,500 ps clock, separate minimum and maximum delays on every port, and the slow (WC) and fast (BC) corners. The figures are read from the routed design with extracted parasitics and propagated clocks, and the slacks include the recovery and removal checks of the reset. Only the top's `rst_n` is a false path, because its release reaches the flops through the reset synchronizer. A unit laid out alone takes `rst_n` from that synchronizer, so its reset is timed like any other input.

Each unit is built at one setting, given in `syn/config.mk`. A unit whose enterprise parameters change its logic is built at the enterprise setting. A unit past about 40,000 cells is built at a reduced size, set by its parameters (`GRL_LAYOUT_<module>`) or by package size constants that the flow writes into a copy of `grl_pkg` in the run's folder (`GRL_LAYOUT_PKG_<module>`). The RTL is not changed. `make pnr-test PNR_UNIT=<module>` runs the unit's own test on a copy of the repository at those sizes, and a size the test does not pass is not used.

The settings and the sizes after synthesis are:

| unit | layout setting | cells after synthesis |
|---|---|---:|
| `grl_stats` | one stream, the client setting | 32,044 (41,162 at two streams) |
| `grl_seq` | two streams, 16 tags | 29,173 (108,927 at 64 tags) |
| `grl_code_table` | whole | 34,679, 4 of them RAM macros |
| `grl_chk` | whole | 116,833 |
| `grl_hdec` | whole | 229,850 (`make synth-unit-grl_hdec`) |
| `grl_sdec` | whole, one core | 659,184 (`make synth-sdec`) |
| `grl_disp` | two streams, two soft cores | not measured |
| `grl_hif` | the enterprise build | not measured |
| `grl_enc`, `grl_comb` | whole | not measured |

The sequencer's own test passes at 16 tags for both stream counts (`make pnr-test PNR_UNIT=grl_seq`).

The table is written by `make pnr-report` from the finished runs. `make gl-reset PNR_UNIT=grl_seq` passes on the routed sequencer, whose 5 control outputs are known in every one of the 32 cycles after reset.

| unit | size | cells | macros | area (square microns) | setup WC | hold WC | setup BC | hold BC | unrouted nets | router violations |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| `grl_seq` | STREAMS=2 TAGS=16 TAG_W=4 | 32,190 | 0 | 3,946 | +297.6 ps | +41.7 ps | +969.4 ps | +36.7 ps | 0 | 0 |

## Known issues

Targets missed or not yet measured:

- Both builds have -2.3 ps of hold slack at the fast corner before placement, as the soft core has alone (`make synth-sdec`). The clocks are ideal and no hold repair has run. The flow repairs hold after clock tree synthesis, which has been run on three units alone (see the layout items below) but not on a whole build.
- A whole build is synthesized in parts (`make synth-client`, `make synth-enterprise`), because one soft core flattened peaks at 12.7 GB and the flattened enterprise build would not fit this machine's 23 GB. Each part is optimized alone, so no logic moves across the boundaries of the two decoders. The enterprise build's second soft core is timed with the first core's netlist: the two differ only in the constant that picks their code-table beats.
- `make coverage` takes about two hours on this machine, so it is not in CI. Its figure (99.1% of lines and branches, 45 of 45 cover points) was measured in parts, the unit tests and the top-level tests a few minutes apart while the RTL was being edited, and before the RAM read-hold change; a single run on this release has not been made.
- CI (`bash .ci/run`) takes well over the aim of half an hour. On a clean clone of this release the phases took: lint 3.5 minutes, the 99 tests 23 minutes and the mutants 23 minutes (these two side by side), the formal proofs half a minute, and the elaboration 8 minutes for the client build and 15 for the enterprise build (the flattened enterprise check needs about 12 GB). In sequence that is about an hour.
- Three deliberate test bugs are waived, one more than the target allows. The third (M46) changes the reset value of the combiner's latched LLR table, which every soft group overwrites at its first beat before it is used, so no test can see it.
- Only the sequencer (at 16 tags) has finished layout (`make pnr`), so the release's layout rule (every unit routed with no router violation and no negative slack at either corner) is not met. The code table and the statistics unit (at one stream) were taken through global routing, where the flow's worst slack over both corners was: code table setup -86.8 ps and hold +38.0 ps, statistics setup +368.1 ps and hold +28.9 ps. Detailed routing of the code table and the statistics unit was not run. On three cores of the shared machine the sequencer took 40 minutes to global routing and about two hours of detailed routing (five passes, the last with no violation), about 2 hours 50 minutes in all.
- The code table fails setup at the slow corner after global routing, by 86.8 ps (total negative slack -9,040 ps), on the record lookup from `hif_ct_rec_ref` to `ct_hif_rec`. The lookup is combinational, so a unit run leaves it the 500 ps between the two port budgets of 40% of the cycle, and most of that goes to buffering across a die that the four RAM macros make 213 microns wide. In the whole build the path starts and ends at host-interface flops, which the unit run cannot see. Registering the lookup in the code table needs a matching cycle in the host interface's admission stage. The run was stopped before detailed routing to keep within the machine's memory.
- The checker (116,833 cells before placement), the hard decoder (229,850) and the soft decoder core (659,184) have no reduced size that their tests take. Their size lies in the 512 lanes, and their tests' vectors are built on 512-lane codes. The checker's test built at 256 lanes (`make pnr-test PNR_UNIT=grl_chk PNR_SIZES="Z_MAX=256 Z_HALF=128 SHIFT_W=8"`) stops on an assertion. The decoders' tests were not built at a reduced size. These units must be laid out whole, on a machine with far more memory than a run gets here (the sequencer, 29,173 cells, took about 10 GB in detailed routing).
- The statistics unit is built for layout at the client setting (one stream, 32,044 cells). At the enterprise setting it has 41,162 cells, past the 40,000-cell limit, and its 63 counters of 32 bits, live and snapshot, are fixed in the unit, so it has no other reduced size.
- The encoder, combiner, dispatcher and host interface have not been synthesized at their layout settings or laid out.
- The gate-level reset test (`make gl-reset`) has run on the sequencer only, the one routed unit. With reset held off, a hand-edited copy of its testbench left the control outputs unknown. The whole client netlist (`make synth-client`, about five hours from nothing) was not made for a gate-level run.

Not built:

- Synthesis builds arrays below the macro threshold as flops (`--no-implicit-memories`), so a plain array over 4,096 bits in unit RTL would become flops instead of being refused.
- The read-hold select of the RAM wrappers (`HOLD_READ`) is a flop without reset, because the wrappers have no reset port; its output is undefined only until the first read, which every user waits for.

Weaknesses found:

- The first recovery set does not separate the options (the model recovers it whole with 3 senses and without retries). The second set (`uc3-stress`) does. Its miscorrections come from pages that hold another codeword of the code, because the plant's noise at these rates never brings a decode to a wrong codeword. Its LLR tables follow the plant's symmetric Gaussian model, so no table has sides of different strength.
- The records and edge lists held in the decoders' local code copies are not compared with the code table by an assertion. The checkers compare only the copies' tags, the copy each bank and decode uses and the setup taken from a record, so a wrong word in a copy shows only as a decode that differs from the model.
- The RAM tests' check that an undefined read is undefined is statistical: Verilator has no X, so an X read is a random value, and a case fails when more than a quarter of its undefined reads equal the old word.
- Coverage exclusions name lines by number, so an edit above an excluded line makes `make coverage` fail until the list is updated.
- The proofs run at small sizes: the tag pool's count at 8 and 16 tags, the arbiter at up to 8 requesters. The soft decoder's bank state machine is not proved.
- A soft core's sign-change count D_i saturates at 65,535, which the specification does not mention.
- A soft group whose first sense has been issued runs to its end after an abort or a NAND error, because the combiner merges whole groups; the specification says so.
- A NAND die that stops sending after an early last flag stalls its stream, because the block counts beats and has no time-out.
- The statistics unit's snapshot taken while jobs complete is checked at the top level only in the bits that cannot change during the snapshot; counter saturation is checked only in the unit test.
- Each test runs on one fixed seed in CI. Other seeds run outside CI: the top-level tests with `make regress`, a unit test with `UNIT_SEED` and `SIM_SEED`.
- Verilator 5.052 does not ignore a write to a part-select that starts past the end of a packed value, as the language requires. It wraps the start index and can write into the next element of an unpacked array, so testbenches fill a multi-dimensional packed value through a flat vector.
- The top-level abort tests reach the stages after the last sense (decoding, draining, checked) by timing, and cannot observe the stage inside the block.
- The dispatcher drains an information column at Z = 512 in two cycles, so the default code drains in about 136 cycles; this is hidden behind the other bank's decode.
- The host interface unit test runs the client build only and has no encode cases; the encode path is tested at the top level.
