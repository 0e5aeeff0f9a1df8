Verification
============

The block is verified against one transaction-level reference model, the Python package ``grl_model`` in ``dv/model``. The model follows the interface specification and imports nothing from the RTL. Testbenches take their expected values from the model or from their own model of the specification, and compare them with what the design shows at its ports. Where the two disagree the specification decides which one is fixed.

Reference model
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - content
   * - ``crc``
     - CRC-32C, reflected, initial value and final XOR all ones
   * - ``code``
     - the code record, both edge lists, the layer order rule, syndrome computation
   * - ``image``
     - the code-table bank image that firmware writes
   * - ``encoder``
     - CRC field and dual-diagonal back-substitution
   * - ``hdec``
     - the hard decoder's exact slot schedule, step by step, vectorized per circulant
   * - ``checker``
     - syndrome weight, zero syndrome, CRC match
   * - ``seqmodel``
     - the sequencer's choices for a read job: offsets sensed, budget rule, soft read, status and completion fields
   * - ``sdec``
     - the soft decoder's layered offset min-sum, bit-exact, with every iteration's check weight and sign changes
   * - ``mapper``
     - soft read offsets, region indices, histograms, LLR mapping, LLR register words and the default tables
   * - ``bp``
     - floating-point layered sum-product, for the fixed-point gap only
   * - ``stats``
     - the statistics registers: counters, histograms, soft-read records, snapshot and clear

The code family is made by ``dv/model/gen_codes.py`` with fixed seeds and committed in ``dv/tests/cases/codes``: the default code (8 by 72 at Z = 512, 220 circulants, girth at least 6, no column in three consecutive layers), a Z = 256 code, a shortened code (S = 3,328) and a code at the limits (80 columns, 256 circulants, a row of weight 64, a column of weight 8). ``make rank-check`` checks with galois that every parity part has full rank over GF(2) and in NumPy that H c = 0 for encoded codewords.

The NAND plant ``dv/plant/plant.py`` draws threshold voltages from Gaussian distributions per stored bit with a retention shift of the means, calibrated so that the default offset gives the requested raw bit error rate on a fresh page.

Tests
-----

Every test is a make target that ``make test`` runs, from random initial state (``+verilator+rand+reset+2``), on a fixed seed, with every bound checker on. A test prints ``PASS`` with its name only when all its checks passed and all its required scenarios were reached.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - target
     - what it checks
   * - ``test-model``
     - model self-tests: CRC vectors, H c = 0, committed codes equal to the generator's, the hard decoder against a lane-by-lane version of its schedule
   * - ``rank-check``
     - full rank of every parity part (galois), H c = 0 for every code
   * - ``test-cshift``
     - the cyclic shifter at Z = 512 and Z = 256, every shift, 1-bit and 8-bit lanes, two-stage timing
   * - ``test-bus-sva``
     - the AXI and APB protocol checkers fire on each of ten injected faults and stay quiet on legal traffic
   * - ``test-ct``
     - code-table registers, every refusal rule, the flip point, job counts, loads of two clients, invalidation, reset in mid-load
   * - ``test-hif``
     - host interface alone: every PSLVERR rule, ring wraps and phase, CQ full, 64 tags, descriptor checks, abort races, fetch and completion errors, payload bursts across 4 KiB, reset in mid-traffic
   * - ``test-seq``
     - sequencer alone in both builds: 8,000 jobs each against a policy model, every status, the budget rule, aborts at every stage, same-cycle events
   * - ``test-comb``
     - combiner: column assembly for every shortening case, flags, ones counts, gaps and backpressure, error flags
   * - ``test-disp``
     - dispatcher with testbench models of its neighbours: bank grants, routing, output buffer contents, release rules, aborts, error groups
   * - ``test-chk``
     - checker on model codewords of four codes: valid, with errors, zero syndrome with a wrong CRC, stale-copy detection
   * - ``test-hdec``
     - hard decoder on 2,000 model codewords over all codes and several error rates: decisions, every pass's weight, iterations, corrected count, stops in mid-decode, interleaved loads, back-to-back runs
   * - ``test-hdec-smoke``
     - hard decoder handshakes and a small built-in schedule model
   * - ``hdec-cycles``
     - hard decode cycles per default codeword at three iterations, back to back, at the unit's ports
   * - ``test-model-sdec``
     - the soft decoder model against a plain scalar version of the same specification text on four codes, and its simple facts
   * - ``test-sdec``, ``test-sdec-b``
     - soft decoder core on 2,041 model codewords over five codes and many noise levels (every iteration's summary compared), and directed cases: erasures, saturated wrong signs, shortening, a code whose columns sit in three consecutive layers, mid-limit convergence followed by a clean codeword, alternating banks, the old sign, stops in every phase, code reload and invalidation, backpressure, reset
   * - ``sdec-cycles``
     - soft decode cycles per default codeword at five iterations, back to back, at the core's ports
   * - ``test-sdec-smoke``
     - soft decoder handshakes against a small built-in model
   * - ``test-enc``, ``enc-cycles``
     - encoder on every code, back to back with input gaps and output backpressure, parity and CRC against the model, H c = 0 in NumPy, and its cycles per default codeword
   * - ``test-comb-regs``
     - LLR table registers, refusals and the tables at the combiner port in both builds
   * - ``test-stats``
     - statistics unit against the model in both stream counts: every register after random events, snapshot, clear, saturation of the totals
   * - ``test-top-*``
     - the whole block in both builds, with a firmware model, an AXI host memory model with backpressure and injected errors, and NAND die models serving plant or hand-made page images: traffic on every stream, retries, miscorrection caught by the CRC, registers, ring wraps, 64 tags, descriptor checks, aborts at every stage with tag reuse, NAND errors and data-channel faults, AXI errors, fatal errors, reset in mid-traffic, bank flips; soft reads of 3 and 7 senses model-exact, start-at-soft, LLR table writes during a group, soft miscorrection, aborts at every soft stage; encode jobs of every code with H c = 0, write stalls, aborts, host errors, round trips through a read job; statistics registers against the model after mixed traffic, while jobs complete and after reset
   * - ``test-top-uc3-*``
     - the first 100 pages of the recovery set through the whole flow, every outcome equal to the model's
   * - ``sdec-top-cycles``, ``enc-top-cycles``
     - soft decode and encode cycles per default codeword at the top level
   * - ``hdec-top-cycles``
     - hard decode cycles per default codeword measured at the top level, NAND returning one beat per cycle

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs drawn once across the units, half on control lines. ``make mutants`` applies each to its own copy of the repository and runs the test named in its row. Its results are given in the README.

Not yet run
-----------

Coverage collection, formal proofs, layout and gate-level simulation have not been run for this release. Synthesis was run on the soft decoder core alone (``make synth-sdec``), whose figure is in the README; ``make synth`` has not been run on the whole design since the soft cores were added.
