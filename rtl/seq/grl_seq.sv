module grl_seq
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,

    // jobs, aborts and completions
    input  logic                       hif_seq_job_valid,
    input  seq_job_t                   hif_seq_job,
    output logic                       seq_hif_job_ready,
    input  logic                       hif_seq_abort_valid,
    input  logic      [     TAG_W-1:0] hif_seq_abort_tag,
    output logic                       seq_hif_cpl_valid,
    output cpl_req_t                   seq_hif_cpl,
    input  logic                       hif_seq_cpl_ready,
    input  page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg,

    // streams
    output logic        [STREAMS-1:0] seq_comb_sense_valid,
    output sense_req_t  [STREAMS-1:0] seq_comb_sense,
    input  logic        [STREAMS-1:0] comb_seq_sense_ready,
    input  logic        [STREAMS-1:0] comb_seq_done_valid,
    input  sense_done_t [STREAMS-1:0] comb_seq_done,

    // time-out of each stream
    input  logic [STREAMS-1:0] comb_seq_fault,
    input  logic [STREAMS-1:0] comb_seq_cutting,
    output logic [STREAMS-1:0] seq_hif_fault,
    output logic [STREAMS-1:0] seq_hif_caught,

    // dispatcher
    input  logic                    disp_seq_decode_valid,
    input  decode_res_t             disp_seq_decode,
    input  logic                    disp_seq_check_valid,
    input  check_res_t              disp_seq_check,
    output logic                    seq_disp_outbuf_valid,
    output outbuf_cmd_t             seq_disp_outbuf,
    input  logic                    disp_seq_outbuf_ready,
    output logic                    seq_disp_abort_valid,
    output logic        [TAG_W-1:0] seq_disp_abort_tag,
    input  logic        [ TAGS-1:0] disp_seq_tag_busy,

    // payload writes
    input logic     hif_wr_done_valid,
    input wr_done_t hif_wr_done
);

  localparam bit WIDE_SOFT = (STREAMS > 1);
  localparam bit WIDEST = (STREAMS > 1);

  // registered events
  logic job_ready_q;
  logic job_valid_s1;
  seq_job_t job_s1;
  logic abort_valid_s1;
  logic [TAG_W-1:0] abort_tag_s1;
  logic [STREAMS-1:0] done_valid_s1;
  sense_done_t [STREAMS-1:0] done_s1;
  logic decode_valid_s1;
  decode_res_t decode_s1;
  logic check_valid_s1;
  check_res_t check_s1;
  logic wr_done_valid_s1;
  wr_done_t wr_done_s1;
  logic [TAGS-1:0] tag_busy_s1;
  logic [STREAMS-1:0] fault_s1;

  // per-entry strobes
  logic [TAGS-1:0] admit;
  logic [TAGS-1:0] abort_hit;
  logic [TAGS-1:0] done;
  logic [TAGS-1:0] done_error;
  logic [TAGS-1:0] decode;
  logic [TAGS-1:0] check;
  logic [TAGS-1:0] wr_done;
  logic [TAGS-1:0] sense_pick;
  logic [TAGS-1:0] sense_cancel;
  logic [TAGS-1:0] sense_issue;
  logic [STREAMS-1:0][TAGS-1:0] stream_sense_pick;
  logic [STREAMS-1:0][TAGS-1:0] stream_sense_cancel;
  logic [STREAMS-1:0][TAGS-1:0] stream_sense_issue;
  logic [STREAMS-1:0][VOFFSET_W-1:0] stream_offset_value;
  logic [STREAMS-1:0][TAGS-1:0] ready_to_sense;
  logic [TAGS-1:0] ready_to_complete;
  logic [TAGS-1:0] outbuf_issue;
  logic outbuf_issue_write;
  logic [TAGS-1:0] abort_now;
  logic [TAGS-1:0] cpl_issue;
  logic [TAGS-1:0] cpl_accept;
  logic [TAGS-1:0] cpl_waiting;
  logic [STREAMS-1:0] sense_pipe_busy;
  logic [STREAMS-1:0] caught_pending;

  entry_events_t [TAGS-1:0] events;
  logic [TAGS-1:0][VOFFSET_W-1:0] offset_value;
  seq_entry_t [TAGS-1:0] entry;

  // input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ready_q <= 1'b0;
      job_valid_s1 <= 1'b0;
      abort_valid_s1 <= 1'b0;
      done_valid_s1 <= '0;
      decode_valid_s1 <= 1'b0;
      check_valid_s1 <= 1'b0;
      wr_done_valid_s1 <= 1'b0;
      tag_busy_s1 <= '1;
      fault_s1 <= '0;
    end else begin
      job_ready_q <= 1'b1;
      job_valid_s1 <= hif_seq_job_valid && job_ready_q;
      abort_valid_s1 <= hif_seq_abort_valid;
      done_valid_s1 <= comb_seq_done_valid;
      decode_valid_s1 <= disp_seq_decode_valid;
      check_valid_s1 <= disp_seq_check_valid;
      wr_done_valid_s1 <= hif_wr_done_valid;
      tag_busy_s1 <= disp_seq_tag_busy;
      fault_s1 <= comb_seq_fault;
    end
  end

  always_ff @(posedge clk) begin
    if (hif_seq_job_valid && job_ready_q) begin
      job_s1 <= hif_seq_job;
    end
    if (hif_seq_abort_valid) begin
      abort_tag_s1 <= hif_seq_abort_tag;
    end
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      if (comb_seq_done_valid[stream]) begin
        done_s1[stream] <= comb_seq_done[stream];
      end
    end
    if (disp_seq_decode_valid) begin
      decode_s1 <= disp_seq_decode;
    end
    if (disp_seq_check_valid) begin
      check_s1 <= disp_seq_check;
    end
    if (hif_wr_done_valid) begin
      wr_done_s1 <= hif_wr_done;
    end
  end

  assign seq_hif_job_ready = job_ready_q;
  assign seq_disp_abort_valid = abort_valid_s1;
  assign seq_disp_abort_tag = abort_tag_s1;

  // tag decode of every source
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      admit[tag] = job_valid_s1 && (job_s1.tag == TAG_W'(tag));
      abort_hit[tag] = abort_valid_s1 && (abort_tag_s1 == TAG_W'(tag));
      decode[tag] = decode_valid_s1 && (decode_s1.tag == TAG_W'(tag));
      check[tag] = check_valid_s1 && (check_s1.tag == TAG_W'(tag));
      wr_done[tag] = wr_done_valid_s1 && (wr_done_s1.tag == TAG_W'(tag));
      abort_now[tag] = abort_hit[tag]
                       || (hif_seq_abort_valid && (hif_seq_abort_tag == TAG_W'(tag)));
      done[tag] = 1'b0;
      done_error[tag] = 1'b0;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        if (done_valid_s1[stream] && (done_s1[stream].tag == TAG_W'(tag))) begin
          done[tag] = 1'b1;
          done_error[tag] = done_error[tag] || done_s1[stream].error;
        end
      end
    end
  end

  // candidates of the three pickers
  // a retry senses only once the buffer command of its failed check is issued, because the
  // entry holds one command and the retry's own check would overwrite it
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        ready_to_sense[stream][tag] = (entry[tag].phase == PHASE_SENSE)
                                      && (entry[tag].stream == STREAM_W'(stream))
                                      && !fault_s1[stream] && !entry[tag].outbuf_pending;
      end
      ready_to_complete[tag] = (entry[tag].phase == PHASE_DRAIN) && (entry[tag].outstanding == '0)
                               && !tag_busy_s1[tag] && !entry[tag].outbuf_pending
                               && !entry[tag].write_pending;
    end
  end

  // sense requests, one arbiter per stream
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_sense
    grl_seq_sense #(
        .WIDEST(WIDEST)
    ) u_sense (
        .clk                 (clk),
        .rst_n               (rst_n),
        .stream_fault        (fault_s1[stream]),
        .ready_to_sense      (ready_to_sense[stream]),
        .entry               (entry),
        .page_cfg            (hif_seq_page_cfg),
        .abort_valid_s1      (abort_valid_s1),
        .abort_tag_s1        (abort_tag_s1),
        .hif_seq_abort_valid (hif_seq_abort_valid),
        .hif_seq_abort_tag   (hif_seq_abort_tag),
        .sense_pick          (stream_sense_pick[stream]),
        .sense_cancel        (stream_sense_cancel[stream]),
        .sense_issue         (stream_sense_issue[stream]),
        .offset_value        (stream_offset_value[stream]),
        .pipe_busy           (sense_pipe_busy[stream]),
        .seq_comb_sense_valid(seq_comb_sense_valid[stream]),
        .seq_comb_sense      (seq_comb_sense[stream]),
        .comb_seq_sense_ready(comb_seq_sense_ready[stream])
    );
  end

  always_comb begin
    sense_pick   = '0;
    sense_cancel = '0;
    sense_issue  = '0;
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      sense_pick   = sense_pick | stream_sense_pick[stream];
      sense_cancel = sense_cancel | stream_sense_cancel[stream];
      sense_issue  = sense_issue | stream_sense_issue[stream];
    end
  end

  // job table
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      events[tag].admit = admit[tag];
      events[tag].abort_hit = abort_hit[tag];
      events[tag].sense_pick = sense_pick[tag];
      events[tag].sense_cancel = sense_cancel[tag];
      events[tag].sense_issue = sense_issue[tag];
      events[tag].done = done[tag];
      events[tag].done_error = done_error[tag];
      events[tag].decode = decode[tag];
      events[tag].check = check[tag];
      events[tag].outbuf_issue = outbuf_issue[tag];
      events[tag].wr_done = wr_done[tag];
      events[tag].cpl_issue = cpl_issue[tag];
      events[tag].cpl_accept = cpl_accept[tag];
      events[tag].stream_fault = fault_s1[entry[tag].stream];
      offset_value[tag] = stream_offset_value[entry[tag].stream];
    end
  end

  grl_seq_table #(
      .WIDE_SOFT(WIDE_SOFT),
      .WIDEST   (WIDEST)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .page_cfg    (hif_seq_page_cfg),
      .events      (events),
      .offset_value(offset_value),
      .job         (job_s1),
      .decode_res  (decode_s1),
      .check_res   (check_s1),
      .wr_error    (wr_done_s1.error),
      .outbuf_write(outbuf_issue_write),
      .entry       (entry)
  );

  // output buffer commands
  grl_seq_outbuf u_outbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .entry                (entry),
      .abort_now            (abort_now),
      .outbuf_issue         (outbuf_issue),
      .outbuf_issue_write   (outbuf_issue_write),
      .seq_disp_outbuf_valid(seq_disp_outbuf_valid),
      .seq_disp_outbuf      (seq_disp_outbuf),
      .disp_seq_outbuf_ready(disp_seq_outbuf_ready)
  );

  // completions
  grl_seq_cpl u_cpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready_to_complete  (ready_to_complete),
      .entry              (entry),
      .abort_valid_s1     (abort_valid_s1),
      .abort_tag_s1       (abort_tag_s1),
      .hif_seq_abort_valid(hif_seq_abort_valid),
      .hif_seq_abort_tag  (hif_seq_abort_tag),
      .cpl_issue          (cpl_issue),
      .cpl_accept         (cpl_accept),
      .cpl_waiting        (cpl_waiting),
      .seq_hif_cpl_valid  (seq_hif_cpl_valid),
      .seq_hif_cpl        (seq_hif_cpl),
      .hif_seq_cpl_ready  (hif_seq_cpl_ready)
  );

  // jobs caught by a time-out that have not offered their completion
  // the terms cover a caught job from the cycle the fault is seen here to its completion, with
  // senses the combiner still cuts, senses held in the pick stages, done events on their way into
  // the table, groups under way and the marks in the table
  always_comb begin
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      caught_pending[stream] = comb_seq_cutting[stream]
          || (fault_s1[stream] && (sense_pipe_busy[stream] || done_valid_s1[stream]));
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (entry[tag].stream == STREAM_W'(stream)) begin
          if (entry[tag].caught && (entry[tag].phase != PHASE_FREE)
              && ((entry[tag].phase != PHASE_CPL) || cpl_waiting[tag])) begin
            caught_pending[stream] = 1'b1;
          end
          if (fault_s1[stream] && (entry[tag].phase == PHASE_SENSE) && (entry[tag].picked != '0))
          begin
            caught_pending[stream] = 1'b1;
          end
        end
      end
    end
  end

  // the caught bits are read only with the fault bits they belong to
  assign seq_hif_fault  = fault_s1;
  assign seq_hif_caught = caught_pending & fault_s1;

endmodule
