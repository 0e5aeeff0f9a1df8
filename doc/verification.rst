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
     - the sequencer's choices for a read job: offsets sensed, budget rule, soft read, status and completion fields, and the completion a NAND channel time-out gives a caught or refused job
   * - ``sdec``
     - the soft decoder's layered offset min-sum, bit-exact, with every iteration's check weight and sign changes
   * - ``mapper``
     - soft read offsets, region indices, histograms, LLR mapping, LLR register words and the default tables
   * - ``bp``
     - floating-point layered sum-product, for the fixed-point gap only
   * - ``stats``
     - the statistics registers: counters, histograms, soft-read records, snapshot and clear

The code family is made by ``dv/model/gen_codes.py`` with fixed seeds and committed in ``dv/tests/cases/codes``: the default code (8 by 72 at Z = 512, 220 circulants, girth at least 6, no column in three consecutive layers), a Z = 256 code, a shortened code (S = 3,328) and two codes at the limits: ``limits`` (8 by 80, 256 circulants, a row of weight 64, a column of weight 8) and ``limits_row`` (4 by 80, 256 circulants, a row of weight 79, the largest that the interface specification allows). ``make rank-check`` checks with galois that every parity part has full rank over GF(2) and in NumPy that H c = 0 for encoded codewords.

The NAND plant ``dv/plant/plant.py`` draws threshold voltages from Gaussian distributions per stored bit with a retention shift of the means, calibrated so that the default offset gives the requested raw bit error rate on a fresh page.

Tests
-----

Every test is a make target that ``make test`` runs, from random initial state (``+verilator+rand+reset+2``), on a fixed seed, with every bound checker on. A test prints ``PASS`` with its name only when all its checks passed and all its required scenarios were reached.

A unit test is run on another seed with two make variables, for example ``make test-comb UNIT_SEED=7 SIM_SEED=7``. ``UNIT_SEED`` replaces the seed of the test's vector generator and the ``+seed`` of the testbench, and a test that keeps its vectors between runs writes them beside the default ones under a name that carries the seed. In ``test-model`` and ``test-model-sdec`` it is mixed into the seed of every case. ``SIM_SEED`` replaces the simulator seed (``+verilator+seed+``), which sets the random initial state and every ``$urandom`` draw, so it is the only seed of the tests without a generator. ``SIM_SEED`` must not be 0, because Verilator then draws a seed of its own that the log does not show. Without the variables the fixed seeds of ``make test`` are used.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - target
     - what it checks
   * - ``test-model``
     - model self-tests: CRC vectors, H c = 0, committed codes equal to the generator's, the hard decoder against a lane-by-lane version of its schedule
   * - ``rank-check``
     - full rank of every parity part (galois), H c = 0 for every code
   * - ``test-header``
     - the register header compiled as C11 with warnings as errors, and static assertions on the 15-sense addresses, fields, reset value and descriptor bit written from the register table, with the new addresses clear of the release 1.0 ones
   * - ``test-cshift``
     - the cyclic shifter at Z = 512 and Z = 256, every shift, 1-bit and 8-bit lanes, two-stage timing
   * - ``test-bus-sva``
     - the AXI and APB protocol checkers fire on each of ten injected faults and stay quiet on legal traffic
   * - ``test-ct``
     - code-table registers, every refusal rule, the flip point, job counts, loads of two clients, invalidation, reset in mid-load
   * - ``test-hif``
     - host interface alone in the client build: every PSLVERR rule, ring wraps and phase, CQ full, 64 tags, descriptor checks, abort races, fetch and completion errors, payload bursts across 4 KiB, reset in mid-traffic. A second bench runs the register file of both builds side by side against its own copy of the register map: the ID version of each build, ``SOFT_WIDEST`` at its reset value after every reset while the other tables keep their contents, 6,000 random accesses with partial strobes and -16 refusals, every ``LLR_WIDEST`` word, the table outputs before and at ``pready``, and ``SOFT_WIDEST`` and ``LLR_WIDEST`` unmapped in the client build
   * - ``test-seq``
     - sequencer alone in both builds: 8,000 jobs each against a policy model, every status, the budget rule, aborts at every stage, same-cycle events; the width choice of 15, 7 and 3 senses over budgets 7 to 24 and R = 0 to 8 with weights below, at, between and above both thresholds, start-at-soft requests of every width, offsets saturated at both ends, and 15-sense groups cut by an abort, a NAND error and a time-out, each sense and completion against the model
   * - ``test-seq-grid``
     - the sequencer's width choice in both builds against ``seqmodel``: every page type, budgets 7 to 24, R = 0 to 8 and seven weights at and around each page type's thresholds, and start-at-soft requests of 3, 7 and 15 senses, the last with and without soft wide, at budgets 1 to 31, each job's sense requests and completion replayed by the model after the run
   * - ``test-comb``
     - combiner: column assembly for every shortening case, flags, ones counts, gaps and backpressure, error flags
   * - ``test-comb-widest``
     - the combiner of the enterprise build: the cases of ``test-comb``, then 15-sense groups model-exact in every column, ones count and all 16 region counts, under backpressure, with an error or channel fault mid-group and in the final sense, the error flag alone on one beat and on the last beat of a middle sense and of the final sense (each of the four cases counted, and a case not reached fails the test), a time-out in the 8th and the 15th sense, an ``LLR_WIDEST`` write at the center's first beat and during the group, shortened codes, Z = 256, and 3-, 7- and 15-sense groups back to back; then ``comb-cycles``
   * - ``test-comb-gapless``, ``test-comb-gapless-widest``
     - pages with no idle cycle between them in both builds: hard reads and soft groups of every size on every page shape, at full rate and with column backpressure
   * - ``comb-cycles``
     - cycles of a default-code group of 3, 7 and 15 senses with no backpressure, each bounded by its senses times 144 beats plus the latency of the 3-sense group, itself at most 16 cycles, with no stall of the combiner's own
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
   * - ``test-sdec-rows``
     - soft decoder core on 240 model codewords, 200 of them on codes with a row of 79 edges and a row of 65 edges at soft limits of 20 and 1 (every iteration's summary compared)
   * - ``sdec-cycles``
     - soft decode cycles per default codeword at five iterations, back to back, at the core's ports
   * - ``test-sdec-smoke``
     - soft decoder handshakes against a small built-in model
   * - ``test-enc``, ``enc-cycles``
     - encoder on every code, back to back with input gaps and output backpressure, parity and CRC against the model, H c = 0 in NumPy, and its cycles per default codeword
   * - ``test-comb-regs``
     - LLR table registers, refusals and the tables at the combiner port in both builds
   * - ``test-stats``
     - statistics unit against the model in both stream counts: every register after random events, snapshot, clear, saturation of the totals, 15-sense records followed by 7-sense records with the sense count and the ``STATS_REGION_WIDEST`` words, and the refusal of those words at one stream
   * - ``test-stats-review``
     - the ``STATS_REGION`` and ``STATS_REGION_WIDEST`` words after 15-, 7- and 3-sense records in both builds, with expected words written from the register map rather than the model: the sense count, the new words zeroed after a narrower record, a saturated position 1, suggestions up, down and equal, and PSLVERR on the words the build does not map
   * - ``test-top-*``
     - the whole block in both builds, with a firmware model, an AXI host memory model with backpressure and injected errors, and NAND die models serving plant or hand-made page images: traffic on every stream, retries, miscorrection caught by the CRC, registers, ring wraps, 64 tags, descriptor checks, aborts at every stage with tag reuse, NAND errors and data-channel faults, AXI errors, fatal errors, reset in mid-traffic, bank flips; soft reads of 3 and 7 senses model-exact, start-at-soft, LLR table writes during a group, soft miscorrection, aborts at every soft stage; encode jobs of every code with H c = 0, write stalls, aborts, host errors, round trips through a read job; statistics registers against the model after mixed traffic, while jobs complete and after reset
   * - ``test-top-uc3-client``, ``test-top-uc3-enterprise``, ``test-top-uc3-widest``
     - the first 100 pages of the recovery set through the whole flow, every outcome equal to the model's, the last in the enterprise build's 15-sense flow
   * - ``test-top-uc3-stress-*``
     - 38 pages of the harder recovery set, pages of every kind, every outcome equal to the model's
   * - ``test-top-tmo-*``
     - the NAND channel time-out in both builds: a die that never takes a request, takes requests and never answers, stops in the middle of a page (three times in a row), sends an early last flag and stops, stops inside a soft group, or resumes after the time-out; a clear refused while a caught job has not completed; an abort a few cycles before and after the time-out, and later ones across the cycle the caught job's completion is queued; reset during a fault; a fault on one stream while the other carries traffic (``test-top-tmo-other-stream``, enterprise build only). Each test reuses the caught jobs' tags and then runs jobs that need both hard banks, both output buffers and every soft core
   * - ``test-top-soft-erasure-*``
     - soft reads of hand-made sense pages whose weak regions map to 0, from a few erased bits to a page of erasures only, in both builds
   * - ``test-top-soft-saturated-*``
     - soft reads of hand-made sense pages on which every sense agrees, with up to 200 bits at the largest channel value of the wrong sign
   * - ``test-top-soft-conflict-*``
     - soft reads and hard reads of the column-conflict code, whose columns sit in two and three consecutive layers, beside the default code
   * - ``test-top-long-rows-*``
     - codes with a row of 65, 79 and 74 edges, the last at Z = 512, loaded into the idle bank and flipped in, in both builds: hard reads, encode jobs and 3-sense start-at-soft reads of every code on every stream, among them a one-iteration read with a budget of 3 and a second read queued behind it. Every completion, payload and channel LLR must equal the model's, and each wait for completions is limited to 20,000 cycles
   * - ``test-top-tags-full-*``
     - every tag in flight in both builds, with hard, retry, soft and (second wave) encode jobs, a completion ring of 8 entries that the host drains only in short bursts, and AXI latency of up to 48 cycles with backpressure. ``STATUS`` must show 64 jobs while the streams are held and 57 once the ring is full, and a second wave of 64 jobs takes each tag as soon as its job has completed
   * - ``test-top-soft-abort-mix-*``
     - soft reads aborted while waiting, with senses outstanding, merging, decoding, writing and after completion, while a code-table flip is pending and then taken, beside traffic on every stream; soft groups caught by the NAND time-out with an abort 6 cycles before and 2, 45 and 200 cycles after it; and a flip back while a caught and an aborted job hold the old bank. ``CT_COUNT``, ``ABORT_IGNORED`` and the refused writes to the referenced bank are checked, and the jobs behind each flip point decode with the new bank's code
   * - ``test-top-stats-clear-*``
     - statistics snapshots and clears while jobs run: a snapshot with clear taken while a whole round waits on held streams, which must equal the model exactly; aborted hard and soft decodes among hard traffic; a clear and a snapshot written while a round completes, held to the range from zero to the round's own counts; and an exact clear once the block is quiet
   * - ``test-top-rings-edge-*``
     - rings whose bases lie just below a 4 KiB boundary, with 80 jobs submitted in chunks of uneven length so that fetch bursts start at every place of a 64-entry ring, then rings of 2 entries and of 4,096 entries, each with the index and phase of ``CQ_TAIL`` and ``SQ_HEAD`` checked
   * - ``test-top-abort-storm-*``
     - 64 tags in flight with hard, retry, soft and encode jobs, and every odd tag aborted back to back in random order. Each aborted job must end ABORTED or exactly as the model says, with its payload whole or absent, and every tag then runs a clean job. ``ABORT_IGNORED`` is not checked here, because the testbench compares it one job at a time
   * - ``test-top-cq-full-abort-*``
     - aborts while the completion ring of 4 entries is full: of 8 finished jobs whose completions sit in the ring or wait in the block, each ending ABORTED with its payload whole or as the model says, the last one also checked for its one increment of ``ABORT_IGNORED`` after the host drains the ring; and of soft and hard jobs decoding behind the full ring, which must end ABORTED with every sense of their flow requested
   * - ``test-top-tmo-crowd-*``
     - a NAND time-out on stream 0 with 40 hard and soft jobs queued behind the caught one and the host not consuming, so that the completion ring of 8 entries fills as the queued jobs end. Every queued job must end NAND_ERROR, refused or caught at its first sense, the clear must wait for all of them, and in the enterprise build 12 jobs on stream 1 complete model-exact meanwhile. Every tag is then reused, and the jobs of ``test-top-tmo-*`` that need both hard banks, both output buffers and every soft core follow
   * - ``test-top-tags-reset-*``
     - reset with 64 hard, retry, soft and encode jobs submitted, 7 of them in the full completion ring of 8 entries and the other 57 in flight, registers read at their reset values, then a wave of 64 jobs on every tag, model-exact. The testbench fails on any write to the payload buffer of a job from before the reset and on any completion of such a job
   * - ``test-top-widest-*``
     - the 15-sense read at the top: end to end model-exact in channel LLRs, decisions, iterations and counts (``-read``), 3-, 7- and 15-sense jobs on both streams (``-mixed``), aborts at every point of a 15-sense group (``-abort``), time-outs mid-group with clear and tag reuse (``-tmo``), NAND errors on the center, the eighth and the last sense of a group with tag reuse (``-nand-error``), ``SOFT_WIDEST`` and ``LLR_WIDEST`` writes during a group (``-written``), a widest threshold written while a read job's deciding read is held on the port (``-written-held``), a 15-sense statistics record followed by a 7- and a 3-sense record (``-stats``), release 1.0 register writes only with the reset value of ``SOFT_WIDEST`` (``-release10``), budgets of 17 to 14 with R = 8 (``-budgets``) and saturated offsets (``-saturate``); in the client build a start-at-soft request of 15 that runs 3 (``-start-client``), PSLVERR at every new address (``-regs-client``) and the release 1.0 request layout (``-layout-client``)
   * - ``sdec-top-cycles``, ``enc-top-cycles``
     - soft decode and encode cycles per default codeword at the top level
   * - ``hdec-top-cycles``
     - hard decode cycles per default codeword measured at the top level, NAND returning one beat per cycle

The channel LLRs are compared at the combiners' outputs in ``test-top-widest-read``, ``test-top-widest-mixed``, ``test-top-widest-written``, ``test-top-widest-written-held`` and ``test-top-soft-client``. A monitor in the testbench (``grl_tb_llr_mon``) writes every soft column that the dispatcher accepts, with its tag, bank, code, column, flags, hard bits and LLRs, and ``dv/tb/llr_check.py`` compares them after the run with the columns built from the model's LLRs and center sense: columns from the first unshortened one, positions below S as hard 0 and +15, lanes at or above Z as zero. A missing, extra or different column fails the test, as do a missing or empty dump and a scenario without a checked group. A scenario that asks for the comparison always leaves its expectation file, an empty one when no job of it has a soft group, and an empty expectation fails, so the comparison cannot be skipped. Scenarios that never ask leave no file and run no comparison. The five tests compare 22, 30, 5, 2 and 29 soft groups, 924, 1,200, 200, 80 and 1,358 columns, and every one was equal to the model. In ``-written`` the group running during the table writes is compared with its latched table, and compared with the new table it gives 200 failing columns.

A write or an abort that a scenario places inside a 15-sense group by a beat or request count is also checked where it lands. The script command ``expect_below`` follows the write or the abort at once and fails unless the job's request or beat count is still below a bound, which is taken from the code's beats per sense (40 for ``z256``) and the group size. In ``test-top-widest-written`` the step and table writes must come before the group's 15th request and its last beat, and the threshold write before the last beat of its group. In ``test-top-widest-abort`` every abort must come before the group's last beat (beat 600, or 720 after three hard reads), the abort with the center offered before the first request is taken, the one with senses outstanding before the 15th request, and the one while merging within the first four senses (160 beats). In the runs of ``make test-top-widest-written`` and ``make test-top-widest-abort`` the writes came at request 3 and beat 26, and the aborts at beats 0, 134, 529 and 120 (three hard reads and no beat of the group). Both tests and ``test-top-widest-written-held`` also passed on seeds 2 to 4, with ``SEED`` and ``SIM_SEED`` set alike.

Each of these checks was shown to fail on a copy with a fault planted in the scenario. An empty job list for the comparison in ``-written-held`` failed the LLR check, and the same fault in ``-written`` passed when the generator left no file for an empty list. The step and table writes moved after the group's last beat, the last-senses abort moved after it into the decode, and the merging abort moved to the sixth sense each failed ``expect_below``, and the first two passed without it. In ``-written-held`` a threshold written after the job completed, and a job modelled with the old threshold, each failed on the senses issued.

The sequencer's width choice is compared with ``seqmodel`` in ``test-seq-grid``, on a build of the unit testbench of its own. ``dv/unit/seq/grid_check.py`` writes a plan of 5,032 jobs into the build folder: 4,536 that take the hard steps (page types 0 to 3, budgets 7 to 24, R = 0 to 8 and seven lowest initial weights for each page type) and 496 that start at soft (page types 0 to 3, budgets 1 to 31, requests of 3, 7 and 15 senses and of 15 with soft wide). The weights are 0, 150, 151, 400, 600, 601 and 8191 for page type 0, 0, 300, 301, 350, 400, 401 and 8191 for page type 1, and 0, 1, 2, 600, 4000, 8190 and 8191 for page types 2 and 3, whose wide and widest thresholds are 0 and 8191 and the reverse. With ``+seq_grid`` each build runs the plan's jobs alone, against the policy model as in ``test-seq``, without random jobs, random time-outs or the reset in mid-traffic. With ``+seq_dump`` each build writes the page tables it programmed and, for each job, its descriptor, scripted hard reads, completion and every sense request seen at the port. The script then replays each job with ``seqmodel.predict_read_job`` on those tables, with the hard reads failing as scripted, and compares the hard-read count, the group size, each offset, position and group size, and the completion's senses, step, best offset and initial weight. The status is compared only for a job without a soft read, because the soft outcome is scripted. The model's flows are written to ``expect.client.txt`` and ``expect.enterprise.txt`` beside the dumps. A missing or unfinished dump, a line it cannot read, thresholds other than those the weights were chosen for, a plan job missing or repeated and any difference fail the test. On seed 1 both builds were equal to the model in all 5,032 jobs, with groups of 3, 7 and 15 senses after the hard steps in 1,762, 1,688 and 1,086 enterprise jobs. The counts move with the seed, because the script places the lowest weight on a random read that a short budget may never reach. Its first run failed in the testbench, whose script could give a hard read a weight above 8191 beside a plan weight of 8152 to 8190, which reached the port truncated. The script now caps the weight and keeps its draws, so ``test-seq`` gives the same log as before on seeds 1 to 6. On the dumps of seed 6, each fault planted in a scratch copy of the model was reported: a 15-sense group refused with exactly 15 senses left (624 differences), the widest threshold compared with at or above (122), soft widest alone not falling to 7 (32), 15-sense offsets wrapping instead of saturating (1,186) and a retry refused when it would leave exactly the senses the soft read needs (588 client, 1,267 enterprise). So were a changed offset, a dropped job, a missing end line, a changed threshold and an unreadable line in a copy of the dumps.

NAND channel time-out
~~~~~~~~~~~~~~~~~~~~~

The NAND die model takes a fault per stream from the scenario: it never raises request ready, takes requests and never answers, stops after k beats of the page that follows a given number of whole pages, sends ``last`` on beat k and stops, or stops after k beats and sends the rest of what it holds after a delay. A channel reset drops every request the die holds and ends its fault. The firmware model sets a limit of 2,000 cycles, waits for the stream's fault, resets the channel and clears the fault, and checks that a clear is refused only while ``NAND_FAULT`` showed a caught job.

Each die model counts the stream's stalled cycles by the rule of the interface specification from the port signals alone, with the block's outstanding requests taken from the request and data transfers. A request withdrawn before the count reaches the limit, or a ``NAND_FAULT`` read that shows the fault before it, fails the test. From the fifth cycle after the limit until the clear, ``nand_req_valid`` must be low and ``nand_data_ready`` high, and the interrupt must have been high within eight cycles of the limit when ``INT_ENABLE.NAND_FAULT`` is set. The eight cycles are the testbench's allowance for the interrupt path, which the specification does not fix. The tests see a stream enter fault only through these port signals, ``NAND_FAULT`` reads and the interrupt, so when the stall is an outstanding request with data ready already high, the bound of four cycles after the limit is checked through the interrupt alone. The die model's request checks replace the handshake checker on the NAND request port, because the time-out may withdraw a request.

The sequence model gives the completion of a caught job from its flow: NAND_ERROR with the step of the caught sense and, for a hard read, exactly the senses up to that one. A soft group's senses reach the combiner one at a time, so a job caught in a group may report any count from the caught sense to the group's end, and the test checks that range and that the count is never below the requests the die took. A job that needs a stream in fault reports the senses before it and the step of its last read. Where the state of a job at the fault depends on timing, the test allows every outcome the model lists for it, and checks the tag, the status and that the job completed once. Every job of these tests must complete within (senses + 1) (L + 4,000) + 40,000 cycles of its submission, with L the limit, except jobs whose completions the clear test holds back in a full completion ring.

Other seeds
~~~~~~~~~~~

``make regress`` runs the top-level tests of ``dv/tb/top.mk`` on other seeds, outside CI. Every seed of ``SEEDS`` (default 2 3 4) goes both to the scenario generator, which then draws other codewords, pages and job mixes, and to the simulator, which changes the backpressure, the latencies and the power-up state. ``REGRESS_BUILDS`` chooses the builds (default both), ``REGRESS_PARALLEL`` the number of runs side by side (default 2), and ``REGRESS_TESTS`` and ``REGRESS_SKIP`` keep or drop targets by a regular expression. The simulator binaries are built once and reused. One line is printed per run, and the target fails when any run fails. The folder and log of a failing run are kept in ``build/regress``. The recovery slices take their pages by index, and their scenarios set no AXI latency or backpressure and a fixed NAND latency, so another seed changes only their payload buffer addresses and power-up state.

The client build passed these runs of ``make regress``, with every bound checker on. The enterprise build passed 390 runs of the same targets, every target on seeds 2 to 10 and the soft, abort, flip, reset and NAND targets on up to 15, after the same generator fix. The cycle figures stayed at 504 (``hdec-top-cycles``), 1,147 (``sdec-top-cycles``) and 127.9 to 128.0 (``enc-top-cycles``) cycles per codeword on every seed.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - targets
     - seeds
     - runs
     - passed
   * - every top-level target of the build except the recovery slices (37)
     - 2 to 6
     - 185
     - 185, one after the generator fix below
   * - soft reads, aborts, flips, resets, NAND errors and faults, fatal errors, encode aborts and flips, statistics after reset (17)
     - 7 to 22
     - 272
     - 272
   * - the other 20, except the recovery slices
     - 7 to 10
     - 80
     - 80
   * - ``test-top-uc3-client``, ``test-top-uc3-stress-client``
     - 2 and 3
     - 4
     - 4

Seed 5 of ``test-top-soft-nand-error-client`` first failed in the generator, which has been fixed. The generator gives an error or fault flag to a page offset, so it refused a job whose flagged offset came again in the job's whole flow, although the sense in error ends the job before the repeat (a retry chosen as the soft center). It now checks only the senses that the job issues, and refuses an error placed after the job's last sense instead of leaving it out.

On release 1.1 the 15-sense targets of both builds ran on seeds 2 to 10 (117 runs), the soft, abort, NAND error, time-out, statistics and tag targets of both builds on seeds 2 to 6 (410 runs) and every other enterprise target except the recovery slices on seeds 2 to 4 (117 runs), on simulators built with coverage from the same sources. 641 of 643 runs passed and each failure repeats exactly. Seed 2 of ``test-top-widest-written`` stopped in the generator, because on its page the halved table gave the same decode as the old one, so the run could not show which table the group used. The generator now draws the page until the model's 15-sense read decodes otherwise with the new table, and seed 1 gives the same scenario as before. The same run then failed the LLR check on a column the monitor took at the first clock edge, before the reset edge had cleared the random power-up state, and the monitor now skips that edge and reset as the port checks do. Seed 6 of ``test-top-tags-full-client`` waited forever for a completion that the design wrote, because the testbench's host model cleared the interrupt and then skipped its drain when the scenario stopped the consumer in between. The host model now keeps a drain owed from the clear until the consumer runs again. The fault depends on timing. Seed 6 failed on the simulator built with coverage, while the plain build passes it even without the fix and shows the fault with scenario seed 6 and simulator seeds 3, 7 and 12 of the 16 tried (for example ``make test-top-tags-full-client SEED=6 SIM_SEED=3``). With the fix all 16 of those runs passed, ``make test-top-tags-full-client`` passed on seeds 1 to 10 with ``SEED`` and ``SIM_SEED`` both set to the seed, as ``make regress`` sets them, and ``test-top-rings``, ``test-top-tags-full-enterprise`` and the ``tmo-clear``, ``tmo-crowd``, ``cq-full-abort``, ``tags-reset``, ``cq-full``, ``cq-full-encode``, ``stall-refused`` and ``axi-limits`` targets of both builds passed on seeds 1 to 3 (54 runs). Every other client target, the recovery slices included, passed on seeds 2 to 4 on a simulator built without coverage (47 targets, 141 runs), and the cycle figures stayed at 504, 1,147 and 128.0 on every seed. The unit tests of the combiner, sequencer, statistics unit and host interface passed on seeds 2 to 11. The tests added after those runs passed on other seeds as well, each with ``SEED`` and ``SIM_SEED`` (or ``UNIT_SEED`` and ``SIM_SEED``) set to the seed: ``test-top-widest-nand-error`` on seeds 2 to 10, ``test-top-widest-written-held`` and the placement checks of ``-written`` and ``-abort`` on seeds 2 to 4, ``test-seq-grid`` on seeds 2 to 6 with no difference from the model in any of its 5,032 jobs a build, and the combiner tests with the four error-flag cases of ``test-comb-widest`` on seeds 2 to 6. With the center flagged after three hard reads added, ``test-top-widest-nand-error`` passed on seeds 1 to 6 with ``SEED`` and ``SIM_SEED`` set to the seed. The added case failed on copies of the scenario that expected one sense fewer, flagged no sense or flagged every sense at the center's offset, which ended the job at its hard read.

Test plan
---------

Every feature and corner case of the requirements is listed below with the top-level tests that reach it and the cover points that show it was reached. A test is named only where its scenario generator builds the case and its checks would fail without it. Where the case is decided by timing, the generator or the testbench requires that it happened, and the test fails otherwise. A cover point name starting with ``cover_tb_`` belongs to the testbench (``dv/tb/grl_tb_top.sv``), every other name to a bound checker of the design. Unit tests are named where they add what the top level cannot see.

Correctness
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - item
     - top-level tests and how they reach it
     - cover points
   * - success only with a zero syndrome, recomputed apart from the decoder, and a matching CRC
     - ``test-top-miscorrect`` (hard decodes converging to another codeword, one job with two such steps before its success), ``test-top-soft-miscorrect-*`` (soft decodes to another codeword after every sense agreed), ``test-top-soft-erasure-*`` (a page of erasures only, which decodes to the all-zero codeword), ``test-top-uc3-stress-*`` (foreign pages). Every completion is compared field by field with the model, and a CHECK_MISMATCH job must leave the model's wrong decisions in its buffer
     - ``cover_chk_miscorrection``, ``cover_chk_nonzero_syndrome``, ``cover_seq_status_check_mismatch``
   * - RTL equal to the model at every iteration
     - at the top level the iteration count, the corrected count, the initial and final syndrome weights and the payload of every read job are compared (every ``test-top-*`` read test). Every iteration's summary is compared only in ``test-hdec`` and ``test-sdec``, ``test-sdec-b``
     - ``cover_hdec_converged``, ``cover_hdec_iteration_limit``, ``cover_sdec_converged``, ``cover_sdec_iteration_limit``
   * - no job lost or duplicated
     - every top-level test. The firmware model fails a second completion of a job, a completion of a job submitted before a reset and a completion with an unknown cookie, and a wait for completions fails when a submitted job has not completed within its limit
     - none, a check of every test
   * - every job completes within the bound set by its budgets
     - every ``test-top-tmo-*`` target except ``test-top-tmo-masked-*`` and ``test-top-tmo-meet-*``, and ``test-top-soft-abort-mix-*`` and ``test-top-stats-tmo-*``, check every read job against (senses + 1) (L + 4,000) + 40,000 cycles from its submission. ``test-top-tmo-meet-*`` checks only its two caught jobs against it. The other tests bound only each wait for completions (``wait_all``, 400,000 cycles by default)
     - none
   * - bound checkers on every handshake, FIFO, AXI and APB port and on the decoders' register and code copies
     - every test runs with every bound checker on, so a failed assertion fails it. ``test-bus-sva`` shows that the AXI and APB checkers stop the run on each of ten injected faults, each on the named assertion, and stay quiet on legal traffic
     - none

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - item
     - top-level tests and how they reach it
     - cover points
   * - zero-LLR erasures
     - ``test-top-soft-erasure-client``, ``-enterprise``. The weak regions of page type 0 map to 0, and hand-made sense pages put 3% to 100% of the bits of the three standard codes in them with random hard values, with and without errors in strong regions, in 3-sense and (enterprise) 7-sense reads. The generator requires that every erased bit maps to 0 and that some pages are corrected, some are not, and the fully erased page ends CHECK_MISMATCH
     - ``cover_sdec_erasure`` (a zero channel value in a column's first layer)
   * - saturated LLRs with wrong signs
     - ``test-top-soft-saturated-client``, ``-enterprise``. Every sense agrees, so every bit sits at 15 or -15, and 1 to 200 bits carry the wrong sign, once beside 5% erased bits. The generator requires that every flipped bit maps to the largest value of the wrong sign, that 20 or more such bits are corrected and that some page is beyond reach. ``test-top-soft-miscorrect-*`` reaches the same values on pages that converge to another codeword
     - ``cover_sdec_saturated_llr`` (a channel value of the largest magnitude in a column's first layer, which cannot tell a wrong sign)
   * - shortened codes
     - the shortened code (S = 3,328) runs in ``test-top-traffic-*``, ``test-top-retry-*``, ``test-top-soft-*``, ``test-top-soft-start-*``, ``test-top-soft-erasure-*``, ``test-top-soft-saturated-*``, ``test-top-flip-*`` and every encode test (``test-top-enc-codes-*`` takes every code of the family)
     - ``cover_sdec_shortened_column`` (a pinned column entering a layer)
   * - consecutive layers sharing a column
     - every soft read of the default code (67 columns shared by two consecutive layers) and of the shortened code (33 columns in three consecutive layers). ``test-top-soft-conflict-client``, ``-enterprise`` load the column-conflict code (136 and 64) beside the default code, and the generator requires that it has more shared columns than the default code and that one of its soft decodes passes after more than one iteration
     - ``cover_sdec_shared_column`` (a column written by one layer and forwarded into the next layer's read in the same cycle), and the formal hazard task of ``grl_sdec_issue``
   * - abort during a soft read
     - ``test-top-soft-abort-*``: waiting for the stream, senses outstanding, merging, loading, decoding, draining or checked with writes held (six delays), writing, and a soft group after hard steps, each tag reused at once. ``test-top-tmo-abort-*`` meets an abort with a time-out
     - ``cover_seq_abort_soft_sense``, ``cover_seq_abort_decode``, ``cover_seq_abort_drain``, ``cover_disp_sdec_stop``, ``cover_sdec_stopped``
   * - a wrong codeword caught only by the CRC
     - ``test-top-miscorrect``, ``test-top-soft-miscorrect-*``, ``test-top-uc3-stress-*`` (pages 25, 52 and 59), ``test-top-soft-erasure-*``
     - ``cover_chk_miscorrection``, ``cover_seq_status_check_mismatch``

Host interface and errors
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - item
     - top-level tests and how they reach it
     - cover points
   * - APB registers
     - ``test-top-regs-*``: reset values, unmapped, read-only and partial-strobe accesses, every refusal, table and window access
     - none
   * - submission and completion ring wrap
     - ``test-top-rings`` (rings of 4 entries, 29 jobs, the tail's index and phase after each wrap and after a size write), ``test-top-traffic-*`` (rings of 128 entries, 96 jobs), ``test-top-rings-edge-*`` (rings of 64, 2 and 4,096 entries, with ``SQ_HEAD`` and ``CQ_TAIL`` checked)
     - ``cover_hif_sq_wrap``, ``cover_hif_cq_wrap``
   * - completion queue full
     - ``test-top-rings`` (consumer stopped with 8 jobs), ``test-top-tmo-clear-*``, ``test-top-tags-full-*``, ``test-top-cq-full-abort-*``, ``test-top-tmo-crowd-*``
     - ``cover_hif_cq_full``, ``cover_seq_cpl_stall``
   * - 64 tags in flight
     - ``test-top-tags`` (enterprise build, 64 jobs held on the NAND, ``STATUS`` read at 64, a 65th descriptor waiting, tags reused), ``test-top-tags-full-*`` (both builds, completion ring of 8 entries drained in bursts, AXI latency up to 48 cycles), ``test-top-abort-storm-*``
     - ``cover_hif_all_tags_busy``
   * - out-of-order completion
     - ``test-top-traffic-*``, ``test-top-soft-mixed`` (mixed hard, retry and soft jobs on every stream)
     - none
   * - tag in use
     - ``test-top-desc-*`` (read and encode descriptors on a tag held by a waiting job), ``test-top-tags`` (allowed where timing decides)
     - ``cover_hif_desc_refused``, ``cover_tb_cpl_tag_in_use``
   * - invalid descriptor
     - ``test-top-desc-*``: opcodes 0 and 3, a misaligned read and encode buffer, 9 retries, a budget of 0, stream 1 in the client build, and a bad code with 12 retries (invalid wins)
     - ``cover_hif_desc_refused``, ``cover_tb_cpl_invalid_desc``
   * - bad code
     - ``test-top-desc-*``: code records 5 and 7 left invalid, and an encode of code 6
     - ``cover_hif_desc_refused``, ``cover_tb_cpl_bad_code``
   * - abort by tag
     - ``test-top-abort-*`` (idle tag, waiting, sensing, filling, decoding, checked with writes held, writing, after completion), ``test-top-enc-abort-*``
     - ``cover_hif_abort``, ``cover_seq_abort_sense``, ``cover_seq_abort_decode``, ``cover_seq_abort_check``, ``cover_seq_abort_drain``, ``cover_seq_status_aborted``
   * - AXI bursts of up to 16 beats within 4 KiB, 64-bit addresses, 8 reads and 8 writes outstanding
     - every top-level test. The host memory model fails a burst that is not INCR of 32-byte beats, is longer than 16 beats or crosses 4 KiB, and a ninth read or write outstanding. The submission ring starts at 4 GiB and the payload buffers at 8 GiB. ``test-top-rings-edge-*`` places the ring bases just below a 4 KiB boundary, and ``test-top-enc-edge-*`` starts encode buffers on a 4 KiB boundary with their end past the next one. ``test-bus-sva`` shows that the AXI checker, which is bound to the host port in every top-level test, fires on a write burst across 4 KiB and on a ninth read outstanding
     - none
   * - AXI errors
     - ``test-top-axi-errors`` (SLVERR and DECERR on payload writes, under backpressure), ``test-top-enc-errors-*`` (errors on an encode's payload reads and on its CRC and parity writes), ``test-top-fatal`` (a submission fetch error and a completion write error, each fatal, then reset)
     - ``cover_seq_status_host_write_error``, ``cover_tb_cpl_host_read_error``
   * - NAND errors and data-channel faults
     - ``test-top-nand-error-*``, ``test-top-soft-nand-error-*``, ``test-top-nand-fault-*``, ``test-top-widest-nand-error`` (an error flag on sense position 0, 7 or 14 of a 15-sense group, from the start and after three failing hard reads, on both streams. The center after hard reads repeats the offset of one of them, so the die model is given the flagged sense by its index among the job's requests and leaves that hard read clean, where other tests flag every sense of a page offset. Every sense of the group must be requested and its last beat taken before the completion entry is written. The completion is NAND_ERROR with every field from the model, the statistics count the job and its senses but no soft decode or check, and the record of the stream and page type keeps the clean group read before. Each tag then runs a 15-sense job that must be model-exact, and the records must follow those groups)
     - ``cover_comb_nand_error``, ``cover_comb_sense_error``, ``cover_seq_status_nand_error``, ``cover_disp_hdec_stop``
   * - NAND channel time-out
     - ``test-top-tmo-*`` (25 targets: the 19 described under NAND channel time-out, ``test-top-tmo-crowd-*``, and ``test-top-tmo-masked-*`` and ``test-top-tmo-meet-*`` below)
     - ``cover_tb_nand_timeout``, ``cover_seq_status_nand_error``
   * - reset in mid-traffic, and an access in the first cycle after it
     - ``test-top-reset-*``, ``test-top-soft-reset-*``, ``test-top-stats-reset-*``, ``test-top-tmo-reset-*``, ``test-top-fatal``. The block has one clock and one reset, so every reset is the whole block's. ``test-top-reset-*`` also resets with an encode's payload reads held in the host memory and then reuses its tag, and requires that its resets met a sense held by a die and a read held by the host memory (``expect_reset_held``)
     - none
   * - refused writes and their side effects
     - ``test-top-refusals-*``: partial-strobe writes to ``SQ_TAIL``, ``CQ_HEAD``, ``SQ_SIZE``, ``CQ_SIZE``, ``SQ_BASE_LO``, ``ABORT``, ``CT_CTRL``, ``CT_DATA``, ``INT_STATUS``, ``INT_ENABLE`` and ``NAND_FAULT``, ring writes refused while enabled or out of range, and read-only registers written while nonzero, each followed by reads that show no doorbell, abort, flip, index step, pointer or phase clear, interrupt or fault clear. Reserved bits of the ring bases, ``CT_ADDR`` and the LLR words. ``irq`` held low with every interrupt masked. ``INT_STATUS.NAND_FAULT`` cleared while the fault stays. The ``CT_ADDR`` index wrap
     - none
   * - resets that meet other state
     - ``test-top-reset-edge-*``: every register's reset value after a reset with every register written, aborts counted, jobs held and a flip pending, reset asserted again 1, 2 and 3 cycles after a release, an ``ABORT``, ``NAND_TIMEOUT`` and ``CT_CTRL`` write in the first cycle after a release in mid-traffic, a one-cycle reset in mid-traffic, a pulse shorter than a clock period with the block idle, and the code table kept and used without a reload. ``test-top-reset-keep-*``: the retry, soft and LLR tables kept through reset
     - none
   * - ignored-abort count
     - ``test-top-abort-count-*``: aborts 0 to 419 cycles after a job's last page beat, one cycle apart from 120 to 279, each ending ABORTED or counted, with ``ABORT_IGNORED`` exact over 180 aborts, 45 jobs aborted twice (count within a range), and 64 aborts over 48 jobs in flight and 16 idle tags, exact
     - ``cover_hif_abort``
   * - bank flip against the descriptor fetch
     - ``test-top-flip-live-*``: a flip written while a fetch waits on the bus, two refused repeat requests that keep the flip point, ``CT_DATA`` refused and both banks read while pending, three flips among per-descriptor doorbells with AXI latency up to 40 cycles, and a flip with an empty ring while held jobs keep the old bank
     - none
   * - bank flip pending across an ``SQ_SIZE`` write
     - ``test-top-flip-size-*``: a flip requested over three unfetched reads, then ``SQ_SIZE`` written at its own size and at 4 entries, which leaves the recorded tail outside the ring. Once each size write has its response, and before the enable, ``CT_CTRL`` must show the flip taken, a ``CT_DATA`` write to the new bank is refused, and a write to a spare word of the old bank is accepted, reads back and is then put back. The five jobs submitted after each write, reads and in the second an encode, must all use the new bank, and ``CT_CTRL`` still shows it active once they have run. Without a size write, the same flip keeps three queued jobs on the old bank and moves the five behind them to the new one
     - none
   * - reset during a code-table load
     - ``test-top-reset-ct-*``: ``rst_n`` falls at 11 points of a ``CT_DATA`` write to bank 1, from its setup phase to the third cycle after the cycle that accepts it, on a record word and on an edge word of each list. After each reset bank 0 is active, every word of both banks reads back as written except a word whose write the reset cut short, and a job of bank 0 matches the model. The simulation has no gate delays, so it cannot show a race between the reset and a clock edge
     - none
   * - stalls of the block's own, and a time-out meeting an error flag
     - ``test-top-tmo-masked-*``: a limit of 150 cycles against data-ready-low stalls of 1,084 cycles (client) and 1,508 and 2,094 (enterprise), with no fault and every job model-exact. ``test-top-tmo-meet-*``: an error flag and a time-out on the same sense at the default read and at a retry, both NAND_ERROR with the same step and senses, and encode jobs naming the faulted stream completing while it is in fault
     - ``cover_tb_nand_timeout``
   * - write errors on every kind of payload
     - ``test-top-write-errors-*``: SLVERR and DECERR on the first, a middle or the last beat of hard payloads (default read, retry) and of soft decisions whose read passed, did not converge or converged to another codeword. Each job ends HOST_WRITE_ERROR with every field from the model and a corrected count of zero, and the statistics are compared
     - none
   * - reserved descriptor bits, opcodes and the order of the admission checks
     - ``test-top-desc-fields-*``: every reserved bit set on reads, start-at-soft reads and encodes, each job compared with the model, 16 bad opcodes, tag in use, invalid and bad code combined, a refused descriptor followed in the same burst by a job with its tag, and 12 refused descriptors beside 63 jobs in flight that leave ``STATUS`` at 64 after a 64th job
     - none
   * - a tag free exactly at its completion's write response
     - ``test-top-tag-reuse-*``: the next descriptor of a tag held until 0 to 8 cycles after the previous job's response, for jobs ending OK, UNCORRECTABLE, NAND_ERROR, ABORTED, encodes, refusals and soft reads, which must be admitted, and with the response held instead, a descriptor that must end TAG_IN_USE while ``CQ_TAIL`` does not count the held entry
     - none
   * - completions of jobs that end early
     - ``test-top-early-fields-*``: NAND errors at the default read, at each retry and inside the soft group, with the iterations, weights and best offset of the earlier decodes from the model, host write errors on hard and soft successes with every field exact and a corrected count of 0, and aborts before any sense and after one decode, every completion under the strict completion rule
     - none
   * - no fetch while ``CTRL.ENABLE`` is clear or after a fatal error
     - ``test-top-fetch-stop-*``: address bursts counted per ID with ``ENABLE`` clear (with and without jobs in flight), after a fetch error (beats from the erroring one on dropped, the job in flight still writing its payload) and after a completion write error (exactly one completion write, the other jobs writing their payloads)
     - none
   * - fatal errors with jobs in flight
     - ``test-top-fatal-edge-*``: a fetch error on the third beat of a burst, after which the two descriptors before it write their payloads and the others neither sense nor write, with ``SQ_HEAD`` and ``CQ_TAIL`` exact and no later fetch or completion write. A completion write error while three jobs are still sensing, after which they write their payloads, exactly one completion write is seen, and ``CQ_TAIL`` stays on the failed entry
     - none
   * - AXI reads and writes outstanding up to the limit
     - ``test-top-axi-limits-*``: host memory answers 1,500 cycles late, first to encode payload reads, then to read jobs' payload writes, then to both, and a port monitor requires the peak to reach exactly 8 reads and 8 writes and never pass it. Then 40 mixed jobs run under random latency and backpressure, every payload and completion compared with the model
     - none
   * - submission ring wrap and the completion phase
     - ``test-top-sq-wrap-*``: rings of 4 entries wrapped 30 times by 120 hard, retry, soft, encode and refused jobs submitted one to three at a time, at least 10 completions out of submission order, each entry checked at its write for its slot, its phase and the room firmware released
     - none
   * - completion ring full
     - ``test-top-cq-full-*``: firmware holds ``CQ_HEAD`` with the ring full while 36 and then 64 read and encode jobs are admitted, ``CQ_TAIL`` holds, no descriptor is admitted and no sense issued once no slot is free, and on resume every completion is written once with its phase, encode jobs in admission order. ``test-top-cq-full-encode-*``: 24 encode jobs and 16 read jobs behind them are all admitted while the ring is full
     - none

The register, reset, abort, flip and time-out rows above were added after an audit of the interface specification's sections Reset, Abort, NAND channel time-out, Registers and Where requests meet against the existing checks, written without reading the RTL. ``test-top-reset-keep-*`` failed at first: reset cleared the retry and soft tables and the LLR tables, which the specification keeps. The host interface now keeps them, and its unit test checks them after a reset. The audit also found that the specification did not say whether the time-out counter restarts in a cycle of the block's own stall with a request offered. It restarts, as the testbench's reference had taken it, and the specification says so now. Each new check was shown to fail once on a copy with a fault planted in the scenario's input or expectation.

A second audit, again without reading the RTL, went through the sections Descriptor, Completion entry, Status codes, Job flow, Encode jobs, Host memory rings, Tags, AXI4 manager, NAND channel streams, Code table, Hard decoder, Soft decoder, Soft read and Statistics, and added the rows above for record fields, band bounds, rewrites, mixed flips, soft configuration edges, time-out statistics, write errors, fatal errors, reserved descriptor bits, tag reuse, completions that end early and stopped fetches. ``test-top-ct-rewrite-enterprise`` and ``test-top-flip-mixed-enterprise`` failed at first in the hard decoder's done handshake checker. The shared bank table let a report of the other bank that completed behind the report on show take its place while ready was low. The report on show now keeps first place until it is taken, the hard decoder's unit test holds results back to reach the case, and the bank control's proof asserts the payload stable (``done_stable``, with F17).

A third audit, also without reading the RTL, took the host side to its limits and the recovery walk to the edges of the job flow. It added ``test-top-axi-limits-*``, ``test-top-sq-wrap-*``, ``test-top-cq-full-*``, ``test-top-cq-full-encode-*``, ``test-top-stall-refused-*`` and the ``test-top-walk-*`` targets, and the interface specification now states the outcomes that it found missing (an abort with the sense offered, the step and best offset of a job ended early, when the retry table and wide threshold are read, refusals behind a full completion ring and how outstanding bursts count). ``test-top-cq-full-encode-*`` failed at first. Admission handed encode jobs to the encode path through a queue of four, so with the completion ring full, 15 waiting encode jobs stopped admission with 49 job slots free, which the specification's rule for fetches does not allow. The queue now has one entry per tag, and both tests pass. ``test-top-walk-waiting-*`` and ``test-top-walk-written-step-*`` failed at first as well. A job aborted while its group's first sense waited in the sequencer's request stage, behind another job's request held on the port, still issued that sense, and a ``SOFT_CFG`` write during a soft group gave its later senses the new step. The request stage now drops a first sense whose job is aborted before the combiner takes it, and the soft step is latched with the center sense. Both pairs of tests pass.

Read flow and decoders
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - item
     - top-level tests and how they reach it
     - cover points
   * - default read, up to 8 retries, budget rule, stop after default
     - ``test-top-retry-*`` (success at the default read and at each retry from 1 to 8, budgets of 7, 4 and 1), ``test-top-plant-*``, ``test-top-soft-*`` (budgets that leave no room, room for 3 and for 7 senses)
     - ``cover_seq_retry_ok``, ``cover_seq_stop_default``, ``cover_seq_status_uncorrectable``
   * - soft reads of 3 and 7 senses, chosen by syndrome weight and budget
     - ``test-top-soft-*``, ``test-top-soft-start-*``, ``test-top-soft-mixed``, ``test-top-uc3-stress-enterprise``
     - ``cover_seq_soft_group_3``, ``cover_seq_soft_group_7``, ``cover_seq_soft_ok``, ``cover_seq_start_soft``
   * - LLR tables by page type, sense count and (enterprise) wordline group, written during a group
     - ``test-top-soft-tables-*``. Each page is chosen so that the tables a wrong choice would use decode it otherwise. ``test-top-widest-mixed`` writes a 16-entry table of its own for every page type and wordline group and compares the channel LLRs of every group with the model, and ``test-top-widest-written`` writes ``LLR_WIDEST`` during a group
     - none
   * - soft merge of up to 15 senses into region indices and ones counts
     - every soft read test, whose decodes and payloads follow the model's merge and mapping of every sense. ``test-top-soft-erasure-*`` and ``test-top-soft-saturated-*`` place hand-made bits in the weakest and the strongest regions. ``test-comb`` and ``test-comb-widest`` check every lane's LLR, the region counts and the ones counts at the combiner port, cut senses included, and five top-level tests compare the channel LLRs at the combiners' outputs (see Tests)
     - none
   * - bank grants for the hard decoder and every soft core, round robin between streams and cores, two output buffers
     - ``test-top-soft-mixed`` (both streams into both soft cores, with hard decodes between), ``test-top-traffic-*``, ``test-top-miscorrect`` (two failed checks in one job, which would hold both output buffers). ``test-disp`` fails when a waiting stream sees more than two groups of the other stream start first, or when the soft groups of the two cores differ by more than a factor of 3, and requires every decoder to be drained
     - ``cover_disp_free_wait``, ``cover_disp_write_stall``
   * - hard decoder, model-exact, and its 600 cycles per default codeword at three iterations
     - every hard read test. ``hdec-top-cycles`` fails above 600 cycles per codeword, and measured 504
     - ``cover_hdec_converged``, ``cover_hdec_iteration_limit``, ``cover_hdec_stopped``
   * - soft decoder, model-exact, and its 1,700 cycles per default codeword at five iterations
     - every soft read test. ``sdec-top-cycles`` and ``sdec-top-cycles-enterprise`` fail above 1,700 cycles per codeword and core, and measured 1,147 and 1,109.8. The 2,000 codewords of the first acceptance part run in ``test-sdec``, ``test-sdec-b`` (2,041)
     - ``cover_sdec_converged``, ``cover_sdec_iteration_limit``, ``cover_sdec_stopped``
   * - fixed point within 0.3 dB of the floating-point model
     - model only, ``make sdec-sweep`` outside CI
     - none
   * - the same on the 15-sense channel, with the gain over the 7-sense path printed
     - model only, ``make sdec-sweep-widest`` outside CI (8 minutes on two processes): 3.780 dB against 3.682 dB, gap 0.098 dB, and 0.041 dB better than the 7-sense path's 3.822 dB
     - none
   * - a 15-sense group of the default code in 15 x 144 beats plus a fixed latency, with no stall of the combiner's own
     - ``comb-cycles``, also run by ``test-comb-widest``: 2,168 cycles against a bound of 2,168 taken from the 3-sense group's latency of 8, which the testbench limits to 16 cycles of its own choosing, and 0 stalls
     - ``cover_comb_group_widest``
   * - every width of the 15-sense read, each fallback and a saturated offset
     - ``test-seq``, ``test-top-widest-*``
     - ``cover_seq_width_widest``, ``cover_seq_width_fallback``, ``cover_seq_width_fallback_narrow``, ``cover_seq_wide_fallback``, ``cover_seq_start_widest``, ``cover_seq_start_fallback``, ``cover_seq_start_fallback_wide``, ``cover_seq_start_fallback_narrow``, ``cover_seq_offset_saturated``, ``cover_seq_soft_group_15``, ``cover_comb_widest_error``
   * - recovery of retention-aged pages, at least 99% at 1.0%
     - ``test-top-uc3-client``, ``-enterprise`` run the first 100 pages of the set and compare every page with the model. Each page is one read job with its retries and budget, so the block alone chooses every retry and soft read. ``test-top-uc3-widest`` runs the same pages in the 15-sense flow. The rate is checked over all 1,000 pages by ``make uc3-enterprise``, ``make uc3-widest`` and ``make uc3-model`` outside CI, in the enterprise build only, because the 3-bit soft input needs the 7-sense read
     - ``cover_seq_soft_ok``
   * - bank flips between jobs, queued jobs keeping their code
     - ``test-top-flip-*`` (jobs held at the NAND while the flip takes effect and three more queued behind a disabled fetch, all before the flip point, refused writes, a rewritten code with no stale copy), ``test-top-soft-flip-*``, ``test-top-enc-flip-*``. The two banks hold codes that differ in their shifts, so a job that decodes or encodes with the other bank's code fails its comparison with the model, and the soft scenario requires that each group decodes otherwise under the other code. ``test-top-flip-mixed-*`` flips three times while jobs of the old bank are in flight on every stream, with codes of other sizes at the same indices. ``test-ct`` checks the flip point and the job counts at the unit
     - ``cover_ct_flip``, ``cover_ct_write_refused``, ``cover_ct_invalidate``
   * - encode on write, H c = 0 and parity equal to the model, line rate
     - ``test-top-enc-*`` (every code, each buffer compared with the model's codeword and H c = 0 checked in NumPy by ``sc_encode.py``), ``enc-top-cycles``, ``test-enc`` (parity and CRC against the model, H c = 0 in NumPy), ``rank-check`` (full rank of every parity part with galois)
     - ``cover_enc_output_stall``, ``cover_enc_input_gap``, ``cover_disp_write_stall``
   * - statistics
     - ``test-top-stats-*``, ``test-top-stats-live-*``, ``test-top-stats-reset-*``. Every counter, histogram and soft-read record is compared with the statistics model, which is fed the model's region histogram of each soft read, so the records and suggested offsets also check the combiner's histograms
     - ``cover_stats_snapshot_only``, ``cover_stats_clear``
   * - code record fields
     - ``test-top-ct-fields-*``: copies of the family's codes with hard limits of 3, 12, 20 and 255, soft limits of 0 and 1, channel weights 1 to 3, other band bounds (one of 0, one above 4,095) and flip thresholds, and min-sum offsets that differ by iteration up to 23 iterations. The generator requires that each copy decodes some page otherwise than its original code and that a hard decode reaches 15 iterations. Every completion and statistics register is compared with the model
     - none
   * - band bounds at the syndrome weight
     - ``test-top-hdec-bands-*``: one of B1, B2 and B3 equals a page's initial weight and the other two are 8,191, with other thresholds per band. The generator requires that the decode changes when the bound is one higher
     - none
   * - a bank rewritten under the same code indices
     - ``test-top-ct-rewrite-*``: hard, soft and encode jobs use bank 1, then bank 0 with other codes at the same indices. Bank 1 is rewritten with other shifts and sizes and flipped back while bank-0 jobs are held. Every job is model-exact and every encoded codeword passes H c = 0
     - none
   * - flips with both banks in flight on every stream
     - ``test-top-flip-mixed-*``: hard and start-at-soft reads of both banks, whose indices hold codes of other sizes, run together on every stream across three flips
     - none
   * - wide threshold and soft step edges
     - ``test-top-soft-cfg-*``: the wide threshold equals the best initial weight and one below it, with budgets of 8 and 9, so it decides both the last retry and the group size, and one threshold has bit 12 set. Soft steps of 0, 0x55, 0x80 and 0xC8 and default offsets near the ends of the range make group and suggested offsets wrap. The generator requires the sense count each case gives
     - none
   * - statistics around time-outs
     - ``test-top-stats-tmo-*``: a hard page cut in mid-page, soft groups cut at their center and at their last sense, and a group after a failed hard read. No decode or record is added, and every register but ``STATS_SENSES`` (a range for caught jobs) equals the model's
     - none
   * - abort against a sense on the port
     - ``test-top-walk-client``, ``test-top-walk-enterprise``: the default read's sense on each stream, a first retry's sense and a soft group's center sense, each aborted while offered with ready low and again after acceptance before the first beat. The request is never withdrawn, ABORTED comes only after every accepted sense is answered with its fields exact, a soft group is sensed whole, and a job behind on the same stream and the tag reused at the completion response finish equal to the model
     - none
   * - soft read center, wide choice, soft wide flag and retry budget
     - ``test-top-walk-client``, ``test-top-walk-enterprise``: centers chosen from failing reads with ties, a converged read that the checker refused and reads of initial weight 0, the best weight at the wide threshold minus one, at it and plus one with 7, 6 and 3 senses left, start-at-soft jobs at budgets 31 to 1 with and without the wide flag, stop-after-default, and 8 retries cut by the budget after every count from 0 to 8, with every sense's offset, position, group and order checked against the model
     - none
   * - abort of a job whose first sense waits behind another job's request on the port
     - ``test-top-walk-waiting-*``: a job on the same stream as a request held with ready low is aborted while its own request waits inside the block, and must complete ABORTED with no sense issued
     - none
   * - a soft step written during a soft group
     - ``test-top-walk-written-step-*``: ``SOFT_CFG`` is written while a soft group's center sense is held on the port, and every pair of the group must still lie at one step from the center
     - none
   * - a widest threshold written before the deciding read's last beat
     - ``test-top-widest-written-held``: the stream is held with ready low until the deciding read is offered, first a retry after the default read's last beat and then a default read, and ``SOFT_WIDEST`` is written before the hold is released. The threshold raised from 300 to its reset value must give 7 senses, and lowered back to 300 it must give 15. The generator requires that the old value gives the other width in each case
     - none
   * - refused descriptors behind a full completion ring
     - ``test-top-stall-refused-*``: with the ring full and every job slot free, ``SQ_HEAD`` stops after exactly four refusals, and every entry is written once when firmware consumes again
     - none

Recovery sets
-------------

Two seeded sets of 1,000 plant pages of the default code run through the whole read flow, in the model alone and in the RTL in ten slices of 100 pages. The testbench compares every completion and every payload with the model, so a slice passes only when the RTL matches the model on each of its pages. The first set (``dv/tb/uc3.py``) reads every page at 1.0% at the default offset with one retry and the default tables, and the model recovers every page of it.

The second set (``dv/tb/uc3_stress.py``) is made so that every step of the flow decides some of its pages. The page type of page i is i mod 4 and its wordline group is (i div 4) mod 4. Each page draws its class from a seed of its own, so that adding a class leaves the conditions of the other pages unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - class
     - share
     - page
   * - aged
     - 90%
     - default read at 1.5 to 2.5%, wear (the fresh rate) drawn log-uniform from 1e-5 to 0.9 times that rate, and the retention that gives the default rate
   * - light
     - 8%
     - default read at 0.05 to 0.3%, near the reach of the hard decoder
   * - foreign
     - 2%
     - holds the sum of its codeword and another codeword of the code, which is a codeword whose CRC field does not match its payload, half of them at the light rates

The plant's noise at these rates never brings a decode to another codeword, so the foreign pages stand in for a miscorrection: every decode that converges on them reaches a codeword that only the CRC rejects.

Every job has 5 retries and a budget of 10 senses. The tables below are written before the jobs. Each LLR table is the plant's Gaussian model of its page type (half gap and soft step of the page type) at a design rate, scaled by 2, rounded and clipped to 15 like the default tables. The design rates are picked so that no two tables of one sense count share a page type or a wordline group. The client build reads group 0 only.

.. list-table::
   :header-rows: 1
   :widths: 12 26 12 14 36

   * - page type
     - retry offsets 1 to 5
     - soft step
     - wide threshold
     - design rate of groups 0 to 3
   * - 0
     - -3, -6, -9, -12, +3
     - 6
     - 700
     - 0.61, 0.88, 1.3, 1.8%
   * - 1
     - -4, -8, -12, -16, +4
     - 5
     - 900
     - 0.84, 1.2, 1.7, 2.5%
   * - 2
     - -3, -6, -9, -12, +3
     - 4
     - 800
     - 1.1, 1.7, 2.4, 3.5%
   * - 3
     - -4, -8, -12, -16, +4
     - 7
     - 1000
     - 0.68, 0.94, 1.3, 1.8%

The model sorts the pages by their outcome. A page recovered by 7 senses is decoded again with 3 senses at the same center to tell whether it needed the 7.

.. list-table::
   :header-rows: 1
   :widths: 16 42 21 21

   * - kind
     - outcome
     - enterprise
     - client
   * - default
     - recovered by the default read
     - 46
     - 46
   * - retry
     - recovered by a retry
     - 121
     - 121
   * - soft3
     - recovered by a 3-sense soft read
     - 518
     - 710
   * - soft7
     - recovered by a 7-sense soft read that 3 senses would also recover
     - 188
     - 0
   * - soft7_only
     - recovered by a 7-sense soft read only
     - 85
     - 0
   * - miss
     - not recovered, no decode converged to a wrong codeword
     - 26
     - 107
   * - miscorrect
     - a hard or soft decode converged to a codeword that fails the CRC
     - 16
     - 16

``make uc3-stress-model`` prints these counts and every page that is not recovered, and fails when a table clash is found, when the enterprise build has no page of a kind or no soft read of either size, or when a page of the CI slice has changed kind. The CI slice (``test-top-uc3-stress-client`` and ``-enterprise``) lists pages by their kind in the enterprise build: 4 default, 6 retry, 5 soft3, 5 soft7, 10 soft7_only, 5 miss and 3 miscorrect pages. Of the last, page 25 is miscorrected by the hard decoder at its default read and at two retries and then by its soft read, and pages 52 and 59 by a 7-sense and a 3-sense soft read. The generator stops when a listed page is of another kind.

The figures of the harder set are below. Recovery has no target for this set, because the 99% of the requirements is that of the first set.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - figure
     - enterprise
     - client
     - make target
   * - recovered, model
     - 958 of 1,000 (95.8%)
     - 877 of 1,000 (87.7%)
     - ``make uc3-stress-model``
   * - recovered, RTL
     - 958 of 1,000 (95.8%), 16 CHECK_MISMATCH, 26 UNCORRECTABLE, every page equal to the model
     - 877 of 1,000 (87.7%), 16 CHECK_MISMATCH, 107 UNCORRECTABLE, every page equal to the model
     - ``make uc3-stress-enterprise``, ``make uc3-stress-client``
   * - RTL run time, shared machine
     - 73 minutes
     - 32 minutes
     - ``make uc3-stress-enterprise``, ``make uc3-stress-client``
   * - CI slice of 38 pages
     - 30 recovered, 3 CHECK_MISMATCH, 5 UNCORRECTABLE, every page equal to the model, 2.3 minutes
     - 20 recovered, 3 CHECK_MISMATCH, 15 UNCORRECTABLE, every page equal to the model, 4.6 minutes
     - ``make test-top-uc3-stress-enterprise``, ``make test-top-uc3-stress-client``

The enterprise build's 15-sense flow runs on the same pages (``uc3_stress.WIDEST`` and the scenario ``uc3_stress_widest``). Firmware writes ``SOFT_WIDEST`` with the widest threshold equal to the wide one and 15-sense steps of 3, 3, 2 and 2 by page type, and ``LLR_WIDEST`` with the generator's 16-entry tables of each page type and wordline group at the group's design rate. The plant has no wordline groups, so the tables of the four groups of a page type differ only by that rate. Each job has a budget of 18 instead of 10, because a 15-sense read needs 15 senses left after its retries. A page that the 7-sense flow reads with 7 senses then reads 15 at the same center after the same retries. The target of the feature is that this flow recovers at least as many pages as the 7-sense flow, with the RTL equal to the model on every page.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - figure
     - enterprise, 15-sense flow
     - make target
   * - recovered, model
     - 964 of 1,000 (96.4%), against 958 for the 7-sense flow: 6 pages gained (131, 137, 219, 584, 939, 976) and none lost. 300 of the 833 soft reads use 15 senses
     - ``make uc3-stress-model``
   * - recovered, RTL
     - 964 of 1,000 (96.4%), 16 CHECK_MISMATCH, 20 UNCORRECTABLE, every page equal to the model, the misses printed
     - ``make uc3-stress-widest``
   * - RTL run time, shared machine
     - 11 minutes with three slices at a time (``make -j3 uc3-stress-widest``)
     - ``make uc3-stress-widest``
   * - CI slice of 38 pages
     - 32 recovered, 3 CHECK_MISMATCH, 3 UNCORRECTABLE, every page equal to the model, 56 s, against 30 recovered by the 7-sense flow
     - ``make test-top-uc3-stress-widest``
   * - first set, model
     - 1,000 of 1,000 with the 15-sense read programmed, every soft read of 15 senses, so the set stays above 99%
     - ``make uc3-model``
   * - first set, RTL
     - 1,000 of 1,000, every page equal to the model, 10 minutes with two slices at a time (``make -j2 uc3-widest``)
     - ``make uc3-widest``
   * - first set, CI slice of 100 pages
     - 100 of 100, every page equal to the model, about 2 minutes, on seeds 1, 2 and 3
     - ``make test-top-uc3-widest``

The first set's 15-sense flow (the scenario ``uc3_widest``) keeps the set's offsets, retry, budget of 31 and 3- and 7-sense tables. Firmware writes ``SOFT_WIDEST`` with a widest threshold of zero and the default 15-sense steps of 3, 3, 2 and 2 by page type, and ``LLR_WIDEST`` with the generator's default 16-entry table of each page type in every wordline group. Every page is then read with 15 senses after its default read and retry, 17 senses in all. The generator stops when its outcome of a page differs from that of ``make uc3-model`` in status, senses, final weight or offsets. ``make uc3-widest`` lists every page whose RTL status differs from the model's with its seed, and fails then, below 99% or below the pages that the model recovers in the 7-sense flow. A ``SOFT_WIDEST`` step of 4 instead of 3 for page type 0, written into a copy of the slice's command file, failed the CI slice on the offsets of the first job's senses. The set's scenario sets no AXI latency or backpressure and a fixed NAND latency, so another seed changes only the payload buffer addresses and the power-up state, and the CI slice took 339,556 cycles on each of the three seeds.

The 7-sense set was run again in RTL on this release (``make uc3-stress-enterprise``, ten slices one after another, beside other builds): 958 of 1,000 pages recovered, 16 check mismatches and 26 uncorrectable, the RTL equal to the model on every page, as in release 1.0.

The client build's run of the harder set was taken again on this release as well (``make uc3-stress-client``, ten slices one after another beside a layout run). It recovered 877 of 1,000 pages, with 16 check mismatches and 107 uncorrectable, and every slice passed its comparison of completions and payloads with the model, as in release 1.0. The pages recovered by the default read, a retry and a 3-sense soft read were 46, 121 and 710, as the model sorts them, and the 123 pages not recovered are those that ``make uc3-stress-model`` prints for the client build, with the same status, sense count and final weight. The client build's run of the first set (``make uc3-client``, 15 minutes) recovered all 1,000 pages with a 3-sense soft read after the retry, and the RTL was equal to the model on every page. The enterprise build's run of the first set, taken again on this release (``make uc3-enterprise``, 15 minutes beside other runs), recovered all 1,000 pages with a 7-sense soft read after the retry, and the RTL was equal to the model on every page.

Coverage
--------

``make coverage`` measures how much of the design the test list exercises. It builds every simulator of ``make test`` again in ``build/coverage`` with ``COVERAGE=1``, which adds Verilator's line and user coverage (``--coverage-line --coverage-user``) and gives every simulator run its own data file. The test list runs through ``scripts/run_tests.sh`` as in ``make test``, the data files are merged with ``verilator_coverage --write``, and ``dv/coverage/report.py`` prints the figures. The summary is written to ``build/coverage/report/summary.txt`` and the uncovered lines of each unit to ``build/coverage/report/uncovered-<unit>.txt``.

The target fails when a test fails, when a test that passed wrote no data, when the merged data cannot be parsed, when a cover point is absent from the data, or when an exclusion matches no line. A figure under its target or a cover point that was never hit is printed as a missed target and fails the target as well.

Verilator's line coverage places a point on every block of statements and on every arm of an ``if``, a ``case`` and a conditional operator, so its figure is the line and branch figure. It is taken over the design files in ``rtl/`` only, without testbenches and bound checkers (``*_sva.sv`` and ``rtl/bind``), and testbench and model files carry no counters (``dv/coverage/coverage.vlt``). A point is hit when any instance hit it, in either build and in any test. The target is 90 % of the points of every unit (``rtl/<unit>``) and of the whole design. The bound checkers' own figures are printed in a table of their own and are not part of the target.

Exclusions
~~~~~~~~~~

Points that cannot run by design are listed in ``dv/coverage/exclusions.txt``, one rule a line, with the module, then either a function or the signal that a case statement's default arm assigns, and the reason. A rule names code rather than a line, so it follows its code when lines move. They are default arms of cases that already name every value of their state, and constant functions that the simulator evaluates during elaboration. A rule that matches no place, more than one place or no coverage point fails the report. An excluded point that is hit counts as covered and is reported, because its reason is then wrong.

Cover points
~~~~~~~~~~~~

The scenarios of the test plan that can be seen at a unit's ports are ``cover property`` statements at the end of the unit's bound checker, named ``cover_<unit>_<scenario>``. Those that only the testbench sees (a completion status of the host interface, a stream reaching its time-out) are ``cover property`` statements in ``grl_tb_top``, named ``cover_tb_<scenario>``. Verilator keeps user cover points of the testbench files although their line coverage is off. ``dv/coverage/points.txt`` lists the 67 points with the plan item each stands for, and every one must be hit.

Twelve of them belong to the 15-sense read. ``cover_seq_soft_group_15`` is a sense of a 15-sense group taken by the combiner, beside the release 1.0 points of 3 and 7 senses (``cover_seq_soft_group_3`` and ``_7``), and ``cover_comb_group_widest`` and ``cover_comb_widest_error`` show a 15-sense group merged whole and one ended by an error or a time-out. ``cover_seq_width_widest`` is a 15-sense read chosen after the hard steps, ``cover_seq_start_widest`` a start-at-soft request of 15 that is granted and ``cover_seq_offset_saturated`` a 15-sense offset clipped at either end. Six points stand for the fallbacks:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - cover point
     - case
   * - ``cover_seq_width_fallback``
     - weight above the widest threshold with fewer than 15 senses left, read with 7 senses
   * - ``cover_seq_width_fallback_narrow``
     - weight above the widest threshold with fewer than 7 senses left, read with 3 senses
   * - ``cover_seq_wide_fallback``
     - weight above the wide threshold and not above the widest one, with fewer than 7 senses left, read with 3 senses
   * - ``cover_seq_start_fallback``
     - start-at-soft request of 15 given 7 or 3, in either build
   * - ``cover_seq_start_fallback_wide``
     - start-at-soft request of 15 given 7
   * - ``cover_seq_start_fallback_narrow``
     - start-at-soft request of 15 given 3

``cover_seq_width_fallback_narrow``, ``cover_seq_wide_fallback`` and ``cover_seq_start_fallback_narrow`` are counted in the enterprise build only, because the client build reads 3 senses whatever the budget. ``make test-seq COVERAGE=1`` hits each of the six. ``test-seq`` also requires each fallback with counters of its own, as it requires start-at-soft requests of 15 given none and offsets clipped at each end apart, and it fails when one of them was not reached. The hits of a point are summed over its instances, both builds and every test. They are read from the merged data, because Verilator 5.052 returns 0 from ``get_coverage()`` and ignores ``binsof``.

Results
~~~~~~~

The clean-clone run of ``.ci/run`` on this release (commit 16894a2) measured the figures below over the 224 tests of the list, and every one of the 67 cover points was hit. The bound checkers, counted apart, were at 96.7 % or more in every unit.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - unit
     - points counted
     - points excluded
     - hit
     - coverage
   * - ``rtl/chk``
     - 133
     - 12
     - 132
     - 99.2 %
   * - ``rtl/comb``
     - 119
     - 0
     - 119
     - 100 %
   * - ``rtl/common``
     - 161
     - 11
     - 160
     - 99.4 %
   * - ``rtl/ct``
     - 101
     - 2
     - 100
     - 99.0 %
   * - ``rtl/disp``
     - 242
     - 3
     - 242
     - 100 %
   * - ``rtl/enc``
     - 188
     - 0
     - 186
     - 98.9 %
   * - ``rtl/hdec``
     - 280
     - 1
     - 279
     - 99.6 %
   * - ``rtl/hif``
     - 526
     - 0
     - 526
     - 100 %
   * - ``rtl/sdec``
     - 427
     - 1
     - 418
     - 97.9 %
   * - ``rtl/seq``
     - 213
     - 0
     - 212
     - 99.5 %
   * - ``rtl/stats``
     - 106
     - 0
     - 106
     - 100 %
   * - ``rtl/top``
     - 1
     - 0
     - 1
     - 100 %
   * - whole design
     - 2,497
     - 30
     - 2,481
     - 99.4 %

The coverage phase took 19.0 minutes with five tests side by side (``TEST_PARALLEL=5``), beside the other CI phases.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 70 deliberate test bugs, half on control lines: 30 drawn once across the units, then rows for each unit or soft-read change when its tests first passed, and ten drawn from the lines that the 15-sense read added to the combiner, the sequencer, the host interface and the statistics unit (``dv/mutants/README.rst``). ``make mutants`` applies each to its own copy of the repository and runs the test named in its row. The results of the last run are given in the README's measured results. Six rows are proved equivalent: five loop bounds past the end of an array, and M46. M12, M15 and M18 had left the table when the soft read rewrote their lines, and are back with their original faults.

M07 and M27 are waived, with their reasons in ``dv/mutants/waived.tsv``. M07 adds a clear of the hard decoder's corrected-bit total in idle cycles, and the total is read only during a drain, which clears it first. M27 changes the reset value of the checker's load code, which every load start overwrites before it is used.

M13 runs a loop over the job table's tags one past the end. It is proved equivalent, because the extra pass writes nothing.

M46 changes the reset value of the combiner's LLR table, and its sequential proof (``dv/mutants/comb_table.sby``) shows that the value is never read, in the client build and, with the 15-sense merge, in the enterprise build (``prove_widest``). The proof takes the sequencer's sense order as given, and also the time-out registers' write rules. In that order a group's senses come back to back in position order from its center, and none comes after a fault ends the group. The register rules are a non-zero limit and a clear refused while a caught job remains. The sequencer's bound checker asserts the order in every simulation (``group_contiguous``), and the register rules are tested at the top level, but no proof covers them. The proof's checker repeats the combiner's table load condition, so the two must be changed together.

Formal
------

``make formal`` runs the SymbiYosys jobs of ``dv/formal``, one ``.sby`` file per unit, through ``dv/formal/run.sh``. Each job reads the unit's RTL unchanged with ``read_slang`` and places it in a harness (``grl_<unit>_formal``) that drives every input freely, holds reset in the first cycle only and states the properties as immediate assertions. A proof with ``abc pdr`` is unbounded. A proof by k-induction in ``smtbmc`` with yices is unbounded as well once the induction step passes at the depth given. A cover job per unit reaches the case each bound is about, so the assumptions are known to leave it reachable. A job that fails, times out or ends undecided fails the target. The same properties are written as concurrent assertions in the unit's bound checker, so every simulation checks them too. In simulation the FIFO checker compares every word with a model queue instead of following two marked words. The soft decoder's prefetch queue has its own bound checker (``grl_sdec_issue_sva``): no push when full, no pop when empty, the count within its four entries and equal to the transfers, and every fetched edge issued once and in order. In the host interface, ``grl_hif_bus_sva`` checks the fetch and completion address requests and the encode read request between its blocks with the valid/ready rule, the one-beat skid entry of the write arbiter, and the three queues whose room is reserved before the push (write order, encode jobs, encode done). The combiner's bound checker (``grl_comb_sva``) asserts that the table latched at a group's center sense equals, one cycle later, the ``LLR_WIDEST`` table of the group's page type and wordline group for 15 senses, and otherwise the ``LLR`` table of its page type, sense count and wordline group placed at entries 8h + a in the enterprise build (``table_latched_from_source``). Each of these assertions was shown to fail once on a copy with a fault planted in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 44 14 12 6 6

   * - unit and task
     - property
     - size
     - engine
     - depth
     - time
   * - ``grl_fifo``, ``fifo depth1`` to ``depth4``
     - two marked words of any value come out once each, in push order, each at the head exactly when the words ahead of it are gone; count, full and empty follow the handshakes exactly
     - 2 bits wide, depth 1, 2, 3 and 4
     - ``abc pdr``
     - none
     - 6 s
   * - ``grl_hif_admit`` with ``grl_hif_tags``, ``hif_tags tags64``
     - a held tag is never admitted and is refused as tag in use, a refusal names a held tag, a tag is held exactly from its admission to its release, a released tag is free on the next cycle, the job count equals admissions less releases
     - 64 tags
     - ``smtbmc`` yices
     - 12
     - 3 s
   * - ``grl_hif_admit`` with ``grl_hif_tags``, ``hif_tags tags8``, ``tags16``
     - the above, and the job count equals the number of held tags, which with the free tags make up the pool
     - 8 and 16 tags
     - ``smtbmc`` yices
     - 12
     - 10 s
   * - ``grl_disp_bank``, ``disp_bank soft``, ``hard``
     - every bank state legal, a bank leaves the free state only by a grant and takes the grant's tag, the owner's tag is kept until the bank is free again, a stopped result puts its bank into release, a bank is free within 6 cycles of entering release, not counting cycles in which the decoder holds off a command
     - 2 banks, hard and soft
     - ``abc pdr``
     - none
     - 3 s
   * - ``grl_seq_rr``, ``seq_rr width3`` to ``width8``
     - one grant, to a requester, with its index; a request held is passed over by at most WIDTH - 1 grants to others, so it is granted within WIDTH cycles when every cycle advances
     - 3, 4, 5 and 8 requesters
     - ``abc pdr``
     - none
     - 5 s
   * - ``grl_hif_admit``, ``grl_hif_tags`` and ``grl_hif_cpl``, ``hif_job prove``
     - a completion entry from the job path is written only for a held tag and only once for each admission, a tag is released only after its entry's write response, an abort of a tag not in flight is counted as ignored, and no abort of a tag not in flight or with its completion offered reaches the sequencer
     - 2 tags in use (of 64), entry queue 2, response queue 2
     - ``abc pdr``
     - none
     - 48 s
   * - ``grl_code_table``, ``ct_flip prove``
     - the active bank changes only in the cycle the submission head equals the tail recorded when the flip was accepted (at once on an empty ring), or two cycles after a ring size write with a flip pending, a flip request made while one is pending is refused, and no edge-list or record write is accepted into the active bank, the bank of a pending flip or a bank with a job in flight or starting. The harness keeps the submission ring as the host interface does, with the tail only advanced
     - 64 tags, 2 banks, rings of up to 8 entries
     - ``abc pdr``
     - none
     - 37 s
   * - ``grl_hdec``, ``hdec_own prove``
     - a bank leaves the free state only by a first column and takes its tag, the tag is kept until the bank is free, the core runs, writes decisions and finishes only on a decoding bank, the drain reads only a draining bank, a load and the core never write the same bank in one cycle, and a report names its bank's owner
     - 2 banks, datapath cut
     - ``abc pdr``
     - none
     - 53 s
   * - ``grl_disp_obuf``, ``disp_obuf prove``
     - a buffer leaves the free state only by an allocation and takes its tag, the tag is kept until the buffer is free, the write engine reads only the buffer it writes out, its write command names that buffer's owner, a fill never meets a read of the same buffer, and a write done frees at most one buffer
     - 2 buffers
     - ``abc pdr``
     - none
     - 34 s
   * - ``grl_seq``, ``seq_job own``
     - a completion is offered only for a job in flight, so at most once for each acceptance, and never while a sense of the job is outstanding, its decode or check is awaited, or its output buffer or payload write is held
     - 2 tags, one stream
     - ``smtbmc`` yices, k-induction
     - 4
     - 6 s
   * - ``grl_seq``, ``seq_job budget``
     - the senses taken by the combiner never exceed the job's budget
     - 2 tags, one stream
     - ``smtbmc`` yices, k-induction
     - 4
     - 7 s
   * - ``grl_seq``, ``seq_job timed``
     - with answers within the stated waits, each sense is taken within ``SENSE_TIME`` cycles of the job's acceptance or its previous sense, and the completion within ``SENSE_TIME + FINISH_TIME`` cycles of the last
     - 2 tags, one stream
     - ``smtbmc`` yices, k-induction
     - 12
     - 21 s
   * - ``grl_seq``, ``seq_job total``
     - from the two bounds above and the budget bound, taken as assumptions, a job completes within ``(budget + 1) * SENSE_TIME + FINISH_TIME`` cycles of its acceptance
     - 2 tags, one stream
     - ``smtbmc`` yices, k-induction
     - 2
     - 4 s
   * - ``grl_sdec_banks``, ``sdec_banks prove``
     - every bank state defined and a done report pending only in the done state; a first column lands only in a free bank and later columns only in the bank they load; one decode per load, started only on a queued bank whose code copy is ready while the core is idle; one drain per load, after the done report is taken; a bank is freed once per load, after its done report, and claimed again only after that; a stop of a queued bank leaves it done with a stopped report of no iterations, a stop of the decoding bank reaches the core, and a stop of any other bank leaves it to its own transitions; an offered done report keeps valid and its payload until it is taken
     - 2 banks
     - ``abc pdr``
     - none
     - 10 s (2 s CPU)
   * - ``grl_sdec_issue``, ``sdec_issue hazard``
     - a column with a posterior write in flight, or whose write landed in the cycle before, is read only in the cycle its next write lands, and exactly such a read takes the forwarded write
     - 2 columns, FIFO of 2 words, rows of up to 2 edges, lists of up to 4 edges
     - ``abc pdr``
     - none
     - 16 s (3 s CPU)
   * - ``grl_sdec_issue``, ``sdec_issue limits``
     - an edge issues only while fewer words than the FIFO depth are issued and not popped, and a layer's first edge only while fewer than 3 layers are open
     - as above
     - ``abc pdr``
     - none
     - 7 s (1 s CPU)
   * - ``grl_sdec_issue``, ``sdec_issue rows``
     - edges leave issue in whole rows, each with the first flag and place in its row that the edge list gives
     - as above, prefetch queue of 2, iteration limit up to 2
     - ``smtbmc`` yices
     - 20
     - 32 s (9 s CPU)
   * - ``grl_sdec_slots``, ``sdec_slots fifo``
     - the words written to the message FIFO and not popped never exceed its depth, a pop takes only a word whose write has landed, and only words that issue sent are popped
     - FIFO of 2 words, rows of up to 2 edges
     - ``abc pdr``
     - none
     - 21 s (6 s CPU)
   * - ``grl_sdec_slots``, ``sdec_slots layers``
     - a layer is closed only while open, and a finished layer in the min update moves to a slot before the next layer's first edge leaves A4
     - FIFO of 2 words
     - ``abc pdr``
     - none
     - 145 s (35 s CPU)
   * - ``grl_sdec_slots``, ``sdec_slots layers_deep``
     - as above
     - FIFO of 6 words
     - ``smtbmc`` yices
     - 20
     - 34 s (8 s CPU)
   * - ``grl_sdec_slots``, ``sdec_slots squash``
     - every posterior write, edge-sign write and commit belongs to work issued since the last squash, and none falls in the squash cycle
     - FIFO of 2 words
     - ``abc pdr``
     - none
     - 16 s (3 s CPU)
   * - ``grl_sdec_slots``, ``sdec_slots writes``
     - posterior writes land in the order their edges were issued, each of a column that has an issued edge not yet written (one edge, picked freely at issue, is followed to its write)
     - FIFO of 2 words
     - ``abc pdr``
     - none
     - 237 s (53 s CPU)
   * - ``hif_job cover``, ``ct_flip cover``, ``hdec_own cover``, ``disp_obuf cover``
     - the antecedents of the four job-path proofs above are reached
     - as above
     - ``smtbmc`` yices
     - 16, 12, 24 and 16
     - 6, 7, 56 and 2 s
   * - ``seq_job cover``, ``seq_job cover_timed``
     - both jobs hold senses at step 8, a job completes at step 11, a job completes with more than one sense of its budget taken at step 13, a first retry at step 14
     - 2 tags, one stream
     - ``smtbmc`` yices
     - 24
     - 20 and 17 s

The harnesses assume only what the neighbouring units guarantee, each of which a bound checker asserts in simulation. The completion path releases only a held tag. The dispatcher grants only a grantable bank, loads only a filling bank, takes only an offered result and starts no drain while a bank of the table drains. The decoder may hold off a command for any time. Both decoders of the product hold their command ready from the first cycle after reset, so there the release bound is 6 clock cycles. The bound is reached by the second bank, whose commands wait behind the first bank's. The time from a stop command to the decoder's stopped result belongs to the decoder and is not bounded here.

The job-path proofs run at the smallest size at which requests meet. Firmware uses two tags in the host interface proof, so two jobs compete for the completion queue and a tag can be refused as in use while its job runs. Both queues of ``grl_hif_cpl`` are two entries deep there, set through its ``QUEUE_DEPTH`` and ``TRACK_DEPTH`` parameters, whose defaults are the product's 4 and 8. The harness follows one tag, chosen freely at the start of the run, so the result holds for either tag. The sequencer and the encode path are modelled at their ports: a completion is offered only for a tag the sequencer or the encode path holds, stays offered until taken, and comes from the sequencer no sooner than three cycles after it accepted the job (its table and completion stages take four). The encode path takes an abort only for a tag it holds whose completion it has not offered. Aborts from APB are never in adjacent cycles, and a completion entry's write response follows its write.

The code table proof drives the register bus as the host interface does: one access at a time, held until ready, with ``SQ_TAIL`` unchanged during it. Every job starts on the active bank, ends on the bank it started on, and at most 64 are in flight. A flip is taken as accepted at its error-free response, and its point is the tail of that access.

The hard decoder proof cuts the bank arrays' read data, the code copies' edge lists and the syndrome weight to free values with Yosys ``cutpoint``. The datapath then leaves the model, while the bank table, the core's state machine and the drain keep every behaviour they have in the product, since the cut values may take any value in any cycle. The dispatcher is held to the rules its checker asserts: a first column only into a free bank, later columns only into the bank their tag is loading, and a drain or release only after the report was taken. The output buffer proof holds the drain, the sequencer and the host interface to the dispatcher checker's rules, and a job holds at most one buffer.

The sequencer proofs run on a copy of ``grl_pkg`` with 2 tags (``TAG_W`` of 1), which ``dv/formal/run.sh`` makes by the same substitution as the tag pool's copies, with one stream. Two tags are the smallest table in which two jobs compete for the stream, the buffer commands and the completions, and the cover tasks show that the sequencer runs at that size: both jobs hold senses at once at step 8, a job completes at step 11, a job completes with its whole budget of more than one sense taken at step 13, and a first retry is taken at step 14. The harness (``grl_seq_job_formal``) follows every tag. The host interface admits only a free tag with a budget of 1 to 31 senses, a legal retry count and stream 0, and sends no aborts in adjacent cycles. The per-page tables are free in every cycle, because with one stream they only reach the sense requests' offsets. A done event comes only while a sense of its tag is taken and not answered, and marks the last sense of a group exactly when the group's last position was taken and it is the only sense still out. A decode report comes only after a done event of the current read, with every pick of the job answered and the job waiting in its decode step or stopped, a check only after a converged or soft decode report in the decode step, and a write done only after a write command. The dispatcher shows the job busy from the done event of a group's last sense to its decode report, from a converged or soft report to its check, and while it holds the job's output buffer or payload write, so the decoder bank and the buffer are seen through that flag. A read cut short by the time-out or with a failed sense may end without a decode report, as the dispatcher has no whole page to decode. The stream may enter or leave its time-out in any cycle.

The ownership and budget properties are proved with every answer free in time. The time bound adds the waits below, each a harness parameter, and a wait counter per answer that the assumption holds to its limit. The NAND answers each tag within ``NAND_WAIT`` cycles of its previous answer or of the sense that found none outstanding.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - parameter
     - answer
     - value proved
   * - ``SENSE_WAIT``
     - the combiner takes an offered sense
     - 1
   * - ``NAND_WAIT``
     - the done event of a sense
     - 2
   * - ``DECODE_WAIT``
     - the decode report after the group's last done event
     - 2
   * - ``CHECK_WAIT``
     - the check report after a converged or soft decode report
     - 2
   * - ``OUTBUF_WAIT``
     - the dispatcher takes an offered buffer command
     - 1
   * - ``WRITE_WAIT``
     - the write done after a payload write command
     - 2
   * - ``CPL_WAIT``
     - the completion ring takes an offered completion
     - 1
   * - ``BUSY_WAIT``
     - the busy flag falls after the last of the above
     - 0

With ``G`` the largest group of a stream (3 senses with one stream, 7 with two) and ``S = SENSE_WAIT + 1``, the bounds are

* ``SENSE_TIME = (TAGS - 1) * G * S + 2 * S + NAND_WAIT + DECODE_WAIT + CHECK_WAIT + (TAGS - 1) * (OUTBUF_WAIT + 1) + 8``, the groups of the other tags ahead of the pick, the job's own pick and request stages, one read's answers, the buffer command of a failed check behind those of the other tags, and the registers and decide step between them, and
* ``FINISH_TIME = G * (S + NAND_WAIT) + DECODE_WAIT + CHECK_WAIT + TAGS * (OUTBUF_WAIT + 1) + WRITE_WAIT + BUSY_WAIT + TAGS * (CPL_WAIT + 1) + CPL_WAIT + 14``, a stopped group's answers, the decode and check still awaited, the buffer command and the completion behind those of the other tags, and the payload write.

At the size of the proofs these are 26 and 41 cycles. A retry's senses wait until the buffer command of its failed check is issued, and that command can wait behind one command of each other tag, each offered for up to ``OUTBUF_WAIT`` cycles. The first cycle of that wait falls in the decide step. The ``total`` task takes the two gap bounds of ``timed`` and the budget bound of ``budget`` as assumptions and proves by k-induction that the age of a job from its acceptance, less the cycles since its last sense, never exceeds its senses times ``SENSE_TIME``. A job of budget ``b`` therefore completes within ``(b + 1) * SENSE_TIME + FINISH_TIME`` cycles, 873 at the largest budget. The extra ``SENSE_TIME`` covers the last read's answers. A run on a copy without that term fails the induction step on ``completion_in_time``. It is not a row of the deliberate test bugs, because no change of the RTL can reach a task whose assumptions are all on the harness's own counters. The bound is not tight, and a shorter bound that still holds was not sought. Since ``timed`` and ``budget`` prove these assumptions, the completion bound holds whenever the answers keep to the stated waits.

The four tasks are proved by k-induction. The harness asserts, beside each task's properties, invariants that rule out the unreachable states the induction step would otherwise start from. They are true properties of the design and hold in every task:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - group
     - invariants
   * - table and records
     - a tag out of flight has a free entry with nothing staged, held or offered; an entry in flight has the harness's count of senses taken and the job's budget; the entry's outstanding count equals the senses out at the NAND plus the picks in the pick and request stages plus a done event in the input register
   * - groups and budget
     - the picks of a group never exceed its size, a group under way holds the pick stage, and the senses taken plus the picks in flight plus those of the group still to come never exceed the budget
   * - read order
     - a decode report is owed once every pick of a read is answered, a check is due only in the check step or while draining, a job in the check step awaits its check, a job with a buffer command pending is in its decide step, draining, or waiting to sense with no pick made, a stopped job (aborted or with a NAND error) leaves its read steps at its next event, and the decode report, the check, the buffer command and the payload write of a job follow one another
   * - completion
     - the sequencer's copy of the busy flags is the dispatcher's flags of the cycle before, a job in the completion step has exactly one completion in the pick or offer stage, and nothing of it is outstanding, staged or held
   * - waits (``timed``)
     - every wait counter within its limit, a job whose buffer command is offered to the dispatcher has made no more picks of its next read than the cycles the command has been offered, and the cycles since the last sense within a limit for each step of a job (``GAP_PICK`` to ``GAP_DRAIN_WRITE``), which the induction needs because a job can wait in some steps for longer than the induction depth

``own`` and ``budget`` also run ``abc pdr``, which is stopped once the induction passes. For a deliberate test bug the induction step fails with no trace from reset, and ``abc pdr`` finds the counterexample past the base case's 4 cycles. ``timed`` passes at a depth of 12 and fails the induction step at 8, and its base case of 12 cycles reaches its deliberate test bug. ``make formal`` runs all four with their two cover tasks. ``make formal-seq`` runs the same six tasks alone.

The sequencer's proofs found that a retry's check arriving before the buffer command of its failed check was issued overwrote that command, so the buffer would never have been freed. The harness follows one output buffer per tag, so a tag's next check must come only after the buffer command of its previous check was taken (``check_of_free_buffer``). The sequencer keeps a single pending buffer command in the job's entry, and a retry's senses wait until the buffer command of its failed check is issued (the sense picker passes over an entry with a command pending). A retry's check should therefore reach the table only after the previous command has left the entry, which is proved in the timed tasks and checked to a bounded depth in the others (below). In ``timed`` and ``cover_timed`` the rule is an assertion and is proved, because a command issued is taken within ``OUTBUF_WAIT`` cycles, long before the retry's read ends. In the other tasks the dispatcher may hold a buffer command for any time, the retry's check can arrive while the previous command still waits in the command register, and the rule stays an assumption. The sequencer loses no command there either, since the issued command is kept in the register and the new one is pending in the entry, but the harness records cannot follow two buffers of one tag. The product's dispatcher takes every buffer command in the cycle it is offered, and the bound checker asserts the rule in every simulation (``check_of_free_buffer``).

A bounded run of the untimed harness without the assumption, asserting only that a check never reaches an entry whose buffer command is pending, found no such check in steps 0 to 22 and was stopped in step 23 after 8 minutes. The same run on the sequencer without the sense picker's wait fails at step 21, with the dispatcher holding off the other tag's buffer command while the job retries, so that the check lands in the cycle the pending command is issued and the second buffer would never be freed or written. These runs are not part of ``make formal``, and no unbounded proof covers the untimed case.

The bound checker ``grl_seq_job_sva`` asserts the same properties in every simulation, each at every tag. Its sense-gap and completion time bounds use the formulas above with the longest wait of each answer seen since reset instead of the fixed waits (the buffer command's wait included in the sense gap), and ``TAGS`` of 64, so it holds the product's neighbours to the bound that the proof gives for waits that long. The unit testbench may send a decode report in the cycle of the group's last done event, which the checker accepts and the proofs do not.

Each job-path proof task has a deliberate test bug, listed in ``dv/formal/planted.tsv`` and under Deliberate test bugs below: F01 to F04 for the host interface, code table, hard decoder and output buffer proofs, and F05, F15 and F16 for the sequencer's ownership, budget and time proofs, and F17 for the soft decoder's bank control. ``make formal-planted`` applies each to a copy of ``rtl`` and ``dv/formal``, makes the reduced packages there and expects the proof to fail with a counterexample. F16 keeps the sequencer's copy of the busy flags at its reset value of all ones, so no job completes. It would break ``finish_in_time`` only 65 cycles after a job's last sense, and it is caught at step 2 by the invariant that the copy follows the dispatcher's flags.

The tag pool has no parameter of its own. At 64 tags neither solver finishes the population count within 5 minutes, so ``dv/formal/run.sh`` proves it on copies of ``grl_pkg`` with 8 and 16 tags and leaves it out of the 64-tag job. The arbiter is proved at up to 8 requesters, while the product instances have 64, where ``abc pdr`` did not finish in 150 s.

Soft decoder
~~~~~~~~~~~~

The soft decoder's bank control (``grl_sdec_banks``) is proved in a harness that stands in for the dispatcher, the core and the drain. The dispatcher sends a load's first column only to a bank shown free and its later columns to the same bank, and drains or releases only a done bank whose report it has taken, which are the port rules that ``grl_sdec_sva`` asserts. The core is busy from a start until any later cycle and reports its finish a cycle after, as ``grl_sdec_core`` does. The drain takes one bank at a time and may end at any cycle. That a released bank is freed at all depends on the dispatcher sending the command, so the proof shows that a bank is freed at most once per load and only after its report.

The core's issue stage (``grl_sdec_issue``) and its layer pipeline and slots (``grl_sdec_slots``) are proved apart, each with the other's proved properties as its assumptions. The issue proof assumes that the pipeline writes only columns with an edge in flight, pops only words that were issued and closes only open layers, which the slot proofs show. The slot proofs assume that issue keeps to the FIFO depth and the open-layer limit and sends whole rows in order, which the issue proofs show, the row order to 20 cycles only. Every assumption of either side is about what the other side did in earlier cycles, so the two sets of proofs together cover the joined control. Both harnesses drive the core's decode state freely: a start when idle, a squash at any cycle of a decode, a stop, and the decision of the iteration that lets phase B take the next iteration's first layer. The edge list is a free list of rows of two edges or more over the columns, whose last edge closes a row. The issue proofs take lists of up to 4 edges and iteration limits up to 2.

The sizes are set by the modules' parameters (``COLUMNS``, ``FIFO_DEPTH`` and ``PREFETCH`` of ``grl_sdec_issue``, ``FIFO_DEPTH`` of ``grl_sdec_slots``), whose defaults are the shipped sizes. Two columns and a FIFO of two words are the smallest size at which a read and a write of one column meet, which the hazard's cover task shows. At that size a finished layer never waits for a slot, so the layer properties are also checked with a FIFO of 6 words, where it waits within 12 cycles, to a depth of 20 cycles. At 4 words it did not wait within 29 cycles, and 5 words were not tried. ``abc pdr`` did not finish the layer properties at 6 words, nor the row order of the issued edges, in 5 minutes, so these two are bounded checks and not proofs. The row order is checked in every simulation by ``grl_sdec_layers_sva``.

Every proof has a cover task that reaches its antecedent: a start of either bank, a drain, a bank freed by each route, a stop of a queued and of a decoding bank; a read of a column with a write in flight; an issue at one below each limit; a row of the largest weight; a full FIFO and a pop of the word written last; a layer close, and at 6 words the open-layer limit and a finished layer waiting for a slot; a posterior write after a squash; the write of the followed edge while the other column has an edge in flight.

The properties are written again as concurrent assertions in ``grl_sdec_banks_sva`` (bound to ``grl_sdec_banks``) and ``grl_sdec_layers_sva`` (bound to ``grl_sdec_core``), which run in every soft decoder unit test and every top-level test.

Times
~~~~~

The times in the table come from three runs on a machine shared with other jobs. The soft decoder's are from one ``make formal`` run at a load several times the core count, in which the whole target took 660 s, 563 s of it for the soft decoder's 18 jobs, whose processes used 129 s of CPU time, with the cover jobs included. The sequencer's are from one ``make formal-seq`` run at a load of about 14. The others are from one ``make formal`` run at a load of about 25, in which the whole target took 310 s with the cover jobs included, 260 s of it in the tasks of the host interface, code table, hard decoder and output buffer proofs. In an earlier ``make formal`` run of 49 tasks at a load of 25 to 37, whose tasks took 1,539 s together, ``own``, ``budget`` and ``timed`` took 17, 22 and 167 s, before the sense picker waited for a pending buffer command. The formal phase's time in CI is given under CI time.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``dv/formal/planted.tsv`` lists one deliberate test bug per proof task of the job path and of the soft decoder. They are kept apart from ``dv/mutants/mutants.tsv``, whose script runs a simulation test per row. ``make formal-planted`` applies each to a copy of ``rtl`` and ``dv/formal``, makes the reduced packages there and runs the proof's task. A bug counts only when the task ends with a failed assertion, so an error or a time-out does not count.

.. list-table::
   :header-rows: 1
   :widths: 8 52 20 20

   * - bug
     - change
     - task
     - failing assertion
   * - F01
     - The completion path releases the tag of every written entry, a refusal's included
     - ``hif_job prove``
     - ``release_after_entry``
   * - F02
     - A flip records the submission head instead of the tail
     - ``ct_flip prove``
     - ``flip_at_point``
   * - F03
     - The hard decoder drains the wrong bank when only bank 1 waits
     - ``hdec_own prove``
     - ``drain_reads_draining_bank``
   * - F04
     - The output buffer's write command takes the tag of the previous buffer
     - ``disp_obuf prove``
     - ``command_names_owner``
   * - F05
     - The sequencer completes a draining job with a sense outstanding
     - ``seq_job own``
     - ``completing``, ``no_picks``, ``pick_phase`` (invariants)
   * - F06
     - A loading bank of ``grl_sdec_banks`` is queued by the last column of any bank's load
     - ``sdec_banks prove``
     - ``load_into_loading``
   * - F07
     - A read of ``grl_sdec_issue`` takes any write that lands in its cycle as forwarded, whatever its column
     - ``sdec_issue hazard``
     - ``read_waits_for_write``
   * - F08
     - A layer's first edge also issues at the open-layer limit
     - ``sdec_issue limits``
     - ``issue_within_open_layers``
   * - F09
     - An edge's place in its row is not advanced
     - ``sdec_issue rows``
     - ``issued_row_in_order``
   * - F10
     - A layer of ``grl_sdec_slots`` pops one word more than it holds
     - ``sdec_slots fifo``
     - ``fifo_pops_landed_word``
   * - F11
     - Every edge that leaves B1 closes a layer
     - ``sdec_slots layers``
     - ``close_of_open_layer``
   * - F12
     - A squash leaves the slots, the FIFO pointers and phase B as they are
     - ``sdec_slots squash``
     - ``write_of_live_edge``
   * - F13
     - B3 takes its edge from B1 instead of B2
     - ``sdec_slots writes``
     - ``write_in_issue_order``
   * - F14
     - A finished layer moves only when both slots are free
     - ``sdec_slots layers_deep``
     - ``finished_layer_kept``
   * - F15
     - The sequencer starts a soft read with two senses of the budget left
     - ``seq_job budget``
     - ``group_within_budget`` (invariant)
   * - F16
     - The sequencer's copy of the dispatcher's busy flags never falls once raised
     - ``seq_job timed``
     - ``busy_copy`` (invariant)
   * - F17
     - The bank table puts a newly completed report first while another is on show and not taken
     - ``sdec_banks prove``
     - ``done_stable``

In one run of ``make formal-planted`` each bug failed with the assertion listed, F01 to F04 within 4 to 75 s, F05 at step 8 after 191 s, and F06 to F14 in the soft decoder's own run. In a run of the sequencer's three rows on the harness with the buffer-command wait, F05 failed after 13 s, F15 after 18 s and F16 after 10 s. Each is caught by an invariant of the harness, which fails earlier than the property it supports. F17 failed after 3 s on ``done_stable``.

Client build against release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make equiv-client`` checks that the combiner, the statistics unit and the sequencer of the client build behave exactly as in release 1.0, cycle by cycle after reset, and that the combiner of the enterprise build does so too while no 15-sense group is read. ``dv/equiv/run.sh`` takes the release 1.0 RTL from the git history (commit ``089e4ed``) into ``build/equiv/old`` at run time and renames its modules and packages from ``grl_`` to ``old_``, so both releases elaborate together. One SymbiYosys job per unit and build places both copies in a harness (``grl_<unit>_equiv``) that holds reset in the first cycle and gives both the same inputs in every cycle. The combiner's jobs (``comb`` and ``comb_widest``) are proofs by induction in ``smtbmc`` with yices, which hold for every cycle after reset. The statistics unit's and the sequencer's jobs are bounded, and ``abc bmc3`` searches their first cycles for one in which the outputs differ. The target is outside CI because it needs the history. A missing history or tool, a difference, an error, a proof that does not close or a time-out fails it, and each job's line gives its mode, its verdict and the cycles it covers.

Every valid, ready, fault and status output is compared in every cycle, and a payload in every cycle in which its valid is high. The fields that release 1.0 did not have must be zero in the client build: the high bits of the sense request's position and group size (sequencer and combiner) and the upper eight region counts of the combiner's done record. The same holds for the combiner of the enterprise build. The inputs that release 1.0 did not have are free: the 16-entry tables of the combiner (read only by a 15-sense group), the descriptor's 15-sense flag and the page types' 15-sense step and threshold at the sequencer, and the upper eight region counts of a done record at the sequencer and the statistics unit. A 3-bit position or group size is widened with zeros for the current copy, as the client's sequencer drives it. The harness assumes the following of the unit's neighbours.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - unit
     - assumption
     - reason
   * - all
     - flops and memory words without a reset start at zero in both copies
     - each copy would otherwise start its payload flops at values of its own, which a compare under valid does not see but which stops the solver after a few cycles
   * - combiner, statistics unit
     - a hard read is a group of one sense, a soft read a group of 3 or 7, and the position lies below the group size
     - request layout of the section "Soft read" (the enterprise combiner is given no 15-sense group)
   * - combiner
     - every sense has 2 to 16 beats
     - every code has five beats or more, and shorter pages are admitted so that a whole soft group fits in few cycles (the region buffer needs two)
   * - combiner
     - a soft group comes whole and in position order, with one tag, page and geometry, and a group cut by a time-out is not resumed
     - section "Soft read"
   * - combiner
     - the fault clear comes only once the cut is over, and the time-out limit is not zero
     - section "NAND channel time-out" (a clear is refused while a caught job has not completed) and the ``NAND_TIMEOUT`` register
   * - sequencer
     - a job's tag is free, decode and check reports and write ends name a tag in use, and the combiner ends only senses it has taken, with at most 16 outstanding
     - the host interface, dispatcher and combiner
   * - sequencer
     - the high bits are compared only for a sense whose position lies below its group size
     - such a sense arises only from reports the product never sends, and both releases then send garbage

The combiner's harness asserts more than its outputs, so that the induction closes. Every flop of the current copy is asserted equal to its twin in release 1.0. A wider field must equal the narrower one padded with zeros (a queued sense's position and group size, and in the enterprise build a lane's count of agreeing pairs). An enterprise table entry or region count at 8h + a must equal that of release 1.0 at 4h + a, and be zero for a above 3. The sense queue and the column FIFO must hold as many entries as their pointers say, every queued sense must be one the harness admits, and consecutive queued senses must follow group order. The harness also tags each region buffer word with the position of the last soft pass through it, and no lane of the word may count more agreeing pairs than that position has merged. This last part is needed because the two releases pick different table entries for a lane whose stored count is 3 and whose last pair agrees, and only a group that does not come whole can store such a count. None of these assertions is an assumption, and each one is proved with the outputs.

The combiner is checked at 16 of its 256 lanes, on copies of both packages with ``NAND_BEAT_W`` of 16 and ``Z_MAX`` of 32, because at full width the model generation passed 9 GB and was stopped. Every lane runs the same logic, and only the ones and region counts sum across lanes. The region buffer has 16 words on these copies (``NB_MAX`` of 8), so pages have 2 to 16 beats. At its full 160 words the client proof had not closed after 25 minutes and was stopped. The buffer is addressed by the beat count in both releases, and every word runs the same logic, but a difference that needs a page of more than 16 beats would not be seen. ``make lockstep-comb`` runs pages of up to 20 beats. The statistics unit and the sequencer are checked at full size (one stream, 64 tags).

A cover task on each combiner harness (``comb_cover`` and ``comb_widest_cover``) and on the sequencer's (``seq_cover``), in ``smtbmc`` with yices, shows that the assumptions admit what is compared. In the combiner of either build a soft group's first column comes out at cycle 9 and its done record at cycle 14. In the sequencer the first sense request comes out at cycle 6, and no completion is reached within 8 cycles. The statistics unit has no cover task, and its events and register requests are free apart from the request layout. The figures below are from one run of ``make equiv-client`` with its limit of 1,800 s a job (``EQUIV_TIMEOUT``), on a machine shared with a layout run.

.. list-table::
   :header-rows: 1
   :widths: 22 34 14 10 20

   * - job
     - configuration
     - cycles checked
     - time
     - result
   * - ``grl_comb``
     - ``WIDEST`` = 0, 16 lanes, region buffer of 16 words, pages of 2 to 16 beats
     - every cycle (induction over 2 steps)
     - 540 s
     - PASS, proved
   * - ``grl_comb_widest``
     - ``WIDEST`` = 1 with no 15-sense group, otherwise as above
     - every cycle (induction over 2 steps)
     - 436 s
     - PASS, proved
   * - ``grl_comb_cover``
     - as ``grl_comb``
     - 15
     - 15 s
     - both covers reached
   * - ``grl_comb_widest_cover``
     - as ``grl_comb_widest``
     - 15
     - 15 s
     - both covers reached
   * - ``grl_stats``
     - one stream
     - 18
     - 442 s
     - PASS, no difference in cycles 0 to 17
   * - ``grl_seq``
     - one stream, 64 tags
     - 8
     - 571 s
     - PASS, no difference in cycles 0 to 7
   * - ``grl_seq_cover``
     - as ``grl_seq``
     - 8
     - 47 s
     - cover reached

A proof covers every cycle, but only the inputs the assumptions admit and only the package copies it was built on. The statistics unit's and the sequencer's checks are bounded and say nothing beyond the cycles listed, and the sequencer's stops before any completion. Their solver time roughly doubles with every further cycle (the sequencer's eighth cycle took about 440 s in ``abc bmc3``). A run of the sequencer's check in ``smtbmc`` with yices, aimed at 12 cycles, had not finished its seventh cycle after four minutes and was stopped, and no induction has been tried for the sequencer. A bounded check of the combiner's outputs alone, without the internal assertions, stopped at 10 of 15 cycles in 900 s in ``abc bmc3``, and ``smtbmc`` with yices was no faster. On a copy of ``grl_comb_map`` with the region match inverted (a deliberate test bug, applied by hand at a region buffer of 4 words and not part of the target), the client proof failed in its induction step, and a bounded run of the same harness found the column LLRs apart at cycle 9.

Three differences were found while the harnesses were built, and each one needs inputs that the neighbours never send. A statistics unit given a soft sense of group size 0 ends the group in release 1.0 (3-bit arithmetic) and not in the current RTL (4-bit). A combiner whose fault is cleared while a cut group still has senses queued finishes that group from region buffer words its dropped senses never wrote, in both releases, and the two copies then read their own start values. A sequencer given reports for tags it does not hold sends a sense at position 7 of a 3-sense group, which today's RTL sends as position 15. The host interface moved its tables into a module of its own with one more APB wait state, so it is not cycle-equal, and no transaction-level check of it has been built.

``make lockstep-comb`` runs the combiner of this release beside that of release 1.0 in simulation for 400,000 cycles on each of seeds 1 to 3, with random pages of 5 to 10 columns at either circulant size (3 to 20 beats), 3- and 7-sense groups beside hard reads, data-channel backpressure, error, tag and last-flag faults on the data channel, time-outs with their clears and LLR table writes. Every output of the two copies is compared in every cycle, and the column data of every column without the error flag. ``dv/equiv/lockstep.sh`` takes the release 1.0 package and combiner from the git history as ``dv/equiv/run.sh`` does, so it is outside CI too. The client combiner (``WIDEST`` = 0) and the enterprise combiner given no 15-sense group were equal to release 1.0 in every cycle of the six runs, which held about 33,000 senses and 100,000 columns a run in the client build. On a copy with the region match of ``grl_comb_map`` inverted the first run failed at cycle 70.

``make rel10-top`` runs the enterprise top of release 1.0 beside that of this release on the command file of ``test-top-widest-release10``, so that the release 1.0 outcome of that test is also taken from release 1.0 itself rather than from the model alone. ``dv/equiv/rel10.sh`` extracts release 1.0 whole from the git history into ``build/rel10/old`` and builds its enterprise testbench with its own makefiles. A trace module is bound into ``grl_tb_top`` of both testbenches, and it writes every APB transfer, every AXI write burst and data beat, and every accepted NAND request. This release's generator writes the command file once, with the test's seed, and both simulators run it with the same simulator seed. Each testbench's die model serves its own top, with requests of 65 bits in release 1.0 and 67 bits in this release. The script adds a statistics snapshot and reads of every statistics register of release 1.0 after each of the scenario's two groups of jobs, in both runs. In release 1.0's copy of the script, the reads of ``ID`` expect version 0x01. The addresses of ``SOFT_WIDEST`` are unmapped in release 1.0, so there its reset-value reads expect PSLVERR with zero data and its one write (page type 2) expects PSLVERR. The script lists the lines it converted in ``build/rel10/run_old/converted.txt``.

The script compares the completion entries matched by cookie, in every field but the phase bit, and every other host memory write by address, data and strobes. It also compares the requests of each stream in order (the two high bits of this release's requests must be zero), the register accesses in order, and the testbenches' notes. The accesses of the interrupt handler, the completion consumer and the submitter (``INT_STATUS``, ``CQ_HEAD`` and ``SQ_HEAD``) are left out of the register comparison, because their number follows the timing. Three differences are expected, and each run lists them: the ``ID`` version, the ``SOFT_WIDEST`` answers, and the sense count (3 or 7) in bits 15:12 of word 4 of a statistics record, which release 1.0 reads as zero. Any other difference fails the target, and so does a failed run of either testbench, a build error or a missing history. The target is outside CI because it needs the history.

In the runs of ``make rel10-top`` (seed 1, simulator seed 1), both testbenches passed their own checks, and the two releases agreed in all 24 completion entries, 816 payload beats, 332 sense requests, 193 register reads and 2,148 register writes, apart from the expected differences. The completions came in the same order. The first sense request of the first group of jobs came 108 cycles later in this release than in release 1.0, that of the second group 218 cycles later, and the run took 151,209 cycles against 150,991. This matches one added wait state on each of the 108 accesses to the retry, soft, table and ``SOFT_WIDEST`` registers ahead of each group and the two ``SOFT_WIDEST`` accesses between the groups. The comparison was also run on copies of the traces with one value changed: the iterations and the cookie of an entry, one payload bit, the offset of a request and its high bits, ``STATS_SENSES``, and a record's sense count set to 15. It failed on each of the seven copies. The target passed again on seed 1 after its trace module moved into a file of its own (``dv/equiv/grl_rel10_mon.sv``), and on scenario seeds 2 to 5 (``make rel10-top REL10_SEED=n``), each with 24 equal completion entries, 816 equal payload beats and 332 equal sense requests and only the expected differences.

Elaboration
-----------

``make elab`` checks the two decoder cores alone and each build around them, in Yosys after ``read_slang``. The cores (``grl_hdec`` and both settings of ``grl_sdec``) are flattened and checked for latches, combinational loops, undriven and multiply driven nets, and each fails if any output bit depends combinationally on an input bit, that is, if a path from an input port to an output port passes no flop. Yosys selects whole wires and cells, so the cells between the two cones are mapped to single-bit gates on single-bit wires before the cones are taken again, and a wide bus that mixes flopped and combinational bits is not reported. Each build is then flattened with the cores as black boxes and given the same checks. No path through a core is combinational, so a loop of a build cannot pass through a black box, and the two steps together find every loop that the flattened build would show. ``opt_clean`` is left out, because it once crashed Yosys on the flattened enterprise build and the checks do not need it.

``make elab-plants`` shows that the method reports a loop that runs from the dispatcher through the hard decoder and back (found in the core's own run), a loop between the sequencer and the combiner, and a latch in the host interface's encode write path. These are deliberate test bugs in copies of the RTL under ``build/elab-plants``, listed in ``dv/mutants/elab_plants.tsv``. Yosys-slang builds a signal that an ``always_comb`` block leaves unassigned on some path as a combinational loop through that signal rather than as a latch cell, so such a latch is reported by the loop check. Any latch cell that the frontend does build is refused by the latch check. ``make elab-plants`` is outside CI, and it reported all three planted bugs in one run in an earlier release.

Running the checks
------------------

The test command is ``make ci``, which ``.ci/run`` calls after installing what it needs. It runs the five CI phases (``make lint``, ``make coverage``, ``make formal``, ``make elab`` and ``make mutants``) side by side through ``scripts/ci.sh``, each with its own log in ``build/ci``. It closes with each phase's verdict and wall time, and fails if any phase fails or does not run. ``CI_PHASES`` picks some of the phases.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what it does
   * - ``make lint``
     - Verilator ``-Wall`` and slang on both builds, and on both builds with the RAM wrappers' macro bodies and the macro models. Every RTL, testbench and formal harness file must be in Verible's default format (``verible-verilog-format --verify``)
   * - ``make coverage``
     - every unit and top-level test in one run with line, branch and cover-point counters, with a closing count and the figures per unit (Coverage)
   * - ``make test``
     - the same test list without counters, with a closing count
   * - ``make formal``
     - the SymbiYosys proofs and cover tasks of ``dv/formal`` (Formal)
   * - ``make formal-seq``
     - the sequencer's six tasks of ``make formal`` alone
   * - ``make formal-planted``
     - each deliberate test bug of ``dv/formal/planted.tsv`` on a copy, its proof expected to fail
   * - ``make elab``
     - the elaboration checks (Elaboration). On each build it also checks the stores kept through reset (code-table records and edge-list RAMs, ``RETRY``, ``SOFT_CFG``, ``LLR`` and ``LLR_WIDEST``) with ``scripts/reset_stores.ys``, which fails if a store is not found or if the input cone of its write address and data reaches a flop with an asynchronous reset other than its named write enable
   * - ``make elab-plants``
     - the elaboration on copies of the RTL holding deliberate test bugs, each of which must be reported
   * - ``make mutants``
     - the deliberate test bugs of ``dv/mutants/mutants.tsv``, each on a copy (Mutants)
   * - ``make regress``
     - the top-level tests on other seeds (Other seeds)
   * - ``make rank-check``
     - full rank of every code's parity part with galois, H c = 0 in NumPy (also in ``make test``)
   * - ``make hdec-sweep``
     - frame error rate of the hard decoder model against raw bit error rate
   * - ``make sdec-sweep``
     - fixed-point and floating-point soft decoder models on binary-input AWGN, Eb/N0 at frame error rate 1e-2, about 30 minutes
   * - ``make sdec-sweep-widest``
     - the same on the 15-sense channel beside the 7-sense path, about 8 minutes
   * - ``make uc3-model``, ``make uc3-client``, ``make uc3-enterprise``, ``make uc3-widest``
     - the first recovery set of 1,000 aged plant pages through the model and through the RTL (Recovery sets). The RTL runs took 10 to 15 minutes each on this release
   * - ``make uc3-stress-model``, ``make uc3-stress-client``, ``make uc3-stress-enterprise``, ``make uc3-stress-widest``
     - the harder recovery set of 1,000 pages through the model and the RTL, about an hour a build
   * - ``make test-sdec-macros``, ``make test-top-macros-client``, ``make test-top-macros-enterprise``
     - the soft decoder testbench and two top-level scenarios on the RAM wrappers' macro bodies with the macro models. Each simulator build takes 4 to 6 minutes

The five CI phases are ``make lint``, ``make coverage``, ``make formal``, ``make elab`` and ``make mutants``, and the other targets run outside CI. Synthesis, layout and gate-level targets are given in the Layout document.

Test runs
~~~~~~~~~

``make coverage`` runs the whole test list once with Verilator's line and user coverage, so one run gives both the closing count and the figures. Every top-level test of a build shares one simulator, and the tests of a unit testbench share that testbench's simulator (``test-sdec``, ``test-sdec-b``, ``test-sdec-rows`` and ``sdec-cycles`` share one, as do ``test-hdec`` and ``hdec-cycles``, ``test-enc`` and ``enc-cycles``, and the RAM tests). The first test to need a shared simulator builds it under a lock while the others wait, so no test list has to be built ahead. The longest tests and the first users of the large builds start first (``TEST_FIRST`` in the Makefile), ``TEST_PARALLEL`` at a time (6 by default). A test that has no result within ``TEST_TIMEOUT`` seconds (2,400 by default) fails, and a top-level simulation has its own limit.

The simulators compile their run-time code at ``-O1`` and the code that runs once at ``-O0``, with no machine-specific flags. The C++ compiler goes through ccache, with its cache in ``build/ccache``, which the mutant copies share.

The long runs keep their full size in CI. The 2,000 random soft codewords run as two halves of 1,000 side by side (``test-sdec``, ``test-sdec-b``), and the recovery tests run 100 pages of the first set and 38 of the second. The whole sets run outside CI.

CI time
~~~~~~~

CI runs ``bash .ci/run`` on a clean clone with 8 cores and 23 GB and must finish within 120 minutes. ``make ci`` starts the phases together in four lanes, because they share no files. The coverage run holds five tests at a time (``TEST_PARALLEL=5``), the mutant phase three rows with four compile jobs each (``MUTANT_JOBS=3``, ``MUTANT_BUILD_JOBS=4``), the elaboration two runs at a time (``ELAB_PARALLEL=2``) in a lane of its own, and the fourth lane runs lint and then formal.

One run of ``.ci/run`` on a clean clone of commit 16894a2, with an empty HOME, took 55.0 minutes (``make ci`` reported 3,279 s). For about 13 minutes of it the machine also ran three gate-level runs of 1.2 GB and two cores each. The phases took:

.. list-table::
   :header-rows: 1
   :widths: 46 22 10 22

   * - phase
     - make target
     - lane
     - minutes
   * - lint, both builds with either RAM body, and Verible's format
     - ``make lint``
     - 4
     - 16.9
   * - formal, 55 tasks
     - ``make formal``
     - 4
     - 21.7
   * - elaboration, the three cores alone and both builds around them, with the check of the stores kept through reset
     - ``make elab``
     - 3
     - 33.7
   * - tests with coverage, 224 tests
     - ``make coverage``
     - 1
     - 54.7
   * - mutants, 70 rows
     - ``make mutants``
     - 2
     - 35.7

An earlier run of release 1.1 (commit 03f5bd8) took 22.0 minutes, with 6.0, 7.6, 7.4, 21.9 and 13.2 minutes for the same phases and 217 tests, and release 1.0 took 19.2 minutes. Each phase has grown, and which tests account for the coverage lane's growth is not measured.

The coverage lane was the longest.

Weaknesses
----------

These checks are weaker than the others, and are listed here rather than hidden.

The interface specification gives no completion bound for a job outside the time-out, so the tests outside ``test-top-tmo-*`` check only that every job completes within the limit of the wait that follows its submission. The sequencer's checker asserts a completion bound from the budget in every simulation (``completion_in_time``), but it is taken with the longest waits of the neighbours seen so far, so a neighbour that stops answering shows only as a job that never completes. The recovery rate is checked only outside CI, on the whole set, and the CI slices check that every page equals the model.

The first recovery set does not separate the options, because the model recovers it whole with 3 senses and without retries, and the second set was made for that. The second set's miscorrections all come from its foreign pages, and its LLR tables follow the plant's symmetric Gaussian model, so no table has sides of different strength.

The records and edge lists held in the decoders' local code copies are not compared with the code table by an assertion. The checkers compare only the copies' tags, the copy each bank and decode uses, and the setup taken from a record, so a wrong word in a copy shows only as a decode that differs from the model. In the product it cannot produce wrong data reported as OK, because the checker tests every result against its own edge lists and the CRC before completion.

The RAM tests' check that an undefined read is undefined is statistical. Verilator has no X, so an X read gives a random value, and a case fails when more than a quarter of its undefined reads equal the old word.

The host interface proof assumes that the sequencer offers no completion within two cycles of acceptance, because an abort for a job that is still offered is held and sent two cycles after the job is accepted. With completions allowed one cycle after acceptance, the proof found such an abort reaching the sequencer after the job's completion had been taken, without being counted as ignored. This cannot happen in the product. The sequencer's input register, table and two completion stages take at least four cycles, and its checker asserts in every simulation that no completion is offered within three cycles of acceptance (``no_completion_after_accept``) and that an abort reaches the sequencer only for a job in flight (``abort_before_completion``). The encode path's own completion and abort rules are not part of that proof.

The sequencer proofs take the dispatcher's busy flag to fall, for a read cut short by the time-out or with a failed sense, when the last of the waits it stands for ends. A completion while the flag is raised is asserted against in every simulation (``complete_when_idle``).

A bank or output buffer of the dispatcher is always owned by a tag (``tag_busy_covers_bank``, ``tag_busy_covers_buffer``), and the sequencer holds that tag's completion until the dispatcher holds nothing for it. Losing one would leave its job without a completion, which every top-level test reports. Each decoder also keeps its own bank table, and a bank is granted only when both tables show it free. The dispatcher's checker asserts in every simulation that a decoder shows a bank busy for at most 4 cycles after the dispatcher has freed it (``decoder_free_bounded``). The decoders take at most one cycle, and the bound is looser because the dispatcher unit test's decoder models free a bank a few cycles late.

The sequencer unit test accepts, for a job that was in flight while its stream was in fault and had no sense cut, either its normal completion or the NAND_ERROR completion of a job stopped before its next sense, because the test does not follow the sequencer's picks. Jobs with a cut sense are checked exactly, and the top-level time-out tests check every job against the time-out rules of the reference model.

The clear test keeps a caught job from completing by a full completion ring. A clear is refused while a caught job still holds a decoder bank, because the caught bit stays set until the job's completion is offered and a completion waits until the dispatcher holds nothing for the job. The tests reach that case only when the firmware model's first clear happens to come early enough, and no test requires it.

``test-seq-grid`` places the lowest weight of a job on one of its reads drawn at random, and a short budget may never reach that read, so some pairs of weight and budget are reached on some seeds only. Each seed's run still covers every plan line, and the model replays whatever was reached.

The statistics unit's snapshot taken while jobs complete is checked at the top level only in the bits that cannot change during the snapshot, and counter saturation is checked only in the unit test.

A reset pulse shorter than a clock period is tested only with the block idle (``test-top-reset-edge-*``). The handshake checkers in Verilator take their reset at clock edges, so to them a pulse between two edges in mid-traffic would look like a valid withdrawn without a transfer. The block itself is reset by the pulse, because the reset synchronizer clears its flops asynchronously and holds ``rst_sync_n`` low until the third clock edge after the pulse, and every unit takes its reset from ``rst_sync_n``.

The top-level abort tests reach the stages after the last sense (decoding, draining, checked) by timing, and cannot observe the stage inside the block. The host interface unit test's job bench runs the client build only and has no encode cases, so the encode path and the enterprise build's job handling are tested at the top level only. Its register bench runs both builds.

Verilator 5.052 does not ignore a write to a part-select that starts past the end of a packed value, as the language requires. It wraps the start index and can write into the next element of an unpacked array, so the testbenches fill a multi-dimensional packed value through a flat vector.

The firmware model's strict completion rule (no corrected count unless the status is OK, no step other than 15 without a sense, no step beyond the job's retries and no senses beyond its budget) is switched on by the host-side scenarios only. The older tests compare NAND_ERROR and ABORTED completions by tag, status and cookie, and a HOST_WRITE_ERROR completion without its corrected count, while ``test-top-early-fields-*`` and ``test-top-write-errors-*`` compare every field of such completions with the model. The specification does not define the best offset of a job that ended before any decode, so those tests leave it out. ``test-top-widest-nand-error`` compares it for start-at-soft jobs with the model's value, the center of the group. An encode payload read on the fetch's ID would pass the host memory model, which checks read IDs only against their region.

``grl_pkg`` reads the code record words through packed structs (``rec_word0_t`` to ``rec_word7_t``), proved equivalent with Yosys to the bit slices they replaced at the product's sizes. Their reserved fields have fixed widths, so a smaller ``COL_W``, ``M_ROWS_W``, ``ROW_W`` or ``SHORTEN_W`` would move the fields above it, and the record would no longer follow the interface specification's layout. No setting changes those widths. The layout runs' ``SHIFT_W`` of 6 narrows ``parity_shift``, the top field of word 1, which keeps its low bits in place as the slices did.

Testbench statements of the form ``if (...) statement;`` stay on one line, because Verible joins them again unless they get ``begin`` and ``end``. The top-level testbench's SystemVerilog keeps short local names (``a``, ``r``, ``w``, ``b``) and some bare bit positions of the descriptor and completion words. The unit testbenches and formal harnesses keep the design's own abbreviations (``col``, ``cmd``, ``rec``, ``cpl``, ``wr``) where a name follows a port, field or type of the RTL. Testbench modules are named ``grl_<unit>_tb``, and a testbench's other modules and included parts ``grl_<unit>_tb_<part>``. The six unit testbenches that were past 900 lines and the top-level firmware model keep their tasks in included parts by job, so each is still one module when elaborated.
