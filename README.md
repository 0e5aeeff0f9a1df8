# grums-ldpc

grums-ldpc is a QC-LDPC codec and read-recovery subsystem for SSD controllers, written in SystemVerilog. It decodes rate-8/9 4 KiB codewords of run-time loadable codes with 512-bit circulants, and walks a failing page from the default read through read-retry without firmware in the loop. Firmware submits jobs through rings in host memory and configures the block over APB4.

```
          APB4               AXI4 256-bit
           |                     |
      +----v---------------------v----+      +----------------+
      |            grl_hif            |<---->| grl_code_table |
      | registers, rings, 64 tags,    |      | 2 banks, flip, |
      | abort, AXI master             |      | code loads     |
      +---+-----------^-------^-------+      +-------+--------+
     jobs |       cpl |       | payload              | edge lists
      +---v-----------+-+  +--+--------------+        |
      |     grl_seq     |<>|    grl_disp     |<-------+--+
      | job table, steps|  | banks, buffers  |           |
      +---+-------------+  +--^---+-----^----+           |
          | senses            |   |load |drain           |
      +---v-----------+ cols  |   |     |     +----------v-+
NAND<-| grl_comb (xS) |-------+   |     |     |  grl_chk   |
NAND->| columns       |        +--v-----+--+  | syndrome,  |
      +---------------+        | grl_hdec  |->| CRC-32C    |
                               | 1,024 lane|  +------------+
                               +-----------+
```

## Features

- Client build (one NAND channel stream) and enterprise build (two streams) from one top parameter, `ENTERPRISE`.
- APB4 register file with the code-table window, retry tables and interrupts; submission and completion rings in host memory with a phase bit; 64 jobs in flight named by tag, completing out of order; tag-in-use, invalid-descriptor and bad-code completions; abort by tag.
- AXI4 master with 64-bit addresses and 256-bit data, INCR bursts of at most 16 beats that never cross 4 KiB, up to 8 reads and 8 writes outstanding, a fixed ID per client; fatal status on a descriptor-fetch or completion-write error, host-write-error completions on payload errors.
- Code table of two banks with 8 codes each, bank flips that take effect at the submission-ring tail recorded at the request, per-bank job counts, refusal of writes into a bank in use, code loads into the decoders' local copies and invalidation of stale copies.
- Read-recovery sequencer: default read, up to 8 read-retries from per-page-type tables, the sense-budget rule that keeps room for the soft read, miscorrections caught by the CRC moving the job on, completion only once a job holds no resource.
- Combiner per stream: sense requests and page data, column assembly with shortening, ones counts.
- Dispatcher: grants of the hard decoder's two banks to streams, drain through the checker into two output buffers, payload writes, ended-job rules for aborts and NAND errors.
- Hard decoder: weighted bit flipping over two circulants per cycle (1,024 lanes) with syndrome-weight bands, double-buffered banks, early stop at a zero syndrome, stop on request.
- Checker: syndrome recomputed from the decisions with its own shifters and edge copies, CRC-32C over the payload.
- Bound checker modules on every handshake, FIFO and AXI and APB port.

The soft decoder cores, the soft read and LLR mapping, the encoder and the statistics unit are not built yet. The known-issues list below says what follows from that.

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
| `make mutants` | runs the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy (outside CI) |
| `make rank-check` | full rank of every code's parity part with galois, H c = 0 in NumPy (also in `make test`) |
| `make hdec-sweep` | frame error rate of the hard decoder model against raw bit error rate (outside CI) |

`dv/model/compile_codes.py` turns code files into the bank image that firmware writes through `CT_ADDR` and `CT_DATA`. The register header is `include/grl_regs.h`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hard decode, default code, three iterations, back to back, at the decoder's ports | 600 cycles | 504 cycles | `make hdec-cycles` |
| hard decode, default code, three iterations, back to back, at the top level | 600 cycles | 504 cycles | `make hdec-top-cycles` |
| hard decoder matches the model (decisions, every pass's weight, iterations) | model-exact | 2,000 of 2,000 codewords | `make test-hdec` |
| checker, default code, back to back | about 110 cycles | 111 cycles | `make test-chk` |
| parity part rank of every table code | full rank | full rank, 4 codes | `make rank-check` |
| hard decoder frame error rate, default code, raw bit error rate 1e-3 | none stated | 16.7% (300 codewords) | `make hdec-sweep` |
| lint, test, elaboration | pass | pass, 37 tests | `make lint test elab` |
| synthesis, client build, ASAP7, slow corner, before placement | 400 MHz, no negative slack | 547,260 cells, setup +613.8 ps, hold +67.2 ps | `make synth` |
| synthesis, enterprise build, ASAP7, slow corner, before placement | 400 MHz, no negative slack | 578,293 cells, setup +564.2 ps, hold +67.2 ps | `make synth` |
| deliberate test bugs killed | 30, at most two waived | 28 killed, 2 waived (their faults reach no port) | `make mutants` |

The synthesis figures come from the stock OpenROAD flow's synthesis step with no wire parasitics. Reset recovery and removal are not timed there, because the reset net is buffered only at placement. Layout (`make pnr`), gate-level simulation, coverage and formal proofs have not been run for this release.

## Known issues

Features not built yet:

- Soft decoder cores, the soft read, the combiner's soft merging and LLR mapping, and per-wordline LLR tables. A job whose hard steps fail completes as UNCORRECTABLE or CHECK_MISMATCH without a soft read, and its payload buffer is not written. A start-at-soft job completes as UNCORRECTABLE without a sense. The soft-decode use case (model-exact soft decoding, 1,700 cycles per codeword) and the recovery use case (99% of a retention-aged set at 1.0% raw bit error rate) are therefore not met.
- Encoder. An encode descriptor completes as INVALID_DESC, and the HOST_READ_ERROR status is never given. The encode use case is not met.
- Statistics unit: histograms, counters and reference-voltage suggestions. The completion entry's per-job figures are given.
- Floating-point layered sum-product model.
- The RAM wrappers map arrays over 4,096 bits to the platform's register files and one-port RAMs only when `GRL_RAM_MACROS` is defined (synthesis). The macro tiling is not simulated, because the platform's Verilog models of these macros don't match their libraries, and it is not linted, because the macros exist only as libraries.
- Synthesis builds arrays below the macro threshold as flops (`--no-implicit-memories`), so a plain array over 4,096 bits in unit RTL would become flops instead of being refused.

Weaknesses found:

- The default code's hard decoding is weak: a frame error rate of 3% at a raw bit error rate of 5e-4, 17% at 1e-3 and 75% at 2e-3 (`make hdec-sweep`, 300 codewords a point). With at most 220 circulants the information columns average weight 3.2, and one flip threshold serves columns of weight 2 to 4. A threshold per column weight would need a change of the architecture.
- Each top-level scenario runs on one fixed seed in CI; other seeds are explored by hand.
- The top-level abort test reaches the "waiting to sense" stage by holding the NAND request channel not ready, so the request may already be on the port.
- The dispatcher drains an information column at Z = 512 in two cycles, so the default code drains in about 136 cycles; this is hidden behind the other bank's decode.
- The host interface unit test runs the client build only; the enterprise build of the host interface runs in the top-level tests.
