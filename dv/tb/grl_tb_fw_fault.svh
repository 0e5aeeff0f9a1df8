task automatic wait_fault(input int s, input int limit);
  logic [31:0] read_data;
  logic err;
  int waited;
  bit refused;
  waited  = 0;
  refused = 1'b0;
  forever begin
    apb_read(REG_NAND_FAULT, read_data, err);
    if (err && !refused) fail("NAND_FAULT read got pslverr");
    refused |= err;
    if (!err && read_data[s]) break;
    repeat (25) @(posedge clk);
    waited += 25;
    if (waited > limit) begin
      fail($sformatf(
           "stream %0d not in fault after %0d cycles, %0d stalled cycles counted",
           s,
           waited,
           timeout_stall[s]
           ));
      return;
    end
  end
  note($sformatf(
       "stream %0d in fault, NAND_FAULT %h, %0d cycles after the time-out",
       s,
       read_data,
       cycle - timeout_must_cycle[s]
       ));
endtask

task automatic die_channel_reset(input int s);
  die_reset[s] = 1'b1;
  while (die_reset[s]) @(posedge clk);
endtask

// a clear is refused exactly while the stream still has a caught job, which only clears once
task automatic fault_clear(input logic [31:0] streams, input int limit);
  logic [31:0] read_data;
  logic [31:0] unused;
  logic err;
  int waited;
  bit caught;
  waited = 0;
  forever begin
    apb_read(REG_NAND_FAULT, read_data, err);
    if (err) begin
      fail("NAND_FAULT read got pslverr");
      return;
    end
    caught = 1'b0;
    for (int s = 0; s < STREAMS; s++) caught |= streams[s] && read_data[8+s];
    for (int s = 0; s < STREAMS; s++) timeout_clearing[s] = streams[s];
    apb_lock();
    apb_transfer(1'b1, REG_NAND_FAULT, streams, 4'hF, 1'b0, unused, err);
    apb_unlock();
    if (!err) begin
      for (int s = 0; s < STREAMS; s++) if (streams[s] && timeout_may[s]) timeout_clear[s] = 1'b1;
      @(posedge clk);
      for (int s = 0; s < STREAMS; s++) timeout_clearing[s] = 1'b0;
      break;
    end
    for (int s = 0; s < STREAMS; s++) timeout_clearing[s] = 1'b0;
    if (!caught)
      fail($sformatf("clear of %h refused after NAND_FAULT read %h", streams, read_data));
    fault_refusals++;
    repeat (20) @(posedge clk);
    waited += 20;
    if (waited > limit) begin
      fail($sformatf(
           "clear of %h still refused after %0d cycles, NAND_FAULT %h", streams, waited, read_data
           ));
      return;
    end
  end
  apb_read(REG_NAND_FAULT, read_data, err);
  if (err) fail("NAND_FAULT read after the clear got pslverr");
  for (int s = 0; s < STREAMS; s++)
    if (streams[s] && (read_data[s] || read_data[8+s]))
      fail($sformatf("NAND_FAULT %h after the clear of stream %0d", read_data, s));
endtask

// an abort written a given number of stalled cycles before the limit, or cycles after the time-out
task automatic abort_near(input int s, input int tag, input bit after, input int cycles,
                          input int j);
  logic [31:0] read_data;
  logic err;
  int waited;
  apb_lock();
  waited = 0;
  while (after ? !(timeout_may[s] && cycle >= timeout_may_cycle[s] + longint'(cycles)) :
         timeout_stall[s] < int'(nand_limit) - cycles) begin
    @(posedge clk);
    waited++;
    if (waited > 4 * int'(nand_limit) + 100000) begin
      fail($sformatf("stream %0d never stalls long enough for the abort", s));
      break;
    end
  end
  apb_transfer(1'b1, REG_ABORT, 32'(tag), 4'hF, 1'b0, read_data, err);
  apb_unlock();
  if (err) fail("abort write got pslverr");
  jobs[j].abort_cycle = cycle;
  note($sformatf(
       "abort of tag %0d done at stalled cycle %0d, limit %s",
       tag,
       timeout_stall[s],
       timeout_may[s] ? $sformatf(
           "reached %0d cycles before", cycle - timeout_may_cycle[s]
       ) : "still to come"
       ));
endtask

// an abort that reached the sequencer before the stream could enter fault must win
task automatic abort_order(input int j, input int s);
  if (jobs[j].consumed != 1) begin
    fail($sformatf("job %0d has not completed for its abort order check", j));
    return;
  end
  if (jobs[j].abort_cycle + 1 <= timeout_may_cycle[s]) begin
    if (jobs[j].status_seen != ST_ABORTED)
      fail($sformatf(
           "job %0d aborted at %0d, before the time-out at %0d, ended with status %0d",
           j,
           jobs[j].abort_cycle,
           timeout_may_cycle[s],
           jobs[j].status_seen
           ));
  end
  note($sformatf(
       "job %0d: abort at %0d, time-out at %0d, status %0d",
       j,
       jobs[j].abort_cycle,
       timeout_may_cycle[s],
       jobs[j].status_seen
       ));
endtask
