int enc_dump_fd = 0;

// each encode job gives its information beats and the start of its initial image, which follows
// the expected buffer in the payload file
task automatic load_enc();
  int fd;
  int n;
  int idx;
  int info_beats;
  int init_start;
  fd = $fopen({test_dir, "/enc.txt"}, "r");
  if (fd == 0) return;
  forever begin
    tb_enc_job_t entry;
    n = $fscanf(fd, "%d %d %d", idx, info_beats, init_start);
    if (n != 3) break;
    entry = '{default: 0};
    entry.info_beats = info_beats;
    entry.init_start = init_start;
    enc_jobs[idx] = entry;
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
  for (int b = 0; b < jobs[j].payload_beats; b++) begin
    host_mem[at(first, b)] = payload_mem[enc_jobs[j].init_start+b];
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
  for (int b = 0; b < jobs[j].payload_beats; b++)
  if (host_read(at(first, b)) != payload_mem[start+b]) return 1'b0;
  return host_read(at(first, jobs[j].payload_beats)) == sentinel(at(first, jobs[j].payload_beats));
endfunction

// after a failed write each beat holds its old or its new value
function automatic bit enc_buffer_beatwise(input int j);
  longint unsigned first;
  beat_t value;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].payload_beats; b++) begin
    value = host_read(at(first, b));
    if (value != payload_mem[enc_jobs[j].init_start+b] && value != payload_mem[jobs[j].payload_start+b])
      return 1'b0;
  end
  return host_read(at(first, jobs[j].payload_beats)) == sentinel(at(first, jobs[j].payload_beats));
endfunction

function automatic void enc_consume(input int j, input logic [7:0] status);
  longint unsigned first;
  bit done;
  bit untouched;
  first = job_buf_beat(j);
  done = jobs[j].payload_start >= 0 && enc_buffer_is(j, jobs[j].payload_start);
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
        $fwrite(enc_dump_fd, "%0d %0d\n", j, jobs[j].payload_beats);
        for (int b = 0; b < jobs[j].payload_beats; b++)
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
  for (int b = 0; b < jobs[j].payload_beats; b++) host_writable.delete(at(first, b));
  consumed_total++;
endfunction

// the encoded buffer, xored into a page image that holds an error pattern
task automatic enc_to_page(input int j, input int start);
  longint unsigned first;
  first = job_buf_beat(j);
  for (int b = 0; b < jobs[j].payload_beats; b++)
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
