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
- NAND channel time-out per stream: a count of consecutive stalled cycles against `NAND_TIMEOUT`, a fault that withdraws an offered request and cuts the page on the wire (filling bank freed undecoded, queued senses dropped), NAND_ERROR or ABORTED completions of the caught jobs once they hold nothing, and `NAND_FAULT` with a clear that is refused while a caught job is pending.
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

The test command is `make ci`, which `.ci/run` calls after installing what it needs. It runs the five CI phases (`make lint`, `make coverage`, `make formal`, `make elab`, `make mutants`) side by side, each with its own log in `build/ci`, closes with each phase's verdict and wall time, and fails if any phase fails or does not run. It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices, Verible, ccache and Python 3 with NumPy, galois and crc32c.

| target | what it does |
|---|---|
| `make ci` | the five CI phases side by side (`scripts/ci.sh`); `CI_PHASES` picks some of them |
| `make lint` | Verilator `-Wall` and slang on both builds, and on both builds with the RAM wrappers' macro bodies and the macro models; every RTL, testbench and formal harness file in Verible's default format (`verible-verilog-format --verify`) |
| `make coverage` | every unit and top-level test in one run with line, branch and cover-point counters, a closing count, and the figures per unit; fails on a failed test, a missed figure or a missing report line |
| `make test` | the same test list without counters, with a closing count (outside CI) |
| `make formal` | SymbiYosys proofs of the FIFO, the tag pool, the dispatcher's bank table, the round-robin arbiter, the job path (tags and completions, code table flips, hard decoder banks, output buffers), the soft decoder's bank control and the soft core's issue and layer control, the sequencer's job ownership, budget, sense-gap and completion-time properties, with their cover tasks (`dv/formal`) |
| `make formal-seq` | the sequencer's six job tasks of `make formal` alone |
| `make formal-planted` | each deliberate test bug of `dv/formal/planted.tsv` on a copy, its proof expected to fail (outside CI) |
| `make elab` | Yosys elaboration, failing on latches, combinational loops, undriven or multiply driven nets (see below) |
| `make elab-plants` | the elaboration on copies of the RTL holding a loop through a decoder core, a loop between the sequencer and the combiner, and a latch, each of which must be reported (deliberate test bugs, outside CI) |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make regress` | the top-level tests on other seeds, `SEEDS` (default 2 3 4) and `REGRESS_BUILDS` (default both), two runs at a time (outside CI) |
| `make rank-check` | full rank of every code's parity part with galois, H c = 0 in NumPy (also in `make test`) |
| `make hdec-sweep` | frame error rate of the hard decoder model against raw bit error rate (outside CI) |
| `make sdec-sweep` | fixed-point and floating-point soft decoder models on binary-input AWGN, Eb/N0 at frame error rate 1e-2 (outside CI, about 30 minutes) |
| `make uc3-model`, `make uc3-client`, `make uc3-enterprise` | the recovery set of 1,000 aged plant pages through the model and through the RTL (outside CI; the RTL runs take hours) |
| `make uc3-stress-model`, `make uc3-stress-client`, `make uc3-stress-enterprise` | a harder set of 1,000 pages (most aged to a default read at 1.5 to 2.5%, about 9% read at 0.05 to 0.3%, about 2% holding another codeword of the code, LLR tables and soft steps per page type and wordline group, 5 retries, budget 10) in which every step of the flow decides some pages, through the model and the RTL (outside CI, about an hour a build) |
| `make test-sdec-macros`, `make test-top-macros-client`, `make test-top-macros-enterprise` | the soft decoder testbench and two top-level scenarios on the RAM wrappers' macro bodies with the macro models (outside CI, each simulator build takes 4 to 6 minutes) |
| `make synth-sdec` | stock OpenROAD flow synthesis of one soft decoder core (outside CI, about two hours) |
| `make synth-unit-<module>` | the same flow on any other unit alone, for example `make synth-unit-grl_comb` |
| `make synth`, `make synth-client`, `make synth-enterprise` | the same flow on a whole build, in parts: the two decoder cores alone, the rest of the top with the cores as black boxes, then the netlists joined and timed as one design; a part is made again only when one of its sources changed (outside CI, about five hours from nothing) |
| `make pnr`, `make pnr PNR_UNIT=grl_code_table` | the layout of every unit, or of the units named, each in `build/pnr/<module>`, then the checks of `make pnr-report` without writing the readme (outside CI); `PNR_RESUME=1` goes on from the last finished stage of a stopped run |
| `make pnr-report PNR_UNIT=...` | reads the runs' reports into the unit layout table of the measured results (`scripts/pnr_report.py`) and fails on a missing report, an unparsed line, negative slack, an unrouted net or a router violation |
| `make pnr-test PNR_UNIT=...` | the unit's own test at its layout sizes |
| `make pnr-synth PNR_UNIT=...` | the flow's synthesis alone at each unit's layout setting, in `build/pnr-synth/<module>`, with the cell count (outside CI) |
| `make gl-reset PNR_UNIT=...` | the routed netlist in Icarus Verilog with the platform's cell models, every flop and macro unknown at the start and every input held at zero; fails if a control output (valid, ready, error or any other one-bit output) is unknown in the 32 cycles after reset |
| `make gl-test PNR_UNIT=... [PNR_NETLIST=...]` | the unit's own test at its layout sizes on its netlist (the routed one, or any netlist of the flow), in Verilator with the cell functions read from the platform's Liberty files and the macro models; the checker, the sequencer (its two-stream half), the combiner and the hard decoder (outside CI) |
| `make gl-test-planted PNR_UNIT=... [PNR_NETLIST=...]` | the same on a copy of the netlist with one gate swapped, a deliberate test bug; passes only if the unit test reports a failure (outside CI) |

### Test runs

`make coverage` runs the whole test list once with Verilator's line and user coverage, so one run gives both the closing count and the figures. Every top-level test of a build shares one simulator, and the tests of a unit testbench share that testbench's simulator (`test-sdec`, `test-sdec-b` and `sdec-cycles` share one, as do `test-hdec` and `hdec-cycles`, `test-enc` and `enc-cycles`, and the RAM tests). The first test to need a shared simulator builds it under a lock while the others wait, so no test list has to be built ahead. The longest tests and the first users of the large builds start first (`TEST_FIRST` in the Makefile), `TEST_PARALLEL` at a time (6 by default). A test that has no result within `TEST_TIMEOUT` seconds (2,400 by default) fails, and a top-level simulation has its own limit.

The simulators compile their run-time code at `-O1` and the code that runs once at `-O0`, with no machine-specific flags. The C++ compiler goes through ccache, with its cache in `build/ccache`, which the mutant copies share. Testbench and model files carry no coverage counters (`dv/coverage/coverage.vlt`).

The long runs keep their full size in CI: the 2,000 random soft codewords run as two halves of 1,000 side by side (`test-sdec`, `test-sdec-b`), and the recovery tests run 100 pages of the first set and 38 of the second. The whole sets run outside CI (`make uc3-client` and the others above).

### Coverage

The figure counts the lines and branch arms of the shipped RTL, every file under `rtl/` except the bound checkers (`*_sva.sv` and `rtl/bind/`), summed over instances, builds and tests. Each unit must reach 90%, as must the whole. The bound checkers are given in a table of their own and are not part of the target. Every cover point of the test plan (`dv/coverage/points.txt`, 55 points) must be hit. The report is `build/coverage/report/summary.txt`, with the points that were missed in `uncovered-<unit>.txt` beside it.

Points that cannot run by design are excluded in `dv/coverage/exclusions.txt`, each with its reason. A rule names a module and either a function (constant functions evaluated during elaboration) or the default arm of a case statement by the signal the arm assigns, so it follows its code when lines move. A rule that matches no place, more than one place or no coverage point fails the report, and an excluded point that was hit is reported.

### Elaboration

`make elab` checks the two decoder cores alone and each build around them, in Yosys after `read_slang`. The cores (`grl_hdec` and both settings of `grl_sdec`) are flattened and checked for latches, combinational loops, undriven and multiply driven nets, and each fails if any output bit depends combinationally on an input bit, that is, if a path from an input port to an output port passes no flop. Because Yosys selects whole wires and cells, the cells between the two cones are mapped to single-bit gates on single-bit wires before the cones are taken again, so a wide bus that mixes flopped and combinational bits is not reported. Each build is then flattened with the cores as black boxes and given the same checks. Because no path through a core is combinational, a loop of a build cannot pass through a black box, so the two steps together find every loop that the flattened build would show. `opt_clean` is left out, because it once crashed Yosys on the flattened enterprise build and the checks do not need it.

`make elab-plants` shows that the method reports a loop that runs from the dispatcher through the hard decoder and back (found in the core's own run), a loop between the sequencer and the combiner, and a latch in the host interface's encode write path. Yosys-slang builds a signal that an `always_comb` block leaves unassigned on some path as a combinational loop through that signal rather than as a latch cell, so such a latch is reported by the loop check. Any latch cell that the frontend does build is refused by the latch check. These are deliberate test bugs in copies of the RTL under `build/elab-plants`, listed in `dv/mutants/elab_plants.tsv`.

### CI time

CI runs `bash .ci/run` on a clean clone with 8 cores and 23 GB and must finish within 120 minutes. `make ci` starts the phases together in four lanes, because they share no files. The coverage run holds five tests at a time (`TEST_PARALLEL=5`), the mutant phase three rows with four compile jobs each (`MUTANT_JOBS=3`, `MUTANT_BUILD_JOBS=4`), the elaboration two runs at a time (`ELAB_PARALLEL=2`) in a lane of its own, and the fourth lane runs lint and then formal.

One run of `.ci/run` on a clean clone of this release (commit 3854aa1), with an empty HOME, took 32.4 minutes (1,947 s), of which `make ci` took 1,930 s, with no other work on the machine. The coverage lane was the longest. The commits after it change documents only. An earlier run on commit cb43492, before the assertions on the decoders' bank release and the completion margin, also passed, in 47.2 minutes, with up to three unit layouts and other test runs beside it for its first 25 minutes.

| phase | make target | lane | minutes |
|---|---|---|---|
| set-up (Python environment) | | | 0.3 |
| lint, both builds with either RAM body, and Verible's format | `make lint` | 4 | 6.5 |
| formal, 49 tasks | `make formal` | 4 | 11.2 |
| elaboration, the three cores alone and both builds around them | `make elab` | 3 | 21.7 |
| tests with coverage, 140 tests | `make coverage` | 1 | 32.2 |
| mutants, 60 rows | `make mutants` | 2 | 24.5 |

`dv/model/compile_codes.py` turns code files into the bank image that firmware writes through `CT_ADDR` and `CT_DATA`. The register header is `include/grl_regs.h`.

## Formal proofs

`make formal` runs the SymbiYosys tasks of `dv/formal` and fails on anything but a pass. The job-path proofs of the host interface, the code table, the hard decoder and the output buffers are unbounded (`abc pdr`). The sequencer is checked on a copy of `grl_pkg` with 2 tags and one stream, and its four proofs are unbounded by k-induction, with invariants that relate its job table to its pick, request and completion stages and to the harness's records. Each task has a cover task that reaches the case its properties are about. Sizes are set through module parameters of the harness or the unit, at the smallest size at which requests meet. The properties and the harnesses' assumptions are listed in the verification document's section "Formal", and each property is asserted again in the unit's bound checker in every simulation.

| proof (task) | what is proved | size | depth | time |
|---|---|---|---|---|
| `hif_job prove` | one completion entry per admitted tag, written while the tag is held; the tag released only after its entry; an abort of a tag not in flight counted as ignored and never sent on | 2 tags in use, completion queues 2 deep | unbounded | 48 s |
| `ct_flip prove` | the active bank changes only at the tail recorded with the flip; a second flip refused while one is pending; no write into the active bank, a pending flip's bank or a bank with a job in flight | 64 tags, 2 banks | unbounded | 54 s |
| `hdec_own prove` | each hard decoder bank has one owner from its first column to free; the core, the drain and the loads use a bank only in its own state; a report names the owner | 2 banks, datapath cut | unbounded | 53 s |
| `disp_obuf prove` | each output buffer has one owner from allocation to free; the write engine reads and names only the buffer it writes out; a write done frees at most one buffer | 2 buffers | unbounded | 34 s |
| `seq_job own` | a completion offered only for a job in flight, so once per acceptance, and never while a sense is outstanding, a decode or check is awaited, or an output buffer or payload write is held | 2 tags, one stream | unbounded (k-induction, depth 4) | 6 s |
| `seq_job budget` | senses taken never above the budget | 2 tags, one stream | unbounded (k-induction, depth 4) | 7 s |
| `seq_job timed` | with every answer within the harness's waits, each sense within `SENSE_TIME` (26) cycles of the acceptance or of the sense before, the completion within `FINISH_TIME` (41) of the last, and a tag's next check only after the buffer command of its previous check is taken | 2 tags, one stream | unbounded (k-induction, depth 12) | 21 s |
| `seq_job total` | from the sense-gap and budget bounds, the completion within (budget + 1) x `SENSE_TIME` + `FINISH_TIME` cycles of the acceptance (873 at a budget of 31) | 2 tags, one stream | unbounded (k-induction, depth 2) | 4 s |
| `seq_job cover`, `seq_job cover_timed` | both jobs with senses out at step 8, a completion at 11, a completion with more than one sense of its budget spent at 13, a first retry at 14 | 2 tags, one stream | 24 | 20 and 17 s |
| `sdec_banks prove` | a bank is loaded only while free, decoded and drained at most once per load and freed once per load after its done report, a decode starts only on a queued bank with its code copy, and a stop leaves every bank in a defined state (`grl_sdec_banks`) | 2 banks | unbounded | 10 s (2 s CPU) |
| `sdec_issue hazard` | a column with a posterior write in flight is read only with that write forwarded (`grl_sdec_issue`) | 2 columns, FIFO of 2 words | unbounded | 16 s (3 s CPU) |
| `sdec_issue limits` | issue keeps to the FIFO depth and the open-layer limit (`grl_sdec_issue`) | 2 columns, FIFO of 2 words | unbounded | 7 s (1 s CPU) |
| `sdec_issue rows` | edges leave issue in whole rows and in order (`grl_sdec_issue`) | prefetch queue of 2 | bounded, 20 cycles | 32 s (9 s CPU) |
| `sdec_slots fifo` | the message FIFO never overflows or underflows (`grl_sdec_slots`) | FIFO of 2 words | unbounded | 21 s (6 s CPU) |
| `sdec_slots layers` | layers close only while open, and a finished layer is kept until it moves to a slot (`grl_sdec_slots`) | FIFO of 2 words | unbounded | 145 s (35 s CPU) |
| `sdec_slots layers_deep` | the same, at the size where a finished layer waits for a slot (`grl_sdec_slots`) | FIFO of 6 words | bounded, 20 cycles | 34 s (8 s CPU) |
| `sdec_slots squash` | no write of a squashed decode lands (`grl_sdec_slots`) | FIFO of 2 words | unbounded | 16 s (3 s CPU) |
| `sdec_slots writes` | posterior writes land in issue order, each of a column in flight (`grl_sdec_slots`) | FIFO of 2 words | unbounded | 237 s (53 s CPU) |
| cover tasks | the properties' antecedents are reached | as above | 16, 12, 24, 16 and 14 | 6, 7, 56, 2 and 356 s |

The times are those of one `make formal` run and one `make formal-seq` run on this machine while other jobs ran (a load of about 14 to 25 on 8 cores). The sequencer's proofs found that its job entry kept one buffer command, so a retry's check arriving before the command of its failed check was issued overwrote it and the buffer would never have been freed. A retry now senses only once that command is issued (`grl_seq`), and the timed task proves the one-buffer rule.

Each proof has a cover task that reaches its antecedent. The issue and slot proofs each assume what the others prove, and the issue proofs take edge lists of up to 4 edges in rows of up to 2 and iteration limits up to 2. The same properties run as bound assertions (`grl_sdec_banks_sva`, `grl_sdec_layers_sva`) in the soft decoder's unit and top-level tests.

Deliberate test bugs of the proofs are kept apart from `dv/mutants/mutants.tsv`, whose script runs a simulation test per row. `make formal-planted` applies each to a copy of `rtl` and `dv/formal` (`dv/formal/planted.tsv`) and expects its proof to fail with a counterexample:

| bug | change | task | fails |
|---|---|---|---|
| F01 | the completion path releases the tag of every written entry, a refusal's included | `hif_job prove` | `release_after_entry` |
| F02 | a flip records the submission head instead of the tail | `ct_flip prove` | `flip_at_point` |
| F03 | the hard decoder drains the wrong bank when only bank 1 waits | `hdec_own prove` | `drain_reads_draining_bank` |
| F04 | the output buffer's write command takes the tag of the previous buffer | `disp_obuf prove` | `command_names_owner` |
| F05 | the sequencer completes a draining job with a sense outstanding | `seq_job own` | `completing`, `no_picks`, `pick_phase` (invariants) |
| F06 | `grl_sdec_banks` queues a loading bank on the last column of any bank's load | `sdec_banks prove` | `load_into_loading` |
| F07 | `grl_sdec_issue` takes any write that lands in a read's cycle as forwarded, whatever its column | `sdec_issue hazard` | `read_waits_for_write` |
| F08 | `grl_sdec_issue` also issues a layer's first edge at the open-layer limit | `sdec_issue limits` | `issue_within_open_layers` |
| F09 | `grl_sdec_issue` does not advance an edge's place in its row | `sdec_issue rows` | `issued_row_in_order` |
| F10 | `grl_sdec_slots` pops one word more than a layer holds | `sdec_slots fifo` | `fifo_pops_landed_word` |
| F11 | `grl_sdec_slots` closes a layer with every edge that leaves B1 | `sdec_slots layers` | `close_of_open_layer` |
| F12 | `grl_sdec_slots` leaves the slots, the FIFO pointers and phase B as they are at a squash | `sdec_slots squash` | `write_of_live_edge` |
| F13 | `grl_sdec_slots` takes the B3 edge from B1 instead of B2 | `sdec_slots writes` | `write_in_issue_order` |
| F14 | `grl_sdec_slots` moves a finished layer only when both slots are free | `sdec_slots layers_deep` | `finished_layer_kept` |
| F15 | the sequencer starts a soft read with two senses of the budget left | `seq_job budget` | `group_within_budget` (invariant) |
| F16 | the sequencer's copy of the dispatcher's busy flags never falls once raised | `seq_job timed` | `busy_copy` (invariant) |

In one run of `make formal-planted` each failed with the assertion listed, F01 to F04 within 4 to 75 s, F05 at step 8 after 191 s, and F06 to F14 in the soft decoder's own run. In the sequencer's own run F05 failed after 13 s, F15 after 18 s and F16 after 10 s, each on an invariant, which fails earlier than the property it supports.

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
| top-level tests of mixed interactions: every tag in flight in both builds under a slow host, soft aborts beside bank flips and time-outs, statistics clears during traffic, rings at 4 KiB boundaries and at 2 and 4,096 entries, an abort storm, aborts behind a full completion ring, a time-out with 40 jobs queued, reset with the ring full | none stated | 16 targets, each on seeds 1 to 3, 48 of 48 runs pass; no RTL fault found | the `test-top-*` targets of `dv/tb/sc_mix.py` (`test-top-tags-full-client` and the others), `make regress SEEDS="1 2 3"` |
| top-level tests on other seeds | none stated | client 541 of 541 runs (every target on seeds 2 to 6, the soft, abort, flip, reset, NAND-error and fatal targets on 7 to 22, the others on 7 to 10), enterprise 390 of 390 runs (every target on 2 to 10, the soft, abort, flip, reset and NAND targets on up to 15), each pass after one generator fix; no RTL fault found | `make regress` |
| unit tests on other seeds | none stated | 424 runs, every unit test on 5 to 40 new seeds (20,000 more soft codewords); 12 failures, all in testbenches or model self-tests, fixed; no RTL fault found | `make test-<unit> UNIT_SEED=n SIM_SEED=n` |
| lint, tests, formal, elaboration | pass | one clean-clone CI run of this release: lint 0 findings in both builds with either RAM body and every RTL, testbench and formal harness file in Verible's format, 140 of 140 tests pass, 49 of 49 formal tasks pass, elaboration passes for the three cores alone and both builds around them; `make elab-plants` reports all three planted bugs (run once in an earlier release, outside CI) | `make ci` |
| RAM wrappers' macro bodies against the plain bodies, every shape of both builds and odd shapes | every read equal | 156,000 of 156,000 reads, held data and undefined reads checked | `make test-ram-macros test-ram-macros-reads` |
| line and branch coverage of the RTL | 90% | one clean-clone CI run of this release: 99.3% (2,375 of 2,391 points, 30 excluded), every unit 97.9% or more (chk 99.2, comb 100, common 99.4, ct 98.9, disp 100, enc 98.9, hdec 99.6, hif 99.8, sdec 97.9, seq 100, stats 100, top 100); bound checkers apart, 96.3% or more; 55 of 55 cover points hit | `make coverage` |
| deliberate test bugs killed | 30, at most two waived | one clean-clone CI run of this release, 60 rows: 52 killed, 6 proved equivalent (five loop bounds past an array, and M46, whose sequential proof shows that the reset value of the combiner's LLR table is never read), M07 and M27 waived; M12, M15 and M18, which had left the table when the soft read rewrote their lines, are back with their original faults and killed | `make mutants` |
| synthesis of the whole client build, ASAP7, before placement | 400 MHz, no negative slack | 1,648,128 cells, 464 platform macros, 356,597 square microns; setup +530.7 ps at the slow corner, hold +47.3 ps at the slow corner and -2.3 ps at the fast corner (no clock tree) | `make synth-client` |
| synthesis of the whole enterprise build, ASAP7, before placement | 400 MHz, no negative slack | 2,497,481 cells, 868 platform macros, 581,676 square microns; setup +499.7 ps at the slow corner, hold +47.3 ps at the slow corner and -2.3 ps at the fast corner (no clock tree) | `make synth-enterprise` |
| synthesis of one soft decoder core, ASAP7, slow corner, before placement | 400 MHz, no negative slack | 659,184 cells, 372 register-file macros, setup +1,051.9 ps (shortest period 1,448 ps), hold +47.3 ps; the first run gave -2,673.5 ps | `make synth-sdec` |
| synthesis of every other unit alone, same flow and constraints | 400 MHz, no negative slack | setup slack comb +601.9 ps (with the time-out; +587.0 ps before it), enc +268.7 ps, stats +686.8 ps, hif +176.6 ps (with the admission stage after the registered code table lookup, worst path from the input `ct_hif_active_bank` to the output `hif_ct_job_start_valid`; +216.6 ps before it), disp +29.1 ps, seq +218.0 ps (with the time-out, on its new path from `comb_seq_cutting` to `seq_hif_caught` through the unit, whose register-to-register paths keep +1,202.2 ps; +388.5 ps before it), code table +200.2 ps (with the load grant free of the write refusal and the register accesses registered before the RAMs, worst path from the input `hif_ct_sq_head` to the output `ct_hif_active_bank`; +90.8 ps before, +40.6 ps before the registered record lookup), chk +935.9 ps, hdec +687.0 ps (229,850 cells) | `make synth-unit-grl_comb` and so on |

The worst setup paths of both builds are inside the combiner, from its beat counter into the sense queue and error flags. Every register-to-register path outside the combiner has at least +1,151.7 ps in the client build and +1,062.2 ps in the enterprise build, the paths between units included.

### Unit layout

Layout runs one unit at a time through the stock OpenROAD flow, from synthesis to the finished design, with the configuration and constraints of synthesis (`syn/config.mk`, `syn/constraints.sdc`): a 2,500 ps clock, separate minimum and maximum delays on every port, and the slow (WC) and fast (BC) corners. The figures are read from the routed design with extracted parasitics and propagated clocks, and the slacks include the recovery and removal checks of the reset. Only the top's `rst_n` is a false path, because its release reaches the flops through the reset synchronizer. A unit laid out alone takes `rst_n` from that synchronizer, so its reset is timed like any other input. Every flop that a port feeds directly needs a hold buffer once the clock tree delays its clock (about 200 ps against the minimum input delay of 125 ps), and the dispatcher has more such flops than the resizer's default limit of buffers (a fifth of the instances), so the repair after clock tree synthesis and after global routing may insert up to half the instance count (`syn/hold_repair.tcl`). The dispatcher's first run stopped at that limit during clock tree synthesis with 4,808 hold buffers inserted and -93.1 ps left.

Each unit is built at one setting, given in `syn/config.mk`. A unit whose enterprise parameters change its logic is built at the enterprise setting. A unit past about 40,000 cells is built at a reduced size where its test passes at one, set by its parameters (`GRL_LAYOUT_<module>`) or by package size constants that the flow writes into a copy of `grl_pkg`, or of a unit's own package (`DESC_DEPTH` of `grl_hif_pkg`), in the run's folder (`GRL_LAYOUT_PKG_<module>`). The RTL is not changed. `make pnr-test PNR_UNIT=<module>` runs the unit's own test on a copy of the repository at those sizes, and a size the test does not pass is not used.

The settings and the sizes after synthesis are:

| unit | layout setting | cells after synthesis |
|---|---|---:|
| `grl_stats` | one stream, the client setting | 32,044 (41,162 at two streams) |
| `grl_seq` | two streams, 16 tags | 29,173 (108,927 at 64 tags) |
| `grl_code_table` | whole | 34,679, 4 of them RAM macros |
| `grl_chk` | 64 lanes (`Z_MAX=64 Z_HALF=32 SHIFT_W=6`) | 15,444 (116,833 at 512 lanes) |
| `grl_hdec` | 64 lanes | 32,726 (229,850 at 512 lanes, `make synth-unit-grl_hdec`) |
| `grl_sdec` | 64 lanes, one core | 104,613 (659,184 at 512 lanes, `make synth-sdec`; 109,044 at 32 lanes with 32 columns and one bank slice) |
| `grl_enc` | 64 lanes | 28,186 (236,317 at 512 lanes) |
| `grl_comb` | 64 lanes, 32-bit NAND beat (`NAND_BEAT_W=32`) | 20,968 (102,922 at 512 lanes) |
| `grl_disp` | two streams, two soft cores, 64 lanes, 32-bit bus (`AXI_DATA_W=32`) | 20,492 (127,884 at 512 lanes) |
| `grl_hif` | the enterprise build, 8 tags, 3-bit tag, 4-entry descriptor FIFO (`DESC_DEPTH=4`), 4 AXI bursts in flight, 2-entry encode queue | 39,585 (98,421 at 64 tags) |

The sizes after synthesis are those of the flow's synthesis alone (`make pnr-synth`), except where a make target is named. Each unit's own test passes at its setting (`make pnr-test PNR_UNIT=<module>`), the sequencer's at 16 tags for both stream counts. The unit tests build their codes at the package's lane count: the model keeps each test code's base matrix and takes its shifts modulo the smaller circulant size.

The table is written by `make pnr-report` from the finished runs; the two rows come from runs in two checkouts, each read by `scripts/pnr_report.py`. `make gl-reset` passes on the routed sequencer, whose 5 control outputs are known in every one of the 32 cycles after reset, and on the routed checker of both runs, whose 3 control outputs are. `make gl-test` passes on the routed checker of both runs (35,354 and 35,412 cycles), and on the flow's synthesized netlists of the sequencer (the two-stream half of its test, 8,000 jobs in 79,364 cycles), the combiner (43,050 cycles) and the hard decoder (2,000 codewords in 741,199 cycles). On a copy of each netlist with one XNOR gate swapped for an XOR gate (`make gl-test-planted`) the unit test fails.

| unit | size | cells | macros | area (square microns) | setup WC | hold WC | setup BC | hold BC | unrouted nets | router violations |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| `grl_chk` | Z_MAX=64 Z_HALF=32 SHIFT_W=6 | 16,167 | 2 | 2,724 | +1,033.7 ps | +42.5 ps | +1,266.7 ps | -7.2 ps | 0 | 0 |
| `grl_seq` | STREAMS=2 TAGS=16 TAG_W=4 | 32,190 | 0 | 3,946 | +297.6 ps | +41.7 ps | +969.4 ps | +36.7 ps | 0 | 0 |

Every layout run so far is listed below, each at the unit's setting above. A run stopped before detailed routing finished gives its figures after global routing, which come from the routing estimate and the flow's last hold repair.

| unit | run | RTL and flow | furthest stage | figures | end |
|---|---|---|---|---|---|
| `grl_seq` | 1 | | finished | in the table above | clean |
| `grl_chk` | 1 | | finished | setup +1,040.1 ps WC, hold -2.2 ps WC (input `ct_chk_beat` to the edge-list RAM's write data), +24.2 ps BC | hold missed |
| `grl_chk` | 2 | each code-table beat registered before the RAM | finished (the router, killed once when the machine ran out of memory, was resumed from global routing) | in the table above; hold -7.2 ps BC from the beat register `beat_index_s1` to the RAM's write address | hold missed |
| `grl_code_table` | 1 | | global routing | setup -86.8 ps on the record lookup | setup missed, lookup registered since |
| `grl_code_table` | 2 | registered record lookup | global routing, stopped when its session ended | after clock tree synthesis setup +8.65 ps WC through the write refusal, hold -103.1 ps before repair | stopped |
| `grl_code_table` | 3 | load grant free of the write refusal, register accesses registered before the RAMs | detailed routing, first pass, stopped to free memory for a CI run | setup +8.7 ps WC (input `client_ct_load_valid` to output `ct_client_load_ready`, through the unit), hold +8.3 ps BC | stopped |
| `grl_stats` | 1 | | detailed routing, second pass, killed when the machine ran out of memory | setup +368.1 ps, hold +28.9 ps | stopped |
| `grl_comb` | 1 | | detailed routing, second pass, stopped to free memory for a CI run | setup +497.5 ps WC, hold +1.2 ps BC; 5,382 violations after the router's first pass | stopped |
| `grl_disp` | 1 | | clock tree synthesis | the hold repair stopped at the resizer's buffer limit with 4,808 buffers and -93.1 ps left | hold missed |
| `grl_disp` | 2 | hold repair up to half the instance count | detailed routing, first pass, stopped to free memory for a CI run | setup +6.2 ps WC (input `hdec_disp_done` to output `disp_sdec_done_ready`, through the unit), hold -0.9 ps BC (output buffer write address register to its RAM) | stopped |

The hard decoder, the encoder and the host interface have not been laid out, and the soft decoder core has no size under 40,000 cells. The router leaves a few picoseconds of hold slack on register-to-RAM paths that the repair before it had met, so the repair now leaves a margin of 20 ps (`HOLD_SLACK_MARGIN` in `syn/config.mk`), which no run has used yet. Runs of about 20,000 to 35,000 cells peak at 5 to 11 GB in detailed routing, so at most two run beside a CI run on this machine.

## Known issues

Targets missed or not yet measured:

- Both builds have -2.3 ps of hold slack at the fast corner before placement, as the soft core has alone (`make synth-sdec`). The clocks are ideal and no hold repair has run. The flow repairs hold after clock tree synthesis, which has been run on three units alone (see the layout items below) but not on a whole build.
- A whole build is synthesized in parts (`make synth-client`, `make synth-enterprise`), because one soft core flattened peaks at 12.7 GB and the flattened enterprise build would not fit this machine's 23 GB. Each part is optimized alone, so no logic moves across the boundaries of the two decoders. The enterprise build's second soft core is timed with the first core's netlist: the two differ only in the constant that picks their code-table beats.
- CI takes 32.4 minutes on a clean clone (CI time above), against an aim of 30 minutes, within the limit of 120 minutes. The coverage lane (32.2 minutes) was the longest, with the mutants (24.5) and the elaboration (21.7) behind it, and the longest tests of the coverage run are the recovery slices, which are the next to shorten.
- M46's equivalence proof takes the sequencer's sense order as given and also the time-out registers' write rules. In that order, a group's senses come back to back in position order from its center, and none comes after a fault ends the group. The register rules are a non-zero limit and a clear refused while a caught job remains. The sequencer's bound checker asserts the order in every simulation (`group_contiguous`), and the register rules are tested at the top level, but no proof covers them. The proof's checker repeats the combiner's table load condition, so the two must be changed together.
- M13 (a loop over the job table's tags run one past the end) is proved equivalent in the mutant run, because the extra pass writes nothing. Earlier releases killed it only because the simulator wrapped a write past the end of an array.
- Only the sequencer (at 16 tags) has finished layout with no negative slack (`make pnr`), so the release's layout rule (every unit routed with no router violation and no negative slack at either corner) is not met. A build must not be taped out before every unit meets it, because a hold violation left on a RAM's write data or address corrupts the stored word. The checker has had two runs and misses the rule with its best figure from the second, which is routed with no router violation and no unrouted net and meets setup at both corners and hold at the slow corner (+42.5 ps), but fails hold at the fast corner by 7.2 ps on the path from its beat register to the write address of its edge-list RAM, which the router changed after the last hold repair. The code table has had three runs and the dispatcher two, none of them finished, and the statistics unit and the combiner one each (the layout runs table above). The hard decoder, the encoder and the host interface have not been laid out, and the soft decoder core has no size under 40,000 cells. Runs were stopped by the machine's memory, by the end of a session or to make room for a CI run more often than by a failure of the flow.
- The code table's record lookup is registered (`ct_hif_rec` answers the `hif_ct_rec_ref` of the cycle before) and admission has a check stage after the descriptor register, so the lookup path that failed the code table's first layout by -86.8 ps after global routing is gone. The load grant no longer waits for the write refusal: every access to the edge window holds the loads for its cycle, a refused write among them, so the path from `hif_ct_job_start_bank` through the refusal to `ct_client_load_ready` (+8.65 ps after clock tree synthesis in the second layout) is gone. Register accesses reach the edge-list RAMs one cycle after they are accepted, so no input port drives a RAM macro, and an edge-window read is answered one cycle later than before. Synthesis of the code table alone gives setup +200.2 ps at the slow corner (`make synth-unit-grl_code_table`, was +90.8 ps), its worst path from the input `hif_ct_sq_head` to the output `ct_hif_active_bank`, both ends ports with 500 ps left between them by the port budgets. The hold slack of -103.1 ps from the input `client_ct_load_req` to the load address register seen before repair is left to the flow's hold repair, because that register is already the first behind the port.
- Admission keeps one descriptor per cycle. A descriptor whose record was read in the bank that a flip has just left sends its code again and waits two cycles. The host interface's worst setup path at synthesis is now from the input `ct_hif_active_bank` through the admission decision to the output `hif_ct_job_start_valid`, +176.6 ps (`make synth-unit-grl_hif`, +216.6 ps before).
- The checker and the hard decoder are built for layout at 64 lanes (`Z_MAX=64 Z_HALF=32 SHIFT_W=6` in a copy of `grl_pkg`), where the flow's synthesis gives 15,444 and 32,726 cells, and their unit tests pass at that size (`make pnr-test PNR_UNIT=grl_chk`, `grl_hdec`). The unit tests build their codes at the package's lane count: the model keeps each test code's base matrix and takes the shifts modulo the smaller circulant size. Making them run found five widths derived by hand that were wrong below 512 lanes (a syndrome weight of 0 below 1,024 bits, because the shared popcount counted whole 1,024-bit blocks only, counts over groups of 128 lanes that had no group, a sign RAM with no read copy, unused lanes masked per 64-lane slice); each is fixed with the package's constants and leaves the logic at 512 lanes unchanged. `grl_popcount` now pads its own input to whole 1,024-bit blocks, so its users pass their own width.
- The soft decoder core has no package size under 40,000 cells at which its test passes. Its lane logic (kernel, row-state units, shifter) is 57,668 cells at 64 lanes and 28,454 at 32, and the rest of the core is about 23,000 cells at 32 lanes before any array built as flops (the flow's synthesis with the hierarchy kept, run by hand). At 32 lanes with 32 columns and one bank slice (`NB_MAX=32 POST_READ_COPIES=1`) its test, the hard decoder's and the checker's pass, but the edge lists of its code copies (256 x 15 bits) and its column sign arrays fall under the 4,096-bit macro limit, and the flow's synthesis gives 109,044 cells. It stays at 64 lanes (104,613 cells) and has not been laid out. The model fits each test code to smaller base-matrix limits by folding rows and removing information columns from the end (`dv/model/grl_model/sizes.py`). Trying those sizes found that the soft decoder's rotation files covered only whole groups of 16 columns, so an `NB_MAX` that is not a multiple of 16 left the last columns without a rotation. The last group now takes the columns left over, and the logic at 80 columns is unchanged.
- The statistics unit is built for layout at the client setting (one stream, 32,044 cells). At the enterprise setting it has 41,162 cells, past the 40,000-cell limit, and its 63 counters of 32 bits, live and snapshot, are fixed in the unit, so it has no other reduced size.
- The encoder, the combiner and the dispatcher (236,317, 102,922 and 127,884 cells at full size, `make pnr-synth`) are built for layout at 64 lanes, where the flow's synthesis gives 28,186, 20,968 and 20,492 cells, and their unit tests pass there (`make pnr-test`). The combiner's NAND beat (`NAND_BEAT_W=32`) and the dispatcher's bus (`AXI_DATA_W=32`) are reduced with the lanes, because each beat and each bus word holds half a column. `grl_top` refuses at elaboration a build whose beat or bus word is not half a column. Two widths derived by hand were fixed on the way (the combiner's ones count over a fixed 16 groups, and the encoder's CRC tail slice, which is empty at 64 lanes), and neither fix changes the logic at 512 lanes. The encoder has not been laid out, and the runs of the combiner and the dispatcher are described in the layout item above.
- The host interface is built for layout at 8 tags with a 3-bit tag, a descriptor FIFO of 4 entries, 4 AXI bursts in flight and an encode queue of 2 (39,585 cells after the flow's synthesis of the enterprise build, `make pnr-synth`). The fetch never requests more descriptors than there are free tags, so a FIFO deeper than the tag count is never filled. At a 3-bit tag every descriptor and completion field above the tag sits 3 bits lower than the interface specification gives, so the layout does not have the specified formats. Its unit test passes at this size (`make pnr-test PNR_UNIT=grl_hif`) but runs the client build only. It has not been laid out.
- The full client netlist has not been simulated at gate level, because `make synth-client` takes about five hours from nothing and was not made. The largest parts run are units: `make gl-test` runs a unit's own test on its netlist and has passed on the routed checker and on the synthesized netlists of the sequencer, the combiner and the hard decoder (32,278 cells, the largest), and `make gl-reset` has run on the routed sequencer and checker. No top-level test has run on a netlist. The gate-level tests run without delays, so they check function and not timing, and `gl-test` runs in Verilator, which is two-state, so its flops start from random values rather than unknown ones (only `gl-reset` starts from X). The sequencer's netlist is built at two streams, so the one-stream half of its test is not run at gate level.

Not built:

- Synthesis builds arrays below the macro threshold as flops (`--no-implicit-memories`), so a plain array over 4,096 bits in unit RTL would become flops instead of being refused.
- The read-hold select of the RAM wrappers (`HOLD_READ`) is a flop without reset, because the wrappers have no reset port. It takes the read enable of the cycle before, so it is defined from the first cycle in reset in which the user holds its read enable low, and the held word is undefined only until the first read. Every user of `HOLD_READ` reads a bank or row only after writing it.

Weaknesses found:

- The first recovery set does not separate the options (the model recovers it whole with 3 senses and without retries). The second set (`uc3-stress`) does. Its miscorrections come from pages that hold another codeword of the code, because the plant's noise at these rates never brings a decode to a wrong codeword. Its LLR tables follow the plant's symmetric Gaussian model, so no table has sides of different strength.
- The records and edge lists held in the decoders' local code copies are not compared with the code table by an assertion. The checkers compare only the copies' tags, the copy each bank and decode uses, and the setup taken from a record. A wrong word in a copy therefore shows only as a decode that differs from the model. In the product it cannot produce wrong data reported as OK, because the checker tests every result against its own edge lists and the CRC before completion.
- The RAM tests' check that an undefined read is undefined is statistical. Verilator has no X, so an X read gives a random value, and a case fails when more than a quarter of its undefined reads equal the old word.
- The proofs run at small sizes: the tag pool's count at 8 and 16 tags, the arbiter at up to 8 requesters, the host interface's completion path with two tags in use and queues of two, the sequencer at 2 tags and one stream, the soft core's issue and layer control at 2 columns and a message FIFO of 2 words. Two soft core properties are bounded checks, not proofs, because `abc pdr` did not finish them in 5 minutes: the row order of the issued edges (20 cycles) and the layer properties at a FIFO of 6 words, the smallest size at which a finished layer waits for a slot (20 cycles).
- The untimed sequencer proofs (`own`, `budget`, `total`) assume that a tag's next check comes only after the buffer command of its previous check is taken, because their harness records one buffer per tag. A dispatcher that held a buffer command for as long as a whole read would let a retry's check arrive while the previous command is still offered, which the sequencer keeps but the harness cannot record. The timed proof shows the rule under the harness's waits, and a bounded run without the assumption found no check landing on a pending command in 23 steps (the sequencer before the fix fails at step 21). The product's dispatcher takes every buffer command in the cycle it is offered, and the sequencer's checker asserts the rule in every simulation (`check_of_free_buffer`).
- A retry waits for the buffer command of its failed check before its first sense, so that sense can come up to (TAGS - 1) x (buffer-command wait + 1) cycles later than before, up to 63 cycles at 64 tags with the product's dispatcher when every other tag has a command pending.
- The host interface proof models the sequencer and the encode path at their ports, so the encode path's own completion and abort rules are not part of it. An abort for a job that is still offered is held and sent two cycles after the job is accepted, and the proof assumes that the sequencer offers no completion within two cycles of acceptance. With completions allowed one cycle after acceptance, the proof found such an abort reaching the sequencer after the job's completion had been taken, without being counted as ignored. This cannot happen in the product. The sequencer's input register, table and two completion stages take at least four cycles, and its checker asserts in every simulation that no completion is offered within three cycles of acceptance (`no_completion_after_accept`) and that an abort reaches the sequencer only for a job in flight (`abort_before_completion`).
- The hard decoder proof cuts the bank arrays, the edge lists and the syndrome weight to free values, so it covers the bank table and the core's and drain's control, not the decisions.
- The sequencer proofs see the decoder bank and the output buffer only through the dispatcher's busy flag. They assume the flag is raised from the done of a group's last sense to its decode report, from a converged or soft report to its check, and while the buffer or payload write is held. A read cut short by the time-out or with a failed sense may end without a decode report, and the time bound then takes the flag to fall when the last of these ends. A completion while the flag is raised is asserted against in every simulation (`complete_when_idle`).
- A soft group whose first sense has been issued runs to its end after an abort or a NAND error, because the combiner merges whole groups; the specification says so.
- The sequencer unit test accepts, for a job that was in flight while its stream was in fault and had no sense cut, either its normal completion or the NAND_ERROR completion of a job stopped before its next sense, because the test does not follow the sequencer's picks. Jobs with a cut sense are checked exactly, and the top-level time-out tests check every job against the time-out rules of the reference model.
- The time-out tests see a stream enter fault at the ports only through a withdrawn request, the data channel held ready from the fifth cycle after the limit, `NAND_FAULT` reads and the interrupt. When the stall is an outstanding request with data ready already high, the bound of four cycles after the limit is checked through the interrupt, which the testbench allows eight cycles because the specification does not fix its path.
- A bank or output buffer of the dispatcher is always owned by a tag (`tag_busy_covers_bank`, `tag_busy_covers_buffer`), and the sequencer holds that tag's completion until the dispatcher holds nothing for it. Losing one would leave its job without a completion, which every top-level test reports. Each decoder also keeps its own bank table, and a bank is granted only when both tables show it free. The dispatcher's checker asserts in every simulation that a decoder shows a bank busy for at most 4 cycles after the dispatcher has freed it (`decoder_free_bounded`). The decoders take at most one cycle, and the bound is looser because the dispatcher unit test's decoder models free a bank a few cycles late.
- The clear test keeps a caught job from completing by a full completion ring. A clear is refused while a caught job still holds a decoder bank, because the caught bit stays set until the job's completion is offered and a completion waits until the dispatcher holds nothing for the job. The tests reach that case only when the firmware model's first clear happens to come early enough, and no test requires it.
- The statistics unit's snapshot taken while jobs complete is checked at the top level only in the bits that cannot change during the snapshot; counter saturation is checked only in the unit test.
- Each test runs on one fixed seed in CI. Other seeds run outside CI: the top-level tests with `make regress`, a unit test with `UNIT_SEED` and `SIM_SEED`.
- Verilator 5.052 does not ignore a write to a part-select that starts past the end of a packed value, as the language requires. It wraps the start index and can write into the next element of an unpacked array, so the testbenches fill a multi-dimensional packed value through a flat vector.
- The top-level abort tests reach the stages after the last sense (decoding, draining, checked) by timing, and cannot observe the stage inside the block.
- The dispatcher drains an information column at Z = 512 in two cycles, so the default code drains in about 136 cycles; this is hidden behind the other bank's decode.
- The host interface unit test runs the client build only and has no encode cases. The encode path is tested at the top level.
- Erased bits, saturated channel values, shortened columns and columns shared by consecutive layers cannot be seen at the block's ports. Their cover points sit in the soft core's layer checker (`cover_sdec_erasure`, `cover_sdec_saturated_llr`, `cover_sdec_shortened_column`, `cover_sdec_shared_column`), and their top-level tests (`test-top-soft-erasure-*`, `test-top-soft-saturated-*`, `test-top-soft-conflict-*`, and the shortened code in the soft tests) stop with an error when their case is not built. The saturated-value point cannot tell whether the value's sign is wrong.
- Outside the time-out tests no top-level test checks a job's completion against a bound from its budget, and the others check only the limit of each wait. The sequencer's checker asserts a completion bound from the budget in every simulation (`completion_in_time`), but it is taken with the longest waits of the neighbours seen so far, so a neighbour that stops answering shows only as a job that never completes. The 99% recovery rate is checked only outside CI (`make uc3-enterprise`), and the CI slices check that every page equals the model.
- Testbench statements of the form `if (...) statement;` stay on one line, because Verible joins them again unless they get `begin` and `end`. Some testbench names keep their abbreviations (`cyc`, `rnd`, `wr`, `rd`). Testbench modules are named `grl_<unit>_tb`, and a testbench's other modules and included parts `grl_<unit>_tb_<part>`. The six unit testbenches that were past 900 lines and the top-level firmware model keep their tasks in included parts by job, so each is still one module when elaborated.
