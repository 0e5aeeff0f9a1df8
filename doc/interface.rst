Interface specification
=======================

grums-ldpc is one synchronous block on ``clk``. Firmware talks to it through an APB4 register port and through two rings in host memory, which the block reaches with its AXI4 master. NAND page data arrives on one channel stream (client build) or two (enterprise build). This document specifies everything visible at those ports, fully enough to verify the block from. Codes, bit orders and field layouts are given once, here.

Build parameter
---------------

``grl_top`` has one parameter, ``ENTERPRISE``. The client build (``ENTERPRISE = 0``) has one NAND channel stream and at most 3 senses per soft read. The enterprise build (``ENTERPRISE = 1``) has two streams, soft reads of 3, 7 or 15 senses and per-wordline LLR tables. The 15-sense read is the 4-bit soft input of release 1.1. The client build keeps the behaviour, ports and register map of release 1.0. Port arrays marked *S* have one element per stream.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside the block
   * - ``apb_*``
     - 
     - 
     - APB4 completer: ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]`` in; ``prdata[31:0]``, ``pready``, ``pslverr`` out
   * - ``m_axi_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 
     - AXI4 manager, 4-bit IDs, 64-bit addresses, 256-bit data, full signal set (``len``, ``size``, ``burst``, ``lock``, ``cache``, ``prot``, ``qos``)
   * - ``nand_req_valid``, ``nand_req_ready``
     - out, in
     - S
     - sense request handshake
   * - ``nand_req``
     - out
     - S x 65 (client), S x 67 (enterprise)
     - sense request, a plain vector laid out as ``nand_port_req_t`` in the client build and as ``nand_port_req_wide_t`` in the enterprise build (section "NAND channel streams")
   * - ``nand_data_valid``, ``nand_data_ready``
     - in, out
     - S
     - page data handshake
   * - ``nand_data``
     - in
     - S x 264
     - page data beat, ``nand_data_t``
   * - ``irq``
     - out
     - 1
     - level interrupt, ``INT_STATUS & INT_ENABLE`` not zero

Every valid/ready pair follows the AXI rule: a transfer happens in a cycle where both are high, and a source that raises valid keeps valid and its payload stable until the transfer. The one exception is a sense request withdrawn when its stream enters fault (section "NAND channel time-out").

Reset
-----

There is one reset domain. While ``rst_n`` is low, and for three clock cycles after it rises, no port offers or accepts a transfer: ``apb_pready``, every AXI valid and ready, ``nand_req_valid`` and ``nand_data_ready`` are low. Reset clears every register and all control state, including the job table, the tag map, the ring pointers, the active bank, the pending flip and the fatal status. It does not clear the code-table banks, the retry and soft tables (``RETRY``, ``SOFT_CFG``), the LLR tables (``LLR``, ``LLR_WIDEST``) or any data buffer, whose contents are undefined after power-up and must be written before use. Register fields in the map below give their reset values. The first APB access after the synchronizer releases completes normally.

The host fabric and the NAND channel interface must be reset together with ``rst_n``, and they discard every request outstanding at reset. This is an integration rule. The block keeps no record of requests issued before reset, so a beat or response that arrived afterwards for an old request would be taken as data of a new job that reused the tag. The testbench resets its host memory and NAND die models with ``rst_n``.

Code conventions
----------------

A code has a base matrix of M rows (4 to 8) by N_b block columns (up to 80) with circulant size Z of 256 or 512. The codeword has N = N_b Z bits and K = (N_b - M) Z information bits. Codeword bit n is lane n mod Z of block column n div Z.

A nonzero base entry at row r and column c with shift s connects check j of row r (0 <= j < Z) to variable lane (j + s) mod Z of column c. The syndrome of row r is therefore the XOR over the row's entries of ``rot(x_c, s)``, where ``rot(v, s)[j] = v[(j + s) mod Z]``.

The last M block columns are the parity part. The first parity column has shift a at rows 0 and M - 1 and shift 0 at one middle row (0 < mid < M - 1). Parity column j (1 <= j < M) has shift 0 at rows j - 1 and j.

Shortening removes the first S information bits, where S is a multiple of 256 and S < K - 32. They are zero, and are neither stored in the NAND page nor written to host memory. The last 32 information bits hold the CRC-32C (Castagnoli polynomial 0x1EDC6F41, reflected, initial value and final XOR 0xFFFFFFFF) of information bits S to K - 33, taken as bytes with bit 0 of a byte first. Bit i of the CRC value is information bit K - 32 + i.

A page or a host buffer holds codeword or information bits from bit S up, 256 bits to a beat: bit p of the sequence is bit p mod 256 of beat p div 256, and byte b of a host buffer holds bits 8b to 8b + 7 with the lowest bit in bit 0.

Descriptor
----------

A descriptor is 32 bytes, one AXI beat. Fields not listed are reserved and must be zero (they are not checked).

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 7:0
     - opcode
     - 0x01 read; 0x02 encode; any other value is invalid
   * - 0
     - 13:8
     - tag
     - job tag, unique among jobs in flight
   * - 0
     - 18:16
     - code
     - code index in the bank that is active for this descriptor
   * - 0
     - 20
     - stream
     - NAND channel stream (must be 0 in the client build)
   * - 0
     - 25:24
     - page type
     - selects the retry table, soft settings and LLR table
   * - 0
     - 27:26
     - wordline group
     - selects the LLR table in the enterprise build (the client build uses group 0), and is passed in the NAND request in both builds
   * - 0
     - 28
     - stop after default
     - complete after the default read, whatever its outcome
   * - 0
     - 29
     - start at soft
     - skip the hard steps and start at the soft read
   * - 0
     - 30
     - soft wide
     - with start at soft: request the 7-sense soft read
   * - 0
     - 31
     - soft widest
     - with start at soft: request the 15-sense soft read, whatever bit 30 holds
   * - 1
     - 31:0
     - page address
     - passed unchanged to the NAND channel interface
   * - 2
     - 3:0
     - retries R
     - number of read-retry steps, 0 to 8
   * - 2
     - 8:4
     - sense budget
     - senses the job may use, 1 to 31
   * - 2
     - 23:16
     - soft center
     - with start at soft: signed center reference offset
   * - 3
     - 31:0
     - cookie
     - returned unchanged in the completion entry
   * - 4, 5
     - 63:0
     - buffer address
     - host buffer of the payload (read) or codeword (encode), 32-byte aligned

Completion entry
----------------

A completion entry is 32 bytes, one AXI beat. Reserved fields are written as zero.

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 0
     - phase
     - 1 on the first pass through the ring, inverted on each wrap
   * - 0
     - 13:8
     - tag
     - tag of the descriptor
   * - 0
     - 23:16
     - status
     - see the status table
   * - 0
     - 27:24
     - step
     - step that succeeded or ran last: 0 default read, k for retry k, 9 soft read, 15 none
   * - 1
     - 7:0
     - iterations
     - iterations of the last decode (0 when the initial syndrome was zero)
   * - 1
     - 15:8
     - senses
     - senses used by the job
   * - 1
     - 31:16
     - corrected
     - decisions that differ from the channel hard bits in the written payload's codeword, on success
   * - 2
     - 15:0
     - initial weight
     - initial syndrome weight of the job's first hard decode
   * - 2
     - 31:16
     - final weight
     - syndrome weight at the end of the last decode: the checker's when the decode was checked, the decoder's otherwise
   * - 3
     - 7:0
     - best offset
     - reference offset of the read with the lowest initial syndrome weight (ties to the earlier read)
   * - 4
     - 31:0
     - cookie
     - copied from the descriptor

A completion given at admission (TAG_IN_USE, INVALID_DESC, BAD_CODE) carries the tag, status, step 15 and cookie, and zero in every other field. So does every completion of an encode job. Any other completion reports what the job did before it ended: the senses it issued, the step of its last read (15 if none), and the iterations and weights of the decodes that were reported before it stopped. The corrected count is zero unless the status is OK. A read becomes the job's last read when its first sense is issued, whether or not it is decoded, so a job that ends with a sense issued and undecoded (by an abort or a NAND error) reports the step of that sense. A job that ends before any hard decode is reported has a best offset of 0, or its soft center when it starts at soft.

Status codes
------------

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - code
     - name
     - meaning
   * - 0x00
     - OK
     - a step passed the checker (zero recomputed syndrome and matching CRC); the payload has been written
   * - 0x01
     - UNCORRECTABLE
     - no step passed, and the last decode did not converge
   * - 0x02
     - CHECK_MISMATCH
     - no step passed, and the last decode reported convergence that the checker refused (a wrong codeword caught by CRC or syndrome)
   * - 0x03
     - ABORTED
     - stopped by an abort
   * - 0x04
     - NAND_ERROR
     - a sense returned with the error flag, or the job was caught by a time-out of its stream or needed the stream for a sense while it was in fault
   * - 0x05
     - HOST_READ_ERROR
     - an AXI read of job data returned SLVERR or DECERR
   * - 0x06
     - HOST_WRITE_ERROR
     - an AXI write of job data returned SLVERR or DECERR
   * - 0x07
     - INVALID_DESC
     - bad opcode, stream, retry count, budget or buffer alignment
   * - 0x08
     - BAD_CODE
     - the code record is not marked valid in the job's bank
   * - 0x09
     - TAG_IN_USE
     - the tag belongs to a job in flight, which is left alone

Descriptors are checked in this order: tag in use, then invalid, then bad code. A descriptor that fails a check completes at once and holds no job slot. An encode descriptor is invalid only when its buffer address is not 32-byte aligned. Its stream, retry count and budget are not checked.

Job flow
--------

A read job runs these steps on its stream, each step after the one before ends.

1. Default read: one sense at the page type's default offset (retry table entry 0) and a hard decode.
2. Retries: for k = 1 to R, one sense at retry table entry k of the page type and a hard decode. Before retry k the block checks the remaining budget B (the descriptor's budget less the senses issued so far) against the soft read's need. A retry runs only when B - 1 is at least the need. The need is 15 in the enterprise build when the best initial syndrome weight so far is above the page type's widest threshold and B is at least 15; otherwise 7 in the enterprise build when that weight is above the wide threshold; otherwise 3. A budget that can never pay for a 15-sense read therefore takes its retries as in release 1.0.
3. Soft read: the center is the offset of the read with the lowest initial syndrome weight W (ties to the earlier read). With B the budget left, the group has 15 senses when the build is the enterprise build, W is above the widest threshold and B is at least 15; otherwise 7 senses when the enterprise build, W above the wide threshold and B at least 7; otherwise 3 senses. The rules are tried in that order and each stands alone, so a weight above the widest threshold with fewer than 15 senses left gives the 7-sense read when it is also above the wide threshold. Firmware is expected to set the widest threshold at or above the wide one, but the block does not depend on it. The section "Soft read" gives the group, the mapping and the outcome. A job whose budget has fewer than 3 senses left after its hard steps completes as UNCORRECTABLE (or CHECK_MISMATCH, after the rule of the next paragraph) without a soft read.

A step passes only when the checker recomputes a zero syndrome from the decisions and the CRC matches. The payload (K - S bits, information bits S to K - 1) is then written to the buffer address, and the completion entry is written after the last write response of that payload. A hard decode that does not converge is not checked. A decode that converges but fails the check moves the job to its next step without a write. The stop-after-default flag ends the job after step 1. The start-at-soft flag goes straight to step 3, with no hard read to choose from: the center is the descriptor's soft center offset and no threshold is compared. The descriptor asks for 15 senses (soft widest set), 7 (soft wide set, soft widest clear) or 3 (both clear). The read uses 15 senses when 15 are asked, the build is the enterprise build and the budget is at least 15; otherwise 7 when at least 7 are asked, the build is the enterprise build and the budget is at least 7; otherwise 3. The client build therefore runs 3 senses whatever is asked. A start-at-soft job whose budget is below 3 completes as UNCORRECTABLE without a sense, reporting its soft center as the best offset. The start-at-soft flag takes precedence over the stop-after-default flag.

A job reads the retry table and the wide and widest thresholds of its page type as it runs, not at admission. The offset of a hard read is taken from ``RETRY`` when its request is prepared, and each stream has at most one request prepared and not yet offered. A ``RETRY`` write therefore applies to every request of the page type first offered after the write completes, except that the first request offered on each stream after the write may still carry the old value. The thresholds are compared when the job chooses its next step after a hard read, once that read's decode has been reported, so a ``SOFT_CFG`` or ``SOFT_WIDEST`` write that completes before the read's last data beat is taken always applies to that choice.

Encode jobs
-----------

An encode job works in place on one host buffer of N - S bits at the descriptor's buffer address, which holds codeword bits from bit S up like a page. Firmware places the payload, information bits S to K - 33, in the buffer. The block reads it, computes the CRC-32C field and the parity, and writes them into bits K - 32 to N - 1 of the codeword, so that the buffer ends as a codeword with H c = 0. The parity part of every code has full rank, so the parity is unique. The job uses the code and bank of its descriptor like a read job and is counted in ``CT_COUNT``. Its stream, page type, flags, page address, retry count, budget and soft center are ignored.

An encode job runs these steps.

1. It reserves one of the encoder's two accumulator sets, in admission order. No read of the job is issued before its set is reserved.
2. It reads the first K - S bits of the buffer, (K - S) / 256 beats, with AXI ID 1 in bursts that follow the rules of the AXI4 manager. The 32 bits of the CRC field that it reads are ignored.
3. It writes one run of 1 + M Z / 256 beats with AXI ID 3, starting at beat (K - S) / 256 - 1 of the buffer and split into bursts by the same rules. The first beat carries the CRC in bits 224 to 255 and has only byte strobes 28 to 31 set. The other beats carry codeword bits K to N - 1 with every strobe set. No other byte of the buffer is written.
4. After the last write response the job completes as OK, or as HOST_WRITE_ERROR when any of its write responses was SLVERR or DECERR.

The set is freed when the last parity beat of its job has been accepted on the AXI write channel, so a stalled write can never be overwritten by a later job. A read response of SLVERR or DECERR stops the job's reads. No further burst is issued, the bursts already issued are taken and discarded, nothing is written, and the job completes as HOST_READ_ERROR.

An encode job keeps its tag until every payload read has returned, the encoder has discarded or written its codeword and no write of it remains, whether it ends normally, by abort or by a host read error. Its status is ABORTED when an abort was taken, otherwise HOST_READ_ERROR, HOST_WRITE_ERROR or OK in that order. An abort follows the rules of the section "Abort" with these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - encode job state when aborted
     - outcome
   * - waiting for an accumulator set
     - no read is issued, the job takes its set and passes the encoder without data, then ABORTED
   * - reads outstanding or accumulating
     - no further read is issued, the data of the reads already issued is taken and discarded, the encoder discards the codeword, then ABORTED
   * - parity waiting for the write path
     - the parity is discarded without a write, then ABORTED
   * - writing the CRC and parity
     - the write finishes, then ABORTED
   * - last write response returned
     - ABORTED, or the abort is ignored and counted once the completion is queued

An abort taken before the job's last write response, or before its last read has returned when it writes nothing, always ends the job as ABORTED.

A job whose default read cannot run within its budget cannot occur, since the budget is at least 1.

Host memory rings
-----------------

The submission ring (SQ) and completion ring (CQ) each hold 2^n entries of 32 bytes, 1 <= n <= 12, at a 32-byte aligned base. Both use head and tail indices. The producer advances the tail and the consumer the head, and a ring holds at most 2^n - 1 entries, so equal indices mean empty.

Firmware writes descriptors into the SQ and then writes the new tail to ``SQ_TAIL``. While ``CTRL.ENABLE`` is set, no fatal error is set and job slots are free, the block reads descriptors from ``SQ_HEAD`` on in bursts of up to 16 beats that stop at the ring's end and never cross a 4 KiB boundary, and advances ``SQ_HEAD`` as each descriptor is admitted. A slot of the SQ may be rewritten by firmware once ``SQ_HEAD`` has passed it. There are 64 job slots, one per tag. A fetched descriptor counts as taking a job slot until it is admitted or refused, and at most 32 fetched descriptors wait for admission.

The block writes completion entries at ``CQ_TAIL`` in the order jobs finish, one entry per write burst, and advances ``CQ_TAIL`` after the entry's write response. Firmware consumes entries by their phase bit and writes the new head to ``CQ_HEAD``. While the CQ is full, completions wait in the block, and fetches stop as job slots run out. No completion is dropped. The host fabric must make a completion entry visible to firmware no earlier than its write response, since the tag is released at that response and firmware may reuse a tag as soon as it has read the entry.

Tags
----

A tag is in flight from the admission of its descriptor until its completion entry's write response. The block admits a job only into a free tag. A job's tag, its bank and its buffers are not released until it holds no decoder bank, output buffer or outstanding sense, so data of a finished job can never reach a later job with the same tag.

Abort
-----

Firmware aborts a job by writing its tag to ``ABORT``. The abort reaches the sequencer in the cycle after the write completes. When the tag is in flight and its completion has not yet been queued, the job stops at its next safe point and completes once, as ABORTED. Otherwise the write changes nothing and increments ``ABORT_IGNORED``. A completion counts as queued from the cycle the sequencer offers it to the host interface, because an offered completion is never withdrawn. When the abort and the queueing of the job's completion fall in the same cycle, the completion is queued and the abort is ignored. Every abort of a tag in flight therefore has exactly one of two outcomes: an ABORTED completion, or one increment of ``ABORT_IGNORED``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - job state when aborted
     - outcome
   * - waiting to sense
     - no further sense is issued, the job completes ABORTED
   * - sense request offered, not yet accepted
     - the request stays offered until it is accepted, its data is then taken and discarded as for senses outstanding, then ABORTED. The request counts in the senses field, and a soft group under way is requested and counted whole
   * - senses outstanding
     - the data is taken and discarded, a decoder bank being filled fills to the end of its page and is freed without decoding, then ABORTED
   * - caught by a time-out of its stream, completion not yet queued
     - ABORTED once the job holds nothing
   * - decoding
     - the decoder stops at the next slot boundary and frees its bank once nothing can still write it, then ABORTED
   * - checked, before the payload write
     - the output buffer is freed without a write, then ABORTED
   * - writing the payload
     - the write finishes, then ABORTED
   * - completion queued
     - abort ignored and counted

AXI4 manager
------------

Every burst is INCR with ``size`` 5 (32 bytes), ``len`` at most 15, all byte strobes set except where a rule below says otherwise, ``lock``, ``prot`` and ``qos`` zero and ``cache`` 0b0010. No burst crosses a 4 KiB boundary. At most 8 reads and 8 writes are outstanding. A read is outstanding from its address handshake to its last data handshake and a write from its address handshake to its response handshake, both cycles included, so a burst still counts in the cycle it ends. The limit is the only cap the block places on outstanding bursts, so under a host memory that accepts addresses and data at once and holds its responses, it reaches 8 reads or 8 writes outstanding whenever its clients have that many bursts ready to issue. Each client uses its own fixed ID, and responses of one ID return in order.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - ID
     - client
     - use
   * - 0
     - descriptor fetch
     - reads of the SQ
   * - 1
     - encode payload
     - reads of an encode job's payload
   * - 2
     - decoded payload
     - writes of a read job's payload
   * - 3
     - encoded codeword
     - writes of an encode job's CRC and parity
   * - 4
     - completion
     - writes of completion entries

A response of SLVERR or DECERR on a job's data write completes that job as HOST_WRITE_ERROR, after all its write responses have returned. An encode job's read errors are given under "Encode jobs". An error on a descriptor fetch or a completion write is fatal: the block sets ``STATUS.FATAL`` and ``INT_STATUS.FATAL``, issues no further descriptor fetch or completion write, lets jobs in flight finish their data, and waits for reset. Every descriptor beat from the first erroring one on is discarded, and ``CQ_TAIL`` stays on an entry whose write failed.

NAND channel streams
--------------------

In the client build a stream's request channel carries ``nand_port_req_t``, 65 bits, most significant field first, exactly as in release 1.0:

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - bits
     - meaning
   * - tag
     - 6
     - job tag, echoed on the data
   * - page_addr
     - 32
     - page address from the descriptor
   * - page_type
     - 2
     - page type from the descriptor
   * - wl_group
     - 2
     - wordline group from the descriptor
   * - voffset
     - 8
     - signed reference-voltage offset
   * - position
     - 3
     - position of this sense in its group, low three bits: 0 the center, then +1, -1, +2, -2, and so on in soft steps
   * - group_size
     - 3
     - senses in the group, low three bits: 1 for a hard read, 3, 7 or 15 for a soft read
   * - beats
     - 9
     - beats the page returns, (N - S) / 256

In the enterprise build it carries ``nand_port_req_wide_t``, 67 bits: the 65 bits above in the same places (bits 64 to 0), with bit 65 the high bit of position and bit 66 the high bit of group size. Position is then 4 bits (0 to 14) and group size 4 bits (1, 3, 7 or 15). No field of the release 1.0 request moves, so a channel interface that decodes bits 64 to 0 as in release 1.0 reads every request of a 3- or 7-sense read correctly, and both high bits are zero in those requests.

The data channel carries ``nand_data_t``: the echoed ``tag`` (6), ``last`` (1), ``error`` (1) and ``data`` (256), most significant first. Data returns in request order, ``beats`` beats per request with ``last`` on the final one. A data beat's bit p is bit S + 256 t + p of the sensed page for beat t. The block may hold ``nand_data_ready`` low, which it does while no decoder bank is free. A request whose data carries ``error`` on any beat completes its job as NAND_ERROR once the rest of its group has been taken and the job holds nothing.

The block ends a page by counting its beats and never waits for ``last``. A beat whose echoed tag differs from the tag of the oldest outstanding request, a beat with ``last`` set before the request's final beat, and a final beat without ``last`` are each taken as if ``error`` were set. The page still ends after ``beats`` beats, so the next beat belongs to the next request, and the job of the request that took the faulty beat completes as NAND_ERROR by the rule above.

NAND channel time-out
~~~~~~~~~~~~~~~~~~~~~

Each stream has a counter of consecutive stalled cycles. A cycle counts when the stream offers a request that is not accepted (``nand_req_valid`` high and ``nand_req_ready`` low), or when it has a request outstanding (accepted, its last beat not yet taken) and no beat arrives while the block holds ``nand_data_ready`` high. A cycle in which both hold counts once. Cycles in which the block holds ``nand_data_ready`` low never count, even with a request offered and not accepted, since that stall is the block's own. A cycle with a transfer on the stream's request or data channel never counts either. The counter restarts at zero in every cycle that does not count.

The limit L is ``NAND_TIMEOUT``, one value for both streams. Its reset value of 1,048,576 cycles (2.6 ms at 400 MHz) lies above the slowest legal page. A stream enters fault when its counter reaches L, never before L consecutive counted cycles and at most 4 cycles after the L-th.

Entering fault cuts the page on the wire:

* A request that is offered is withdrawn: ``nand_req_valid`` falls without a transfer. This is the one exception to the valid/ready rule and to the rule that a soft read group is requested whole.
* A decoder bank being filled by the stream is freed without decoding, the region buffer is released and the group is marked in error.
* The stream's request records, queued senses, beat count and group position are dropped.

A job is caught by the fault when a sense of it is queued in the combiner, offered, outstanding, or when its group is in progress on the stream. Every caught job completes as NAND_ERROR as soon as it holds nothing, unless an abort was taken before its completion was queued, which gives ABORTED by the rules of the section "Abort". The completion's ``senses`` field counts every sense the sequencer handed to the combiner, a withdrawn or dropped one included. Its other fields follow the rule for completions of jobs that ended early.

While a stream is in fault, ``nand_req_valid`` is low and ``nand_data_ready`` is high, and every beat is taken and discarded, whether a late beat of the cut page or anything else. A job that needs the faulted stream for its next sense completes as NAND_ERROR (or ABORTED by the same rule) without issuing it, and its ``senses`` field does not count that sense. Nothing waits on firmware. Decodes of other jobs, jobs of the other stream (enterprise build) and encode jobs go on undisturbed.

``INT_STATUS.NAND_FAULT`` is set when any stream enters fault, and ``NAND_FAULT`` shows which streams are in fault and which still have caught jobs that have not completed. Firmware must reset the NAND channel interface before it clears the fault, so that the die discards every request it holds and sends nothing more of them. This is an integration rule, like the reset rule. Firmware then writes a 1 to the stream's bit of ``NAND_FAULT``. The write is refused while a caught job of that stream has not completed. After the clear the stream starts with no request records and a beat count of zero. Reset clears the fault state, the counters and the caught flags like all control state.

Code table
----------

The code table has two banks, each with 8 code records and, for every code, its edge list in layer order and in column-major order. Firmware writes a bank through the ``CT_ADDR`` and ``CT_DATA`` window. Every job takes the bank that is active when its descriptor is admitted and uses it to the end.

A write to ``CT_CTRL.FLIP`` requests a flip and records the current ``SQ_TAIL`` as the flip point. The flip takes effect when ``SQ_HEAD`` reaches the flip point, which is at once when the SQ is empty. An ``SQ_SIZE`` write empties the SQ, so a flip pending at that write takes effect then. Descriptors that firmware had submitted before the flip request therefore use the old bank, and later descriptors the new bank, whatever the fetch timing. A second flip request while one is pending is refused.

A ``CT_DATA`` write is refused when its bank is the active bank, when a flip is pending, or when any job in flight uses the bank. An accepted write invalidates every decoder's local copy of that bank's codes. Reads of either bank are always allowed.

Image word index (``CT_ADDR.INDEX``, 13 bits):

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - index
     - content
   * - 0x0000 to 0x003F
     - code records, word w of code c at 8c + w
   * - 0x1000 to 0x17FF
     - layer-order edge list, edge e of code c at 0x1000 + 256c + e
   * - 0x1800 to 0x1FFF
     - column-major edge list, edge e of code c at 0x1800 + 256c + e

Other indices are unmapped. An edge word holds the shift in bits 8:0, the block column in 15:9, the row in 18:16, and a last flag in bit 19, set on the last edge of a row (layer order) or of a column (column-major order). Bits 31:20 read as zero. The layer-order list holds rows 0 to M - 1 in turn, each row's edges in the order the soft core processes them. The column-major list holds columns 0 to N_b - 1 in turn, each column's edges in ascending row order.

Code record words:

.. list-table::
   :header-rows: 1
   :widths: 10 14 24 52

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 0
     - valid
     - record in use; a job naming a record without it completes as BAD_CODE
   * - 0
     - 1
     - z512
     - Z is 512 when set, 256 when clear
   * - 0
     - 7:4
     - M
     - base rows, 4 to 8
   * - 0
     - 14:8
     - N_b
     - base columns, up to 80
   * - 0
     - 23:16
     - shorten
     - S / 256
   * - 0
     - 26:24
     - mid
     - middle row of the first parity column
   * - 1
     - 8:0
     - edges
     - nonzero circulants, 1 to 256, the length of each list; every column has at least two
   * - 1
     - 24:16
     - a
     - shift of the first parity column at rows 0 and M - 1
   * - 2
     - 7:0
     - soft limit
     - soft decoder iteration limit
   * - 2
     - 15:8
     - hard limit
     - hard decoder iteration limit, 1 to 255
   * - 2
     - 17:16
     - w
     - hard decoder channel weight, 0 to 3
   * - 3, 4
     - 4i+2:4i
     - offsets
     - min-sum offset of iteration i (word 3 for i = 0 to 7, word 4 for i = 8 to 15)
   * - 5
     - 12:0, 28:16
     - B1, B2
     - hard decoder syndrome-weight band bounds
   * - 6
     - 12:0
     - B3
     - third band bound
   * - 6
     - 4b+19:4b+16
     - T_b,2
     - hard decoder flip threshold of band b for columns of weight 4 or more, for b = 0 to 3
   * - 7
     - 4b+3:4b
     - T_b,1
     - hard decoder flip threshold of band b for columns of weight 3
   * - 7
     - 4b+19:4b+16
     - T_b,0
     - hard decoder flip threshold of band b for columns of weight 2

Hard decoder
------------

The hard decoder's results are part of what verification compares, so its schedule is specified exactly. Let the column-major list have E edges and T = ceil(E / 2) slots, slot t holding edges 2t and 2t + 1. Let y be the received hard bits, x the decisions and s_r the syndrome rows. Positions below S are pinned and never flip.

1. First pass: s = 0, then every edge (r, c, a) does s_r ^= rot(y_c, a). x = y. The initial weight W_0 is the number of ones in s. At W_0 = 0 the decode has converged with 0 iterations.
2. Iteration i = 1 to L (the hard limit): the band b is the number of bounds B1, B2, B3 that W_{i-1} reaches or passes. A column of weight d (its number of edges) has the threshold T_b,k with k = 0 for d = 2, 1 for d = 3 and 2 for d of 4 or more. Steps t = 0 to T + D - 1 run in order, with D = 12:

   a. Read (t < T): each edge (r, c, a) of slot t adds ``rot(s_r, Z - a)`` to the unsatisfied count u_c of column c, lane by lane. When the edge is the last of its column, E = u_c + w (x_c XOR y_c), the flips are f_c = (E >= T_b,k) with pinned lanes cleared, x_c ^= f_c, and u_c is cleared.
   b. Write (t >= D): each edge (r, c, a) of slot t - D does s_r ^= rot(f_c, a).

   A step's reads see the writes of every earlier step and none of its own. W_i is the number of ones in s after the iteration. The decode stops as converged at W_i = 0, or as failed after iteration L.

At Z = 256 every rotation is taken mod 256. The decoder reports W_0, the final weight, the iteration count and convergence.

Soft decoder
------------

Soft reads are decoded by layered offset min-sum, and verification compares every iteration, so the arithmetic is specified exactly. ``sat_b(v)`` clips v to the range -(2^(b-1) - 1) to 2^(b-1) - 1, so every saturation is symmetric. Let L_n be the channel LLR of codeword bit n (5 bits, -15 to 15, positive for bit 0) as the mapper delivers it, and let positions below S be pinned. Every row of a code has at least two edges. Only lanes below Z take part, so at Z = 256 lanes 256 to 511 are ignored everywhere.

1. Load: the posterior P_n = L_n, and P_n = 127 at pinned positions. The channel hard bit of position n is 1 when L_n < 0.
2. Iteration i = 1 to L, where L is the soft limit (a limit of 0 runs one iteration), with offset beta = offsets[min(i, 16) - 1]. Rows r = 0 to M - 1 are processed in turn as layers, each over its edges k = 0 to d_r - 1 in layer-order list order. Edge k with column c and shift s joins check j of row r (0 <= j < Z) to bit n = cZ + (j + s) mod Z. For each layer:

   a. For every edge, q_k = sat8(P_n - R_{r,j,k}), where R_{r,j,k} is the message this edge received in the previous iteration (0 in iteration 1), and h_k = 1 when P_n < 0, with P_n as it stands before this layer writes.
   b. m_k = min(abs(q_k), 31) and the sign bit s_k = 1 when q_k < 0, so a zero is positive. min1 is the least m_k, idx the lowest k with m_k = min1, min2 the least m_k over k other than idx, and sigma the XOR of every s_k.
   c. The new message R_{r,j,k} has magnitude max(m - beta, 0), with m = min2 for k = idx and min1 otherwise, and is negative when sigma XOR s_k is 1.
   d. P_n = sat8(q_k + R_{r,j,k}), except at pinned positions, which stay 127.

   The check of row r at lane j is the XOR of h_k over the layer's edges. A sign change is an edge and lane where (P_n < 0) after step d differs from h_k.
3. After iteration i, the check weight C_i is the number of checks equal to 1 over every row and lane, and D_i the number of sign changes, which saturates at 65,535. The decode has converged after i iterations when C_i = 0 and D_i = 0. Otherwise it ends, not converged, after iteration L.

The decisions are x_n = 1 when P_n < 0, so pinned positions and zero posteriors decide 0. The core reports converged, the iteration count and a final weight equal to C of its last iteration, which is the syndrome weight of the decisions whenever the decode converged. It reports (i, C_i, D_i) after every iteration. A stop ends a decode at the next layer boundary. The core then reports ``stopped`` with the iterations it completed and the C of the last one (0 if none), and gives no summary of the partial iteration. The drain delivers every column from 0 to N_b - 1 with decisions, positions below S and lanes at or above Z as zero, and the last column carries the number of positions whose decision differs from the channel hard bit.

Soft read
---------

A soft read senses one page g times as a group, g = 3, 7 or 15, issued in order of position: position 0 at the center offset o, and positions 2k - 1 and 2k at o + k t and o - k t for k = 1 to (g - 1) / 2. With 3 or 7 senses t is the page type's soft step (``SOFT_CFG``) and offsets are 8-bit two's complement and wrap, as in release 1.0. With 15 senses t is the page type's 15-sense step (``SOFT_WIDEST``, unsigned, 0 to 255) and each offset saturates: it is o + k t or o - k t clipped to -128 to 127. The step of a group is taken from its register when the group's center sense is prepared and held for the whole group, so a write to ``SOFT_CFG`` or ``SOFT_WIDEST`` during a group applies from the next group. No sense of another job comes between the senses of a group on the stream. Once the first sense of a group has been requested, the rest of the group is requested even when the job is aborted or a sense of the group returns with an error, because the combiner merges whole groups. A time-out of the stream is the one event that ends a group early. The combiner gives each bit a region index from h, the bit of the center sense, and a, the number of steps k whose two senses agree (0 or 1 with 3 senses, 0 to 3 with 7, 0 to 7 with 15). With 3 or 7 senses e = 4h + a, an index into an 8-entry table. With 15 senses e = 8h + a, an index into a 16-entry table. The mapper takes L_n = LLR[e] from the table of the job's page type, the group's sense count and, in the enterprise build, the job's wordline group (the client build always uses group 0): ``LLR`` for 3 and 7 senses, ``LLR_WIDEST`` for 15. Positions below S get L_n = 15. The table is latched when the first data beat of the group's center sense is taken, so a table write whose transfer completes after that takes effect at the next group, and a table write never tears a codeword.

When a group ends, the combiner reports the number of ones of each sense and, for the group, the number of bits of each region index over positions S to N - 1 (8 indices for 3 and 7 senses, 16 for 15). A 15-sense group of the default code is 15 x 144 beats, which the combiner takes at one beat per cycle.

A soft read is the job's last step. Its decode is always drained through the checker, and its decisions are written to the buffer address as the payload, whatever the outcome. The job then completes as OK when the check passes, CHECK_MISMATCH when the decode converged and the check failed, and UNCORRECTABLE when the decode did not converge. The completion's final weight is the checker's, and its iterations are the soft decode's. A start-at-soft job reports an initial weight of 0 and its soft center as the best offset.

Statistics
----------

The statistics unit counts what the read path did since the last clear. Every counter is 32 bits and stops at 2^32 - 1 rather than wrapping. The statistics registers read a snapshot, so firmware sees one consistent set: writing ``STATS_CTRL`` with SNAPSHOT set copies every counter and every per-stream record into the snapshot in one cycle, and with CLEAR set zeroes the counters and records. When both are set, the snapshot takes the values from before the clear. An event that reaches the statistics unit in the few cycles around a snapshot or clear may be counted on either side of it, so a set taken while jobs complete is consistent but not tied to a particular completion. Reset clears the counters, the records and the snapshot.

The counted events are these.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - event
     - counted in
   * - completion of a read job (every completion the sequencer queues, not those given at admission and not encode jobs)
     - ``STATS_JOBS``; ``STATS_STATUS[status]``; its senses added to ``STATS_SENSES``; its corrected count added to ``STATS_CORRECTED``
   * - a hard decode that ran (not stopped, and not a bank freed undecoded after an abort or a NAND error)
     - ``STATS_W0_HIST[min(W_0 div 128, 15)]`` and ``STATS_HARD_ITER[min(iterations, 15)]``
   * - a soft decode that ran (not stopped, and not freed undecoded)
     - ``STATS_SOFT_ITER[min(iterations, 15)]``
   * - a checker verdict
     - ``STATS_CHECK_PASS`` when the step passed, ``STATS_CHECK_FAIL`` otherwise
   * - the end of a soft read group on stream s with no sense in error
     - the record of stream s and the group's page type p: the region counts of the group, its sense count (enterprise build) and a suggested offset

A record keeps the counts of the indices e = 4h + a for a = 0 to 3 in ``STATS_REGION`` words 0 to 3, in that order, for every group size. A 15-sense record keeps the counts of a = 4 to 7 in ``STATS_REGION_WIDEST``, and those words read zero after a 3- or 7-sense record replaces it.

The suggested offset follows the weakest regions. Let o be the group's center offset and t its soft step (the offset of position 1 minus that of position 0, both as sensed, in 8-bit two's complement). The region {h = 1, a = 0} holds the bits within one step of the center that read 1 at the center (threshold voltage below it), and {h = 0, a = 0} those that read 0. These are indices 4 and 0 of a 3- or 7-sense group and indices 8 and 0 of a 15-sense group. The suggestion is o + t when the first holds more bits than the second, o - t when it holds fewer, and o when they are equal, in 8-bit two's complement.

Registers
---------

All registers are 32 bits. Writes must set all four byte strobes. An access to an unmapped address, a write with partial strobes, a write to a read-only register or a write that a rule refuses returns PSLVERR and changes nothing. An access that returns PSLVERR reads as zero. Reads of write-only registers return zero. Any register may add wait states.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - build
     - 31:16 0x4C44; 15:8 version, 0x01 in the client build and 0x02 in the enterprise build; 0 enterprise; 3:1 soft cores built (1 in the client build, 2 in the enterprise build); 5:4 streams
   * - 0x004
     - CTRL
     - RW
     - 0
     - 0 ENABLE: fetch descriptors; clearing it stops fetching only, and descriptors already fetched are admitted
   * - 0x008
     - STATUS
     - RO
     - 0
     - 0 FATAL; 1 FETCH_ERROR; 2 CPL_ERROR; 14:8 jobs in flight
   * - 0x00C
     - INT_STATUS
     - W1C
     - 0
     - 0 CPL: a completion entry was written; 1 FATAL; 2 NAND_FAULT: a stream entered fault
   * - 0x010
     - INT_ENABLE
     - RW
     - 0
     - 0 CPL; 1 FATAL; 2 NAND_FAULT
   * - 0x020, 0x024
     - SQ_BASE_LO, _HI
     - RW
     - 0
     - SQ base address; bits 4:0 of LO read as zero and ignore writes
   * - 0x028
     - SQ_SIZE
     - RW
     - 0
     - 3:0 n, entries 2^n, 1 to 12 (other values are refused); a write clears SQ_HEAD and SQ_TAIL
   * - 0x02C
     - SQ_TAIL
     - RW
     - 0
     - 11:0 tail index, below 2^n (doorbell)
   * - 0x030
     - SQ_HEAD
     - RO
     - 0
     - 11:0 next descriptor to admit
   * - 0x040, 0x044
     - CQ_BASE_LO, _HI
     - RW
     - 0
     - CQ base address; bits 4:0 of LO read as zero and ignore writes
   * - 0x048
     - CQ_SIZE
     - RW
     - 0
     - 3:0 n, entries 2^n, 1 to 12 (other values are refused); a write clears CQ_HEAD and CQ_TAIL and sets the phase to 1
   * - 0x04C
     - CQ_HEAD
     - RW
     - 0
     - 11:0 next entry firmware will read, below 2^n (doorbell)
   * - 0x050
     - CQ_TAIL
     - RO
     - 0
     - 11:0 next entry the block writes; 16 current phase
   * - 0x060
     - ABORT
     - WO
     - 
     - 5:0 tag to abort
   * - 0x064
     - ABORT_IGNORED
     - RO
     - 0
     - aborts that changed nothing, wrapping count
   * - 0x080
     - CT_CTRL
     - RW
     - 0
     - write 0 FLIP: request a flip (refused while pending, other bits ignored); read 0 flip pending, 1 active bank
   * - 0x084
     - CT_COUNT
     - RO
     - 0
     - 6:0 jobs in flight on bank 0; 22:16 on bank 1
   * - 0x088
     - CT_ADDR
     - RW
     - 0
     - 12:0 INDEX; 16 BANK; other bits read as zero
   * - 0x08C
     - CT_DATA
     - RW
     - 
     - image word at CT_ADDR; an accepted access advances INDEX by one, from 0x1FFF to 0, and leaves BANK unchanged
   * - 0x090
     - NAND_TIMEOUT
     - RW
     - 0x100000
     - 23:0 time-out limit L in cycles, for every stream; a write of 0 is refused
   * - 0x094
     - NAND_FAULT
     - RW
     - 0
     - read: bit s stream s is in fault; bit 8 + s stream s has a job caught by its fault whose completion is not yet queued. Write: a 1 in bit s clears the fault of stream s. The client build reads bits 1 and 9 as zero and ignores a write to bit 1.
   * - 0x100 + 0x40p + 4k
     - RETRY[p][k]
     - RW
     - 
     - 7:0 signed offset of page type p: k = 0 default read, k = 1 to 8 retry k
   * - 0x124 + 0x40p
     - SOFT_CFG[p]
     - RW
     - 
     - 7:0 soft step; 28:16 wide threshold
   * - 0x128 + 0x40p
     - SOFT_WIDEST[p]
     - RW
     - 0x1FFF0000
     - enterprise build only: 7:0 15-sense step, unsigned; 28:16 widest threshold. The reset value is above any syndrome weight, so the 15-sense read is off until firmware writes the register
   * - 0x200 + 0x40p + 0x20t + 0x8g + 4w
     - LLR[p][t][g]
     - RW
     - 
     - LLR table of page type p, sense count t (0: 3 senses, 1: 7 senses) and wordline group g (enterprise build; the client build maps g = 0 only). Word w holds entries 4w to 4w + 3, entry e in bits 8(e mod 4) + 4 to 8(e mod 4), a 5-bit two's complement LLR. The other bits read as zero and ignore writes. A write holding the value -16 in any entry is refused.
   * - 0x300 + 0x40p + 0x10g + 4w
     - LLR_WIDEST[p][g]
     - RW
     - 
     - enterprise build only: 16-entry LLR table of 15-sense reads, page type p and wordline group g. Word w (0 to 3) holds entries 4w to 4w + 3 in the layout of ``LLR``, and a write holding -16 in any entry is refused
   * - 0x400
     - STATS_CTRL
     - WO
     - 
     - 0 SNAPSHOT: copy the counters and records into the snapshot; 1 CLEAR: zero the counters and records
   * - 0x404
     - STATS_JOBS
     - RO
     - 0
     - read jobs completed
   * - 0x408
     - STATS_SENSES
     - RO
     - 0
     - senses used by the read jobs completed
   * - 0x40C
     - STATS_CORRECTED
     - RO
     - 0
     - corrected counts of the read jobs completed
   * - 0x410, 0x414
     - STATS_CHECK_PASS, _FAIL
     - RO
     - 0
     - checker verdicts that passed and that failed
   * - 0x440 + 4s
     - STATS_STATUS[s]
     - RO
     - 0
     - read jobs completed with status s, for s = 0 to 9
   * - 0x480 + 4i
     - STATS_W0_HIST[i]
     - RO
     - 0
     - hard decodes with W_0 in bin i (i = 0 to 15)
   * - 0x4C0 + 4i
     - STATS_HARD_ITER[i]
     - RO
     - 0
     - hard decodes that ran i iterations (bin 15: 15 or more)
   * - 0x500 + 4i
     - STATS_SOFT_ITER[i]
     - RO
     - 0
     - soft decodes that ran i iterations (bin 15: 15 or more)
   * - 0x600 + 0x80s + 0x20p + 4w
     - STATS_REGION[s][p]
     - RO
     - 0
     - record of stream s (enterprise build; the client build maps s = 0 only) and page type p: w = 0 to 3 hold the counts of r = 2w in bits 15:0 and r = 2w + 1 in bits 31:16 of the last recorded soft read, where r = 4h + a for a = 0 to 3; w = 4 holds the suggested offset in 7:0, in bit 8 whether a soft read has been recorded and, in the enterprise build, the group's sense count (3, 7 or 15) in 15:12, which reads zero in the client build
   * - 0x700 + 0x40s + 0x10p + 4w
     - STATS_REGION_WIDEST[s][p]
     - RO
     - 0
     - enterprise build only: the counts of a = 4 to 7 of the same record, w = 0 to 3 holding r = 2w in bits 15:0 and r = 2w + 1 in bits 31:16, where r = 4h + a - 4. Zero when the record is of a 3- or 7-sense read

Writes to SQ_BASE, SQ_SIZE, CQ_BASE and CQ_SIZE are refused while ``CTRL.ENABLE`` is set or anything is in flight: a job, a fetched descriptor not yet admitted, an outstanding read, an unwritten completion or a payload write. A doorbell write at or above the ring size is refused. ``CT_DATA`` accesses at an unmapped index are refused. A ``NAND_FAULT`` write is refused while any stream it names by a set bit has bit 8 + s set. A 1 for a stream that is not in fault is accepted and changes nothing. In the client build the addresses marked enterprise build only are unmapped and return PSLVERR.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - requests
     - outcome
   * - SQ_TAIL write and descriptor fetch
     - a fetch uses the tail of the cycle it is issued; a descriptor submitted later is fetched by a later burst
   * - CT flip and descriptor admission
     - the flip point decides, not timing: descriptors before the tail recorded at the flip use the old bank
   * - CT_DATA write and code load
     - cannot meet: a write is refused while a job in flight uses the bank, and loads are made only for jobs in flight
   * - abort and completion of the same job
     - the first to happen wins; in the same cycle the completion wins and the abort is counted
   * - abort and time-out of the same job
     - the first to happen wins by the abort rule: an abort taken before the completion is queued gives ABORTED, otherwise it is ignored and counted
   * - ``SOFT_CFG`` or ``SOFT_WIDEST`` write and a soft group on the stream
     - the group keeps the step taken with its center sense, and the write applies from the next group
   * - ``LLR`` or ``LLR_WIDEST`` write and a soft group
     - the table is latched at the first data beat of the center sense, so the group uses the table from before the write when the write completes after that beat
   * - time-out and a NAND error flag of the same job
     - both give NAND_ERROR, so their order does not matter
   * - time-out and reset
     - reset wins, and no completion is written for the jobs in flight at reset
   * - NAND_FAULT clear and caught jobs
     - the clear is refused until every caught job of the stream has queued its completion
   * - abort and tag reuse
     - a tag is free only after the completion's write response, by which time the aborted job holds nothing
   * - two streams wanting a hard decoder bank
     - each column stream is granted a bank at its first column, streams in round-robin order; a stream waits with its data channel not ready
   * - CQ full and finished jobs
     - completions wait in order, job slots stay taken, fetch stops when no slot is free
   * - CQ full and refused descriptors
     - while the CQ is full, the block holds 4 completions, job completions and refusals alike. A descriptor that fails a check is refused only once its completion can be queued. Until then it waits at admission with ``SQ_HEAD`` on it, the descriptors behind it wait too, and fetches go on while the fetched descriptors leave job slots free
   * - encode jobs and read jobs
     - they run independently and complete in the order they finish. No order between an encode job and a read job is kept, whatever their admission order
   * - two encode jobs
     - they take accumulator sets, read, write and complete in admission order
   * - encode jobs and admission
     - an encode job waiting for an accumulator set, for its reads or for the write path holds only its job slot and never delays the admission of later descriptors
   * - encode payload reads and descriptor fetches
     - bursts are granted in turn, at most 8 reads are outstanding in all, and their data may interleave by ID
   * - encode writes, payload writes and completion writes
     - bursts are granted in turn and their data follows the order of the bursts. An encode job's first write burst is issued once its parity is ready, and a job's completion entry is written only after its last data write response
