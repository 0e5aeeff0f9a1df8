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
     - the sequencer's choices for a read job: offsets sensed, budget rule, status and completion fields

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
   * - ``test-top-*``
     - the whole block in both builds, with a firmware model, an AXI host memory model with backpressure and injected errors, and NAND die models serving plant or hand-made page images: traffic on every stream, retries, miscorrection caught by the CRC, registers, ring wraps, 64 tags, descriptor checks, aborts at every stage with tag reuse, NAND errors, AXI errors, fatal errors, reset in mid-traffic, bank flips
   * - ``hdec-top-cycles``
     - hard decode cycles per default codeword measured at the top level, NAND returning one beat per cycle

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs drawn once across the units, half on control lines. ``make mutants`` applies each to its own copy of the repository and runs the test named in its row. Its results are given in the README.

Not yet run
-----------

Coverage collection, formal proofs, layout and gate-level simulation have not been run for this release. Synthesis (``make synth``) has been run on both builds, and its figures are in the README. The soft decoder, encoder and statistics tests wait for those units.
