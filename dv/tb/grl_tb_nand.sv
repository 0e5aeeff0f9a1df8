module grl_tb_nand
  import grl_pkg::*;
  import grl_tb_pkg::*;
#(
    parameter int unsigned STREAM = 0,
    parameter bit WIDE = 1'b0,
    localparam int unsigned REQ_W = WIDE ? NAND_PORT_REQ_WIDE_W : NAND_PORT_REQ_W
) (
    input logic clk,
    input logic rst_n,

    input  logic                   req_valid,
    output logic                   req_ready,
    input  logic       [REQ_W-1:0] req_port,
    output logic                   data_valid,
    input  logic                   data_ready,
    output nand_data_t             data,
    input  logic                   irq
);

  // port request in the block's own field widths, cut at the release 1.0 bit positions with the
  // enterprise high bits of position and group size above them, not through the package types
  nand_req_t req;

  always_comb begin
    req.tag = req_port[64:59];
    req.page_addr = req_port[58:27];
    req.page_type = req_port[26:25];
    req.wl_group = req_port[24:23];
    req.voffset = req_port[22:15];
    req.position = {1'b0, req_port[14:12]};
    req.group_size = {1'b0, req_port[11:9]};
    req.beats = req_port[8:0];
    if (WIDE) begin
      req.position[3]   = req_port[REQ_W-2];
      req.group_size[3] = req_port[REQ_W-1];
    end
  end

  typedef struct {
    nand_req_t req;
    int job;
    int start;
    int beats;
    int err_beat;
    int fault_kind;
    int fault_beat;
    int beat;
    longint unsigned ready_at;
  } sense_t;

  sense_t sense_queue[$];

  // senses of a soft group follow one another on the stream
  int group_left = 0;
  logic [TAG_W-1:0] group_tag;
  logic [SENSE_POS_W-1:0] group_next;
  logic [SENSE_POS_W-1:0] group_size;

  function automatic void take_request(input nand_req_t r);
    sense_t s;
    string key;
    int j;
    int index;
    key = page_key(int'(STREAM), r.page_addr, r.voffset);
    j = page_job.exists(r.page_addr) ? page_job[r.page_addr] : -1;
    index = j >= 0 ? jobs[j].nand_reqs : -1;
    s.req = r;
    s.job = j;
    s.beat = 0;
    s.ready_at = cycle + longint'(nand_latency[STREAM]);
    if (sense_queue.size() != 0 && sense_queue[$].ready_at > s.ready_at)
      s.ready_at = sense_queue[$].ready_at;
    if (pages.exists(key)) begin
      s.start = pages[key].start;
      s.beats = pages[key].beats;
      s.err_beat = pages[key].err_sense < 0 || pages[key].err_sense == index ?
          pages[key].err_beat : -1;
      s.fault_kind = pages[key].fault_kind;
      s.fault_beat = pages[key].fault_beat;
      if (int'(r.beats) != s.beats)
        fail($sformatf(
             "stream %0d tag %0d asks %0d beats of page %s, image has %0d",
             STREAM,
             r.tag,
             r.beats,
             key,
             s.beats
             ));
      if (int'(r.page_type) != pages[key].page_type || int'(r.wl_group) != pages[key].wl_group)
        fail($sformatf(
             "stream %0d tag %0d page %s type %0d group %0d",
             STREAM,
             r.tag,
             key,
             r.page_type,
             r.wl_group
             ));
    end else begin
      fail($sformatf("stream %0d tag %0d sense of page %s, which has no image", STREAM, r.tag, key
           ));
      s.start = 0;
      s.beats = int'(r.beats);
      s.err_beat = -1;
      s.fault_kind = FAULT_NONE;
      s.fault_beat = 0;
    end
    if (j < 0 || !jobs[j].submitted) begin
      fail($sformatf(
           "stream %0d sense of page %h for tag %0d, which has no job", STREAM, r.page_addr, r.tag
           ));
    end else begin
      if (int'(jobs[j].desc[0][20]) != int'(STREAM))
        fail($sformatf("job %0d of stream %0d sensed on stream %0d", j, jobs[j].desc[0][20], STREAM
             ));
      if (job_tag(j) != 32'(r.tag))
        fail($sformatf("job %0d of tag %0d sensed with tag %0d", j, job_tag(j), r.tag));
      if (jobs[j].status_mask != 0) begin
        if (jobs[j].nand_reqs >= jobs[j].senses)
          fail($sformatf(
               "job %0d tag %0d sense %0d at offset %h, the model has %0d senses",
               j,
               r.tag,
               jobs[j].nand_reqs,
               r.voffset,
               jobs[j].senses
               ));
        else if (r.voffset != jobs[j].sense_offsets[jobs[j].nand_reqs] ||
                 r.position != jobs[j].sense_positions[jobs[j].nand_reqs] ||
                 r.group_size != jobs[j].sense_groups[jobs[j].nand_reqs])
          fail($sformatf(
               "job %0d tag %0d sense %0d at offset %h position %0d group %0d, expected %h %0d %0d",
               j,
               r.tag,
               jobs[j].nand_reqs,
               r.voffset,
               r.position,
               r.group_size,
               jobs[j].sense_offsets[jobs[j].nand_reqs],
               jobs[j].sense_positions[jobs[j].nand_reqs],
               jobs[j].sense_groups[jobs[j].nand_reqs]
               ));
      end
      jobs[j].nand_reqs++;
    end
    if (group_left > 0) begin
      if (r.tag != group_tag || r.position != group_next || r.group_size != group_size)
        fail($sformatf(
             "stream %0d tag %0d position %0d of %0d inside the group of tag %0d at position %0d",
             STREAM,
             r.tag,
             r.position,
             r.group_size,
             group_tag,
             group_next
             ));
      group_left--;
      group_next = group_next + 1'b1;
    end else if (r.group_size > 1) begin
      if (r.position != 0)
        fail($sformatf(
             "stream %0d tag %0d starts a group at position %0d", STREAM, r.tag, r.position));
      group_left = int'(r.group_size) - 1;
      group_tag  = r.tag;
      group_next = 1;
      group_size = r.group_size;
    end
    sense_queue.push_back(s);
  endfunction

  // fault state of the die: pages ended since the fault was set, and when the broken page stopped
  int pages_done = 0;
  longint unsigned stop_cycle = 0;

  function automatic bit die_silent(input sense_t s);
    int stop_at;
    if (die_mode[STREAM] == DIE_NO_ANSWER) return 1'b1;
    if (die_mode[STREAM] < DIE_STOP || pages_done != die_skip[STREAM]) return 1'b0;
    stop_at = die_beat[STREAM] + (die_mode[STREAM] == DIE_EARLY_LAST ? 1 : 0);
    if (s.beat < stop_at) return 1'b0;
    if (stop_cycle == 0) stop_cycle = cycle;
    return die_mode[STREAM] != DIE_LATE || cycle < stop_cycle + longint'(die_delay[STREAM]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (sense_queue.size() != 0) begin
        reset_held_senses += sense_queue.size();
        note($sformatf("stream %0d reset drops %0d requests", STREAM, sense_queue.size()));
      end
      sense_queue.delete();
      group_left = 0;
      pages_done = 0;
      stop_cycle = 0;
      req_ready  <= 1'b0;
      data_valid <= 1'b0;
      data       <= '0;
    end else if (die_reset[STREAM]) begin
      // channel reset, which drops every request held and lets the die work again
      die_reset[STREAM] = 1'b0;
      die_mode[STREAM]  = DIE_OK;
      note($sformatf("stream %0d channel reset drops %0d requests", STREAM, sense_queue.size()));
      sense_queue.delete();
      group_left = 0;
      pages_done = 0;
      stop_cycle = 0;
      req_ready  <= 1'b0;
      data_valid <= 1'b0;
    end else begin
      if (die_mode[STREAM] == DIE_OK) begin
        pages_done = 0;
        stop_cycle = 0;
      end
      if (req_valid && req_ready) take_request(req);

      // the page ends on its beat count, whatever the last flag says
      if (data_valid && data_ready) begin
        bit page_end;
        page_end = sense_queue[0].beat == sense_queue[0].beats - 1;
        if (sense_queue[0].job >= 0) begin
          jobs[sense_queue[0].job].nand_beats++;
          if (page_end) jobs[sense_queue[0].job].nand_lasts++;
        end
        if (timeout_must[STREAM]) die_late_beats[STREAM]++;
        sense_queue[0].beat++;
        if (page_end) begin
          void'(sense_queue.pop_front());
          if (die_mode[STREAM] != DIE_OK) pages_done++;
        end
      end

      if (!data_valid || data_ready) begin
        if (sense_queue.size() != 0 && sense_queue[0].ready_at <= cycle && !die_silent(
                sense_queue[0]
            ) && !chance(
                nand_gap_pct[STREAM]
            )) begin
          sense_t s;
          bit at_fault;
          bit early;
          s = sense_queue[0];
          at_fault = s.fault_kind != FAULT_NONE && s.beat == s.fault_beat;
          early = die_mode[STREAM] == DIE_EARLY_LAST && pages_done == die_skip[STREAM] &&
              s.beat == die_beat[STREAM];
          data_valid <= 1'b1;
          data.tag   <= (at_fault && s.fault_kind == FAULT_TAG) ? s.req.tag ^ TAG_W'(1) : s.req.tag;
          if (early || (at_fault && (s.fault_kind == FAULT_EXTRA_LAST ||
                                     s.fault_kind == FAULT_MOVED_LAST)))
            data.last <= 1'b1;
          else if (s.beat == s.beats - 1) data.last <= s.fault_kind != FAULT_MOVED_LAST;
          else data.last <= 1'b0;
          data.error <= (s.beat == s.err_beat);
          data.data  <= page_mem[s.start+s.beat];
        end else begin
          data_valid <= 1'b0;
        end
      end

      req_ready <= !nand_hold[STREAM] && die_mode[STREAM] != DIE_NO_READY && chance(
          nand_req_ready_pct[STREAM]
      );
    end
    die_held[STREAM] = sense_queue.size();
  end

  // time-out reference: the block's outstanding requests and its stalled cycles
  int outstanding[$];
  bit offered = 1'b0;
  nand_req_t offered_req;
  logic [REQ_W-1:0] offered_port;
  int masked_run = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding.delete();
      offered = 1'b0;
      timeout_stall[STREAM] = 0;
      timeout_may[STREAM] = 1'b0;
      timeout_must[STREAM] = 1'b0;
      timeout_clear[STREAM] = 1'b0;
      timeout_clearing[STREAM] = 1'b0;
    end else begin
      bit moved;
      bit req_stall;
      bit data_stall;

      // a request leaves the port only by a transfer, or withdrawn once the stream may be in fault
      if (offered && !req_valid && !timeout_may[STREAM])
        fail($sformatf(
             "stream %0d request of tag %0d withdrawn after %0d stalled cycles, limit %0d",
             STREAM,
             offered_req.tag,
             timeout_stall[STREAM],
             nand_limit
             ));
      if (offered && req_valid && req_port !== offered_port)
        fail($sformatf("stream %0d request changed while offered", STREAM));
      if (req_valid && $isunknown(req_port)) fail($sformatf("stream %0d request unknown", STREAM));
      offered = req_valid && !req_ready;
      offered_req = req;
      offered_port = req_port;

      if (timeout_clear[STREAM]) begin
        timeout_clear[STREAM] = 1'b0;
        timeout_may[STREAM]   = 1'b0;
        timeout_must[STREAM]  = 1'b0;
        outstanding.delete();
        timeout_stall[STREAM] = 0;
      end else if (!timeout_must[STREAM]) begin
        moved = (req_valid && req_ready) || (data_valid && data_ready);
        req_stall = req_valid && !req_ready;
        data_stall = outstanding.size() != 0 && !data_valid && data_ready;
        // a cycle with data ready low never counts, not even with a request on offer
        timeout_stall[STREAM] = moved || !((req_stall || data_stall) && data_ready) ? 0 :
            timeout_stall[STREAM] + 1;
        masked_run = !moved && !data_ready && (req_stall || outstanding.size() != 0) ?
            masked_run + 1 : 0;
        if (masked_run > masked_max[STREAM]) masked_max[STREAM] = masked_run;
        if (!timeout_may[STREAM] && timeout_stall[STREAM] >= int'(nand_limit)) begin
          timeout_may[STREAM] = 1'b1;
          timeout_may_cycle[STREAM] = cycle;
          timeout_since_w1c = 1'b1;
          timeout_irq_seen[STREAM] = 1'b0;
          timeout_faults[STREAM]++;
          note($sformatf(
               "stream %0d reaches the time-out limit of %0d cycles (%0d requests held by the die)",
               STREAM,
               nand_limit,
               sense_queue.size()
               ));
        end
        if (timeout_stall[STREAM] >= int'(nand_limit)) begin
          timeout_must[STREAM] = 1'b1;
          timeout_must_cycle[STREAM] = cycle;
          outstanding.delete();
        end
      end

      // the block's view of its requests, dropped at the fault
      if (!timeout_must[STREAM]) begin
        if (req_valid && req_ready) outstanding.push_back(int'(req.beats));
        if (data_valid && data_ready && outstanding.size() != 0) begin
          outstanding[0]--;
          if (outstanding[0] == 0) void'(outstanding.pop_front());
        end
      end

      // in fault every beat is taken and no request is offered
      if (timeout_may[STREAM] && irq) timeout_irq_seen[STREAM] = 1'b1;
      if (timeout_must[STREAM] && cycle == timeout_must_cycle[STREAM] + 8 && int_enable_shadow[2] &&
          !timeout_irq_seen[STREAM])
        fail($sformatf("stream %0d: no interrupt 8 cycles after the time-out limit", STREAM));
      if (timeout_must[STREAM] && !timeout_clearing[STREAM] && cycle >= timeout_must_cycle[STREAM] + 5) begin
        if (req_valid) fail($sformatf("stream %0d offers a request while in fault", STREAM));
        if (!data_ready) fail($sformatf("stream %0d holds data ready low while in fault", STREAM));
      end
    end
  end

endmodule
