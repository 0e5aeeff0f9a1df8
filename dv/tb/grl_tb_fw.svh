// firmware model, included in grl_tb_top

string test_dir;
int timeout_cycles;

bit apb_busy = 1'b0;
bit rings_ok = 1'b0;
bit consumer_on = 1'b1;
bit irq_mode = 1'b1;
bit fatal_seen = 1'b0;

longint unsigned sq_base;
longint unsigned cq_base;
int sq_entries;
int cq_entries;
int sq_tail;
int cq_head;
bit cq_phase;
int consumed_total = 0;
int resets = 0;
logic [31:0] ignored_mark = '0;
int cpl_irqs = 0;
int fault_irqs = 0;
int fault_refusals = 0;

// apb
task automatic apb_lock();
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
endtask

task automatic apb_unlock();
  apb_busy = 1'b0;
endtask

// one transfer, with the setup phase already driven when setup_done is set
task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] wr_data,
                        input logic [3:0] strb, input bit setup_done, output logic [31:0] rdata_o,
                        output logic err_o);
  int waited;
  if (!setup_done) begin
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= write ? wr_data : '0;
    apb_pstrb   <= write ? strb : '0;
    apb_pprot   <= '0;
  end
  @(posedge clk);
  apb_penable <= 1'b1;
  waited = 0;
  forever begin
    @(negedge clk);
    if (apb_pready) break;
    waited++;
    if (waited > 1000) begin
      fail($sformatf("apb access to %h gets no pready", addr));
      break;
    end
  end
  rdata_o = apb_prdata;
  err_o   = apb_pslverr;
  @(posedge clk);
  apb_psel    <= 1'b0;
  apb_penable <= 1'b0;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit exp_err);
  logic [31:0] rd;
  logic err;
  apb_lock();
  apb_xfer(1'b1, addr, data, 4'hF, 1'b0, rd, err);
  apb_unlock();
  if (err !== exp_err)
    fail($sformatf("apb write %h <- %h: pslverr %0d, expected %0d", addr, data, err, exp_err));
  if (err === 1'b0) apb_written(addr, data);
endtask

// registers the testbench mirrors
function automatic void apb_written(input logic [11:0] addr, input logic [31:0] data);
  if (addr == REG_NAND_TIMEOUT) nand_limit = int'(data[23:0]);
  if (addr == REG_INT_ENABLE) int_enable_shadow = data;
  if (addr == REG_INT_STATUS && data[2]) begin
    bit faulted;
    faulted = 1'b0;
    for (int s = 0; s < STREAMS; s++) faulted |= tmo_may[s];
    tmo_since_w1c = faulted;
  end
endfunction

// a stream reads as in fault only once its stalled cycles reached the limit, and must read so
// from four cycles after the limit counted with data ready high
function automatic void apb_read_check(input logic [11:0] addr, input logic [31:0] data,
                                       input logic err);
  if (err !== 1'b0) return;
  if (addr == REG_INT_STATUS && data[2] && !tmo_since_w1c)
    fail($sformatf("INT_STATUS %h has NAND_FAULT set with no stream at its time-out", data));
  if (addr != REG_NAND_FAULT) return;
  for (int s = 0; s < STREAMS_MAX; s++) begin
    if (s >= STREAMS) begin
      if (data[s] || data[8+s])
        fail($sformatf("NAND_FAULT %h shows stream %0d, which the build lacks", data, s));
      continue;
    end
    if (data[s] && !tmo_may[s])
      fail($sformatf(
           "NAND_FAULT %h: stream %0d in fault after %0d stalled cycles, limit %0d",
           data,
           s,
           tmo_stall[s],
           nand_limit
           ));
    if (!data[s] && tmo_must[s] && !tmo_clearing[s] && cycle > tmo_must_cycle[s] + 8)
      fail($sformatf(
           "NAND_FAULT %h: stream %0d not in fault %0d cycles after its time-out",
           data,
           s,
           cycle - tmo_must_cycle[s]
           ));
    if (data[8+s] && !data[s])
      fail($sformatf("NAND_FAULT %h: stream %0d has caught jobs but no fault", data, s));
  end
endfunction

task automatic apb_write_strb(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit exp_err);
  logic [31:0] rd;
  logic err;
  apb_lock();
  apb_xfer(1'b1, addr, data, strb, 1'b0, rd, err);
  apb_unlock();
  if (err !== exp_err)
    fail($sformatf(
         "apb write %h <- %h strobes %h: pslverr %0d, expected %0d", addr, data, strb, err, exp_err
         ));
endtask

// an access by the completion consumer, dropped when a reset came in between
task automatic apb_guarded(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input int generation, output logic [31:0] rd, output bit done);
  logic err;
  apb_lock();
  done = generation == resets && rings_ok;
  if (done) apb_xfer(write, addr, data, write ? 4'hF : 4'h0, 1'b0, rd, err);
  apb_unlock();
  if (done && err) fail($sformatf("consumer access to %h got pslverr", addr));
  if (done && !write) apb_read_check(addr, rd, err);
  if (done && write && !err) apb_written(addr, data);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
  apb_lock();
  apb_xfer(1'b0, addr, '0, '0, 1'b0, data, err);
  apb_unlock();
  apb_read_check(addr, data, err);
endtask

task automatic apb_expect(input logic [11:0] addr, input logic [31:0] value,
                          input logic [31:0] mask, input bit exp_err);
  logic [31:0] rd;
  logic err;
  apb_read(addr, rd, err);
  if (err !== exp_err)
    fail($sformatf("apb read %h: pslverr %0d, expected %0d", addr, err, exp_err));
  else if (!exp_err && ((rd ^ value) & mask) != 0)
    fail($sformatf("apb read %h = %h, expected %h under mask %h", addr, rd, value, mask));
  else if (err && rd !== '0) fail($sformatf("apb read %h with pslverr = %h, expected 0", addr, rd));
endtask

// code table image from a file of index and word pairs
task automatic ct_load(input int bank, input string file);
  int fd;
  int n;
  logic [31:0] index;
  logic [31:0] word;
  logic [31:0] next_index;
  fd = $fopen({test_dir, "/", file}, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", file));
    return;
  end
  next_index = '1;
  forever begin
    n = $fscanf(fd, "%h %h\n", index, word);
    if (n != 2) break;
    if (index != next_index) apb_write(REG_CT_ADDR, (32'(bank) << 16) | index, 1'b0);
    apb_write(REG_CT_DATA, word, 1'b0);
    next_index = index + 1;
  end
  $fclose(fd);
endtask

// rings
task automatic rings_setup(input longint unsigned sq, input int sq_n, input longint unsigned cq,
                           input int cq_n);
  apb_write(REG_SQ_BASE_LO, sq[31:0], 1'b0);
  apb_write(REG_SQ_BASE_HI, sq[63:32], 1'b0);
  apb_write(REG_SQ_SIZE, 32'(sq_n), 1'b0);
  apb_write(REG_CQ_BASE_LO, cq[31:0], 1'b0);
  apb_write(REG_CQ_BASE_HI, cq[63:32], 1'b0);
  apb_write(REG_CQ_SIZE, 32'(cq_n), 1'b0);
  sq_base = sq;
  cq_base = cq;
  sq_entries = 1 << sq_n;
  cq_entries = 1 << cq_n;
  sq_tail = 0;
  cq_head = 0;
  cq_phase = 1'b1;
  for (int i = 0; i < sq_entries; i++) begin
    host_readable[at(sq>>5, i)] = 1'b1;
    host_mem[at(sq>>5, i)] = '0;
  end
  for (int i = 0; i < cq_entries; i++) begin
    host_owner[at(cq>>5, i)] = -2;
    host_writable[at(cq>>5, i)] = 1'b1;
    host_mem[at(cq>>5, i)] = '0;
  end
  rings_ok = 1'b1;
endtask

// jobs file
// a line holds the index, mode, status mask, payload start and beats, then the descriptor,
// the expected completion, the compared fields and the expected sense offsets
task automatic load_jobs();
  int fd;
  int n;
  int idx;
  int mode;
  logic [31:0] mask;
  logic [31:0] pstart;
  int pbeats;
  logic [7:0][31:0] d;
  logic [7:0][31:0] c;
  logic [7:0][31:0] f;
  int count;
  logic [7:0] offset;
  int position;
  int group;
  fd = $fopen({test_dir, "/jobs.txt"}, "r");
  if (fd == 0) begin
    fail("cannot open jobs.txt");
    return;
  end
  forever begin
    n = $fscanf(fd, "%d %d %h %h %d", idx, mode, mask, pstart, pbeats);
    if (n != 5) break;
    for (int w = 0; w < 8; w++) n = $fscanf(fd, "%h", d[w]);
    for (int w = 0; w < 8; w++) n = $fscanf(fd, "%h", c[w]);
    for (int w = 0; w < 8; w++) n = $fscanf(fd, "%h", f[w]);
    if (n != 1) begin
      fail($sformatf("jobs.txt: job %0d is cut short", idx));
      break;
    end
    n = $fscanf(fd, "%d", count);
    if (n != 1 || count > JOB_SENSES_MAX) begin
      fail($sformatf("jobs.txt: job %0d has a bad sense list", idx));
      break;
    end
    jobs[idx].senses = count;
    for (int k = 0; k < count; k++) begin
      n = $fscanf(fd, "%h %d %d", offset, position, group);
      if (n != 3) fail($sformatf("jobs.txt: job %0d sense %0d is cut short", idx, k));
      jobs[idx].sense_offsets[k] = offset;
      jobs[idx].sense_positions[k] = 3'(position);
      jobs[idx].sense_groups[k] = 3'(group);
    end
    jobs[idx].defined = 1'b1;
    jobs[idx].mode = mode;
    jobs[idx].status_mask = mask[15:0];
    jobs[idx].pay_start = int'(pstart);
    jobs[idx].pay_beats = pbeats;
    jobs[idx].desc = d;
    jobs[idx].cpl = c;
    jobs[idx].fields = f;
    jobs_defined++;
  end
  $fclose(fd);
endtask

task automatic load_pages();
  int fd;
  int n;
  int stream;
  logic [31:0] addr;
  logic [31:0] offset;
  int start;
  int beats;
  logic [31:0] err_beat;
  int page_type;
  int wl_group;
  int fault_kind;
  int fault_beat;
  page_entry_t e;
  fd = $fopen({test_dir, "/pages.txt"}, "r");
  if (fd == 0) return;
  forever begin
    n = $fscanf(
        fd,
        "%d %h %h %d %d %h %d %d %d %d",
        stream,
        addr,
        offset,
        start,
        beats,
        err_beat,
        page_type,
        wl_group,
        fault_kind,
        fault_beat
    );
    if (n != 10) begin
      if (n > 0) fail("pages.txt: a line is cut short");
      break;
    end
    e.start = start;
    e.beats = beats;
    e.err_beat = int'(err_beat);
    e.page_type = page_type;
    e.wl_group = wl_group;
    e.fault_kind = fault_kind;
    e.fault_beat = fault_beat;
    pages[page_key(stream, addr, offset[7:0])] = e;
  end
  $fclose(fd);
  $readmemh({test_dir, "/pages.hex"}, page_mem);
endtask

// submission
task automatic submit(input int j);
  logic [255:0] d;
  longint unsigned first;
  logic [31:0] head;
  logic err;
  int waited;
  if (!jobs[j].defined) begin
    fail($sformatf("job %0d is not defined", j));
    return;
  end
  waited = 0;
  forever begin
    apb_read(REG_SQ_HEAD, head, err);
    if (((sq_tail + 1) % sq_entries) != int'(head[11:0])) break;
    repeat (20) @(posedge clk);
    waited += 20;
    if (waited > timeout_cycles) begin
      fail($sformatf("sq stays full while submitting job %0d", j));
      return;
    end
  end
  d = jobs[j].desc;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].pay_beats; b++) begin
    host_owner[at(first, b)] = j;
    host_mem[at(first, b)]   = sentinel(at(first, b));
    // a job that never completes (lost to a fatal error) may still write its payload, and a
    // soft read writes its decisions whatever its outcome
    if ((jobs[j].status_mask & WRITE_STATUSES) != 0 || jobs[j].status_mask == 0 ||
        jobs[j].pay_start >= 0)
      host_writable[at(first, b)] = 1'b1;
  end
  host_owner[at(first, jobs[j].pay_beats)] = -3;
  host_mem[at(first, jobs[j].pay_beats)]   = sentinel(at(first, jobs[j].pay_beats));
  if (is_encode(j)) enc_prepare(j);
  cookie_job[job_cookie(j)] = j;
  if (jobs[j].desc[0][7:0] == OP_READ && jobs[j].desc[1] != 0) page_job[jobs[j].desc[1]] = j;
  jobs[j].nand_reqs = 0;
  jobs[j].nand_beats = 0;
  jobs[j].nand_lasts = 0;
  jobs[j].pay_aws = 0;
  jobs[j].pay_ws = 0;
  jobs[j].pay_bs_pending = 0;
  jobs[j].consumed = 0;
  jobs[j].submit_cycle = cycle;
  jobs[j].submitted = 1'b1;
  host_mem[at(sq_base>>5, sq_tail)] = d;
  sq_tail = (sq_tail + 1) % sq_entries;
endtask

// completion checks
function automatic bit buffer_untouched(input int j);
  longint unsigned first;
  first = job_buf_beat(j);
  for (int b = 0; b <= jobs[j].pay_beats; b++)
  if (host_read(at(first, b)) != sentinel(at(first, b))) return 1'b0;
  return 1'b1;
endfunction

function automatic bit payload_matches(input int j);
  longint unsigned first;
  first = job_buf_beat(j);
  if (jobs[j].pay_start < 0) return 1'b0;
  for (int b = 0; b < jobs[j].pay_beats; b++)
  if (host_read(at(first, b)) != pay_mem[jobs[j].pay_start+b]) return 1'b0;
  return host_read(at(first, jobs[j].pay_beats)) == sentinel(at(first, jobs[j].pay_beats));
endfunction

function automatic void consume(input logic [255:0] e);
  logic [7:0][31:0] w;
  int unsigned cookie;
  int j;
  logic [7:0] status;
  w = e;
  cookie = w[4];
  status = w[0][23:16];
  if (!cookie_job.exists(cookie)) begin
    fail($sformatf("completion with unknown cookie %h: %h", cookie, e));
    return;
  end
  j = cookie_job[cookie];
  jobs[j].consumed++;
  jobs[j].status_seen = status;
  cpl_status_seen[status] = 1'b1;
  if (jobs[j].consumed > 1) fail($sformatf("job %0d completed %0d times", j, jobs[j].consumed));
  if (jobs[j].lost) fail($sformatf("job %0d from before reset completed", j));
  if (32'(w[0][13:8]) != job_tag(j))
    fail($sformatf("job %0d completion tag %0d, expected %0d", j, w[0][13:8], job_tag(j)));
  if (w[0][7:1] != 0 || w[0][15:14] != 0 || w[0][31:28] != 0 || w[3][31:8] != 0 || w[5] != 0 ||
      w[6] != 0 || w[7] != 0)
    fail($sformatf("job %0d completion has reserved bits set: %h", j, e));
  if (status > 15 || !jobs[j].status_mask[status[3:0]]) begin
    fail($sformatf(
         "job %0d tag %0d status %h, allowed mask %h (entry %h)",
         j,
         job_tag(
             j
         ),
         status,
         jobs[j].status_mask,
         e
         ));
  end else if (jobs[j].mode == MODE_EXACT || status == jobs[j].cpl[0][23:16]) begin
    if (((w ^ jobs[j].cpl) & jobs[j].fields) != 0)
      fail($sformatf(
           "job %0d tag %0d completion\n  seen     %h\n  expected %h\n  compared %h",
           j,
           job_tag(
               j
           ),
           w,
           jobs[j].cpl,
           jobs[j].fields
           ));
  end
  if (jobs[j].bounded) check_bounds(j, w);
  if (is_encode(j)) begin
    enc_consume(j, status);
    return;
  end
  case (status)
    ST_OK:
    if (!payload_matches(j))
      fail($sformatf("job %0d tag %0d payload differs from the model", j, job_tag(j)));
    ST_ABORTED:
    if (!buffer_untouched(j) && !payload_matches(j))
      fail($sformatf("job %0d aborted with a partial or wrong payload", j));
    ST_HOST_WRITE_ERR: ;
    ST_UNCORRECTABLE, ST_CHECK_MISMATCH:
    if (jobs[j].pay_start >= 0 && status == jobs[j].cpl[0][23:16]) begin
      if (!payload_matches(j))
        fail($sformatf("job %0d tag %0d soft decisions differ from the model", j, job_tag(j)));
    end else if (!buffer_untouched(j))
      fail($sformatf("job %0d status %h but its buffer was written", j, status));
    default:
    if (!buffer_untouched(j))
      fail($sformatf("job %0d status %h but its buffer was written", j, status));
  endcase
  if (report_cpl)
    $display(
        "CPL job %0d tag %0d status %0d step %0d iterations %0d senses %0d final %0d",
        j,
        job_tag(
            j
        ),
        status,
        w[0][27:24],
        w[1][7:0],
        w[1][15:8],
        w[2][31:16]
    );
  for (int b = 0; b < jobs[j].pay_beats; b++) host_writable.delete(at(job_buf_beat(j), b));
  consumed_total++;
endfunction

// a job a fault may catch: its senses within the model's range, never below the requests the
// die took, and its completion within the bound of its budget
function automatic void check_bounds(input int j, input logic [7:0][31:0] w);
  int senses;
  longint unsigned took;
  senses = int'(w[1][15:8]);
  took   = (jobs[j].cpl_cycle != 0 ? jobs[j].cpl_cycle : cycle) - jobs[j].submit_cycle;
  if (senses < jobs[j].senses_min || senses > jobs[j].senses_max)
    fail($sformatf(
         "job %0d tag %0d status %0d reports %0d senses, expected %0d to %0d",
         j,
         job_tag(
             j
         ),
         w[0][23:16],
         senses,
         jobs[j].senses_min,
         jobs[j].senses_max
         ));
  if (w[0][23:16] == STATUS_NAND_ERROR && senses < jobs[j].nand_reqs)
    fail($sformatf(
         "job %0d tag %0d reports %0d senses, the die took %0d",
         j,
         job_tag(
             j
         ),
         senses,
         jobs[j].nand_reqs
         ));
  if (took > jobs[j].cycles_max)
    fail($sformatf(
         "job %0d tag %0d completed %0d cycles after submission, bound %0d",
         j,
         job_tag(
             j
         ),
         took,
         jobs[j].cycles_max
         ));
endfunction

task automatic load_bounds();
  int fd;
  int n;
  int idx;
  int lo;
  int hi;
  longint unsigned limit;
  fd = $fopen({test_dir, "/bounds.txt"}, "r");
  if (fd == 0) return;
  forever begin
    n = $fscanf(fd, "%d %d %d %d", idx, lo, hi, limit);
    if (n != 4) begin
      if (n > 0) fail("bounds.txt: a line is cut short");
      break;
    end
    jobs[idx].bounded = 1'b1;
    jobs[idx].senses_min = lo;
    jobs[idx].senses_max = hi;
    jobs[idx].cycles_max = limit;
  end
  $fclose(fd);
endtask

// time-out handling: wait for the stream's fault, reset the channel, clear the fault
task automatic wait_fault(input int s, input int limit);
  logic [31:0] rd;
  logic err;
  int waited;
  bit refused;
  waited  = 0;
  refused = 1'b0;
  forever begin
    apb_read(REG_NAND_FAULT, rd, err);
    if (err && !refused) fail("NAND_FAULT read got pslverr");
    refused |= err;
    if (!err && rd[s]) break;
    repeat (25) @(posedge clk);
    waited += 25;
    if (waited > limit) begin
      fail($sformatf(
           "stream %0d not in fault after %0d cycles, %0d stalled cycles counted",
           s,
           waited,
           tmo_stall[s]
           ));
      return;
    end
  end
  note($sformatf(
       "stream %0d in fault, NAND_FAULT %h, %0d cycles after the time-out",
       s,
       rd,
       cycle - tmo_must_cycle[s]
       ));
endtask

task automatic die_channel_reset(input int s);
  die_reset[s] = 1'b1;
  while (die_reset[s]) @(posedge clk);
endtask

// a clear is refused exactly while the stream still has a caught job, which only clears once
task automatic fault_clear(input logic [31:0] streams, input int limit);
  logic [31:0] rd;
  logic [31:0] unused;
  logic err;
  int waited;
  bit caught;
  waited = 0;
  forever begin
    apb_read(REG_NAND_FAULT, rd, err);
    if (err) begin
      fail("NAND_FAULT read got pslverr");
      return;
    end
    caught = 1'b0;
    for (int s = 0; s < STREAMS; s++) caught |= streams[s] && rd[8+s];
    for (int s = 0; s < STREAMS; s++) tmo_clearing[s] = streams[s];
    apb_lock();
    apb_xfer(1'b1, REG_NAND_FAULT, streams, 4'hF, 1'b0, unused, err);
    apb_unlock();
    if (!err) begin
      for (int s = 0; s < STREAMS; s++) if (streams[s] && tmo_may[s]) tmo_clear[s] = 1'b1;
      @(posedge clk);
      for (int s = 0; s < STREAMS; s++) tmo_clearing[s] = 1'b0;
      break;
    end
    for (int s = 0; s < STREAMS; s++) tmo_clearing[s] = 1'b0;
    if (!caught) fail($sformatf("clear of %h refused after NAND_FAULT read %h", streams, rd));
    fault_refusals++;
    repeat (20) @(posedge clk);
    waited += 20;
    if (waited > limit) begin
      fail($sformatf(
           "clear of %h still refused after %0d cycles, NAND_FAULT %h", streams, waited, rd));
      return;
    end
  end
  apb_read(REG_NAND_FAULT, rd, err);
  for (int s = 0; s < STREAMS; s++)
    if (streams[s] && (rd[s] || rd[8+s]))
      fail($sformatf("NAND_FAULT %h after the clear of stream %0d", rd, s));
endtask

// an abort written a given number of stalled cycles before the limit, or cycles after the time-out
task automatic abort_near(input int s, input int tag, input bit after, input int cycles,
                          input int j);
  logic [31:0] rd;
  logic err;
  int waited;
  apb_lock();
  waited = 0;
  while (after ? !(tmo_may[s] && cycle >= tmo_may_cycle[s] + longint'(cycles)) :
         tmo_stall[s] < int'(nand_limit) - cycles) begin
    @(posedge clk);
    waited++;
    if (waited > 4 * int'(nand_limit) + 100000) begin
      fail($sformatf("stream %0d never stalls long enough for the abort", s));
      break;
    end
  end
  apb_xfer(1'b1, REG_ABORT, 32'(tag), 4'hF, 1'b0, rd, err);
  apb_unlock();
  if (err) fail("abort write got pslverr");
  jobs[j].abort_cycle = cycle;
  note($sformatf(
       "abort of tag %0d done at stalled cycle %0d, limit %s",
       tag,
       tmo_stall[s],
       tmo_may[s] ? $sformatf(
           "reached %0d cycles before", cycle - tmo_may_cycle[s]
       ) : "still to come"
       ));
endtask

// an abort that reached the sequencer before the stream could enter fault must win
task automatic abort_order(input int j, input int s);
  if (jobs[j].consumed != 1) begin
    fail($sformatf("job %0d has not completed for its abort order check", j));
    return;
  end
  if (jobs[j].abort_cycle + 1 <= tmo_may_cycle[s]) begin
    if (jobs[j].status_seen != ST_ABORTED)
      fail($sformatf(
           "job %0d aborted at %0d, before the time-out at %0d, ended with status %0d",
           j,
           jobs[j].abort_cycle,
           tmo_may_cycle[s],
           jobs[j].status_seen
           ));
  end
  note($sformatf(
       "job %0d: abort at %0d, time-out at %0d, status %0d",
       j,
       jobs[j].abort_cycle,
       tmo_may_cycle[s],
       jobs[j].status_seen
       ));
endtask

task automatic drain_cq(input int generation);
  int taken;
  logic [31:0] rd;
  bit done;
  taken = 0;
  forever begin
    logic [255:0] e;
    e = host_read(at(cq_base >> 5, cq_head));
    if (e[0] != cq_phase) break;
    consume(e);
    taken++;
    cq_head++;
    if (cq_head == cq_entries) begin
      cq_head  = 0;
      cq_phase = !cq_phase;
    end
  end
  if (taken != 0) apb_guarded(1'b1, REG_CQ_HEAD, 32'(cq_head), generation, rd, done);
endtask

task automatic consumer();
  logic [31:0] st;
  logic [31:0] rd;
  bit done;
  int generation;
  forever begin
    @(posedge clk);
    if (!consumer_on || !rings_ok || !rst_n) continue;
    generation = resets;
    if (irq_mode) begin
      if (!irq) continue;
      apb_guarded(1'b0, REG_INT_STATUS, '0, generation, st, done);
      if (!done) continue;
      if (st[1]) fatal_seen = 1'b1;
      if (st[2:0] != 0) apb_guarded(1'b1, REG_INT_STATUS, st & 32'h7, generation, rd, done);
      if (st[0]) cpl_irqs++;
      if (st[2]) fault_irqs++;
      if (st[2:0] == 0) fail($sformatf("irq with INT_STATUS %h", st));
    end else begin
      repeat (15) @(posedge clk);
    end
    if (consumer_on && rings_ok && rst_n && generation == resets) drain_cq(generation);
  end
endtask

// waits
function automatic int job_progress(input int j, input int what);
  case (what)
    0: return jobs[j].nand_reqs;
    1: return jobs[j].nand_beats;
    2: return jobs[j].nand_lasts;
    3: return jobs[j].pay_aws;
    4: return jobs[j].pay_ws;
    6: return is_encode(j) ? enc_jobs[j].ars : 0;
    7: return is_encode(j) ? enc_jobs[j].r_beats : 0;
    default: return jobs[j].consumed;
  endcase
endfunction

task automatic wait_job(input int j, input int what, input int n, input int limit);
  int waited;
  waited = 0;
  while (job_progress(
      j, what
  ) < n) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      fail($sformatf(
           "job %0d: progress %0d stays at %0d, waiting for %0d", j, what, job_progress(j, what), n
           ));
      return;
    end
  end
endtask

function automatic int open_jobs();
  int n;
  n = 0;
  for (int j = 0; j < JOBS_MAX; j++)
  if (jobs[j].submitted && !jobs[j].lost && jobs[j].status_mask != 0 && jobs[j].consumed == 0) n++;
  return n;
endfunction

task automatic wait_all(input int limit);
  int waited;
  waited = 0;
  while (open_jobs() != 0) begin
    repeat (16) @(posedge clk);
    waited += 16;
    if (waited > limit) begin
      for (int j = 0; j < JOBS_MAX; j++)
      if (jobs[j].submitted && !jobs[j].lost && jobs[j].status_mask != 0 && jobs[j].consumed == 0)
        fail($sformatf(
             "job %0d tag %0d never completed (senses %0d beats %0d payload writes %0d)",
             j,
             job_tag(
                 j
             ),
             jobs[j].nand_reqs,
             jobs[j].nand_beats,
             jobs[j].pay_ws
             ));
      return;
    end
  end
endtask

// reset in the middle of anything, with an optional access in the first cycle after it
task automatic do_reset(input int cycles, input int first_access);
  logic [31:0] rd;
  logic err;
  apb_lock();
  @(negedge clk);
  rst_n = 1'b0;
  rings_ok = 1'b0;
  resets++;
  nand_limit = NAND_LIMIT_RESET;
  int_enable_shadow = '0;
  tmo_since_w1c = 1'b0;
  for (int j = 0; j < JOBS_MAX; j++) begin
    if (jobs[j].submitted && jobs[j].consumed == 0 && !jobs[j].lost) begin
      jobs[j].lost = 1'b1;
      for (int b = 0; b < jobs[j].pay_beats; b++) host_writable.delete(at(job_buf_beat(j), b));
    end
  end
  repeat (cycles) @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  if (first_access != 0) begin
    longint unsigned t0;
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = first_access == 2;
    apb_paddr = first_access == 2 ? REG_INT_ENABLE : REG_ID;
    apb_pwdata = first_access == 2 ? 32'h3 : '0;
    apb_pstrb = first_access == 2 ? 4'hF : 4'h0;
    apb_pprot = '0;
    t0 = cycle;
    apb_xfer(first_access == 2, apb_paddr, apb_pwdata, apb_pstrb, 1'b1, rd, err);
    if (err) fail("first access after reset got pslverr");
    if (first_access == 1 && (rd[31:16] != ID_MAGIC || rd[0] != ENTERPRISE))
      fail($sformatf("first access after reset read ID %h", rd));
    note($sformatf("first apb access after reset done in %0d cycles", cycle - t0));
  end else begin
    rst_n = 1'b1;
  end
  apb_unlock();
  if (first_access == 2) begin
    apb_expect(REG_INT_ENABLE, 32'h3, 32'h3, 1'b0);
    int_enable_shadow = 32'h3;
  end
endtask

task automatic measure(input int j0, input int j1, input int limit, input int kind,
                       input int cores);
  longint unsigned first;
  longint unsigned last;
  real per_job;
  string name;
  name = kind == 1 ? "sdec-top-cycles" : kind == 2 ? "hard decodes after time-outs" :
      "hdec-top-cycles";
  first = '1;
  last = 0;
  for (int j = j0; j <= j1; j++) begin
    if (jobs[j].cpl_cycle < first) first = jobs[j].cpl_cycle;
    if (jobs[j].cpl_cycle > last) last = jobs[j].cpl_cycle;
  end
  // per codeword per decoder, with every decoder kept busy
  per_job = real'(last - first) * real'(cores) / real'(j1 - j0);
  $display("%s: %0.1f cycles per default codeword per core over %0d jobs, %0d cores (target %0d)",
           name, per_job, j1 - j0, cores, limit);
  if (per_job > real'(limit))
    fail($sformatf("%s: %0.1f cycles per codeword, above %0d", name, per_job, limit));
endtask

// encode jobs: information beats and the start of the initial image, which follows the
// expected buffer in the payload file
int enc_dump_fd = 0;

task automatic load_enc();
  int fd;
  int n;
  int idx;
  int info_beats;
  int init_start;
  fd = $fopen({test_dir, "/enc.txt"}, "r");
  if (fd == 0) return;
  forever begin
    tb_enc_job_t e;
    n = $fscanf(fd, "%d %d %d", idx, info_beats, init_start);
    if (n != 3) break;
    e = '{default: 0};
    e.info_beats = info_beats;
    e.init_start = init_start;
    enc_jobs[idx] = e;
  end
  $fclose(fd);
  enc_dump_fd = $fopen({test_dir, "/enc_dump.txt"}, "w");
  if (enc_dump_fd == 0) fail("cannot write enc_dump.txt");
endtask

// the buffer holds the initial image, with only the information beats readable and only the
// crc beat and the parity writable
function automatic void enc_prepare(input int j);
  longint unsigned first;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].pay_beats; b++) begin
    host_mem[at(first, b)] = pay_mem[enc_jobs[j].init_start+b];
    if (b < enc_jobs[j].info_beats) host_readable[at(first, b)] = 1'b1;
    if (b < enc_jobs[j].info_beats - 1) host_writable.delete(at(first, b));
  end
  enc_jobs[j].ars = 0;
  enc_jobs[j].reads_open = 0;
  enc_jobs[j].r_beats = 0;
  enc_jobs[j].parity_ws = 0;
  enc_jobs[j].first_ar_cycle = 0;
  enc_jobs[j].last_ar_cycle = 0;
  enc_jobs[j].first_w_cycle = 0;
  enc_jobs[j].set_free_cycle = 0;
  enc_jobs[j].error_cycle = 0;
  enc_jobs[j].abort_cycle = 0;
  enc_jobs[j].write_error = 1'b0;
  enc_jobs[j].order = enc_submitted++;
endfunction

function automatic bit enc_buffer_is(input int j, input int start);
  longint unsigned first;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].pay_beats; b++)
  if (host_read(at(first, b)) != pay_mem[start+b]) return 1'b0;
  return host_read(at(first, jobs[j].pay_beats)) == sentinel(at(first, jobs[j].pay_beats));
endfunction

// after a failed write each beat holds its old or its new value
function automatic bit enc_buffer_beatwise(input int j);
  longint unsigned first;
  beat_t value;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].pay_beats; b++) begin
    value = host_read(at(first, b));
    if (value != pay_mem[enc_jobs[j].init_start+b] && value != pay_mem[jobs[j].pay_start+b])
      return 1'b0;
  end
  return host_read(at(first, jobs[j].pay_beats)) == sentinel(at(first, jobs[j].pay_beats));
endfunction

function automatic void enc_consume(input int j, input logic [7:0] status);
  longint unsigned first;
  bit done;
  bit untouched;
  first = job_buf_beat(j);
  done = jobs[j].pay_start >= 0 && enc_buffer_is(j, jobs[j].pay_start);
  untouched = enc_buffer_is(j, enc_jobs[j].init_start);
  case (status)
    ST_OK: begin
      if (!done)
        fail($sformatf("encode job %0d tag %0d buffer differs from the model", j, job_tag(j)));
      if (enc_jobs[j].r_beats != enc_jobs[j].info_beats)
        fail($sformatf(
             "encode job %0d read %0d beats, expected %0d",
             j,
             enc_jobs[j].r_beats,
             enc_jobs[j].info_beats
             ));
      if (enc_dump_fd != 0) begin
        $fwrite(enc_dump_fd, "%0d %0d\n", j, jobs[j].pay_beats);
        for (int b = 0; b < jobs[j].pay_beats; b++)
        $fwrite(enc_dump_fd, "%064h\n", host_read(at(first, b)));
        $fflush(enc_dump_fd);
      end
    end
    ST_ABORTED:
    if (enc_jobs[j].write_error ? !enc_buffer_beatwise(j) : !done && !untouched)
      fail($sformatf("encode job %0d aborted with a partial or wrong buffer", j));
    ST_HOST_WRITE_ERR:
    if (!enc_buffer_beatwise(j))
      fail($sformatf("encode job %0d buffer holds beats of neither image", j));
    default:
    if (!untouched)
      fail($sformatf("encode job %0d status %h but its buffer was written", j, status));
  endcase
  for (int b = 0; b < enc_jobs[j].info_beats; b++) host_readable.delete(at(first, b));
  for (int b = 0; b < jobs[j].pay_beats; b++) host_writable.delete(at(first, b));
  consumed_total++;
endfunction

// the encoded buffer, xored into a page image that holds an error pattern
task automatic enc_to_page(input int j, input int start);
  longint unsigned first;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].pay_beats; b++)
    page_mem[start+b] = page_mem[start+b] ^ host_read(at(first, b));
endtask

// no payload read may start while every accumulator set is held by a job whose parity has not
// been taken, counting only jobs that wrote all their parity
task automatic enc_sets(input int sets);
  int held;
  int checked;
  checked = 0;
  foreach (enc_jobs[j]) begin
    if (!jobs[j].submitted || jobs[j].lost || enc_jobs[j].ars == 0) continue;
    held = 0;
    foreach (enc_jobs[k]) begin
      if (k == j || !jobs[k].submitted || jobs[k].lost || enc_jobs[k].ars == 0) continue;
      if (enc_jobs[k].set_free_cycle == 0) continue;
      if (enc_jobs[k].first_ar_cycle <= enc_jobs[j].first_ar_cycle &&
          enc_jobs[k].set_free_cycle > enc_jobs[j].first_ar_cycle)
        held++;
    end
    if (held >= sets)
      fail($sformatf(
           "encode job %0d started its payload reads at %0d while %0d jobs held sets",
           j,
           enc_jobs[j].first_ar_cycle,
           held
           ));
    checked++;
  end
  note($sformatf("accumulator sets checked for %0d encode jobs", checked));
  if (checked == 0) fail("no encode job to check the accumulator sets on");
endtask

// only a job seen reading is known to be admitted, so only its abort is marked
function automatic void enc_abort_taken(input int tag);
  foreach (enc_jobs[j]) begin
    bit open;
    open = jobs[j].submitted && !jobs[j].lost && jobs[j].consumed == 0;
    if (open && job_tag(j) == tag && enc_jobs[j].ars != 0) enc_jobs[j].abort_cycle = cycle;
  end
endfunction

// encode jobs that ended OK read, write and complete in the order they were submitted
task automatic enc_order();
  int by_order[int];
  int prev;
  int checked;
  foreach (enc_jobs[j]) begin
    if (jobs[j].submitted && !jobs[j].lost && jobs[j].consumed == 1 && jobs[j].status_seen == ST_OK)
      by_order[enc_jobs[j].order] = j;
  end
  prev = -1;
  checked = 0;
  foreach (by_order[o]) begin
    int j;
    j = by_order[o];
    if (prev >= 0) begin
      if (enc_jobs[j].first_ar_cycle <= enc_jobs[prev].last_ar_cycle)
        fail($sformatf("encode job %0d reads before job %0d has issued its reads", j, prev));
      if (enc_jobs[j].first_w_cycle <= enc_jobs[prev].set_free_cycle)
        fail($sformatf("encode job %0d writes before job %0d has written its parity", j, prev));
      if (jobs[j].cpl_cycle <= jobs[prev].cpl_cycle)
        fail($sformatf("encode job %0d completes before job %0d", j, prev));
    end
    prev = j;
    checked++;
  end
  note($sformatf("order checked over %0d encode jobs", checked));
  if (checked < 2) fail("fewer than two encode jobs to check the order on");
endtask

// every status of the mask must have ended some encode job
task automatic enc_reached(input logic [15:0] wanted);
  int seen[16];
  seen = '{default: 0};
  foreach (enc_jobs[j]) begin
    if (jobs[j].submitted && !jobs[j].lost && jobs[j].consumed == 1 && jobs[j].status_seen < 16)
      seen[jobs[j].status_seen[3:0]]++;
  end
  for (int status = 0; status < 16; status++) begin
    if (seen[status] != 0)
      note($sformatf("encode jobs ended with status %0d: %0d", status, seen[status]));
    if (wanted[status] && seen[status] == 0)
      fail($sformatf("no encode job ended with status %0d", status));
  end
endtask

task automatic enc_measure(input int j0, input int j1, input int read_beats);
  longint unsigned first;
  longint unsigned last;
  real per_job;
  first = '1;
  last  = 0;
  for (int j = j0; j <= j1; j++) begin
    if (jobs[j].cpl_cycle < first) first = jobs[j].cpl_cycle;
    if (jobs[j].cpl_cycle > last) last = jobs[j].cpl_cycle;
  end
  per_job = real'(last - first) / real'(j1 - j0);
  $display("enc-top-cycles: %0.1f cycles per codeword over %0d jobs (AXI read rate %0d beats)",
           per_job, j1 - j0, read_beats);
  if (per_job > real'(read_beats))
    fail($sformatf(
         "encode takes %0.1f cycles per codeword, above the AXI read rate of %0d beats",
         per_job,
         read_beats
         ));
endtask

task automatic final_checks();
  for (int j = 0; j < JOBS_MAX; j++) begin
    if (jobs[j].submitted && !jobs[j].lost &&
        jobs[j].consumed != (jobs[j].status_mask != 0 ? 1 : 0))
      fail($sformatf("job %0d completed %0d times", j, jobs[j].consumed));
  end
endtask

// script
task automatic run_script();
  int fd;
  string line;
  string cmd;
  string arg_s;
  logic [63:0] a[6];
  int n;
  fd = $fopen({test_dir, "/script.txt"}, "r");
  if (fd == 0) begin
    fail("cannot open script.txt");
    return;
  end
  while (!$feof(
      fd
  )) begin
    line = "";
    n = $fgets(line, fd);
    if (n == 0 || line.len() < 2 || line[0] == "#") continue;
    for (int i = 0; i < 6; i++) a[i] = '0;
    n = $sscanf(line, "%s %h %h %h %h %h %h", cmd, a[0], a[1], a[2], a[3], a[4], a[5]);
    case (cmd)
      "note": $display("NOTE  @%0d: %s", cycle, line.substr(5, line.len() - 2));
      "cfg_axi": begin
        axi_ready_pct = int'(a[0]);
        axi_latency_max = int'(a[1]);
        axi_valid_gap_pct = int'(a[2]);
      end
      "cfg_nand": begin
        nand_latency[a[0][0]] = int'(a[1]);
        nand_gap_pct[a[0][0]] = int'(a[2]);
        nand_req_ready_pct[a[0][0]] = int'(a[3]);
      end
      "hold_nand": nand_hold[a[0][0]] = a[1] != 0;
      "axi_err": begin
        err_range_t r;
        r.lo = a[0];
        r.hi = a[1];
        r.resp = a[2][1:0];
        r.is_write = a[3] != 0;
        err_ranges.push_back(r);
      end
      "axi_err_clear": err_ranges.delete();
      "hold_writes": axi_hold_write = a[0] != 0;
      "apbw": apb_write(a[0][11:0], a[1][31:0], a[2] != 0);
      "apbw_strb": apb_write_strb(a[0][11:0], a[1][31:0], a[2][3:0], a[3] != 0);
      "apbr": apb_expect(a[0][11:0], a[1][31:0], a[2][31:0], a[3] != 0);
      "ctload": begin
        n = $sscanf(line, "%s %h %s", cmd, a[0], arg_s);
        ct_load(int'(a[0]), arg_s);
      end
      "rings": rings_setup(a[0], int'(a[1]), a[2], int'(a[3]));
      "irq_mode": begin
        irq_mode = a[0] != 0;
        apb_write(REG_INT_ENABLE, irq_mode ? (a[1] != 0 ? a[1][31:0] : 32'h3) : 32'h0, 1'b0);
      end
      "die": begin
        die_skip[a[0][0]]  = int'(a[2]);
        die_beat[a[0][0]]  = int'(a[3]);
        die_delay[a[0][0]] = int'(a[4]);
        die_mode[a[0][0]]  = int'(a[1]);
      end
      "die_reset": die_channel_reset(int'(a[0]));
      "wait_die_idle": begin
        int waited;
        waited = 0;
        while (die_held[a[0][0]] != 0 && waited <= int'(a[1])) begin
          @(posedge clk);
          waited++;
        end
        if (die_held[a[0][0]] != 0)
          fail($sformatf("stream %0d die still holds %0d requests", a[0], die_held[a[0][0]]));
      end
      "wait_fault": wait_fault(int'(a[0]), int'(a[1]));
      "fault_clear": fault_clear(a[0][31:0], int'(a[1]));
      "expect_refusals": begin
        if (fault_refusals < int'(a[0]))
          fail($sformatf("%0d clears refused, expected at least %0d", fault_refusals, a[0]));
        note($sformatf("%0d clears refused", fault_refusals));
      end
      "expect_late": begin
        if (die_late_beats[a[0][0]] < int'(a[1]))
          fail($sformatf(
               "stream %0d: %0d beats taken in fault, expected at least %0d",
               a[0],
               die_late_beats[a[0][0]],
               a[1]
               ));
        note($sformatf("stream %0d: %0d beats taken in fault", a[0], die_late_beats[a[0][0]]));
      end
      "expect_faults": begin
        if (tmo_faults[a[0][0]] != int'(a[1]))
          fail($sformatf(
               "stream %0d reached its limit %0d times, expected %0d",
               a[0],
               tmo_faults[a[0][0]],
               a[1]
               ));
      end
      "expect_fault_irqs": begin
        if (fault_irqs < int'(a[0]))
          fail($sformatf("%0d fault interrupts taken, expected at least %0d", fault_irqs, a[0]));
      end
      "abort_near": abort_near(int'(a[0]), int'(a[1]), a[2] != 0, int'(a[3]), int'(a[4]));
      "abort_order": abort_order(int'(a[0]), int'(a[1]));
      "consumer": consumer_on = a[0] != 0;
      "submit": for (int j = int'(a[0]); j <= int'(a[1]); j++) submit(j);
      "doorbell": apb_write(REG_SQ_TAIL, 32'(sq_tail), 1'b0);
      "wait_job": wait_job(int'(a[0]), int'(a[1]), int'(a[2]), int'(a[3]));
      "wait_all": wait_all(int'(a[0]));
      "wait_cycles": repeat (int'(a[0])) @(posedge clk);
      "abort": begin
        apb_write(REG_ABORT, a[0][31:0], 1'b0);
        enc_abort_taken(int'(a[0]));
      end
      "ignored_mark": begin
        logic err;
        apb_read(12'h064, ignored_mark, err);
      end
      "expect_ignored": begin
        // an abort of the listed job is counted as ignored unless the job ended aborted
        int j;
        j = int'(a[0]);
        apb_expect(12'h064, ignored_mark + (jobs[j].status_seen != ST_ABORTED ? 1 : 0),
                   32'hFFFF_FFFF, 1'b0);
      end
      "reset": do_reset(int'(a[0]), int'(a[1]));
      "hold_reads": axi_hold_read = a[0] != 0;
      "enc_expect_ars": begin
        if (enc_jobs[int'(a[0])].ars != int'(a[1]))
          fail($sformatf(
               "encode job %0d has issued %0d payload reads, expected %0d",
               int'(a[0]),
               enc_jobs[int'(a[0])].ars,
               int'(a[1])
               ));
      end
      "enc_to_page": enc_to_page(int'(a[0]), int'(a[1]));
      "enc_sets": enc_sets(int'(a[0]));
      "enc_order": enc_order();
      "enc_reached": enc_reached(a[0][15:0]);
      "enc_measure": enc_measure(int'(a[0]), int'(a[1]), int'(a[2]));
      "measure":
      measure(int'(a[0]), int'(a[1]), int'(a[2]), int'(a[3]), a[4] == 0 ? 1 : int'(a[4]));
      "report_cpl": report_cpl = a[0] != 0;
      "expect_reqs": begin
        if (jobs[int'(a[0])].nand_reqs != int'(a[1]))
          fail($sformatf(
               "job %0d issued %0d senses, expected %0d", a[0], jobs[int'(a[0])].nand_reqs, a[1]));
      end
      "expect_fatal": begin
        if (fatal_seen != (a[0] != 0))
          fail($sformatf("fatal interrupt seen %0d, expected %0d", fatal_seen, a[0]));
      end
      "end": break;
      default: fail($sformatf("unknown script command '%s'", cmd));
    endcase
  end
  $fclose(fd);
endtask

initial begin
  // reset falls before the first clock edge, so asynchronous resets see an edge
  rst_n = 1'b1;
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
  apb_paddr = '0;
  apb_pwdata = '0;
  apb_pstrb = '0;
  apb_pprot = '0;
  if (!$value$plusargs("dir=%s", test_dir)) test_dir = ".";
  if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
  load_jobs();
  load_enc();
  load_pages();
  load_bounds();
  $readmemh({test_dir, "/payload.hex"}, pay_mem);
  #1 rst_n = 1'b0;
  repeat (5) @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
  fork
    consumer();
  join_none
  run_script();
  final_checks();
  if (errors == 0) begin
    $display("TB PASS (%0d jobs, %0d completions, %0d completion interrupts, %0d cycles)",
             jobs_defined, consumed_total, cpl_irqs, cycle);
    $finish;
  end else begin
    $display("TB FAIL: %0d errors", errors);
    $fatal(1, "test failed");
  end
end

initial begin
  int limit;
  if (!$value$plusargs("max_cycles=%d", limit)) limit = 2000000;
  wait (cycle >= longint'(limit));
  $display("TB FAIL: no end after %0d cycles", limit);
  $fatal(1, "time-out");
end
