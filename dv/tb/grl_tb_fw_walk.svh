// aborts against a sense request on the port
localparam int unsigned WALK_OFFERED = 0;
localparam int unsigned WALK_ACCEPTED = 1;
localparam int unsigned WALK_LIMIT = 200000;

// the tag sits in bits 64:59 of the request port in both builds

function automatic bit walk_offers(input int s, input int j);
  return nand_req_valid[s] && !nand_req_ready[s] && 32'(nand_req[s][64:59]) == job_tag(j);
endfunction

// the abort is written while the job's sense n is offered with ready held low (the script
// holds the stream), or once sense n is accepted and before its first beat (the script sets a
// long die latency, and later senses of a group may be accepted too); the hold is released
// hold_cycles after the abort
task automatic walk_abort(input int j, input int s, input int mode, input int hold_cycles,
                          input int n, input int page_beats);
  logic [31:0] read_data;
  logic err;
  int beats;
  int waited;
  string state;
  if (mode == WALK_OFFERED) state = "offered";
  else state = "accepted and unanswered";
  waited = 0;
  forever begin
    @(negedge clk);
    if (mode == WALK_OFFERED && walk_offers(s, j) && jobs[j].nand_reqs == n) break;
    if (mode == WALK_ACCEPTED && jobs[j].nand_reqs > n) break;
    waited++;
    if (waited > WALK_LIMIT) begin
      fail($sformatf("job %0d: sense %0d never %s on stream %0d", j, n, state, s));
      return;
    end
  end
  if (jobs[j].nand_lasts != n || jobs[j].nand_beats != n * page_beats)
    fail($sformatf(
         "job %0d: sense %0d already answered with %0d beats before the abort",
         j,
         n,
         jobs[j].nand_beats
         ));
  beats = jobs[j].nand_beats;

  apb_lock();
  apb_transfer(1'b1, REG_ABORT, 32'(job_tag(j)), 4'hF, 1'b0, read_data, err);
  apb_unlock();
  if (err) fail("abort write got pslverr");
  jobs[j].abort_cycle = cycle;

  // the sequencer takes the abort a cycle after the write, so the state must hold past it
  repeat (2) @(negedge clk);
  if (mode == WALK_OFFERED && (!walk_offers(s, j) || jobs[j].nand_reqs != n))
    fail($sformatf("job %0d: sense %0d no longer offered when the abort was taken", j, n));
  if (mode == WALK_ACCEPTED && jobs[j].nand_beats != beats)
    fail($sformatf("job %0d: sense %0d answered before the abort was taken", j, n));
  note($sformatf("job %0d tag %0d aborted with sense %0d %s", j, job_tag(j), n, state));

  repeat (hold_cycles) @(posedge clk);
  nand_hold[s] = 1'b0;

  // the completion entry comes only once every accepted sense has been answered in full
  waited = 0;
  while (jobs[j].cpl_cycle == 0) begin
    @(negedge clk);
    waited++;
    if (waited > WALK_LIMIT) begin
      fail($sformatf("aborted job %0d wrote no completion", j));
      return;
    end
  end
  if (jobs[j].nand_lasts != jobs[j].nand_reqs)
    fail($sformatf(
         "job %0d completed with %0d of %0d senses answered",
         j,
         jobs[j].nand_lasts,
         jobs[j].nand_reqs
         ));
  if (nand_req_valid[s] && 32'(nand_req[s][64:59]) == job_tag(j))
    fail($sformatf("job %0d completed with a sense offered", j));
endtask

task automatic wait_offered(input int j, input int s, input int limit);
  int waited;
  waited = 0;
  while (!walk_offers(
      s, j
  )) begin
    @(negedge clk);
    waited++;
    if (waited > limit) begin
      fail($sformatf("job %0d: no sense offered on stream %0d", j, s));
      return;
    end
  end
endtask
