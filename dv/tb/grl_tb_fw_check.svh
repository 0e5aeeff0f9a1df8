function automatic bit buffer_untouched(input int j);
  longint unsigned first;
  first = job_buf_beat(j);
  for (int b = 0; b <= jobs[j].payload_beats; b++)
  if (host_read(at(first, b)) != sentinel(at(first, b))) return 1'b0;
  return 1'b1;
endfunction

function automatic bit payload_matches(input int j);
  longint unsigned first;
  first = job_buf_beat(j);
  if (jobs[j].payload_start < 0) return 1'b0;
  for (int b = 0; b < jobs[j].payload_beats; b++)
  if (host_read(at(first, b)) != payload_mem[jobs[j].payload_start+b]) return 1'b0;
  return host_read(at(first, jobs[j].payload_beats)) == sentinel(at(first, jobs[j].payload_beats));
endfunction

function automatic void consume(input logic [255:0] entry);
  logic [7:0][31:0] w;
  int unsigned cookie;
  int j;
  logic [7:0] status;
  w = entry;
  cookie = w[4];
  status = w[0][23:16];
  if (!cookie_job.exists(cookie)) begin
    fail($sformatf("completion with unknown cookie %h: %h", cookie, entry));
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
    fail($sformatf("job %0d completion has reserved bits set: %h", j, entry));
  if (status > 15 || !jobs[j].status_mask[status[3:0]]) begin
    fail($sformatf(
         "job %0d tag %0d status %h, allowed mask %h (entry %h)",
         j,
         job_tag(
             j
         ),
         status,
         jobs[j].status_mask,
         entry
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
  if (strict_cpl) check_strict(j, w);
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
    if (jobs[j].payload_start >= 0 && status == jobs[j].cpl[0][23:16]) begin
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
  for (int b = 0; b < jobs[j].payload_beats; b++) host_writable.delete(at(job_buf_beat(j), b));
  consumed_total++;
endfunction

// every completion: no corrected count unless OK, no step without a sense, a step the job has
function automatic void check_strict(input int j, input logic [7:0][31:0] w);
  logic [7:0] status;
  logic [3:0] step;
  int senses;
  status = w[0][23:16];
  step   = w[0][27:24];
  senses = int'(w[1][15:8]);
  if (status != ST_OK && w[1][31:16] != 0)
    fail($sformatf(
         "job %0d tag %0d status %0d reports %0d corrected", j, job_tag(j), status, w[1][31:16]));
  if (senses == 0 && step != STEP_NONE)
    fail($sformatf("job %0d tag %0d reports step %0d without a sense", j, job_tag(j), step));
  if (step != STEP_NONE && step != STEP_SOFT && 32'(step) > 32'(jobs[j].desc[2][3:0]))
    fail($sformatf(
         "job %0d tag %0d reports step %0d beyond its %0d retries",
         j,
         job_tag(
             j
         ),
         step,
         jobs[j].desc[2][3:0]
         ));
  if (senses > int'(jobs[j].desc[2][8:4]) && !is_encode(j))
    fail($sformatf(
         "job %0d tag %0d reports %0d senses beyond its budget %0d",
         j,
         job_tag(
             j
         ),
         senses,
         jobs[j].desc[2][8:4]
         ));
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
