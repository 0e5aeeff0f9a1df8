Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. They worked concrete cases through it (operations meeting on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. The recomputed budgets close: the soft core needs about 1,140 cycles per default codeword at five iterations, the hard decoder about 490 at three, the checker is about 42% busy and the AXI write side about 49% busy in the enterprise build, and drain plus load (254 cycles) hides behind either decode. A second reading of the plan against the requirements followed. Every fault that could be shown is listed below with its fix.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - Two soft codewords back to back: loading bank 1 reset the one set of column rotation registers while bank 0 was mid-decode, so bank 0 read and drained with the wrong rotations.
     - high
     - One rotation file per posterior bank, reset at that bank's load, updated at the write, read by the drain.
     - ``test-sdec`` (alternating banks with different rotations, every iteration compared)
   * - A hard decode converges to a wrong codeword (CRC mismatch) and is drained into an output buffer that only a host write response could free. Two such steps hold both buffers and the block hangs.
     - high
     - The sequencer frees an output buffer at once when the check fails on a step that is not the job's last.
     - ``test-top-miscorrect``
   * - Abort or a NAND error while a bank fills or decodes: the bank was never freed, or the old result came back under a reused tag, or late writes of a stopped decode reached the next job's data.
     - high
     - Completion and tag release wait until the dispatcher reports that the job holds no bank or buffer and the sequencer counts no sense outstanding. A filling bank fills to the end of its page and is discarded. A stopped decoder frees its bank only when none of its writes can land.
     - ``test-top-abort-client``, ``test-top-abort-enterprise``, ``test-top-nand-error-client``, ``test-top-nand-error-enterprise``, ``test-seq``, ``test-disp``
   * - A soft decode converges in iteration 3 while layer 0 of iteration 4 is already reading. Its writes change the posteriors after the model stopped, or, if suppressed, its scoreboard bits never clear and the next codeword stalls.
     - high
     - A decode end squashes the speculative layer: no writes to posteriors, edge signs, row state or rotation files, and the scoreboard and FIFO are cleared.
     - ``test-sdec`` (the alternating group, in which a decode that converges early is followed at once by a new decode on the other bank, with every iteration and every drained decision compared)
   * - A Z = 256 code with shift 10 on a 512-lane shifter pulls lanes 0 to 9 from the unused upper half, so every Z = 256 encode and read fails.
     - high
     - The shifter takes Z. At Z = 256 each half is its own ring, and all rotation arithmetic is mod Z.
     - ``test-cshift``, ``test-hdec``, ``test-chk``, ``test-sdec``, ``test-enc`` (Z = 256 code)
   * - The encode source of K - S - 32 bits is 127 beats and 28 bytes. Reading 128 beats crosses the buffer end, and reading 127 drops 224 bits.
     - medium
     - An encode job works in place on one buffer of N - S bits, reads K - S bits, ignores the last 32 and writes back the CRC and the parity.
     - ``test-top-enc-edge-client``, ``test-top-enc-edge-enterprise``, ``test-top-enc-codes-client``, ``test-top-enc-codes-enterprise``
   * - Enterprise build: 3-sense and 7-sense reads of one page type share an LLR table, but region {h, 1} is strong with 3 senses and weak with 7.
     - medium
     - The LLR table is chosen by sense count as well as page type and wordline group.
     - ``test-top-soft-tables-enterprise``, ``test-comb``
   * - The encoder is rated at 512 bits per cycle but the 256-bit AXI port delivers about 227 payload bits per cycle at best when the whole codeword is written.
     - medium
     - In-place encode writes back only the CRC and the parity beats. The encoder unit sustains a column per cycle on its own ports, and an encode job runs at the AXI read rate.
     - ``enc-cycles``, ``enc-top-cycles``
   * - With R = 8 and a budget under 16, failing retries leave 3 to 6 senses, so the 7-sense read never runs.
     - medium
     - A retry runs only if the budget left after it is at least the soft read's need (7 when the build allows it and the best weight is above the wide threshold, 3 otherwise).
     - ``test-seq``, ``test-top-retry-client``, ``test-top-retry-enterprise``, ``test-top-soft-enterprise`` (budgets of 6, 8 and 12 with three retries allowed, where the retries stop early enough to leave the 7-sense read its room, and the test requires soft reads of both sizes after hard steps)
   * - The early-stop sign test compares phase B's new sign with phase A's old sign about 30 cycles earlier, which nothing stored.
     - medium
     - The message FIFO carries the old posterior sign of every lane.
     - ``test-sdec`` (the old-sign group, in which a posterior changes sign in one layer and changes back in a later layer of the same iteration, with every iteration's sign-change count compared)
   * - A reset in mid-traffic leaves a sense or an AXI read outstanding in the fabric. A new job reusing the tag then takes the old page or old descriptor beats as its own, and reports success.
     - high
     - The interface specification requires the host fabric and the NAND channel interface to be reset with ``rst_n`` and to discard every request outstanding at reset. The testbench models do so.
     - ``test-top-reset-client``, ``test-top-reset-enterprise`` (the test requires that its resets met a sense held by a die and an encode's payload read held by the host memory, and reuses the encode's tag after the reset), ``test-top-tags-reset-client``, ``test-top-tags-reset-enterprise`` (reset with 57 jobs in flight, then every tag reused, failing on any write or completion of a job from before the reset)
   * - Firmware flips the bank while descriptors wait in the submission ring for a free slot. They were fetched after the flip and ran with the new code, which depends on fetch timing.
     - high
     - A flip records the submission tail as its flip point and takes effect when admission reaches it, so descriptors submitted before the flip keep the old bank. A second flip is refused while one is pending.
     - ``test-ct``, ``test-top-flip-client``, ``test-top-flip-enterprise``
   * - An aborted encode job completes while its payload reads are outstanding. A new encode with the same tag takes the old beats, or late parity lands in a reused buffer.
     - high
     - An encode job keeps its tag until every read has returned, the encoder has discarded its codeword and no write remains, after an abort or a host read error alike. The rule is in the specification for the encoder.
     - ``test-top-enc-abort-client``, ``test-top-enc-abort-enterprise``, ``test-top-enc-errors-client``, ``test-top-enc-errors-enterprise``
   * - A long AXI write stall: encode jobs A, B and C back to back fill both accumulator sets while A's parity waits, and C accumulates over A's unsent parity.
     - high
     - An encode job reserves an accumulator set before its payload is requested and frees it when its last parity beat has been accepted.
     - ``test-top-enc-stall-client``, ``test-top-enc-stall-enterprise``
   * - A job that starts at the soft read has no initial syndrome weight, so neither its center nor its sense count is defined.
     - medium
     - Start-at-soft jobs take the center offset from the descriptor's soft center field and use 7 senses only when the descriptor's soft wide flag is set, the build allows 7 and the budget holds 7, and 3 otherwise.
     - ``test-top-soft-start-client``, ``test-top-soft-start-enterprise``, ``test-seq``

NAND channel time-out
---------------------

The time-out of a silent NAND die was reviewed against a die that never accepts, accepts and never answers, stops in the middle of a page or of a soft group, and meets an abort or a reset. Its findings and their fixes follow.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - The die sends 10 of the 129 beats of a hard read and stops. The job was to complete once it holds nothing, but its filling bank is freed only at the end of its group and the stream discards beats, so the bank, the tag and the code bank's job count are held for ever. Two such faults hold both hard banks, the data channel is held not ready, the counter pauses and the block hangs. A beat count that survived the fault would shift every later page.
     - high
     - Entering fault cuts the page on the wire. The filling bank is filled with columns in error and freed undecoded, the region buffer is released, the group is marked in error, and the stream's request records, queued senses, beat count and group position are dropped. A clear of the fault is refused until every caught job has completed.
     - ``test-top-tmo-midpage-client``, ``test-top-tmo-midpage-enterprise``, ``test-top-tmo-soft-client``, ``test-top-tmo-soft-enterprise``, ``test-top-tmo-clear-client``, ``test-top-tmo-clear-enterprise``, ``test-comb`` (mid page, mid group, mid final pass), ``test-seq``, ``test-hif``
   * - A sense is offered with the request channel not ready when the time-out fires. The job completes and its tag is reused, the reset channel takes the stale request, and its page returns as the new job's read with a valid CRC. A channel that never raises ready never starts the counter at all.
     - high
     - The counter also runs while a request is offered and not accepted, and entering fault withdraws the offered request. No sense is taken once the limit is reached, so a withdrawn request has always been on the port.
     - ``test-top-tmo-accept-client``, ``test-top-tmo-accept-enterprise``, ``test-comb`` (never accepts)
   * - Firmware aborts a job whose die went silent, before the time-out. The time-out then completes it as NAND_ERROR, so the abort has neither of its two specified outcomes.
     - medium
     - An abort taken before the completion is queued gives ABORTED, as for any other end of a job.
     - ``test-top-tmo-abort-client``, ``test-top-tmo-abort-enterprise``, ``test-seq``

The remaining cases of the review have their own top-level tests, each in both builds unless named otherwise: a die that accepts and never answers (``test-top-tmo-answer-*``), an early last flag and then silence (``test-top-tmo-early-last-*``), late beats of a cut page, which are taken and discarded (``test-top-tmo-late-*``), a reset during a fault with an access in the first cycle after it (``test-top-tmo-reset-*``), and, in the enterprise build, a fault of one stream while the other runs traffic (``test-top-tmo-other-stream``).

15-sense soft read
------------------

The 15-sense read of the enterprise build was reviewed against the architecture with the change and the release 1.0 interface specification, by a reviewer who had no part in the change, working cases through it. The recomputed budgets close: the combiner takes a 15-sense group of the default code in 15 x 144 beats at one beat per cycle, the region buffer is 160 words of 1,280 bits a stream, the sixteen 16-bit region counts and the 16-to-1 select fit the four existing count stages, the register space has room for the new tables, and 1 + 8 + 15 = 24 senses fit the 5-bit budget. Its findings and their fixes follow.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - Release 1.0 firmware on the enterprise build never writes the new widest threshold. Powered up as zero or unknown, every weight is above it, retries are skipped for a 15-sense need, and the read maps through an unwritten 16-entry table, so a page that release 1.0 recovered completes as UNCORRECTABLE.
     - high
     - The widest threshold and the 15-sense step sit in ``SOFT_WIDEST``, whose reset value puts the threshold above any syndrome weight and so turns the 15-sense read off.
     - ``test-top-widest-release10``, ``test-hif`` (reset value), ``test-seq`` (a page type left at the reset value)
   * - A center of +30 and a step of 20: pairs 5 to 7 of a 15-sense group wrap in the 8-bit offset to (-126, -70), (-106, -90) and (-86, -110). A weak bit near the center reads the same at both senses of those pairs, so it gets a high agreement count and a strong LLR.
     - high
     - The 15-sense read has its own step, and its offsets saturate at -128 and +127 instead of wrapping.
     - ``test-seq`` (centers and steps reaching both ends), ``test-top-widest-saturate``
   * - A budget of 15, R = 8 and a weight above the widest threshold: after the default read 14 are left, a retry would leave 13, fewer than 15, so no retry runs, and the soft read then cannot afford 15 and runs 7. Budgets of 9 to 15 lose their retries against release 1.0.
     - medium
     - The retry need is the width the soft read would choose with the budget left now, and 15 applies only while 15 are left.
     - ``test-seq`` (budgets 7 to 24 and R = 0 to 8), ``test-seq-grid`` (the same grid for every page type, replayed with the model), ``test-top-widest-budgets`` (budgets 17 to 14)
   * - Widening the position field to 4 bits in both builds moves every field of the client's NAND request, so a release 1.0 channel interface reads a retry offset of -20 as -40. In the enterprise build a 3-bit group size truncates 15 to 7, the group ends at position 6 and eight orphan senses follow.
     - medium
     - Position and group size are 4 bits inside the block, and the port carries them by build: the release 1.0 request in the client build, and in the enterprise build the same request with the two high bits above it, so no release 1.0 field moves.
     - ``test-top-widest-layout-client``, ``test-top-widest-read``, ``test-comb-widest``
   * - With e = 8h + a the release 1.0 ``STATS_REGION`` words would hold a = 0 to 7 of h = 0, so region 4 changes meaning, and a later 7-sense read leaves stale 15-sense counts in the new words with no field to tell the two apart.
     - low
     - The release 1.0 words keep a = 0 to 3 in the order 4h + a, new words hold a = 4 to 7 and read zero after a narrower record, and the record carries its sense count.
     - ``test-stats``, ``test-top-widest-stats``

Every test named in the three tables is a target of ``make test``, so it runs in the coverage phase of CI. Each test named by a high-severity row passed in one run of its make target on this release's RTL.
