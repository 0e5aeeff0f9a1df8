// rings
task automatic rings_setup(input longint unsigned sq, input int sq_size, input longint unsigned cq,
                           input int cq_size);
  apb_write(REG_SQ_BASE_LO, sq[31:0], 1'b0);
  apb_write(REG_SQ_BASE_HI, sq[63:32], 1'b0);
  apb_write(REG_SQ_SIZE, 32'(sq_size), 1'b0);
  apb_write(REG_CQ_BASE_LO, cq[31:0], 1'b0);
  apb_write(REG_CQ_BASE_HI, cq[63:32], 1'b0);
  apb_write(REG_CQ_SIZE, 32'(cq_size), 1'b0);
  sq_base = sq;
  cq_base = cq;
  sq_entries = 1 << sq_size;
  cq_entries = 1 << cq_size;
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

// an SQ_SIZE write empties the submission ring, whatever descriptors firmware had left in it
task automatic sq_resize(input int sq_size, input bit expected_error);
  apb_write(REG_SQ_SIZE, 32'(sq_size), expected_error);
  if (expected_error) return;
  sq_entries = 1 << sq_size;
  sq_tail = 0;
  for (int i = 0; i < sq_entries; i++) begin
    if (!host_readable.exists(at(sq_base >> 5, i))) host_mem[at(sq_base>>5, i)] = '0;
    host_readable[at(sq_base>>5, i)] = 1'b1;
  end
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
  logic [31:0] payload_start;
  int payload_beats;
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
    n = $fscanf(fd, "%d %d %h %h %d", idx, mode, mask, payload_start, payload_beats);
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
      jobs[idx].sense_positions[k] = SENSE_POS_W'(position);
      jobs[idx].sense_groups[k] = SENSE_POS_W'(group);
    end
    jobs[idx].defined = 1'b1;
    jobs[idx].mode = mode;
    jobs[idx].status_mask = mask[15:0];
    jobs[idx].payload_start = int'(payload_start);
    jobs[idx].payload_beats = payload_beats;
    jobs[idx].desc = d;
    jobs[idx].cpl = c;
    jobs[idx].fields = f;
    jobs_defined++;
  end
  $fclose(fd);
endtask

function automatic int field_count(input string line);
  int count = 0;
  bit blank = 1'b1;
  foreach (line[i]) begin
    if (line[i] inside {" ", "\t", "\n", "\r"}) blank = 1'b1;
    else if (blank) begin
      count++;
      blank = 1'b0;
    end
  end
  return count;
endfunction

task automatic load_pages();
  int fd;
  int n;
  int fields;
  string line;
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
  int err_sense;
  page_entry_t entry;
  fd = $fopen({test_dir, "/pages.txt"}, "r");
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    n = $fgets(line, fd);
    fields = field_count(line);
    if (n == 0 || fields == 0) continue;

    // an eleventh field names the one sense of the job, in request order, that carries the
    // error flag; without it every sense of the page does
    if (fields == 10) line = {line, " -1"};
    n = $sscanf(
        line,
        "%d %h %h %d %d %h %d %d %d %d %d",
        stream,
        addr,
        offset,
        start,
        beats,
        err_beat,
        page_type,
        wl_group,
        fault_kind,
        fault_beat,
        err_sense
    );
    if (!(fields inside {10, 11}) || n != 11) begin
      fail($sformatf("pages.txt: a line of %0d fields, %0d read: %s", fields, n, line));
      break;
    end
    entry.start = start;
    entry.beats = beats;
    entry.err_beat = int'(err_beat);
    entry.page_type = page_type;
    entry.wl_group = wl_group;
    entry.fault_kind = fault_kind;
    entry.fault_beat = fault_beat;
    entry.err_sense = err_sense;
    pages[page_key(stream, addr, offset[7:0])] = entry;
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
  for (int b = 0; b < jobs[j].payload_beats; b++) begin
    host_owner[at(first, b)] = j;
    host_mem[at(first, b)]   = sentinel(at(first, b));
    // a job that never completes (lost to a fatal error) may still write its payload, and a
    // soft read writes its decisions whatever its outcome
    if ((jobs[j].status_mask & WRITE_STATUSES) != 0 || jobs[j].status_mask == 0 ||
        jobs[j].payload_start >= 0)
      host_writable[at(first, b)] = 1'b1;
  end
  host_owner[at(first, jobs[j].payload_beats)] = -3;
  host_mem[at(first, jobs[j].payload_beats)]   = sentinel(at(first, jobs[j].payload_beats));
  if (is_encode(j)) enc_prepare(j);
  cookie_job[job_cookie(j)] = j;
  if (jobs[j].desc[0][7:0] == OP_READ && jobs[j].desc[1] != 0) page_job[jobs[j].desc[1]] = j;
  jobs[j].nand_reqs = 0;
  jobs[j].nand_beats = 0;
  jobs[j].nand_lasts = 0;
  jobs[j].payload_aws = 0;
  jobs[j].payload_ws = 0;
  jobs[j].payload_bs_pending = 0;
  jobs[j].consumed = 0;
  jobs[j].submit_cycle = cycle;
  jobs[j].submitted = 1'b1;
  jobs[j].fetch_cycle = 0;
  jobs[j].release_cycle = 0;
  host_mem[at(sq_base>>5, sq_tail)] = d;
  sq_slot_job[at(sq_base>>5, sq_tail)] = j;
  sq_tail = (sq_tail + 1) % sq_entries;
endtask
