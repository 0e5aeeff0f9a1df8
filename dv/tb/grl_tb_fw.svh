string test_dir;
int timeout_cycles;

bit apb_busy = 1'b0;
bit rings_ok = 1'b0;
bit consumer_on = 1'b1;
bit irq_mode = 1'b1;
bit fatal_seen = 1'b0;
bit cpl_owed = 1'b0;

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

`include "grl_tb_fw_apb.svh"

`include "grl_tb_fw_jobs.svh"

`include "grl_tb_fw_check.svh"

`include "grl_tb_fw_fault.svh"

`include "grl_tb_fw_rules.svh"

`include "grl_tb_fw_walk.svh"

task automatic drain_cq(input int generation);
  int taken;
  logic [31:0] read_data;
  bit done;
  taken = 0;
  forever begin
    logic [255:0] entry;
    entry = host_read(at(cq_base >> 5, cq_head));
    if (entry[0] != cq_phase) break;
    consume(entry);
    taken++;
    cq_head++;
    if (cq_head == cq_entries) begin
      cq_head  = 0;
      cq_phase = !cq_phase;
    end
  end
  if (taken != 0) apb_guarded(1'b1, REG_CQ_HEAD, 32'(cq_head), generation, read_data, done);
endtask

task automatic consumer();
  logic [31:0] int_status;
  logic [31:0] read_data;
  bit done;
  int generation;
  forever begin
    @(posedge clk);
    if (!consumer_on || !rings_ok || !rst_n) continue;
    generation = resets;
    if (irq_mode && irq) begin
      apb_guarded(1'b0, REG_INT_STATUS, '0, generation, int_status, done);
      if (!done) continue;
      if (int_status[1]) fatal_seen = 1'b1;
      if (int_status[2:0] != 0) begin
        apb_guarded(1'b1, REG_INT_STATUS, int_status & 32'h7, generation, read_data, done);
        if (done) cpl_owed = 1'b1;
      end
      if (int_status[0]) cpl_irqs++;
      if (int_status[2]) fault_irqs++;
      if (int_status[2:0] == 0) fail($sformatf("irq with INT_STATUS %h", int_status));
    end else if (irq_mode) begin
      if (!cpl_owed) continue;
    end else begin
      repeat (15) @(posedge clk);
    end

    // a drain owed by a cleared interrupt waits until the consumer runs again, because no later
    // completion need raise the interrupt
    if (consumer_on && rings_ok && rst_n && generation == resets) begin
      drain_cq(generation);
      cpl_owed = 1'b0;
    end
  end
endtask

// waits
function automatic int job_progress(input int j, input int what);
  case (what)
    0: return jobs[j].nand_reqs;
    1: return jobs[j].nand_beats;
    2: return jobs[j].nand_lasts;
    3: return jobs[j].payload_aws;
    4: return jobs[j].payload_ws;
    6: return is_encode(j) ? enc_jobs[j].ars : 0;
    7: return is_encode(j) ? enc_jobs[j].r_beats : 0;
    8: return jobs[j].cpl_cycle != 0 ? 1 : 0;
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
             jobs[j].payload_ws
             ));
      return;
    end
  end
endtask

// what firmware forgets at a reset: the jobs in flight and the registers it mirrors
function automatic void reset_fall();
  rst_n = 1'b0;
  rings_ok = 1'b0;
  resets++;
  cpl_owed = 1'b0;
  nand_limit = NAND_LIMIT_RESET;
  int_enable_shadow = '0;
  timeout_since_w1c = 1'b0;
  for (int j = 0; j < JOBS_MAX; j++) begin
    if (jobs[j].submitted && jobs[j].consumed == 0 && !jobs[j].lost) begin
      jobs[j].lost = 1'b1;
      for (int b = 0; b < jobs[j].payload_beats; b++) host_writable.delete(at(job_buf_beat(j), b));
    end
  end
endfunction

// reset in the middle of anything, with an optional access in the first cycle after it
task automatic do_reset(input int cycles, input int first_access);
  apb_lock();
  @(negedge clk);
  reset_fall();
  repeat (cycles) @(negedge clk);
  reset_rise(first_access);
endtask

// release with an optional read of ID or write of INT_ENABLE set up in the same cycle
task automatic reset_rise(input int first_access);
  logic [31:0] read_data;
  logic err;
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
    apb_transfer(first_access == 2, apb_paddr, apb_pwdata, apb_pstrb, 1'b1, read_data, err);
    if (err) fail("first access after reset got pslverr");
    if (first_access == 1 && (read_data[31:16] != ID_MAGIC || read_data[0] != ENTERPRISE))
      fail($sformatf("first access after reset read ID %h", read_data));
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

// address handshakes of one id since the last mark
int axi_ars_mark[16];
int axi_aws_mark[16];

function automatic void axi_mark();
  axi_ars_mark = axi_ars;
  axi_aws_mark = axi_aws;
endfunction

task automatic expect_axi(input int id, input bit is_write, input int count);
  int seen;
  seen = is_write ? axi_aws[id] - axi_aws_mark[id] : axi_ars[id] - axi_ars_mark[id];
  if (seen != count)
    fail($sformatf(
         "%0d %s bursts of id %0d since the mark, expected %0d",
         seen,
         is_write ? "write" : "read",
         id,
         count
         ));
  note($sformatf("%0d %s bursts of id %0d since the mark", seen, is_write ? "write" : "read", id));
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

`include "grl_tb_fw_enc.svh"

`include "grl_tb_fw_ring.svh"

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
  string argument_text;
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
        r.per_beat = a[4] != 0;
        err_ranges.push_back(r);
      end
      "axi_err_clear": err_ranges.delete();
      "hold_writes": axi_hold_write = a[0] != 0;
      "apbw": apb_write(a[0][11:0], a[1][31:0], a[2] != 0);
      "apbw_strb": apb_write_strb(a[0][11:0], a[1][31:0], a[2][3:0], a[3] != 0);
      "apbr": apb_expect(a[0][11:0], a[1][31:0], a[2][31:0], a[3] != 0);
      "ctload": begin
        n = $sscanf(line, "%s %h %s", cmd, a[0], argument_text);
        ct_load(int'(a[0]), argument_text);
      end
      "ctcheck": begin
        n = $sscanf(line, "%s %h %s", cmd, a[0], argument_text);
        ct_check(int'(a[0]), argument_text);
      end
      "rings": rings_setup(a[0], int'(a[1]), a[2], int'(a[3]));
      "sq_size": sq_resize(int'(a[0]), a[1] != 0);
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
        if (timeout_faults[a[0][0]] != int'(a[1]))
          fail($sformatf(
               "stream %0d reached its limit %0d times, expected %0d",
               a[0],
               timeout_faults[a[0][0]],
               a[1]
               ));
      end
      "expect_fault_irqs": begin
        if (fault_irqs < int'(a[0]))
          fail($sformatf("%0d fault interrupts taken, expected at least %0d", fault_irqs, a[0]));
      end
      "abort_near": abort_near(int'(a[0]), int'(a[1]), a[2] != 0, int'(a[3]), int'(a[4]));
      "abort_order": abort_order(int'(a[0]), int'(a[1]));
      "wait_offered": wait_offered(int'(a[0]), int'(a[1]), int'(a[2]));
      "walk_abort":
      walk_abort(int'(a[0]), int'(a[1]), int'(a[2]), int'(a[3]), int'(a[4]), int'(a[5]));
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
        abort_tally_clear();
      end
      "abort_job": abort_job(int'(a[0]));
      "abort_idle": abort_idle(int'(a[0]));
      "expect_ignored_all": expect_ignored_all();
      "irq_watch": irq_low_watch = a[0] != 0;
      "expect_irq": expect_irq(a[0] != 0, int'(a[1]));
      "doorbell_strb": apb_write_strb(REG_SQ_TAIL, 32'(sq_tail), a[0][3:0], 1'b1);
      "reset_twice": reset_twice(int'(a[0]), int'(a[1]));
      "reset_short": reset_short(int'(a[0]));
      "reset_write": reset_write(int'(a[0]), a[1][11:0], a[2][31:0]);
      "ct_reset_write": ct_reset_write(int'(a[0][31:0]), a[1][31:0], a[2][31:0]);
      "expect_ct_resets": expect_ct_resets(int'(a[0]), int'(a[1]), int'(a[2]));
      "expect_masked": begin
        if (masked_max[a[0][0]] < int'(a[1]))
          fail($sformatf(
               "stream %0d: longest stall with data ready low %0d cycles, expected at least %0d",
               a[0],
               masked_max[a[0][0]],
               a[1]
               ));
        note($sformatf(
             "stream %0d: longest stall with data ready low %0d cycles", a[0], masked_max[a[0][0]]
             ));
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
      "expect_below": begin
        int seen;
        seen = job_progress(int'(a[0]), int'(a[1]));
        if (seen >= int'(a[2]))
          fail($sformatf("job %0d: progress %0d at %0d, expected below %0d", a[0], a[1], seen, a[2]
               ));
        note($sformatf("job %0d: progress %0d at %0d, bound %0d", a[0], a[1], seen, a[2]));
      end
      "expect_reset_held": begin
        if (reset_held_senses < int'(a[0]) || reset_open_reads < int'(a[1]))
          fail($sformatf(
               "resets met %0d senses and %0d reads outstanding, expected at least %0d and %0d",
               reset_held_senses,
               reset_open_reads,
               a[0],
               a[1]
               ));
      end
      "expect_fatal": begin
        if (fatal_seen != (a[0] != 0))
          fail($sformatf("fatal interrupt seen %0d, expected %0d", fatal_seen, a[0]));
      end
      "expect_payload": begin
        if (!payload_matches(int'(a[0])))
          fail($sformatf("job %0d payload in host memory differs from the model", a[0]));
      end
      "expect_untouched": begin
        if (!buffer_untouched(int'(a[0]))) fail($sformatf("job %0d buffer was written", a[0]));
      end
      "strict_cpl": strict_cpl = a[0] != 0;
      "fetch_after": begin
        fetch_hold_job = int'(a[0]);
        fetch_hold_after = int'(a[1]);
        fetch_hold_cycles = int'(a[2]);
      end
      "release_after": begin
        release_hold_job = int'(a[0]);
        release_hold_after = int'(a[1]);
        release_hold_cycles = int'(a[2]);
      end
      "axi_mark": axi_mark();
      "expect_axi": expect_axi(int'(a[0]), a[1] != 0, int'(a[2]));
      "expect_fetched": begin
        if (jobs[int'(a[0])].fetch_cycle == 0) fail($sformatf("job %0d was never fetched", a[0]));
      end
      "end": break;
      default: if (!ring_command(cmd, a)) fail($sformatf("unknown script command '%s'", cmd));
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
  $readmemh({test_dir, "/payload.hex"}, payload_mem);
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
