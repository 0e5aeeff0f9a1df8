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
- Bound checker modules on every handshake, FIFO and AXI and APB port.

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

The test command is `make lint test elab mutants`, which `.ci/run` calls after installing what it needs. It needs Verilator 5, slang, Yosys with `read_slang`, Verible and Python 3 with NumPy, galois and crc32c.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | every unit and top-level test, with a closing count |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make rank-check` | full rank of every code's parity part with galois, H c = 0 in NumPy (also in `make test`) |
| `make hdec-sweep` | frame error rate of the hard decoder model against raw bit error rate (outside CI) |
| `make sdec-sweep` | fixed-point and floating-point soft decoder models on binary-input AWGN, Eb/N0 at frame error rate 1e-2 (outside CI, about 30 minutes) |
| `make uc3-model`, `make uc3-client`, `make uc3-enterprise` | the recovery set of 1,000 aged plant pages through the model and through the RTL (outside CI; the RTL runs take hours) |
| `make synth-sdec` | stock OpenROAD flow synthesis of one soft decoder core (outside CI, about two hours) |

`dv/model/compile_codes.py` turns code files into the bank image that firmware writes through `CT_ADDR` and `CT_DATA`. The register header is `include/grl_regs.h`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| soft decode matches the fixed-point model (decisions, iterations, final weight, every iteration's check weight and sign changes, corrected count) | 2,000 codewords, model-exact | 2,041 of 2,041 codewords, 12,215 iterations | `make test-sdec test-sdec-b` |
| soft decode, default code, five iterations, back to back, at the core's ports | 1,700 cycles | 1,147 cycles | `make sdec-cycles` |
| soft decode, start-at-soft default-code jobs, five iterations, at the top level | 1,700 cycles per core | 1,147 cycles (client), 1,110 cycles per core with both cores busy (enterprise) | `make sdec-top-cycles sdec-top-cycles-enterprise` |
| fixed-point against floating-point layered sum-product, Eb/N0 at frame error rate 1e-2, binary-input AWGN, default code, 20 iterations, 5,000 codewords a point | within 0.3 dB | 3.710 dB against 3.643 dB, gap 0.067 dB; the 7-sense (3-bit) path 3.822 dB | `make sdec-sweep` |
| recovery of retention-aged plant pages, default read at a raw bit error rate of 1.0% | 99% (enterprise) | enterprise 1,000 of 1,000 (100%), client 1,000 of 1,000 (100%), the RTL equal to the model on every page; 100 of 100 in CI | `make uc3-enterprise uc3-client`, `make test-top-uc3-enterprise test-top-uc3-client` |
| hard decode, default code, three iterations, back to back, at the decoder's ports | 600 cycles | 504 cycles | `make hdec-cycles` |
| hard decode, default code, three iterations, back to back, at the top level | 600 cycles | 504 cycles | `make hdec-top-cycles` |
| hard decoder matches the model (decisions, every pass's weight, iterations) | model-exact | 2,000 of 2,000 codewords | `make test-hdec` |
| hard decoder frame error rate, default code, raw bit error rate 1e-3 (300 codewords) | none stated | 3.0%, was 16.7% with one threshold per band | `make hdec-sweep` |
| encoder, default code, back to back, at the encoder's ports | one column per cycle (64) | 64 cycles per codeword | `make enc-cycles` |
| encode jobs, default code, back to back, no backpressure | the AXI read rate, 128 beats | 128.0 cycles per codeword | `make enc-top-cycles` |
| encoded codewords, H c = 0 in NumPy, parity equal to the model's | every codeword | every codeword of the unit and top-level tests | `make test-enc`, `make test-top-enc-*` |
| checker, default code, back to back | about 110 cycles | 111 cycles | `make test-chk` |
| parity part rank of every table code | full rank | full rank, 5 codes | `make rank-check` |
| lint, test, elaboration | pass | lint 0 findings in both builds, 94 tests pass, elaboration passes in both builds | `make lint test elab` |
| deliberate test bugs killed | 30, at most two waived | 39 rows: 34 killed, 3 proved equivalent (loop bounds past an array), 2 waived (their faults reach no port) | `make mutants` |
| synthesis of one soft decoder core, ASAP7, slow corner, before placement | 400 MHz, no negative slack | 579,608 cells, 372 register-file macros, setup -2,673.5 ps (period 5,174 ps), hold +47.9 ps | `make synth-sdec` |

Synthesis of the whole design (`make synth`) was last run before the soft cores, the encoder and the statistics unit were added, and its figures no longer apply; it has not been run on this release. Layout (`make pnr`), gate-level simulation, coverage and formal proofs have not been run either.

## Known issues

Targets missed or not yet measured:

- The soft decoder core misses 400 MHz: one synthesis run (`make synth-sdec`) shows -2,673.5 ps of setup slack at the slow corner. The failing paths end on nets of very large fanout (the row-state write address into 136 register-file macros, the message FIFO and posterior bank macros, the FIFO pointers) rather than on deep logic. Reshaping the row-state RAM and registering or replicating those nets per macro group is the planned fix, followed by a second run.
- `make synth` of both builds has not been run since the soft cores were added, so the block's timing is unknown.
- The soft read's outcome is model-exact, but the recovery set does not separate the options: the model recovers the whole set with 3 senses and without retries, so it shows neither the value of 7 senses nor of retries.

- CI (`bash .ci/run`) takes well over the aim of ten minutes: on this machine about 8 minutes to install, lint and build the testbenches, about 10 for the 94 tests, about 27 for the elaboration (the flattened check of the enterprise build alone runs for about 16 minutes in about 12 GB) and, from the runs of each unit's rows, about 25 for the mutants.

Not built:

- The RAM wrappers map arrays over 4,096 bits to the platform's register files and one-port RAMs only when `GRL_RAM_MACROS` is defined (synthesis). The macro tiling is not simulated, because the platform's Verilog models of these macros don't match their libraries, and it is not linted, because the macros exist only as libraries.
- Synthesis builds arrays below the macro threshold as flops (`--no-implicit-memories`), so a plain array over 4,096 bits in unit RTL would become flops instead of being refused.

Weaknesses found:

- A soft core's sign-change count D_i saturates at 65,535, which the specification does not mention.
- A soft group whose first sense has been issued runs to its end after an abort or a NAND error, because the combiner merges whole groups; the specification says so.
- A NAND die that stops sending after an early last flag stalls its stream, because the block counts beats and has no time-out.
- The statistics unit's snapshot taken while jobs complete is checked at the top level only in the bits that cannot change during the snapshot; counter saturation is checked only in the unit test.
- Each top-level scenario runs on one fixed seed in CI; other seeds are explored by hand.
- The top-level abort tests reach the stages after the last sense (decoding, draining, checked) by timing, and cannot observe the stage inside the block.
- The dispatcher drains an information column at Z = 512 in two cycles, so the default code drains in about 136 cycles; this is hidden behind the other bank's decode.
- The host interface unit test runs the client build only and has no encode cases; the encode path is tested at the top level.
