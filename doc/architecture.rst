Architecture
============

grums-ldpc decodes and encodes QC-LDPC codewords for an SSD controller and runs the read-recovery flow of a failing page without firmware. Jobs arrive as descriptors in a submission ring. The host interface admits them into a 64-entry job table in the sequencer, which issues sense requests on the job's NAND channel stream. The stream's combiner turns page data into columns, the dispatcher routes them into a bank of the hard decoder, and a decode that converges is drained through the checker into an output buffer. The sequencer then has the payload written and the completion posted, or moves the job to its next read.

Everything runs on ``clk`` with one asynchronous active-low reset, released through ``grl_reset_sync``. Every unit is reset by the synchronized reset, and no unit offers or accepts a transfer while it is low.

Block diagram
-------------

.. code-block:: text

            APB4                AXI4 256-bit
             |                      |
        +----v----------------------v----+        +-----------------+
        |            grl_hif             |<------>| grl_code_table  |
        | registers, rings, tags, abort, |        | 2 banks, flip,  |
        | AXI master, payload writes     |        | code loads      |
        +---+------------^--------^------+        +--------+--------+
       jobs |     cpl    |        | payload                | edge lists
        +---v------------+--+  +--+---------------+        |
        |      grl_seq      |  |    grl_disp      |<-------+---+
        | job table, steps, |<>| banks, output    |            |
        | sense requests    |  | buffers, routing |            |
        +---+---------------+  +--^---+------^----+            |
            | senses              |   |      |                 |
        +---v-----------+  columns|   |load  |drain            |
  NAND<-| grl_comb (xS) |---------+   |      |     +-----------v+
  NAND->| column build  |         +---v------+--+  |  grl_chk   |
        +---------------+         |  grl_hdec   |->| syndrome,  |
                                  | 1,024 lanes |  | CRC-32C    |
                                  +-------------+  +------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - unit
     - directory
     - job
   * - ``grl_hif``
     - ``rtl/hif``
     - APB4 register file, SQ fetch, admission checks, tag map, CQ writes, abort, AXI4 master with read and write arbitration, payload write client
   * - ``grl_code_table``
     - ``rtl/ct``
     - two edge-list banks, code records, flip point, per-bank job counts, write refusal, code loads to consumers, invalidation
   * - ``grl_seq``
     - ``rtl/seq``
     - job table of 64 entries, per-job step machine, sense budget, sense requests per stream, completion requests
   * - ``grl_comb``
     - ``rtl/comb``
     - one per stream: NAND requests and data, outstanding-sense queue, soft merge in the region buffer, LLR mapping, column assembly, shortening fill, ones counts and region histograms, data-channel faults, stall counter and time-out cut
   * - ``grl_disp``
     - ``rtl/disp``
     - decoder bank grants, load routing, drain through the checker into two output buffers, results to the sequencer, payload streaming, ended-job rules
   * - ``grl_hdec``
     - ``rtl/hdec``
     - weighted bit-flipping decoder, two circulants per cycle, two received-bit and decision banks
   * - ``grl_chk``
     - ``rtl/chk``
     - syndrome recomputed from drained decisions, CRC-32C over the payload
   * - ``grl_enc``
     - ``rtl/enc``
     - CRC-32C and parity of encode jobs, one column per cycle, two accumulator sets
   * - ``grl_sdec``
     - ``rtl/sdec``
     - one (client) or two (enterprise) layered offset min-sum cores, one circulant per cycle on 512 lanes, two posterior banks
   * - ``grl_stats``
     - ``rtl/stats``
     - counters and histograms of completions, decodes and checks, soft-read records and offset suggestions, snapshot and clear
   * - common
     - ``rtl/common``
     - ``grl_pkg``, RAM wrappers, FIFO, reset synchronizer, cyclic shifter, four-stage popcount


Conventions inside the block
----------------------------

Signals are named ``source_destination_meaning``, with a stage suffix (``_s1``, ``_s2``) on pipeline registers and ``_q`` on other state. Structs that cross a unit boundary are in ``grl_pkg``. Every handshake is valid/ready with the AXI rule. Result events marked *event* below are valid-only: the receiver takes one every cycle.

The cyclic shifter ``grl_cshift`` computes ``out[j] = in[(j + amount) mod Z]``. At Z = 256 lanes 0 to 255 and 256 to 511 are two separate 256-lane rings, and the amount is taken mod 256. It has two pipeline stages.

RAMs are instantiated only through ``grl_ram_1r1w`` (one read and one write port) and ``grl_ram_1rw`` (one port). Neither is reset. Read data appears one cycle after the read enable and is valid only in that cycle, because the platform macros of the layout builds (``GRL_RAM_MACROS``) do not keep it. A read of ``grl_ram_1r1w`` at the address written in the same cycle is undefined for the same reason. A user that needs the data until its next read sets ``HOLD_READ``, which adds a register and a select behind the macros. Otherwise the simulation body returns X after every cycle without a read (including a write of ``grl_ram_1rw``), and it always returns X on a read of the word being written, so the tests fail for any user that relies on data the macros do not give. ``HOLD_READ`` is set on the soft decoder's row state, posterior and channel-sign arrays and on the hard decoder's received and decision arrays. The select behind ``HOLD_READ`` is a flop without reset, because the wrappers have no reset port. It takes the read enable of the cycle before, so it is defined from the first cycle in reset in which the user holds its read enable low, and the held word is undefined only until the first read. Every user of ``HOLD_READ`` reads a bank or row only after writing it.

Host interface
--------------

``grl_hif`` decodes APB addresses. Code-table registers (0x080 to 0x08F) go to the code table over a register bus (``hif_ct_reg_*``: valid, write, address, write data; the code table answers with ready, read data and error). The retry and soft tables are stored in the host interface and given to the sequencer as ``hif_seq_page_cfg``. ``NAND_TIMEOUT`` goes to every combiner as ``hif_comb_timeout``. ``NAND_FAULT`` reads the sequencer's ``seq_hif_fault`` and ``seq_hif_caught``, refuses a clear that names a stream with a caught job, and passes an accepted clear of a stream in fault to its combiner one cycle after the write. A fault flag that rises sets ``INT_STATUS.NAND_FAULT``.

Admission takes one descriptor per cycle at most, in three stages. The descriptor register sends the code of its descriptor with the active bank on ``hif_ct_rec_ref``, and the code table answers on ``ct_hif_rec`` in the next cycle, when the descriptor has moved into the check stage. The check stage keeps the answer while its descriptor waits, checks the descriptor in the order of the interface specification, and either queues an immediate completion or hands the job to the sequencer (``hif_seq_job``, valid/ready, from the third stage) with its bank, geometry and fields, and pulses ``hif_ct_job_start``. A job takes the bank that is active in the cycle it is admitted. A descriptor whose bank differs from the one its record was read in, which happens only at a flip point, sends its code again and waits two cycles. The looked-up code comes from flops, so no admission decision reaches the code table. The host interface keeps per tag the buffer address, the cookie and the bank. It pulses ``hif_ct_job_end`` with the bank when a job's completion entry has been written, and then frees the tag.

The current ``SQ_HEAD`` and ``SQ_TAIL`` go to the code table, which returns the bank that applies to the descriptor at ``SQ_HEAD`` as ``ct_hif_active_bank``.

Completions come from the sequencer (``seq_hif_cpl``, valid/ready) and from admission. They are written one per burst in the order they are accepted. ``hif_seq_abort`` (event) forwards an abort whose tag is in flight and whose completion the sequencer has not yet handed over.

The payload write client takes a command (``disp_hif_wr_cmd``: tag and beat count) and then the beats (``disp_hif_wr_beat``), splits them into bursts at the buffer address of the tag, and reports ``hif_wr_done`` (event, to the dispatcher and the sequencer) with the error flag one cycle after the last write response of the command. A new command is taken once every burst of the previous one has been issued.

Admission hands an encode job to the encode path (``grl_hif_enc``) instead, through a queue with one entry per tag, so admission never waits on the encode path. Encode jobs that cannot complete while the completion ring is full back up into this queue and leave the rest of the job slots to other descriptors. The head job reserves an accumulator set on ``hif_enc_job`` (valid/ready) and only then has its payload read with ID 1, one burst every other cycle. The read data is assembled into columns, two beats a column at Z = 512, and passed on ``hif_enc_col`` without waiting, because the encoder takes every column of a job that holds a set. A queue of the issued bursts says which job each beat belongs to. A job whose reads stop for an abort or a read error leaves a stop entry in that queue, and when it reaches the head the read channel is held for one cycle while a drop column ends the job in the encoder. The parity columns leave on ``enc_hif_out`` and are written with ID 3 once the first one is ready: the CRC beat with four byte strobes, then two beats a column at Z = 512. A job that the encoder dropped, or that was aborted before its first parity column reached the write path, is taken without a write. The last parity column is taken from the encoder, and its set freed, in the cycle after its last beat leaves on the AXI write channel, so that ``m_axi_wready`` does not reach the encoder. Per tag, the encode path keeps an in-flight bit, an abort bit and a read-error bit. The status is fixed when its completion is offered. From then on an abort of the tag is ignored and counted. Completions of the sequencer and the encode path take turns into the completion writer.

The unit is split into the register file (``grl_hif_regs``, with the retry, soft and LLR tables in ``grl_hif_tables``, whose accesses take one wait state more than the other registers, from a registered address and data), fetch (``grl_hif_fetch``, with a 32-entry descriptor queue), admission (``grl_hif_admit``), the tag table (``grl_hif_tags``, with per-tag RAMs for the buffer address and cookie), the completion writer (``grl_hif_cpl``), the payload client (``grl_hif_wr``), the encode path (``grl_hif_enc`` with ``grl_hif_enc_rd`` and ``grl_hif_enc_wr``), the AXI read arbiter (``grl_hif_axi_rd``, fetch and encode reads in turn, eight outstanding in all) and the AXI write arbiter (``grl_hif_axi_wr``, payload, completion and encode writes in turn). The write data register of the arbiter has a one-beat skid entry, so the clients' ready signals come from flops and ``m_axi_wready`` goes no further than the arbiter. Fetch bursts and completion writes are issued at most every other cycle, because their limits and addresses are registered. An abort is decided in the cycle the APB write completes and reaches the sequencer one cycle later, gated by the completion port as the interface specification states. An abort of a job still offered on ``hif_seq_job`` is held until the sequencer takes the job. A stopped encode job withdraws a read request that the arbiter has not yet granted. A completion entry's address request is withdrawn when a fatal error stops the unit or the completion ring is cleared.

Code table
----------

Each bank's edge lists sit in one ``grl_ram_1rw`` of 4,096 words, layer order at word 256c + e and column-major order at 2,048 + 256c + e. Records are in flops. The per-bank job counts and the write refusal rules are those of the interface specification.

A flip request records ``SQ_TAIL`` as the flip point, and the flip takes effect in the cycle ``SQ_HEAD`` equals it. A pending flip whose ring is seen empty (``SQ_HEAD`` equal to ``SQ_TAIL``) moves its point to ``SQ_HEAD``, so it takes effect in the next cycle. While firmware only advances the tail, the ring empties away from the point only after a ring size write has cleared both indices, and nothing can be admitted in the cycle after that write. The tail does not reach ``ct_hif_active_bank`` combinationally.

A ``CT_DATA`` write is registered once before it reaches the banks. A record write lands in the cycle after its acceptance, while the access is being answered, and an edge write goes to the RAM in the same cycle. The bank, index and data of both write stages and the RAM address select have no reset, and only the write enables do. The load's address reaches a RAM only while that select picks it. A reset that falls during a write can therefore drop the write but cannot steer it to another word.

The host interface's record lookup is registered. ``ct_hif_rec`` is the decoded record of the ``hif_ct_rec_ref`` of the previous cycle, read again every cycle. The bank of a record write can become active only through a later flip request, so the answer for the active bank is never older than the record.

A consumer asks for a code with ``client_ct_load_req`` (code and list). Requests are served one at a time, round robin. The code table then broadcasts the record on ``ct_client_rec`` and the list's edges on ``ct_client_beat``, one per cycle, with the client number, index, first and last. The record is valid with every beat of the load. An accepted ``CT_DATA`` write pulses ``ct_client_inval`` with its bank.

Consumers keep two local copies tagged with bank and code, and load a missing code into the copy that no queued or running codeword uses.

Sequencer
---------

The job table is indexed by tag. Each entry holds the descriptor fields, the code, the geometry, the step, the senses used, the best initial syndrome weight and its offset, the current read (hard or soft, group size, senses picked and center offset), the last decode's results, the abort mark and the job's phase. Events from the combiners, the dispatcher and the host interface may all arrive in one cycle, for different jobs or the same one, and every one is taken.

Sense requests go to the stream's combiner (``seq_comb_sense``, valid/ready), one arbiter per stream over the jobs ready to sense. Each stream's combiner reports every sense's end (``comb_seq_done``, event, with the error flag). After a decode result (``disp_seq_decode``, event) or a check result (``disp_seq_check``, event) the sequencer chooses the next step by the rules of the interface specification and commands the dispatcher's output buffer (``seq_disp_outbuf``: write to the host or free). It queues the completion only when the job has no sense outstanding and ``disp_seq_tag_busy`` is clear for its tag.

Every read is a group of senses, one for a hard step and 3, 7 or 15 for the soft read. When the hard steps end without a pass, the job goes on to the soft read if the stop-after-default flag is clear and at least 3 senses of the budget are left. The center is the best offset, and the width is chosen in the decide phase from registered state by the rules of the interface specification: the two threshold compares and the two budget compares run side by side and a priority select takes 15, 7 or 3. The retry need uses the same compares. A start-at-soft job enters the soft read at admission, centred on the descriptor's soft center, which is also its best offset, takes the widest group that its request, the build and its budget allow, and completes without a sense when the budget is below 3. The 15-sense read is built only when the sequencer has two streams (``WIDEST``), so the client build keeps the logic of release 1.0.

A 15-sense group's offsets saturate. When its center sense enters the request stage, the stage latches the page type's 15-sense step and loads two 12-bit sums with the center. Each later sense adds the step to the upper sum at odd positions and subtracts it from the lower sum at even positions, and only the offset sent is clipped to -128 to 127. This needs no multiply and relies on a group reaching the stage whole and in position order, which the stream lock gives and the bound checker asserts. 3- and 7-sense groups keep the 8-bit wrapping offsets of release 1.0. The request pipeline builds each sense's offset, position and group size from the entry. Once the first sense of a group is picked, the stream's arbiter offers only that job until the group's last sense is picked, so no sense of another job comes between them.

A soft decode is always checked, and its output buffer is always commanded to be written. The job then completes with step 9, as OK when the check passed, CHECK_MISMATCH when the decode converged and the check failed, and UNCORRECTABLE otherwise.

An abort marks the job, is passed to the dispatcher (``seq_disp_abort``, event) and stops the job at its next safe point. From the cycle it arrives, no hard sense, first sense of a soft group or payload write of that job becomes valid. A request already on a port completes and its data is drained. A soft group whose first sense has been picked is issued to its end, even after an abort or a NAND error, because the combiner merges whole groups.

The sequencer registers each combiner's fault flag (``comb_seq_fault``) and, while it is set, picks no sense for the stream and drops the senses held in the stream's two request stages, one a cycle, each as a cancelled pick. A sense counts toward the job's senses only when the combiner takes it, so a dropped one is never counted. Every job of the stream that waits to sense, that had a pick cancelled or that has a soft group under way is marked NAND_ERROR and goes to the drain phase, where it completes once it holds nothing. The senses the combiner cuts come back as sense ends with the error flag and take the existing path of a NAND error. A job is marked caught when it had a sense cut or cancelled or a group under way. ``seq_hif_caught`` has a bit per stream that is set while a caught job has not offered its completion, while the combiner still cuts (``comb_seq_cutting``), while a request stage of the stream holds a sense and while a sense end is on its way into the table. ``seq_hif_fault`` is the registered fault flag, so both bits change in step for the register file.

Every event source is registered for one cycle, then decoded into one strobe per entry, and each entry's update takes all its strobes in one pass. A job moves through the phases free, sense, decode, check, decide, drain (waiting for its resources) and completion. The final status is chosen in this order: ABORTED, NAND_ERROR, HOST_WRITE_ERROR, OK, CHECK_MISMATCH, UNCORRECTABLE. Each stream has a two-stage request pipeline (round-robin pick, then the request is built), which issues up to one request per cycle.

Combiner
--------

``grl_comb`` forwards each sense request to the NAND request channel and keeps it in an outstanding queue of 16 entries, whose head describes the data that arrives next. A sense is taken at most every other cycle, because the request passes through a register before the queue. The page ends when the beat count reaches the request's ``beats``. Each beat is registered once and then merged, mapped and assembled in the next cycle. The data channel is held not ready only while the column FIFO of three entries could not take the beat's column, so the combiner takes one beat per cycle for hard and soft reads alike.

A hard read passes the beat's bits as the hard decisions, with LLRs of +15 and -15.

The unit is split into the request intake and stall counter (``grl_comb_intake``), the merge, mapping and column assembly (``grl_comb_map``) and the ones and region counts (``grl_comb_count``), with the sense queue, the beat position, the fault cut and the table latch in ``grl_comb`` itself. The parameter ``WIDEST`` is set in the enterprise build and builds the 15-sense merge. Without it the logic is that of release 1.0. Inside the block a request carries a 4-bit position and group size in both builds. ``grl_top`` places them on the port as the interface specification gives: the release 1.0 request of 65 bits in the client build, whose high bits are always zero there, and that request with the two high bits above it in the enterprise build.

A soft read merges its senses in a region buffer (``grl_ram_1r1w``, 160 words), which holds for each page position the center bit h, the count a of agreeing pairs and the bit of the first sense of an open pair: 4 bits in the client build (1,024-bit words) and 5 in the enterprise build (1,280-bit words), where a counts up to 7. The center sense writes h and clears the count. A sense at an odd position writes its bit as the open pair's, and a sense at an even position adds one to the count where its bit equals that bit. Every pass after the center reads the word when its beat is taken and writes it back one cycle later. This is safe because a page has at least five beats. The last sense of the group is merged the same way without a write back, and its region index {h, a} selects one of the entries of the group's LLR table: 8 entries at 4h + a for 3 and 7 senses, 16 at 8h + a for 15. In the enterprise build the latched table always has 16 entries indexed by {h, a}, and an 8-entry table is placed at entries 8h + a (a = 0 to 3) when it is latched, so the select does not depend on the group size. The select is split so that it runs beside the count's last increment: h picks a half, two 8-to-1 selects by the stored count give the entries for both outcomes of the last pair, and the last sense's compare picks one of them.

The tables are flops in ``grl_hif_tables`` and reach every combiner as ``hif_comb_llr`` (8 entries, by page type, sense count and wordline group) and, in the enterprise build, ``hif_comb_llr_widest`` (16 entries, by page type and wordline group). The client build stores one table per page type and sense count and presents it for every wordline group, and builds no 16-entry table. The combiner latches the group's table when the first beat of the center sense is taken, so a register write during a group takes effect at the next group.

Columns are assembled from the page's beats (two beats per column at Z = 512), from a hard read or from the last pass of a soft group. When S mod 512 is 256 the first column's lower half is filled with hard bit 0 and LLR +15. Shortened columns are not sent, and at Z = 256 lanes 256 and up carry zero. Each column goes to the dispatcher with its tag, code, ``is_soft``, first and last flags, and the hard field holds the center sense's bits for a soft read.

A beat is in error when it carries the error flag, when its echoed tag differs from the queue head's tag, or when its last flag disagrees with the beat count. A column carries ``error`` when one of its beats is in error or an earlier sense of its group had a beat in error, and the last column also carries it when any beat of its pass was in error. The dispatcher then fills the bank and frees it undecoded. The group still runs to its end.

Every sense's end is reported six cycles after its final beat, with the count of ones in its data and an error flag covering the sense and the earlier senses of its group. The last sense of a soft group also reports the number of positions S to N - 1 holding each region index, from sixteen ``grl_popcount`` instances over the last pass in the enterprise build and eight in the client build, in the same four stages. A 3- or 7-sense group's counts are moved from 8h + a to 4h + a at the done register, so the upper eight report zero. The region counts are zero for hard reads and for the other senses of a group.

Time-out
~~~~~~~~

A 24-bit counter per stream counts consecutive stalled cycles as the interface specification defines them. A request is outstanding when the queue holds more entries than the one request on offer. The counter holds at the limit from ``NAND_TIMEOUT`` (``hif_comb_timeout``). Its compare against the limit is registered (``limit_reached_q``) and the fault flag one cycle later, so the stream enters fault three cycles after the counter's L-th cycle and the compare stays off the beat path. No sense is taken once the compare has fired, so every request the combiner takes is seen on the port before a withdrawal.

In fault, ``nand_req_valid`` is gated low, which withdraws an offered request, ``nand_data_ready`` is high and port beats are discarded. The queue is then cut one entry a cycle. A final sense whose page has started is filled to its end with internal beats of zero data, marked in error, so its columns reach the dispatcher in error and the bank is released undecoded as for a NAND error. Any other entry is popped at once as a single final beat that writes nothing and pushes no column. Each cut sense ends with the error flag, and the last one also carries group-last so that the statistics unit starts its next group afresh. The group error flag is cleared and the beat count ends at zero. ``comb_seq_cutting`` is set in fault while the queue or the pipeline after the beat register holds anything. A clear (``hif_comb_fault_clear``) is accepted from the register file only when no caught job is pending, so the combiner finds its queue empty.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - port
     - use
   * - ``seq_comb_sense``
     - sense request with its code, geometry and ``is_soft`` (valid/ready)
   * - ``hif_comb_llr``
     - LLR tables, 4 page types by 2 sense counts by 4 wordline groups
   * - ``comb_disp_col``
     - one column per transfer (valid/ready)
   * - ``comb_seq_done``
     - sense end with tag, group-last and error flags, ones and region counts (event)
   * - ``hif_comb_timeout``, ``hif_comb_fault_clear``
     - time-out limit from ``NAND_TIMEOUT``, and the accepted clear of this stream's fault (event)
   * - ``comb_seq_fault``, ``comb_seq_cutting``
     - the stream is in fault, and it still cuts its queue or has cut senses in its pipeline

Dispatcher
----------

``grl_disp`` grants decoder banks to the streams' column streams. At a group's first column the stream asks for a bank of the kind the group needs, a hard decoder bank for a hard read and a soft core bank for a soft read (``is_soft``). One grant is made per cycle, round robin between the streams whose kind has a free bank. A soft group goes to the first core in round-robin order that has a free bank, so the cores take turns when both have one. A stream waits with its data channel not ready while no bank of its kind is free. The stream FIFO (two entries) holds a soft column's LLRs, or a hard column's bits in the same field. Each decoder has its own load FIFO of two entries, and columns of two streams into one decoder are interleaved column by column, so the enterprise build loads both cores, or a core and the hard decoder, at the same time.

The hard decoder and each soft core have their own bank table (``grl_disp_bank``) with the same states and commands. When a load ends with an error flag, or for an aborted job, the bank is stopped after its last column and released without a decode. Otherwise the decoder decodes and reports done. A hard decode that did not converge is reported to the sequencer and its bank released. A converged hard decode, and every soft decode that converged or reached its limit, waits for a free output buffer and is drained (``BANK_CMD_DRAIN``): every column goes to the checker, and the information columns, from bit S up, are written into the output buffer. A stopped decode is released. The checker's verdict and the decoder's results go to the sequencer, with ``is_soft`` set on a soft core's result. The sequencer then commands a write, which streams the buffer to the host interface and frees it at ``hif_wr_done``, or a free.

Results are taken one per cycle, round robin over the hard decoder and the cores. A result that needs a drain stays in its decoder (done not taken) until the drain path is idle and an output buffer is free, so the report and the drain command go out together. The drain path into the checker then stays with that decoder until the verdict.

An abort from the sequencer stops a bank of that job in its decoder (``BANK_CMD_STOP``), marks a bank being filled for release at its last column and frees an output buffer that is not being written. ``disp_seq_tag_busy`` has a bit set for every tag that owns a bank of any decoder, an output buffer or a column stream in progress.

Each output buffer is a ``grl_ram_1r1w`` of 152 words of 256 bits, the largest K - S of the code family (76 information columns at Z = 512). The buffer takes one word per cycle, so an information column at Z = 512 drains in two cycles and the default code drains in about 136 cycles, behind the other bank's decode. A payload write reads the buffer through a pipelined read with a three-entry skid buffer.

Hard decoder
------------

``grl_hdec`` follows the schedule of the interface specification. The syndrome (8 by 512 bits) is in flops. Each slot reads two syndrome rows through two read shifters into column alignment, counts unsatisfied checks per lane, and at a column's last edge decides its flips and writes the decisions. The flips return through two write shifters in the same slot order D = 12 slots later. The first pass uses the write path with the received bits. The syndrome weight is summed by the common four-stage popcount at the end of each pass.

Each bank holds received bits and decisions in ``grl_ram_1r1w`` of 80 by 512 bits. A bank moves through free, loading, queued, decoding, done and draining. Bank states are offered as ``hdec_disp_bank_free``. Loading a column writes it into both arrays. A queued bank decodes when the core is free, in the order of their loads. ``hdec_disp_done`` (valid/ready) reports the bank's result, after which the dispatcher drains or releases it. A report on show stays on show until it is taken, and a report of the other bank that completes meanwhile waits behind it. The soft decoder's banks share this table (``grl_bank_table``). A stop squashes a queued or running decode at the next slot boundary, waits until no write is in flight, and reports done with ``stopped`` set. The drain reads one column per cycle with backpressure, and the last column carries the count of decisions that differ from the received bits. ``hdec_iter`` reports the syndrome weight after every pass for the unit tests. The top leaves it unconnected.

The first pass takes T + 8 cycles and each iteration T + D + 6 (pipeline drain, then a four-stage weight sum). Flips wait in a store of eight columns, indexed by column mod 8, which suffices because every column has at least two edges. Decodes start strictly in load order. A stopped decode reports the iterations it completed, W_0 if the first pass finished, and the last weight it computed. A stop that meets a decode's natural end in the same cycle, or reaches a bank whose result is already reported, is ignored. A bank is freed after its drain's last column or at a release. Lanes below S and, at Z = 256, lanes 256 and up read as zero everywhere, the drain included.

Bound assertions cover the two local code copies. The copy bound to a loading, queued or decoding bank must carry that bank's code, the running decode must read its bank's copy, and the decode's setup registers (Z, S, edge count, iteration limit, channel weight, bands and thresholds) must hold that copy's record. The soft decoder's checker does the same for its copies and for the setup registers of its core and issue stage.

Soft decoder
------------

``grl_sdec`` decodes by layered offset min-sum with the arithmetic of the interface specification, one circulant per cycle on 512 lanes. The lanes hold the check lanes j of the layer's row, so an edge's posterior column is rotated into check orientation on its way in. At Z = 256 the lanes form two 256-lane rings, as in ``grl_cshift``, and lanes 256 and up are masked out of every count and of the drain.

Each layer runs in two phases. Phase A reads the posteriors of each edge, subtracts the edge's old message and updates the layer's min1, min2, index of min1, sign product and check per lane. The result q and the old posterior sign of every edge go into the message FIFO. Phase B starts once phase A of the layer has ended. It takes the edges back from the FIFO in the same order, rebuilds each new message from the layer's state, adds it and writes the posterior column back. Phase B of a layer overlaps phase A of the next ones.

Issue is the module ``grl_sdec_issue``. The control of the layer pipeline, the min update's layer, the two layer slots, the commits and pops of phase B and the FIFO edge fields are in ``grl_sdec_slots``, and the datapath around them in ``grl_sdec_core``.

The lanes are split into eight slices of 64. Each slice has a kernel (``grl_sdec_kernel``) with the subtract, magnitude and compare of phase A and the add of phase B, and an auxiliary unit (``grl_sdec_aux``) with the layer state, the two layer slots and the message reconstruction of both phases. This follows the split into node update kernels and auxiliary units in the paper on partially parallel QC-LDPC decoders with node update kernels (abstract). There the sharing of check and variable node units is chosen from the ratio of row weight to column weight. In the layered schedule both updates of an edge fall on the same lane, so one kernel serves as check node in phase A and as variable node in phase B. The row weight (up to 79) sets the length of a phase and the width of the stored index of min1, and the column weight sets how often a column comes back, which is what the scoreboard guards.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - issue
     - edge from a four-entry prefetch queue, scoreboard check, read rotation, posterior read
   * - A1
     - posterior data (or the forwarded write), first shifter stage (amount bits 3:0), edge-sign and row-state reads
   * - A2
     - second shifter stage (bits 8:4), old message from row state and edge sign, pinned-lane mask
   * - A3
     - subtract with saturation, old posterior sign
   * - A4
     - magnitude clipped to 31, min update, FIFO write
   * - B0
     - FIFO read, and at a layer's first edge the commit, which selects the row state and checks of the layer's slot
   * - B1
     - new message rebuilt, edge signs written
   * - B2
     - add with saturation, pinned lanes set to 127, sign change
   * - B3
     - posterior write, scoreboard clear, sign changes counted

The cuts follow the row and column weight analysis above. A layer's edges stream through phase A at one per cycle, and the layer's state is complete only after its last edge, so the stages between the read and the min update are cut as finely as the 2.5 ns cycle needs: each holds one 512-lane step, either half of the nine mux levels of the shifter, a 10-bit subtract with saturation, or a 5-bit compare and select. Phase B is cut after the reconstruction, which follows the FIFO's macro output, and after the add, so the posterior write leaves a register. A layer's first edge is written 9 cycles after the layer's last issue and the others follow one per cycle. With the project's edge order (columns shared with the next row first, those shared with the previous row last) the next layer rarely reads a column before its write.

Every array of the core is written one cycle after the stage that produces the write. ``grl_sdec_ram`` registers the write enable, address and data in front of ``grl_ram_1r1w`` and splits the array by width into slices of 8 to 18 platform macros (eight bits of flops for the FIFO edge fields). Each slice has its own copy of the write enable and address in a ``grl_keep_reg`` instance, which synthesis keeps as a separate hierarchy, so the copies are not merged and no control net drives more than one slice. The read addresses of the row state, the edge signs and the message FIFO are copied per slice in the same way. The FIFO arrays are read every cycle at the copied read pointer, and only the words of a pop are used. The commit's choice of slot is copied per auxiliary unit, and the layer's checks enter their popcount from a register. Loads and commands are registered at the core's ports and take effect one cycle after they are accepted.

The late writes need no extra stall except on the posteriors. A row's state is next read by the row's first edge in the next iteration, which waits at issue for the write of its column, at least three cycles after the commit. An edge's signs are next read after the edge's own column write, two cycles after B1, and a FIFO entry is popped at least two cycles after its write. These distances are checked by the bound assertions of the core.

The posterior banks are read from registers as well. Issue computes the head of its prefetch queue one cycle ahead, and a copy of the head's column and valid bit per posterior slice reads the column every cycle while the head is valid. The word is used only when the head issues, so the read data of an issue are those of the old scheme. The bank of the core's reads and of the rotation file seen by issue, and the load select of the bank write data, are likewise copies per slice (per 16 columns for the rotations). The kernel copies the pin fields of the FIFO word per slice and forms the pin mask at B2, and the auxiliary units take the edge's position in the layer from a counter copied per slice, because a layer's words leave the FIFO in the order of k. The shifter runs every cycle, so the issue valid no longer enables its 4,096 flops of the first stage.

A bound assertion checks each copy, in every slice, against the signal or register it copies, in the cycles where the copy is used.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - copy
     - copies
     - checked against
   * - write enable and address of each ``grl_sdec_ram``
     - one a slice
     - the write one cycle late
   * - row state read enable and row
     - 8
     - the A1 edge, read when it is the row's first
   * - edge sign read enable and index
     - 2
     - the A1 edge
   * - message FIFO and edge-field read pointers
     - 9 and 6
     - the read pointer, at every pop
   * - commit slot
     - 8
     - the slot of the next layer, at every commit
   * - pin fields and shift of the FIFO word
     - 8
     - the B2 edge, while B2 is valid
   * - edge position in the layer
     - 8
     - the B1 edge's k, while B1 is valid
   * - head column and valid of issue
     - 8
     - the head, while it is valid
   * - bank of the core's posterior reads
     - 8
     - ``core_bank``
   * - bank of the rotation file seen by issue
     - 5
     - ``core_bank``
   * - load select of the bank write data
     - 8 a bank
     - the load's bank, at every bank write

Posteriors are stored in the orientation of their last write. Each bank has a rotation file of 80 by 9 bits in flops, cleared when a column is loaded and set to the edge's shift when it is written. A read rotates by the edge's shift minus the stored rotation, mod Z, so no shifter is needed on the write side. A scoreboard bit per column is set at issue and cleared at the write. An edge whose column has a write in flight waits at issue, unless that write leaves B3 in the same cycle, in which case the write data and shift are forwarded to the read. The bank array and the rotation file take the write from the write register a cycle later, so an edge of that column also waits in the cycle after B3. Pinned positions read as 127 and are written as 127, from a mask computed from the column, the shift and S.

Layers and iterations
~~~~~~~~~~~~~~~~~~~~~

A layer is open from the issue of its first edge until its last edge has left B1, and at most three layers are open: one in the min update and two in slots. The issue of a new layer waits for that limit and for FIFO space. A layer stays whole in the FIFO for the six cycles from its last issue to its first pop (A1 to A4, the move to a slot and the commit) while the next layer issues. Every word in the FIFO also holds its column on the scoreboard until its write, so the FIFO never holds more words than the code has columns. Its 80 words (the largest layer of 79 edges plus six, but no more than ``NB_MAX``) therefore never hold back an edge that the scoreboard lets issue. Since a code has at least four rows, a row's state and its edges' signs are written before that row is read again.

Phase A writes nothing. Row state (offsets already applied), edge signs, posteriors and rotations are written only in phase B. The first layer of an iteration starts phase B only once the previous iteration is known to go on, which is as soon as any check of that iteration is 1 or any posterior sign changed. Otherwise the decision waits for the iteration's last write. An iteration with no check and no sign change ends the decode, as does the iteration limit (where no further edge is issued) or a stop. The speculative work of the next iteration is then dropped: the prefetch queue, the pipeline, the layer slots, the message FIFO and the scoreboard are cleared, and none of it has written anything.

Check weight and sign changes are counted by two three-stage popcounts, per iteration parity, so the next iteration's counts can start while the last one is still in the pipeline. ``sdec_iter`` gives (i, C_i, D_i) after each whole iteration. D_i saturates at 65,535. The decode's report waits for the last summary.

A stop ends the decode at the next layer boundary in issue order. Layers already issued run to their writes, except that the first layer of the next iteration is dropped when the stop comes before the decision on the previous iteration. The report follows once no write can land, with the iterations completed and the C of the last one. A stop that meets the decode's end is ignored, as in the hard decoder.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 18 16 36

   * - array
     - words x bits
     - wrapper
     - use
   * - posteriors, per bank
     - 80 x 4,096
     - ``grl_sdec_ram``
     - load, phase A read, phase B write, drain
   * - channel signs, per bank
     - 80 x 512
     - ``grl_sdec_ram``
     - load, drain (corrected count)
   * - message FIFO
     - 80 x 4,608
     - ``grl_sdec_ram``
     - q and old posterior sign per lane
   * - FIFO edge fields
     - 80 x 48
     - ``grl_sdec_ram``
     - column, shift, edge index and flags
   * - edge signs
     - 256 x 512
     - ``grl_sdec_ram``
     - sign of q per edge and lane
   * - row state
     - 8 x 9,216
     - ``grl_sdec_ram``
     - min1, min2 (after the offset), index of min1, sign product per lane
   * - edge lists, per copy
     - 256 x 20
     - ``grl_ram_1r1w``
     - layer-order list of a local code copy

The row state is read once per layer and its read data is held for the layer's edges. The layer's running state and the two slots are in flops in the auxiliary units.

Banks, loads and drain
~~~~~~~~~~~~~~~~~~~~~~

Banks, commands, done reports, code copies and stops of queued banks work as in the hard decoder, with the layer-order list. The bank state machine, the choice of the bank to start and to drain, and the done reports are the module ``grl_bank_table``, which the hard decoder uses as well. ``grl_sdec_banks`` wraps it with the soft decoder's done record and keeps a bank that the registered load is claiming out of the free mask. A load writes the sign-extended LLRs and the channel hard bits of a column and clears its rotation. The drain reads a column per cycle with backpressure, rotates its signs back to natural order with a 1-bit shifter in two stages, masks lanes below S and at or above Z, and counts the decisions that differ from the channel hard bits.

Throughput
~~~~~~~~~~

Each edge takes one cycle per iteration when it does not wait. An iteration of the default code (220 edges) takes 221 cycles, and a default codeword at five iterations takes 1,147 cycles per codeword back to back at the core's ports, against a requirement of 1,700 (``make sdec-cycles``). The codes with the longest rows wait more: the 256-edge test code ``limits`` takes 342 cycles per iteration (``make test-sdec``), and ``limits_row`` (256 edges, a row of 79) takes 311 (``make test-sdec-rows``).

Synthesis of the core alone (``make synth-sdec``) gives 659,184 cells, 189,002 square microns and 372 register-file macros, with a worst setup slack of +1,051.9 ps at the slow corner before placement (a shortest period of 1,448 ps) and a worst hold slack of +47.3 ps. The worst paths start at the drain's ready port, whose input delay takes 40% of the cycle, and the worst register-to-register path has +1,331.5 ps. A first run, before the write registers, copies and port registers described under Pipeline, gave -2,673.5 ps, on nets of large fanout into the macro grids. In the whole builds (``make synth-client``, ``make synth-enterprise``) no path of the core is among the ten worst.

Checker
-------

``grl_chk`` takes drained columns with their code, loads the column-major list into its own local copy, and recomputes the syndrome two circulants per cycle with its own write shifters into M by 512 bits of flops. It computes CRC-32C over information bits S to K - 33 and compares it with bits K - 32 to K - 1, 512 bits per cycle through a parallel XOR network built at elaboration. The stored CRC field passes through the same register, and the result is compared with the fixed CRC-32C residue, which is equivalent. The verdict (zero syndrome, CRC match, weight) follows the last edge by six cycles. It reads no decoder state.

Encoder
-------

``grl_enc`` computes the CRC field and the parity of a codeword from its information columns, one column per cycle, and never stalls the columns of a job that owns an accumulator set. A job (``hif_enc_job``: tag and code) is accepted when the next set in turn is free and its code is in a local copy. A missing code is loaded through code-table client 2 into the copy that no set uses. Each copy holds the code's record fields and a table of 128 column entries in a ``grl_ram_1r1w``, each entry giving, for each base row, whether the column has a circulant there and its shift. An accepted ``CT_DATA`` write invalidates the copies of its bank, as in the other consumers.

Columns (``hif_enc_col``: first, last, drop, column index and 512 bits) pass through a pipeline of four stages:

1. The column entry is read. Lanes above Z and below S are cleared.
2. The CRC-32C register takes the column's share of information bits S to K - 33, through parallel update networks of 512, 256 and 224 bits (``grl_chk_crc_net``). In the last information column the CRC value replaces lanes Z - 32 to Z - 1.
3. Eight ``grl_cshift`` instances, one per base row, rotate the column by the row's shift in two stages, and the accumulator of every row with a circulant in the column takes the XOR. A set's accumulators start each job as zero.

The back-substitution runs on a set once its last column is in. p0 is the XOR of the M accumulators, and p1 = acc_0 XOR rot(p0, a), taken from a ninth shifter two cycles later. Each later column follows from its neighbour, p_(j+1) = acc_j XOR p_j, with p0 added at the middle row. The columns leave on ``enc_hif_out`` one per cycle with backpressure, each carrying the tag and the CRC, and the set is freed when the last one is accepted. The other set meanwhile takes the next job's columns. A job that ends with a drop column leaves one output marked drop and nothing else.

Statistics
----------

``grl_stats`` listens to the events that already pass between the units: completions as the host interface takes them from the sequencer, decode and check results from the dispatcher, sense requests as each combiner takes them and sense ends. It needs no handshake of its own and never holds anything back. Each event is registered once, its histogram bin is computed there, and the counters take it in the next cycle with a saturating add. Each counter receives at most one event per cycle, because the hard and soft iteration histograms are separate.

A soft read's record keeps 16 region counts and the group's sense count. At the end of a 15-sense group the counts are put into record order, r = 4h + a for a = 0 to 3 first and then a = 4 to 7, so that ``STATS_REGION`` keeps its release 1.0 meaning and the upper words feed ``STATS_REGION_WIDEST``. A 3- or 7-sense record clears the upper words. The offset suggestion compares record entries 4 and 0, which are the regions {h = 1, a = 0} and {h = 0, a = 0} for every group size. The client build has no upper words and no sense count.

A soft read's record needs the center, the soft step and the page type, which the sense end does not carry. Each stream keeps a queue of 32 group descriptions, pushed at the last request of a group (the center from position 0, the step from position 1) and popped at the end of the group's last sense. The combiner holds at most 17 senses, so the queue never fills, and the bound checker says so.

The register window (0x400 to 0x7FF) arrives from ``grl_hif_regs`` on a register bus like the code table's. A snapshot copies the counters and records into a second set of flops, from which every read is served through a registered multiplexer, so an access takes three cycles.

Budgets
-------

For the default code (E = 220, T = 110 slots) the hard decoder needs T cycles for the first pass and T + D cycles per iteration, plus about 4 cycles of weight summing per pass: about 490 cycles at three iterations, against a target of 600. Loads take two beats per column from the NAND data path and overlap the other bank's decode. The drain paces at the checker's rate of two circulants per cycle, about 110 cycles.

The encoder takes the default code's 64 information columns in 64 cycles a codeword back to back (``make enc-cycles``), and its parity phase of about 12 cycles hides behind the other set's columns. An encode job from host memory is paced by the read channel at one beat per cycle, two beats a column, which is 128 cycles a default codeword (``make enc-top-cycles``).
