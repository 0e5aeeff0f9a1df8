// aborts written since the last mark, for the count of ignored ones
int aborts_of_job[int];
int aborts_idle = 0;

function automatic void abort_tally_clear();
  aborts_of_job.delete();
  aborts_idle = 0;
endfunction

task automatic abort_job(input int j);
  apb_write(REG_ABORT, 32'(job_tag(j)), 1'b0);
  enc_abort_taken(int'(job_tag(j)));
  if (aborts_of_job.exists(j)) aborts_of_job[j]++;
  else aborts_of_job[j] = 1;
endtask

task automatic abort_idle(input int tag);
  apb_write(REG_ABORT, 32'(tag), 1'b0);
  aborts_idle++;
endtask

// every abort either ends its job ABORTED or is counted as ignored, but a repeated abort of a job
// that ended ABORTED may be counted too, because it can arrive after that completion was queued
task automatic expect_ignored_all();
  logic [31:0] read_data;
  logic err;
  int low;
  int high;
  int seen;
  low  = aborts_idle;
  high = aborts_idle;
  foreach (aborts_of_job[j]) begin
    if (jobs[j].consumed != 1) begin
      fail(
          $sformatf(
          "job %0d aborted %0d times has completed %0d times", j, aborts_of_job[j], jobs[j].consumed
          ));
      continue;
    end
    if (jobs[j].status_seen == ST_ABORTED) begin
      high += aborts_of_job[j] - 1;
    end else begin
      low += aborts_of_job[j];
      high += aborts_of_job[j];
    end
  end
  apb_read(12'h064, read_data, err);
  seen = int'(read_data - ignored_mark);
  if (err || seen < low || seen > high)
    fail($sformatf("ABORT_IGNORED rose by %0d, expected %0d to %0d", seen, low, high));
  note($sformatf(
       "%0d aborts of %0d jobs and %0d idle tags, %0d ignored",
       aborts_idle + aborts_total(),
       aborts_of_job.num(),
       aborts_idle,
       seen
       ));
endtask

function automatic int aborts_total();
  int n;
  n = 0;
  foreach (aborts_of_job[j]) n += aborts_of_job[j];
  return n;
endfunction

// interrupt line against INT_ENABLE
bit irq_low_watch = 1'b0;

always @(posedge clk) begin
  if (rst_n && irq_low_watch && irq === 1'b1) fail("irq high while every interrupt is masked");
end

task automatic expect_irq(input bit level, input int limit);
  int waited;
  waited = 0;
  while (irq !== level) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      fail($sformatf("irq not %0d within %0d cycles", level, limit));
      return;
    end
  end
endtask

// reset released and asserted again gap cycles later, inside the window in which the block must
// stay quiet, with a read of ID offered from the release and dropped at the second reset
task automatic reset_twice(input int gap, input int first_access);
  apb_lock();
  @(negedge clk);
  reset_fall();
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
  apb_paddr = REG_ID;
  apb_pwdata = '0;
  apb_pstrb = '0;
  apb_pprot = '0;
  for (int c = 0; c < gap; c++) begin
    @(negedge clk);
    apb_penable = 1'b1;
  end
  reset_fall();
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  repeat (3) @(negedge clk);
  reset_rise(first_access);
endtask

// a reset pulse that ends before the next rising clock edge
task automatic reset_short(input int first_access);
  apb_lock();
  @(negedge clk);
  reset_fall();
  #1;
  reset_rise(first_access);
endtask

// reset, then a write set up in the first cycle after the release
task automatic reset_write(input int cycles, input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] read_data;
  logic err;
  apb_lock();
  @(negedge clk);
  reset_fall();
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = addr;
  apb_pwdata = data;
  apb_pstrb = 4'hF;
  apb_pprot = '0;
  apb_transfer(1'b1, addr, data, 4'hF, 1'b1, read_data, err);
  apb_unlock();
  if (err)
    fail($sformatf("write of %h to %h in the first cycle after reset got pslverr", data, addr));
  else apb_written(addr, data);
endtask

// resets placed against a CT_DATA write: before its pready, in the cycle that accepts it, or
// after that cycle
int ct_resets_before = 0;
int ct_resets_inside = 0;
int ct_resets_after = 0;

// one CT_DATA write with the timing of apb_transfer and rst_n falling at falling edge fall_edge
// of the write, where edge 0 is in the setup phase, or never when fall_edge is negative.
// ready_edge is the edge that first saw pready, so the next rising edge accepts the write.
task automatic ct_write_driven(input logic [31:0] data, input int fall_edge, output int ready_edge);
  ready_edge = -1;
  @(posedge clk);
  apb_psel    <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite  <= 1'b1;
  apb_paddr   <= REG_CT_DATA;
  apb_pwdata  <= data;
  apb_pstrb   <= 4'hF;
  apb_pprot   <= '0;
  for (int edges = 0; edges <= 1000; edges++) begin
    @(negedge clk);
    if (edges > 0 && ready_edge < 0 && apb_pready) begin
      ready_edge = edges;
      if (apb_pslverr) fail($sformatf("CT_DATA write of %h got pslverr", data));
    end
    if (edges == fall_edge) begin
      reset_fall();
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      return;
    end
    @(posedge clk);
    if (ready_edge < 0) begin
      apb_penable <= 1'b1;
    end else begin
      apb_psel    <= 1'b0;
      apb_penable <= 1'b0;
      if (fall_edge < 0) return;
    end
  end
  fail("CT_DATA write gets no pready");
endtask

// two CT_DATA writes at the current index: the first finds the edge of its pready, and rst_n
// falls offset cycles from that edge of the second, which is then released after four cycles
task automatic ct_reset_write(input int offset, input logic [31:0] first_data,
                              input logic [31:0] data);
  int measured;
  int seen;
  int fall;
  apb_lock();
  ct_write_driven(first_data, -1, measured);
  fall = measured + offset;
  if (measured < 0 || fall < 0) begin
    fail($sformatf("reset %0d cycles from a pready at edge %0d cannot be placed", offset, measured
         ));
    apb_unlock();
    return;
  end
  ct_write_driven(data, fall, seen);
  if (seen < 0) ct_resets_before++;
  else if (seen == fall) ct_resets_inside++;
  else ct_resets_after++;
  note($sformatf(
       "reset at edge %0d of a CT_DATA write whose pready came at edge %0d (%0d before)",
       fall,
       seen,
       measured
       ));
  repeat (4) @(negedge clk);
  reset_rise(0);
endtask

task automatic expect_ct_resets(input int before_min, input int inside_min, input int after_min);
  note($sformatf(
       "CT_DATA writes met by reset: %0d before pready, %0d in the accepting cycle, %0d after",
       ct_resets_before,
       ct_resets_inside,
       ct_resets_after
       ));
  if (ct_resets_before < before_min || ct_resets_inside < inside_min || ct_resets_after < after_min)
    fail($sformatf(
         "CT_DATA resets %0d, %0d and %0d, expected at least %0d, %0d and %0d",
         ct_resets_before,
         ct_resets_inside,
         ct_resets_after,
         before_min,
         inside_min,
         after_min
         ));
endtask
