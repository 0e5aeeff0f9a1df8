module grl_tb_nand
  import grl_pkg::*;
  import grl_tb_pkg::*;
#(
    parameter int unsigned STREAM = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic       req_valid,
    output logic       req_ready,
    input  nand_req_t  req,
    output logic       data_valid,
    input  logic       data_ready,
    output nand_data_t data
);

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

  sense_t sense_q[$];

  // senses of a soft group follow one another on the stream
  int group_left = 0;
  logic [TAG_W-1:0] group_tag;
  logic [SENSE_POS_W-1:0] group_next;
  logic [SENSE_POS_W-1:0] group_size;

  function automatic void take_request(input nand_req_t r);
    sense_t s;
    string key;
    int j;
    key = page_key(int'(STREAM), r.page_addr, r.voffset);
    j = page_job.exists(r.page_addr) ? page_job[r.page_addr] : -1;
    s.req = r;
    s.job = j;
    s.beat = 0;
    s.ready_at = cycle + longint'(nand_latency[STREAM]);
    if (sense_q.size() != 0 && sense_q[$].ready_at > s.ready_at) s.ready_at = sense_q[$].ready_at;
    if (pages.exists(key)) begin
      s.start = pages[key].start;
      s.beats = pages[key].beats;
      s.err_beat = pages[key].err_beat;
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
    sense_q.push_back(s);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_q.delete();
      group_left = 0;
      req_ready  <= 1'b0;
      data_valid <= 1'b0;
      data       <= '0;
    end else begin
      if (req_valid && req_ready) take_request(req);

      // the page ends on its beat count, whatever the last flag says
      if (data_valid && data_ready) begin
        bit page_end;
        page_end = sense_q[0].beat == sense_q[0].beats - 1;
        if (sense_q[0].job >= 0) begin
          jobs[sense_q[0].job].nand_beats++;
          if (page_end) jobs[sense_q[0].job].nand_lasts++;
        end
        sense_q[0].beat++;
        if (page_end) void'(sense_q.pop_front());
      end

      if (!data_valid || data_ready) begin
        if (sense_q.size() != 0 && sense_q[0].ready_at <= cycle && !chance(
                nand_gap_pct[STREAM]
            )) begin
          sense_t s;
          bit at_fault;
          s = sense_q[0];
          at_fault = s.fault_kind != FAULT_NONE && s.beat == s.fault_beat;
          data_valid <= 1'b1;
          data.tag   <= (at_fault && s.fault_kind == FAULT_TAG) ? s.req.tag ^ TAG_W'(1) : s.req.tag;
          if (at_fault && (s.fault_kind == FAULT_EXTRA_LAST || s.fault_kind == FAULT_MOVED_LAST))
            data.last <= 1'b1;
          else if (s.beat == s.beats - 1) data.last <= s.fault_kind != FAULT_MOVED_LAST;
          else data.last <= 1'b0;
          data.error <= (s.beat == s.err_beat);
          data.data  <= page_mem[s.start+s.beat];
        end else begin
          data_valid <= 1'b0;
        end
      end

      req_ready <= !nand_hold[STREAM] && chance(nand_req_ready_pct[STREAM]);
    end
  end

endmodule
