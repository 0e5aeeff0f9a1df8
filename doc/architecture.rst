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
     - one per stream: NAND requests and data, outstanding-sense queue, column assembly, shortening fill, ones counts
   * - ``grl_disp``
     - ``rtl/disp``
     - decoder bank grants, load routing, drain through the checker into two output buffers, results to the sequencer, payload streaming, ended-job rules
   * - ``grl_hdec``
     - ``rtl/hdec``
     - weighted bit-flipping decoder, two circulants per cycle, two received-bit and decision banks
   * - ``grl_chk``
     - ``rtl/chk``
     - syndrome recomputed from drained decisions, CRC-32C over the payload
   * - common
     - ``rtl/common``
     - ``grl_pkg``, RAM wrappers, FIFO, reset synchronizer, cyclic shifter, four-stage popcount

The soft decoder cores, the encoder, the soft part of the combiner and the statistics unit are not built in this release.

Conventions inside the block
----------------------------

Signals are named ``source_destination_meaning``, with a stage suffix (``_s1``, ``_s2``) on pipeline registers and ``_q`` on other state. Structs that cross a unit boundary are in ``grl_pkg``. Every handshake is valid/ready with the AXI rule. Result events marked *event* below are valid-only: the receiver takes one every cycle.

The cyclic shifter ``grl_cshift`` computes ``out[j] = in[(j + amount) mod Z]``. At Z = 256 lanes 0 to 255 and 256 to 511 are two separate 256-lane rings, and the amount is taken mod 256. It has two pipeline stages.

RAMs are instantiated only through ``grl_ram_1r1w`` (one read and one write port, read data one cycle after the read enable, a read of an address written in the same cycle returns the old data) and ``grl_ram_1rw`` (one port, read data one cycle after the enable). Neither is reset.

Host interface
--------------

``grl_hif`` decodes APB addresses. Code-table registers (0x080 to 0x08F) go to the code table over a register bus (``hif_ct_reg_*``: valid, write, address, write data; the code table answers with ready, read data and error). The retry and soft tables are stored in the host interface and given to the sequencer as ``hif_seq_page_cfg``.

Admission takes one descriptor per cycle at most. It reads the record of the named code in the active bank through ``hif_ct_rec_ref`` and ``ct_hif_rec`` (combinational), checks the descriptor in the order of the interface specification, and either queues an immediate completion or hands the job to the sequencer (``hif_seq_job``, valid/ready) with its bank, geometry and fields, and pulses ``hif_ct_job_start``. The host interface keeps per tag the buffer address, the cookie and the bank. It pulses ``hif_ct_job_end`` with the bank when a job's completion entry has been written, and then frees the tag.

The current ``SQ_HEAD`` and ``SQ_TAIL`` go to the code table, which returns the bank that applies to the descriptor at ``SQ_HEAD`` as ``ct_hif_active_bank``.

Completions come from the sequencer (``seq_hif_cpl``, valid/ready) and from admission. They are written one per burst in the order they are accepted. ``hif_seq_abort`` (event) forwards an abort whose tag is in flight and whose completion the sequencer has not yet handed over.

The payload write client takes a command (``disp_hif_wr_cmd``: tag and beat count) and then the beats (``disp_hif_wr_beat``), splits them into bursts at the buffer address of the tag, and reports ``hif_wr_done`` (event, to the dispatcher and the sequencer) with the error flag one cycle after the last write response of the command. A new command is taken once every burst of the previous one has been issued.

The unit is split into the register file (``grl_hif_regs``), fetch (``grl_hif_fetch``, with a 32-entry descriptor queue), admission (``grl_hif_admit``), the tag table (``grl_hif_tags``, with per-tag RAMs for the buffer address and cookie), the completion writer (``grl_hif_cpl``), the payload client (``grl_hif_wr``) and the AXI write arbiter (``grl_hif_axi_wr``). Fetch bursts and completion writes are issued at most every other cycle, because their limits and addresses are registered. An abort is decided in the cycle the APB write completes and reaches the sequencer one cycle later, gated by the completion port as the interface specification states. An abort of a job still offered on ``hif_seq_job`` is held until the sequencer takes the job.

Code table
----------

Each bank's edge lists sit in one ``grl_ram_1rw`` of 4,096 words, layer order at word 256c + e and column-major order at 2,048 + 256c + e. Records are in flops. The flip point, the per-bank job counts and the write refusal rules are those of the interface specification.

A consumer asks for a code with ``client_ct_load_req`` (code and list). Requests are served one at a time, round robin. The code table then broadcasts the record on ``ct_client_rec`` and the list's edges on ``ct_client_beat``, one per cycle, with the client number, index, first and last. The record is valid with every beat of the load. An accepted ``CT_DATA`` write pulses ``ct_client_inval`` with its bank.

Consumers keep two local copies tagged with bank and code, and load a missing code into the copy that no queued or running codeword uses.

Sequencer
---------

The job table is indexed by tag. Each entry holds the descriptor fields, the code, the geometry, the step, the senses used, the best initial syndrome weight and its offset, the last decode's results, the abort mark and the job's phase. Events from the combiners, the dispatcher and the host interface may all arrive in one cycle, for different jobs or the same one, and every one is taken.

Sense requests go to the stream's combiner (``seq_comb_sense``, valid/ready), one arbiter per stream over the jobs ready to sense. Each stream's combiner reports every sense's end (``comb_seq_done``, event, with the error flag). After a decode result (``disp_seq_decode``, event) or a check result (``disp_seq_check``, event) the sequencer chooses the next step by the rules of the interface specification and commands the dispatcher's output buffer (``seq_disp_outbuf``: write to the host or free). It queues the completion only when the job has no sense outstanding and ``disp_seq_tag_busy`` is clear for its tag.

An abort marks the job, is passed to the dispatcher (``seq_disp_abort``, event) and stops the job at its next safe point. From the cycle it arrives, no new sense request or payload write of that job becomes valid. A request already on a port completes and its data is drained.

Every event source is registered for one cycle, then decoded into one strobe per entry, and each entry's update takes all its strobes in one pass. A job moves through the phases free, sense, decode, check, decide, drain (waiting for its resources) and completion. The final status is chosen in this order: ABORTED, NAND_ERROR, HOST_WRITE_ERROR, OK, CHECK_MISMATCH, UNCORRECTABLE. Each stream has a two-stage request pipeline (round-robin pick, then the request is built), which issues up to one request per cycle.

Combiner
--------

``grl_comb`` forwards each sense request to the NAND request channel and keeps it in an outstanding queue of 16 entries, whose head describes the data that arrives next. It checks the echoed tag by assertion. For a hard read it assembles the page's beats into columns (two beats per column at Z = 512, the first column's lower half filled with zero hard bits when S mod 512 is 256, and the shortened columns not sent), and sends each column with its tag, code, first and last flags to the dispatcher. A column with a beat in error carries the error flag, and the group still runs to its end. It reports each sense's end with the count of ones in its data, four cycles after the last beat, from a pipelined popcount. A sense is taken at most every other cycle, because the request passes through a register before the queue.

Dispatcher
----------

``grl_disp`` grants a free hard decoder bank to a stream's column stream at its first column, round robin between streams, and holds the stream not ready while no bank is free. Loads of two streams are interleaved column by column on the decoder's one load port.

When a load ends with an error flag, or for an aborted job, the bank is released without a decode. Otherwise the decoder decodes and reports ``hdec_disp_done``. A decode that did not converge is reported to the sequencer and its bank released. A converged decode waits for a free output buffer and is drained (``BANK_CMD_DRAIN``): every column goes to the checker, and the information columns, from bit S up, are written into the output buffer. The checker's verdict and the decoder's results go to the sequencer. The sequencer then commands a write, which streams the buffer to the host interface and frees it at ``hif_wr_done``, or a free.

An abort from the sequencer stops a bank of that job in the decoder (``BANK_CMD_STOP``), marks a bank being filled for release at its last column and frees an output buffer that is not being written. ``disp_seq_tag_busy`` has a bit set for every tag that owns a decoder bank, an output buffer or a column stream in progress.

A converged result is held in the decoder (done not taken) until an output buffer is free and the drain path is idle, so the report with ``converged`` set and the drain command go out together. Each output buffer is a ``grl_ram_1r1w`` of 152 words of 256 bits, the largest K - S of the code family (76 information columns at Z = 512). The buffer takes one word per cycle, so an information column at Z = 512 drains in two cycles and the default code drains in about 136 cycles, behind the other bank's decode. A payload write reads the buffer through a pipelined read with a three-entry skid buffer.

Hard decoder
------------

``grl_hdec`` follows the schedule of the interface specification. The syndrome (8 by 512 bits) is in flops. Each slot reads two syndrome rows through two read shifters into column alignment, counts unsatisfied checks per lane, and at a column's last edge decides its flips and writes the decisions. The flips return through two write shifters in the same slot order D = 12 slots later. The first pass uses the write path with the received bits. The syndrome weight is summed by the common four-stage popcount at the end of each pass.

Each bank holds received bits and decisions in ``grl_ram_1r1w`` of 80 by 512 bits. A bank moves through free, loading, queued, decoding, done and draining. Bank states are offered as ``hdec_disp_bank_free``. Loading a column writes it into both arrays. A queued bank decodes when the core is free, in the order of their loads. ``hdec_disp_done`` (valid/ready) reports the bank's result, after which the dispatcher drains or releases it. A stop squashes a queued or running decode at the next slot boundary, waits until no write is in flight, and reports done with ``stopped`` set. The drain reads one column per cycle with backpressure, and the last column carries the count of decisions that differ from the received bits. ``hdec_iter`` reports the syndrome weight after every pass for tests and statistics.

The first pass takes T + 8 cycles and each iteration T + D + 6 (pipeline drain, then a four-stage weight sum). Flips wait in a store of eight columns, indexed by column mod 8, which suffices because every column has at least two edges. Decodes start strictly in load order. A stopped decode reports the iterations it completed, W_0 if the first pass finished, and the last weight it computed. A stop that meets a decode's natural end in the same cycle, or reaches a bank whose result is already reported, is ignored. A bank is freed after its drain's last column or at a release. Lanes below S and, at Z = 256, lanes 256 and up read as zero everywhere, the drain included.

Checker
-------

``grl_chk`` takes drained columns with their code, loads the column-major list into its own local copy, and recomputes the syndrome two circulants per cycle with its own write shifters into M by 512 bits of flops. It computes CRC-32C over information bits S to K - 33 and compares it with bits K - 32 to K - 1, 512 bits per cycle through a parallel XOR network built at elaboration. The stored CRC field passes through the same register, and the result is compared with the fixed CRC-32C residue, which is equivalent. The verdict (zero syndrome, CRC match, weight) follows the last edge by six cycles. It reads no decoder state.

Budgets
-------

For the default code (E = 220, T = 110 slots) the hard decoder needs T cycles for the first pass and T + D cycles per iteration, plus about 4 cycles of weight summing per pass: about 490 cycles at three iterations, against a target of 600. Loads take two beats per column from the NAND data path and overlap the other bank's decode. The drain paces at the checker's rate of two circulants per cycle, about 110 cycles.
